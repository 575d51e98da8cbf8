// Table decode of one 32-bit instruction into at most two micro-op bodies.
module cfe_decode_one
  import cfe_pkg::*;
(
    input  logic     [      31:0] inst_i,
    input  logic                  rvc_i,
    output cfe_uop_t              uop0_o,        // body fields only
    output cfe_uop_t              uop1_o,
    output logic                  two_o,
    output logic                  ucode_o,
    output logic     [UaddrW-1:0] entry_o,
    output logic                  illegal_o,
    output logic                  fuse_lui_o,
    output logic                  fuse_auipc_o,
    output logic                  fuse_slli_o,
    output logic                  fuse_addi_o,
    output logic                  fuse_addiw_o,
    output logic                  fuse_jalr_o,
    output logic                  fuse_srli_o,
    output logic     [       4:0] fuse_rd_o,
    output logic     [       4:0] fuse_rs1_o,
    output logic     [      31:0] fuse_imm_o
);

  // OPCODES
  localparam logic [6:0] OpLoad = 7'b0000011;
  localparam logic [6:0] OpLoadFp = 7'b0000111;
  localparam logic [6:0] OpMiscMem = 7'b0001111;
  localparam logic [6:0] OpImm = 7'b0010011;
  localparam logic [6:0] OpAuipc = 7'b0010111;
  localparam logic [6:0] OpImm32 = 7'b0011011;
  localparam logic [6:0] OpStore = 7'b0100011;
  localparam logic [6:0] OpStoreFp = 7'b0100111;
  localparam logic [6:0] OpAmo = 7'b0101111;
  localparam logic [6:0] OpReg = 7'b0110011;
  localparam logic [6:0] OpLui = 7'b0110111;
  localparam logic [6:0] OpReg32 = 7'b0111011;
  localparam logic [6:0] OpMadd = 7'b1000011;
  localparam logic [6:0] OpMsub = 7'b1000111;
  localparam logic [6:0] OpNmsub = 7'b1001011;
  localparam logic [6:0] OpNmadd = 7'b1001111;
  localparam logic [6:0] OpFp = 7'b1010011;
  localparam logic [6:0] OpVector = 7'b1010111;
  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [6:0] OpJalr = 7'b1100111;
  localparam logic [6:0] OpJal = 7'b1101111;
  localparam logic [6:0] OpSystem = 7'b1110011;

  localparam logic [31:0] InstEcall = 32'h0000_0073;
  localparam logic [31:0] InstEbreak = 32'h0010_0073;
  localparam logic [31:0] InstWfi = 32'h1050_0073;
  localparam logic [31:0] InstMret = 32'h3020_0073;
  localparam logic [31:0] InstSret = 32'h1020_0073;

  // OPERATION CODES
  localparam cfe_op_t AluAuipc = 8'h20;
  localparam cfe_op_t AluLui = 8'h21;
  localparam cfe_op_t AluLink = 8'h22;
  localparam cfe_op_t StoreData = 8'h80;
  localparam cfe_op_t FpAccess = 8'h10;
  localparam cfe_op_t SysEcall = 8'h00;
  localparam cfe_op_t SysEbreak = 8'h01;
  localparam cfe_op_t SysWfi = 8'h02;

  localparam logic [6:0] FpFmadd = 7'h00;
  localparam logic [6:0] FpFadd = 7'h04;
  localparam logic [6:0] FpFsgnj = 7'h08;
  localparam logic [6:0] FpFmin = 7'h0B;
  localparam logic [6:0] FpFcvtFF = 7'h0D;
  localparam logic [6:0] FpFeq = 7'h0E;
  localparam logic [6:0] FpFlt = 7'h0F;
  localparam logic [6:0] FpFle = 7'h10;
  localparam logic [6:0] FpFclass = 7'h11;
  localparam logic [6:0] FpFmvXF = 7'h12;
  localparam logic [6:0] FpFcvtW = 7'h14;
  localparam logic [6:0] FpFcvtFW = 7'h18;
  localparam logic [6:0] FpFmvFX = 7'h1C;
  localparam logic [6:0] FdivFdiv = 7'h00;
  localparam logic [6:0] FdivFsqrt = 7'h01;

  localparam logic [4:0] FpOpAdd = 5'b00000;
  localparam logic [4:0] FpOpSub = 5'b00001;
  localparam logic [4:0] FpOpMul = 5'b00010;

  localparam logic [6:0] Funct7Base = 7'b0000000;
  localparam logic [6:0] Funct7Alt = 7'b0100000;  // sub, sra
  localparam logic [6:0] Funct7Muldiv = 7'b0000001;
  localparam logic [4:0] Funct5Lr = 5'b00010;
  localparam logic [4:0] FpOpDiv = 5'b00011;
  localparam logic [4:0] FpOpSgnj = 5'b00100;
  localparam logic [4:0] FpOpMinMax = 5'b00101;
  localparam logic [4:0] FpOpCvtFF = 5'b01000;
  localparam logic [4:0] FpOpSqrt = 5'b01011;
  localparam logic [4:0] FpOpCmp = 5'b10100;
  localparam logic [4:0] FpOpCvtW = 5'b11000;
  localparam logic [4:0] FpOpCvtFW = 5'b11010;
  localparam logic [4:0] FpOpMvXF = 5'b11100;
  localparam logic [4:0] FpOpMvFX = 5'b11110;

  // FIELDS
  logic [6:0] opcode;
  logic [4:0] rd;
  logic [4:0] rs1;
  logic [4:0] rs2;
  logic [4:0] rs3;
  logic [2:0] funct3;
  logic [6:0] funct7;
  logic [4:0] funct5;
  logic [1:0] fmt;
  logic [31:0] imm_i;
  logic [31:0] imm_s;
  logic [31:0] imm_b;
  logic [31:0] imm_u;
  logic [31:0] imm_j;
  logic [31:0] shamt;
  logic [31:0] uimm;
  logic [11:0] csr_addr;
  logic csr_writes;
  logic csr_serial;

  assign opcode = inst_i[6:0];
  assign rd = inst_i[11:7];
  assign rs1 = inst_i[19:15];
  assign rs2 = inst_i[24:20];
  assign rs3 = inst_i[31:27];
  assign funct3 = inst_i[14:12];
  assign funct7 = inst_i[31:25];
  assign funct5 = inst_i[31:27];
  assign fmt = inst_i[26:25];
  assign imm_i = {{20{inst_i[31]}}, inst_i[31:20]};
  assign imm_s = {{20{inst_i[31]}}, inst_i[31:25], inst_i[11:7]};
  assign imm_b = {{19{inst_i[31]}}, inst_i[31], inst_i[7], inst_i[30:25], inst_i[11:8], 1'b0};
  assign imm_u = {inst_i[31:12], 12'b0};
  assign imm_j = {{11{inst_i[31]}}, inst_i[31], inst_i[19:12], inst_i[20], inst_i[30:21], 1'b0};
  assign shamt = {26'b0, inst_i[25:20]};
  assign uimm = {27'b0, inst_i[19:15]};
  assign csr_addr = inst_i[31:20];

  // SERIALIZING CSR WRITES
  assign csr_writes = (funct3[1:0] == 2'b01) || (rs1 != 5'd0);
  always_comb begin
    csr_serial = 1'b0;
    unique case (csr_addr) inside
      12'h100, 12'h10A, 12'h180, 12'h300, 12'h301, 12'h30A: csr_serial = 1'b1;
      [12'h3A0 : 12'h3EF]: csr_serial = 1'b1;
      default: csr_serial = 1'b0;
    endcase
  end

  function automatic cfe_reg_t reg_int(logic [4:0] idx);
    return '{cls: RegInt, idx: {1'b0, idx}};
  endfunction

  function automatic cfe_reg_t reg_fp(logic [4:0] idx);
    return '{cls: RegFp, idx: {1'b0, idx}};
  endfunction

  // VECTOR
  cfe_uop_t              vec_uop;
  logic                  vec_illegal;
  logic                  vec_ucode;
  logic     [UaddrW-1:0] vec_entry;

  cfe_decode_vec u_vec (
      .inst_i   (inst_i),
      .uop_o    (vec_uop),
      .illegal_o(vec_illegal),
      .ucode_o  (vec_ucode),
      .entry_o  (vec_entry)
  );

  // TABLE
  always_comb begin
    uop0_o = '0;
    uop1_o = '0;
    two_o = 1'b0;
    ucode_o = 1'b0;
    entry_o = '0;
    illegal_o = 1'b0;
    fuse_lui_o = 1'b0;
    fuse_auipc_o = 1'b0;
    fuse_slli_o = 1'b0;
    fuse_addi_o = 1'b0;
    fuse_addiw_o = 1'b0;
    fuse_jalr_o = 1'b0;
    fuse_srli_o = 1'b0;
    fuse_rd_o = rd;
    fuse_rs1_o = rs1;
    fuse_imm_o = imm_i;

    unique case (opcode)
      OpLui: begin
        uop0_o.unit = UnitAlu;
        uop0_o.op = AluLui;
        uop0_o.rd = reg_int(rd);
        uop0_o.use_imm = 1'b1;
        uop0_o.imm = imm_u;
        fuse_lui_o = 1'b1;
        fuse_imm_o = imm_u;
      end

      OpAuipc: begin
        uop0_o.unit = UnitAlu;
        uop0_o.op = AluAuipc;
        uop0_o.rd = reg_int(rd);
        uop0_o.use_imm = 1'b1;
        uop0_o.imm = imm_u;
        fuse_auipc_o = 1'b1;
        fuse_imm_o = imm_u;
      end

      OpImm: begin
        uop0_o.unit = UnitAlu;
        uop0_o.op = {4'b0, funct3, 1'b0};
        uop0_o.rd = reg_int(rd);
        uop0_o.rs1 = reg_int(rs1);
        uop0_o.use_imm = 1'b1;
        uop0_o.imm = imm_i;
        if (funct3 == 3'b001) begin
          uop0_o.imm  = shamt;
          illegal_o   = (inst_i[31:26] != 6'b000000);
          fuse_slli_o = 1'b1;
          fuse_imm_o  = shamt;
        end else if (funct3 == 3'b101) begin
          uop0_o.op[0] = inst_i[30];
          uop0_o.imm = shamt;
          illegal_o = (inst_i[31:26] != 6'b000000) && (inst_i[31:26] != 6'b010000);
          fuse_srli_o = !inst_i[30];
          fuse_imm_o = shamt;
        end else if (funct3 == 3'b000) begin
          fuse_addi_o = 1'b1;
        end
      end

      OpImm32: begin
        uop0_o.unit = UnitAlu;
        uop0_o.op = {4'b0001, funct3, 1'b0};
        uop0_o.rd = reg_int(rd);
        uop0_o.rs1 = reg_int(rs1);
        uop0_o.use_imm = 1'b1;
        uop0_o.imm = imm_i;
        unique case (funct3)
          3'b000:  fuse_addiw_o = 1'b1;
          3'b001: begin
            uop0_o.imm = {27'b0, inst_i[24:20]};
            illegal_o  = (funct7 != Funct7Base);
          end
          3'b101: begin
            uop0_o.op[0] = inst_i[30];
            uop0_o.imm = {27'b0, inst_i[24:20]};
            illegal_o = (funct7 != Funct7Base) && (funct7 != Funct7Alt);
          end
          default: illegal_o = 1'b1;
        endcase
      end

      OpReg, OpReg32: begin
        uop0_o.rd  = reg_int(rd);
        uop0_o.rs1 = reg_int(rs1);
        uop0_o.rs2 = reg_int(rs2);
        if (funct7 == Funct7Muldiv) begin
          uop0_o.unit = funct3[2] ? UnitDiv : UnitMul;
          uop0_o.op   = {3'b0, (opcode == OpReg32), 1'b0, funct3};
          illegal_o   = (opcode == OpReg32) && (funct3 inside {3'b001, 3'b010, 3'b011});
        end else begin
          uop0_o.unit = UnitAlu;
          uop0_o.op   = {3'b0, (opcode == OpReg32), funct3, inst_i[30]};
          if (funct7 == Funct7Alt) begin
            illegal_o = !(funct3 inside {3'b000, 3'b101});
          end else begin
            illegal_o = (funct7 != Funct7Base);
          end
          if (opcode == OpReg32) begin
            illegal_o = illegal_o || !(funct3 inside {3'b000, 3'b001, 3'b101});
          end
        end
      end

      OpLoad: begin
        uop0_o.unit = UnitLoad;
        uop0_o.op = {5'b0, funct3};
        uop0_o.rd = reg_int(rd);
        uop0_o.rs1 = reg_int(rs1);
        uop0_o.use_imm = 1'b1;
        uop0_o.imm = imm_i;
        illegal_o = (funct3 == 3'b111);
      end

      OpStore: begin
        uop0_o.unit = UnitStore;
        uop0_o.op = {5'b0, funct3};
        uop0_o.rs1 = reg_int(rs1);
        uop0_o.use_imm = 1'b1;
        uop0_o.imm = imm_s;
        uop1_o.unit = UnitStore;
        uop1_o.op = StoreData | {5'b0, funct3};
        uop1_o.rs2 = reg_int(rs2);
        two_o = 1'b1;
        illegal_o = funct3[2];
      end

      OpLoadFp: begin
        if (funct3 inside {3'b010, 3'b011}) begin
          uop0_o.unit = UnitLoad;
          uop0_o.op = FpAccess | {5'b0, funct3};
          uop0_o.rd = reg_fp(rd);
          uop0_o.rs1 = reg_int(rs1);
          uop0_o.use_imm = 1'b1;
          uop0_o.imm = imm_i;
        end else begin
          uop0_o = vec_uop;
          illegal_o = vec_illegal;
          ucode_o = vec_ucode;
          entry_o = vec_entry;
        end
      end

      OpStoreFp: begin
        if (funct3 inside {3'b010, 3'b011}) begin
          uop0_o.unit = UnitStore;
          uop0_o.op = FpAccess | {5'b0, funct3};
          uop0_o.rs1 = reg_int(rs1);
          uop0_o.use_imm = 1'b1;
          uop0_o.imm = imm_s;
          uop1_o.unit = UnitStore;
          uop1_o.op = StoreData | FpAccess | {5'b0, funct3};
          uop1_o.rs2 = reg_fp(rs2);
          two_o = 1'b1;
        end else begin
          uop0_o = vec_uop;
          illegal_o = vec_illegal;
          ucode_o = vec_ucode;
          entry_o = vec_entry;
        end
      end

      OpVector: begin
        uop0_o = vec_uop;
        illegal_o = vec_illegal;
        ucode_o = vec_ucode;
        entry_o = vec_entry;
      end

      OpBranch: begin
        uop0_o.unit = UnitBranch;
        uop0_o.op = {5'b0, funct3};
        uop0_o.rs1 = reg_int(rs1);
        uop0_o.rs2 = reg_int(rs2);
        uop0_o.use_imm = 1'b1;
        uop0_o.imm = imm_b;
        illegal_o = (funct3 inside {3'b010, 3'b011});
      end

      OpJal, OpJalr: begin
        uop0_o.unit = UnitBranch;
        uop0_o.use_imm = 1'b1;
        if (opcode == OpJal) begin
          uop0_o.op  = BrJal;
          uop0_o.imm = imm_j;
        end else begin
          uop0_o.op   = BrJalr;
          uop0_o.rs1  = reg_int(rs1);
          uop0_o.imm  = imm_i;
          illegal_o   = (funct3 != 3'b000);
          fuse_jalr_o = 1'b1;
        end
        uop1_o.unit = UnitAlu;
        uop1_o.op = AluLink;
        uop1_o.rd = reg_int(rd);
        uop1_o.use_imm = 1'b1;
        uop1_o.imm = rvc_i ? 32'd2 : 32'd4;
        two_o = (rd != 5'd0);
      end

      OpAmo: begin
        uop0_o.unit = UnitAmo;
        uop0_o.op = {2'b0, funct3[0], funct5};
        uop0_o.rd = reg_int(rd);
        uop0_o.rs1 = reg_int(rs1);
        uop0_o.rs2 = (funct5 == Funct5Lr) ? '0 : reg_int(rs2);
        uop0_o.aux = {14'b0, inst_i[26], inst_i[25]};
        illegal_o = !(funct3 inside {3'b010, 3'b011})
                  || !(funct5 inside {5'h00, 5'h01, 5'h02, 5'h03, 5'h04, 5'h08, 5'h0C,
                                      5'h10, 5'h14, 5'h18, 5'h1C})
                  || ((funct5 == Funct5Lr) && (rs2 != 5'd0));
      end

      OpMadd, OpMsub, OpNmsub, OpNmadd: begin
        uop0_o.unit = UnitFpu;
        uop0_o.op   = {fmt[0], FpFmadd | {5'b0, opcode[3:2]}};
        uop0_o.rd   = reg_fp(rd);
        uop0_o.rs1  = reg_fp(rs1);
        uop0_o.rs2  = reg_fp(rs2);
        uop0_o.rs3  = reg_fp(rs3);
        uop0_o.aux  = {13'b0, funct3};
        illegal_o   = fmt[1];
      end

      OpFp: begin
        uop0_o.unit = UnitFpu;
        uop0_o.rd   = reg_fp(rd);
        uop0_o.rs1  = reg_fp(rs1);
        uop0_o.rs2  = reg_fp(rs2);
        uop0_o.aux  = {13'b0, funct3};
        illegal_o   = fmt[1];
        unique case (funct5)
          FpOpAdd, FpOpSub, FpOpMul: begin
            uop0_o.op = {fmt[0], FpFadd + 7'(funct5[1:0])};
          end
          FpOpDiv: begin
            uop0_o.unit = UnitFdiv;
            uop0_o.op   = {fmt[0], FdivFdiv};
          end
          FpOpSqrt: begin
            uop0_o.unit = UnitFdiv;
            uop0_o.op   = {fmt[0], FdivFsqrt};
            uop0_o.rs2  = '0;
            illegal_o   = fmt[1] || (rs2 != 5'd0);
          end
          FpOpSgnj: begin
            uop0_o.op = {fmt[0], FpFsgnj + 7'(funct3[1:0])};
            illegal_o = fmt[1] || (funct3 > 3'd2);
          end
          FpOpMinMax: begin
            uop0_o.op = {fmt[0], FpFmin + 7'(funct3[0])};
            illegal_o = fmt[1] || (funct3 > 3'd1);
          end
          FpOpCvtFF: begin
            uop0_o.op  = {fmt[0], FpFcvtFF};
            uop0_o.rs2 = '0;
            illegal_o  = !(((fmt == 2'b00) && (rs2 == 5'd1)) || ((fmt == 2'b01) && (rs2 == 5'd0)));
          end
          FpOpCmp: begin
            uop0_o.rd = reg_int(rd);
            uop0_o.op = {fmt[0], (funct3 == 3'd2) ? FpFeq : ((funct3 == 3'd1) ? FpFlt : FpFle)};
            illegal_o = fmt[1] || (funct3 > 3'd2);
          end
          FpOpMvXF: begin
            uop0_o.rd  = reg_int(rd);
            uop0_o.rs2 = '0;
            uop0_o.op  = {fmt[0], funct3[0] ? FpFclass : FpFmvXF};
            illegal_o  = fmt[1] || (rs2 != 5'd0) || (funct3 > 3'd1);
          end
          FpOpCvtW: begin
            uop0_o.rd  = reg_int(rd);
            uop0_o.rs2 = '0;
            uop0_o.op  = {fmt[0], FpFcvtW + 7'(rs2[1:0])};
            illegal_o  = fmt[1] || (rs2 > 5'd3);
          end
          FpOpCvtFW: begin
            uop0_o.rs1 = reg_int(rs1);
            uop0_o.rs2 = '0;
            uop0_o.op  = {fmt[0], FpFcvtFW + 7'(rs2[1:0])};
            illegal_o  = fmt[1] || (rs2 > 5'd3);
          end
          FpOpMvFX: begin
            uop0_o.rs1 = reg_int(rs1);
            uop0_o.rs2 = '0;
            uop0_o.op  = {fmt[0], FpFmvFX};
            illegal_o  = fmt[1] || (rs2 != 5'd0) || (funct3 != 3'd0);
          end
          default: illegal_o = 1'b1;
        endcase
      end

      OpMiscMem: begin
        ucode_o   = 1'b1;
        entry_o   = (funct3 == 3'b001) ? UcFenceI : UcFence;
        illegal_o = (funct3[2:1] != 2'b00);
      end

      OpSystem: begin
        if (funct3 == 3'b000) begin
          uop0_o.unit = UnitSystem;
          if (inst_i == InstEcall) begin
            uop0_o.op = SysEcall;
          end else if (inst_i == InstEbreak) begin
            uop0_o.op = SysEbreak;
          end else if (inst_i == InstWfi) begin
            uop0_o.op = SysWfi;
          end else if (inst_i == InstMret) begin
            ucode_o = 1'b1;
            entry_o = UcMret;
          end else if (inst_i == InstSret) begin
            ucode_o = 1'b1;
            entry_o = UcSret;
          end else if ((funct7 == 7'b0001001) && (inst_i[14:7] == 8'b0)) begin
            ucode_o = 1'b1;
            entry_o = UcSfenceVma;
          end else begin
            illegal_o = 1'b1;
          end
        end else begin
          uop0_o.unit = UnitCsr;
          uop0_o.op   = {5'b0, funct3};
          uop0_o.rd   = reg_int(rd);
          uop0_o.aux  = {4'b0, csr_addr};
          if (funct3[2]) begin
            uop0_o.use_imm = 1'b1;
            uop0_o.imm = uimm;
          end else begin
            uop0_o.rs1 = reg_int(rs1);
          end
          illegal_o = (funct3 == 3'b100);
          ucode_o   = csr_writes && csr_serial;
          entry_o   = UcCsrSerial;
        end
      end

      default: illegal_o = 1'b1;
    endcase

    // A placeholder or an illegal instruction never fuses
    if (illegal_o || ucode_o) begin
      fuse_lui_o   = 1'b0;
      fuse_auipc_o = 1'b0;
      fuse_slli_o  = 1'b0;
      fuse_addi_o  = 1'b0;
      fuse_addiw_o = 1'b0;
      fuse_jalr_o  = 1'b0;
      fuse_srli_o  = 1'b0;
    end
  end

endmodule
