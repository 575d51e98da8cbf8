// Table decode of vector arithmetic, configuration and memory instructions.
module cfe_decode_vec
  import cfe_pkg::*;
(
    input  logic     [      31:0] inst_i,
    output cfe_uop_t              uop_o,      // body fields only
    output logic                  illegal_o,
    output logic                  ucode_o,
    output logic     [UaddrW-1:0] entry_o
);

  localparam logic [6:0] OpStoreFp = 7'b0100111;
  localparam logic [6:0] OpVector = 7'b1010111;

  // OP-V FORMS
  localparam logic [2:0] FormIvv = 3'b000;
  localparam logic [2:0] FormFvv = 3'b001;
  localparam logic [2:0] FormMvv = 3'b010;
  localparam logic [2:0] FormIvi = 3'b011;
  localparam logic [2:0] FormIvx = 3'b100;
  localparam logic [2:0] FormFvf = 3'b101;
  localparam logic [2:0] FormMvx = 3'b110;
  localparam logic [2:0] FormCfg = 3'b111;

  localparam logic [1:0] CatOpi = 2'd0;
  localparam logic [1:0] CatOpm = 2'd1;
  localparam logic [1:0] CatOpf = 2'd2;

  // Legal funct6 values per form, one bit per funct6
  localparam logic [63:0] OpiVLegal = 64'h0003ffaf3f8f5ef5;
  localparam logic [63:0] OpiXLegal = 64'h0000ffafff8fdefd;
  localparam logic [63:0] OpiILegal = 64'h0000ff23f383de09;
  localparam logic [63:0] OpmVLegal = 64'hbdffaaffff950fff;
  localparam logic [63:0] OpmXLegal = 64'hfdffaaff0001cf00;
  localparam logic [63:0] OpfVLegal = 64'hf15fff111b0d07ff;
  localparam logic [63:0] OpfFLegal = 64'hf155ff93bb81c755;

  localparam logic [5:0] Funct6Unary0 = 6'h10;  // VWXUNARY0, VRXUNARY0, VWFUNARY0, VRFUNARY0
  localparam logic [5:0] Funct6Xunary0 = 6'h12;  // VXUNARY0, VFUNARY0
  localparam logic [5:0] Funct6Funary1 = 6'h13;
  localparam logic [5:0] Funct6Munary0 = 6'h14;
  localparam logic [5:0] Funct6Vmvnr = 6'h27;

  // MEMORY OPERATIONS
  localparam cfe_op_t VmemUnit = 8'h00;
  localparam cfe_op_t VmemMask = 8'h01;
  localparam cfe_op_t VmemFirst = 8'h02;
  localparam cfe_op_t VmemStrided = 8'h04;
  localparam cfe_op_t VmemIndexed = 8'h08;  // plus 4 for the ordered form
  localparam logic [4:0] UmopUnit = 5'b00000;
  localparam logic [4:0] UmopWhole = 5'b01000;
  localparam logic [4:0] UmopMask = 5'b01011;
  localparam logic [4:0] UmopFirst = 5'b10000;
  localparam logic [1:0] MopUnit = 2'b00;
  localparam logic [1:0] MopStrided = 2'b10;

  localparam cfe_op_t CfgVsetvli = 8'hC0;
  localparam cfe_op_t CfgVsetivli = 8'hC1;
  localparam cfe_op_t CfgVsetvl = 8'hC2;

  logic [6:0] opcode;
  logic [4:0] vd;
  logic [4:0] vs1;
  logic [4:0] vs2;
  logic [2:0] funct3;
  logic [5:0] funct6;
  logic       vm;
  logic [2:0] nf;
  logic       mew;
  logic [1:0] mop;
  logic       is_store;
  logic       nr_legal;

  assign opcode = inst_i[6:0];
  assign vd = inst_i[11:7];
  assign vs1 = inst_i[19:15];
  assign vs2 = inst_i[24:20];
  assign funct3 = inst_i[14:12];
  assign funct6 = inst_i[31:26];
  assign vm = inst_i[25];
  assign nf = inst_i[31:29];
  assign mew = inst_i[28];
  assign mop = inst_i[27:26];
  assign is_store = (opcode == OpStoreFp);
  assign nr_legal = (nf inside {3'd0, 3'd1, 3'd3, 3'd7});

  function automatic cfe_reg_t reg_of(cfe_rclass_e cls, logic [4:0] idx);
    return '{cls: cls, idx: {1'b0, idx}};
  endfunction

  always_comb begin
    uop_o = '0;
    illegal_o = 1'b0;
    ucode_o = 1'b0;
    entry_o = '0;
    uop_o.aux = {2'b0, vs2, vs1, vm, funct3};

    if (opcode == OpVector) begin
      uop_o.unit = UnitVec;
      uop_o.rd   = reg_of(RegVec, vd);
      uop_o.rs2  = reg_of(RegVec, vs2);
      unique case (funct3)
        FormIvv, FormIvx, FormIvi: begin
          uop_o.op = {CatOpi, funct6};
          if (funct3 == FormIvv) begin
            uop_o.rs1 = reg_of(RegVec, vs1);
            illegal_o = !OpiVLegal[funct6];
          end else if (funct3 == FormIvx) begin
            uop_o.rs1 = reg_of(RegInt, vs1);
            illegal_o = !OpiXLegal[funct6];
          end else begin
            uop_o.use_imm = 1'b1;
            uop_o.imm = {{27{vs1[4]}}, vs1};
            if (funct6 == Funct6Vmvnr) begin
              ucode_o   = vm && (vs1 inside {5'd0, 5'd1, 5'd3, 5'd7});
              entry_o   = UcVmvr;
              illegal_o = !ucode_o;
            end else begin
              illegal_o = !OpiILegal[funct6];
            end
          end
        end

        FormMvv, FormMvx: begin
          uop_o.op = {CatOpm, funct6};
          if (funct3 == FormMvv) begin
            uop_o.rs1 = reg_of(RegVec, vs1);
            illegal_o = !OpmVLegal[funct6];
            unique case (funct6)
              Funct6Unary0: begin
                uop_o.rd  = reg_of(RegInt, vd);
                uop_o.rs1 = '0;
                illegal_o = !(vs1 inside {5'b00000, 5'b10000, 5'b10001});
              end
              Funct6Xunary0: begin
                uop_o.rs1 = '0;
                illegal_o = !(vs1 inside {[5'd2 : 5'd7]});
              end
              Funct6Munary0: begin
                uop_o.rs1 = '0;
                illegal_o = !(vs1 inside {5'b00001, 5'b00010, 5'b00011, 5'b10000, 5'b10001});
              end
              default: ;
            endcase
          end else begin
            uop_o.rs1 = reg_of(RegInt, vs1);
            illegal_o = !OpmXLegal[funct6];
            if (funct6 == Funct6Unary0) begin
              uop_o.rs2 = '0;
              illegal_o = (vs2 != 5'd0);
            end
          end
        end

        FormFvv, FormFvf: begin
          uop_o.op = {CatOpf, funct6};
          if (funct3 == FormFvv) begin
            uop_o.rs1 = reg_of(RegVec, vs1);
            illegal_o = !OpfVLegal[funct6];
            unique case (funct6)
              Funct6Unary0: begin
                uop_o.rd  = reg_of(RegFp, vd);
                uop_o.rs1 = '0;
                illegal_o = (vs1 != 5'd0);
              end
              Funct6Xunary0: begin
                uop_o.rs1 = '0;
                illegal_o = !(vs1 inside {[5'd0 : 5'd3], [5'd6 : 5'd12], [5'd14 : 5'd23]});
              end
              Funct6Funary1: begin
                uop_o.rs1 = '0;
                illegal_o = !(vs1 inside {5'd0, 5'd4, 5'd5, 5'd16});
              end
              default: ;
            endcase
          end else begin
            uop_o.rs1 = reg_of(RegFp, vs1);
            illegal_o = !OpfFLegal[funct6];
            if (funct6 == Funct6Unary0) begin
              uop_o.rs2 = '0;
              illegal_o = (vs2 != 5'd0);
            end
          end
        end

        FormCfg: begin
          uop_o.rd  = reg_of(RegInt, vd);
          uop_o.rs2 = '0;
          if (!inst_i[31]) begin
            uop_o.op = CfgVsetvli;
            uop_o.rs1 = reg_of(RegInt, vs1);
            uop_o.use_imm = 1'b1;
            uop_o.imm = {21'b0, inst_i[30:20]};
          end else if (inst_i[30]) begin
            uop_o.op = CfgVsetivli;
            uop_o.use_imm = 1'b1;
            uop_o.imm = {22'b0, inst_i[29:20]};
          end else begin
            uop_o.op  = CfgVsetvl;
            uop_o.rs1 = reg_of(RegInt, vs1);
            uop_o.rs2 = reg_of(RegInt, vs2);
            illegal_o = (inst_i[29:25] != 5'd0);
          end
        end
      endcase
    end else begin
      // Vector memory; scalar FP widths are decoded by the caller
      uop_o.unit = is_store ? UnitVstore : UnitVload;
      uop_o.rd   = is_store ? '0 : reg_of(RegVec, vd);
      uop_o.rs3  = is_store ? reg_of(RegVec, vd) : '0;
      uop_o.rs1  = reg_of(RegInt, vs1);
      illegal_o  = mew || !(funct3 inside {3'b000, 3'b101, 3'b110, 3'b111});
      if (mop == MopUnit) begin
        unique case (vs2)
          UmopUnit: begin
            uop_o.op = VmemUnit;
            ucode_o  = (nf != 3'd0);
            entry_o  = is_store ? UcVsseg : UcVlseg;
          end
          UmopFirst: begin
            uop_o.op  = VmemFirst;
            ucode_o   = (nf != 3'd0);
            entry_o   = UcVlseg;
            illegal_o = illegal_o || is_store;
          end
          UmopWhole: begin
            ucode_o   = 1'b1;
            entry_o   = is_store ? UcVsr : UcVlr;
            illegal_o = illegal_o || !vm || !nr_legal || (is_store && (funct3 != 3'b000));
          end
          UmopMask: begin
            uop_o.op  = VmemMask;
            illegal_o = illegal_o || !vm || (nf != 3'd0) || (funct3 != 3'b000);
          end
          default: illegal_o = 1'b1;
        endcase
      end else if (mop == MopStrided) begin
        uop_o.op  = VmemStrided;
        uop_o.rs2 = reg_of(RegInt, vs2);
        ucode_o   = (nf != 3'd0);
        entry_o   = is_store ? UcVssseg : UcVlsseg;
      end else begin
        uop_o.op  = VmemIndexed | {5'b0, mop[1], 2'b0};
        uop_o.rs2 = reg_of(RegVec, vs2);
        ucode_o   = (nf != 3'd0);
        entry_o   = is_store ? UcVsxseg : UcVlxseg;
      end
      if (illegal_o) begin
        ucode_o = 1'b0;
      end
    end
  end

endmodule
