// Expansion of one RV64C instruction to its 32-bit form.
module cfe_rvc_expand (
    input  logic [15:0] inst_i,
    output logic [31:0] inst_o,
    output logic        illegal_o
);

  // OPCODES
  localparam logic [6:0] OpLoad = 7'b0000011;
  localparam logic [6:0] OpLoadFp = 7'b0000111;
  localparam logic [6:0] OpImm = 7'b0010011;
  localparam logic [6:0] OpImm32 = 7'b0011011;
  localparam logic [6:0] OpStore = 7'b0100011;
  localparam logic [6:0] OpStoreFp = 7'b0100111;
  localparam logic [6:0] OpReg = 7'b0110011;
  localparam logic [6:0] OpReg32 = 7'b0111011;
  localparam logic [6:0] OpLui = 7'b0110111;
  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [6:0] OpJalr = 7'b1100111;
  localparam logic [6:0] OpJal = 7'b1101111;
  localparam logic [31:0] InstEbreak = 32'h0010_0073;

  localparam logic [4:0] RegZero = 5'd0;
  localparam logic [4:0] RegRa = 5'd1;
  localparam logic [4:0] RegSp = 5'd2;

  logic [ 4:0] rd;
  logic [ 4:0] rs2;
  logic [ 4:0] rd_p;
  logic [ 4:0] rs2_p;
  logic [ 2:0] funct3;
  logic [ 1:0] quadrant;
  logic [11:0] imm6;
  logic [ 5:0] shamt;
  logic [11:0] addi4spn_imm;
  logic [11:0] lw_imm;
  logic [11:0] ld_imm;
  logic [11:0] addi16sp_imm;
  logic [19:0] lui_imm;
  logic [20:1] j_imm;
  logic [12:1] b_imm;
  logic [11:0] lwsp_imm;
  logic [11:0] ldsp_imm;
  logic [11:0] swsp_imm;
  logic [11:0] sdsp_imm;

  // FIELDS
  assign rd = inst_i[11:7];
  assign rs2 = inst_i[6:2];
  assign rd_p = {2'b01, inst_i[9:7]};
  assign rs2_p = {2'b01, inst_i[4:2]};
  assign funct3 = inst_i[15:13];
  assign quadrant = inst_i[1:0];
  assign imm6 = {{6{inst_i[12]}}, inst_i[12], inst_i[6:2]};
  assign shamt = {inst_i[12], inst_i[6:2]};
  assign addi4spn_imm = {2'b0, inst_i[10:7], inst_i[12:11], inst_i[5], inst_i[6], 2'b0};
  assign lw_imm = {5'b0, inst_i[5], inst_i[12:10], inst_i[6], 2'b0};
  assign ld_imm = {4'b0, inst_i[6:5], inst_i[12:10], 3'b0};
  assign addi16sp_imm = {
    {2{inst_i[12]}}, inst_i[12], inst_i[4:3], inst_i[5], inst_i[2], inst_i[6], 4'b0
  };
  assign lui_imm = {{14{inst_i[12]}}, inst_i[12], inst_i[6:2]};
  assign j_imm = {
    {9{inst_i[12]}},
    inst_i[12],
    inst_i[8],
    inst_i[10:9],
    inst_i[6],
    inst_i[7],
    inst_i[2],
    inst_i[11],
    inst_i[5:3]
  };
  assign b_imm = {{4{inst_i[12]}}, inst_i[12], inst_i[6:5], inst_i[2], inst_i[11:10], inst_i[4:3]};
  assign lwsp_imm = {4'b0, inst_i[3:2], inst_i[12], inst_i[6:4], 2'b0};
  assign ldsp_imm = {3'b0, inst_i[4:2], inst_i[12], inst_i[6:5], 3'b0};
  assign swsp_imm = {4'b0, inst_i[8:7], inst_i[12:9], 2'b0};
  assign sdsp_imm = {3'b0, inst_i[9:7], inst_i[12:10], 3'b0};

  // EXPANSION
  always_comb begin
    inst_o = '0;
    illegal_o = 1'b0;
    unique case (quadrant)
      2'b00: begin
        unique case (funct3)
          3'b000: begin
            inst_o = {addi4spn_imm, RegSp, 3'b000, rs2_p, OpImm};
            illegal_o = (inst_i[12:5] == 8'b0);
          end
          3'b001:  inst_o = {ld_imm, rd_p, 3'b011, rs2_p, OpLoadFp};
          3'b010:  inst_o = {lw_imm, rd_p, 3'b010, rs2_p, OpLoad};
          3'b011:  inst_o = {ld_imm, rd_p, 3'b011, rs2_p, OpLoad};
          3'b101:  inst_o = {ld_imm[11:5], rs2_p, rd_p, 3'b011, ld_imm[4:0], OpStoreFp};
          3'b110:  inst_o = {lw_imm[11:5], rs2_p, rd_p, 3'b010, lw_imm[4:0], OpStore};
          3'b111:  inst_o = {ld_imm[11:5], rs2_p, rd_p, 3'b011, ld_imm[4:0], OpStore};
          default: illegal_o = 1'b1;
        endcase
      end

      2'b01: begin
        unique case (funct3)
          3'b000: inst_o = {imm6, rd, 3'b000, rd, OpImm};
          3'b001: begin
            inst_o = {imm6, rd, 3'b000, rd, OpImm32};
            illegal_o = (rd == RegZero);
          end
          3'b010: inst_o = {imm6, RegZero, 3'b000, rd, OpImm};
          3'b011: begin
            if (rd == RegSp) begin
              inst_o = {addi16sp_imm, RegSp, 3'b000, RegSp, OpImm};
            end else begin
              inst_o = {lui_imm, rd, OpLui};
            end
            illegal_o = (shamt == 6'b0);
          end
          3'b100: begin
            unique case (inst_i[11:10])
              2'b00: inst_o = {6'b000000, shamt, rd_p, 3'b101, rd_p, OpImm};
              2'b01: inst_o = {6'b010000, shamt, rd_p, 3'b101, rd_p, OpImm};
              2'b10: inst_o = {imm6, rd_p, 3'b111, rd_p, OpImm};
              default: begin
                unique case ({
                  inst_i[12], inst_i[6:5]
                })
                  3'b000:  inst_o = {7'b0100000, rs2_p, rd_p, 3'b000, rd_p, OpReg};
                  3'b001:  inst_o = {7'b0000000, rs2_p, rd_p, 3'b100, rd_p, OpReg};
                  3'b010:  inst_o = {7'b0000000, rs2_p, rd_p, 3'b110, rd_p, OpReg};
                  3'b011:  inst_o = {7'b0000000, rs2_p, rd_p, 3'b111, rd_p, OpReg};
                  3'b100:  inst_o = {7'b0100000, rs2_p, rd_p, 3'b000, rd_p, OpReg32};
                  3'b101:  inst_o = {7'b0000000, rs2_p, rd_p, 3'b000, rd_p, OpReg32};
                  default: illegal_o = 1'b1;
                endcase
              end
            endcase
          end
          3'b101: begin
            inst_o = {j_imm[20], j_imm[10:1], j_imm[11], j_imm[19:12], RegZero, OpJal};
          end
          3'b110: begin
            inst_o = {
              b_imm[12], b_imm[10:5], RegZero, rd_p, 3'b000, b_imm[4:1], b_imm[11], OpBranch
            };
          end
          default: begin
            inst_o = {
              b_imm[12], b_imm[10:5], RegZero, rd_p, 3'b001, b_imm[4:1], b_imm[11], OpBranch
            };
          end
        endcase
      end

      2'b10: begin
        unique case (funct3)
          3'b000:  inst_o = {6'b000000, shamt, rd, 3'b001, rd, OpImm};
          3'b001:  inst_o = {ldsp_imm, RegSp, 3'b011, rd, OpLoadFp};
          3'b010: begin
            inst_o = {lwsp_imm, RegSp, 3'b010, rd, OpLoad};
            illegal_o = (rd == RegZero);
          end
          3'b011: begin
            inst_o = {ldsp_imm, RegSp, 3'b011, rd, OpLoad};
            illegal_o = (rd == RegZero);
          end
          3'b100: begin
            if (!inst_i[12]) begin
              if (rs2 == RegZero) begin
                inst_o = {12'b0, rd, 3'b000, RegZero, OpJalr};
                illegal_o = (rd == RegZero);
              end else begin
                inst_o = {7'b0, rs2, RegZero, 3'b000, rd, OpReg};
              end
            end else if (rs2 == RegZero) begin
              if (rd == RegZero) begin
                inst_o = InstEbreak;
              end else begin
                inst_o = {12'b0, rd, 3'b000, RegRa, OpJalr};
              end
            end else begin
              inst_o = {7'b0, rs2, rd, 3'b000, rd, OpReg};
            end
          end
          3'b101:  inst_o = {sdsp_imm[11:5], rs2, RegSp, 3'b011, sdsp_imm[4:0], OpStoreFp};
          3'b110:  inst_o = {swsp_imm[11:5], rs2, RegSp, 3'b010, swsp_imm[4:0], OpStore};
          default: inst_o = {sdsp_imm[11:5], rs2, RegSp, 3'b011, sdsp_imm[4:0], OpStore};
        endcase
      end

      default: begin
        inst_o = {16'b0, inst_i};
        illegal_o = 1'b1;
      end
    endcase
  end

endmodule
