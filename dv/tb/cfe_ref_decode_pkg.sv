// Reference decode of one instruction into micro-op bodies, written from the decode table.
package cfe_ref_decode_pkg;
  import cfe_pkg::*;

  // DECODE RESULT
  typedef enum int {
    KindUops,
    KindUcode,
    KindIllegal
  } dec_kind_e;

  typedef struct {
    dec_kind_e         kind;
    logic [31:0]       inst32;      // expanded form, valid unless an illegal compressed encoding
    bit                has_form32;
    logic [UaddrW-1:0] entry;       // microcode entry for KindUcode
    int unsigned       count;       // micro-ops for KindUops
    cfe_uop_t          uop[2];
  } dec_result_t;

  // Opcodes
  localparam logic [6:0] OpcLoad = 7'b0000011;
  localparam logic [6:0] OpcLoadFp = 7'b0000111;
  localparam logic [6:0] OpcMiscMem = 7'b0001111;
  localparam logic [6:0] OpcOpImm = 7'b0010011;
  localparam logic [6:0] OpcAuipc = 7'b0010111;
  localparam logic [6:0] OpcOpImm32 = 7'b0011011;
  localparam logic [6:0] OpcStore = 7'b0100011;
  localparam logic [6:0] OpcStoreFp = 7'b0100111;
  localparam logic [6:0] OpcAmo = 7'b0101111;
  localparam logic [6:0] OpcOp = 7'b0110011;
  localparam logic [6:0] OpcLui = 7'b0110111;
  localparam logic [6:0] OpcOp32 = 7'b0111011;
  localparam logic [6:0] OpcMadd = 7'b1000011;
  localparam logic [6:0] OpcMsub = 7'b1000111;
  localparam logic [6:0] OpcNmsub = 7'b1001011;
  localparam logic [6:0] OpcNmadd = 7'b1001111;
  localparam logic [6:0] OpcOpFp = 7'b1010011;
  localparam logic [6:0] OpcOpV = 7'b1010111;
  localparam logic [6:0] OpcBranch = 7'b1100011;
  localparam logic [6:0] OpcJalr = 7'b1100111;
  localparam logic [6:0] OpcJal = 7'b1101111;
  localparam logic [6:0] OpcSystem = 7'b1110011;

  // Operation values named in the decode table
  localparam logic [7:0] AluAdd = 8'h00;
  localparam logic [7:0] AluAddw = 8'h10;
  localparam logic [7:0] AluAuipc = 8'h20;
  localparam logic [7:0] AluLui = 8'h21;
  localparam logic [7:0] AluLink = 8'h22;
  localparam logic [7:0] AluFuseLi = 8'h30;
  localparam logic [7:0] AluFuseLiw = 8'h31;
  localparam logic [7:0] AluFuseAuipc = 8'h32;
  localparam logic [7:0] AluFuseZext = 8'h33;
  localparam logic [7:0] BrJal = 8'h08;
  localparam logic [7:0] BrJalr = 8'h09;
  localparam logic [7:0] BrFuseCall = 8'h0a;
  localparam logic [7:0] StoreDataBit = 8'h80;

  // Vector form letters
  localparam int unsigned FormV = 0;
  localparam int unsigned FormX = 1;
  localparam int unsigned FormI = 2;
  localparam int unsigned FormF = 3;

  // LEGAL VECTOR FUNCT6 TABLE
  bit vec_legal[3][64][4];
  bit vec_table_ready = 0;

  function automatic int unsigned hex_digit(byte c);
    if (c >= "0" && c <= "9") return int'(c) - int'("0");
    if (c >= "A" && c <= "F") return int'(c) - int'("A") + 10;
    if (c >= "a" && c <= "f") return int'(c) - int'("a") + 10;
    return 0;
  endfunction

  // Entries are "HH FORMS" or "HH to HH FORMS", separated by commas
  function automatic void parse_vec_list(int unsigned category, string list);
    string item;
    int unsigned pos = 0;
    while (pos < list.len()) begin
      int unsigned stop = pos;
      int unsigned first;
      int unsigned last;
      string forms;
      while (stop < list.len() && list[stop] != ",") stop++;
      item = list.substr(pos, stop - 1);
      pos  = stop + 1;
      while (item.len() > 0 && item[0] == " ") item = item.substr(1, item.len() - 1);
      if (item.len() < 4) continue;
      first = hex_digit(item[0]) * 16 + hex_digit(item[1]);
      last  = first;
      if (item.len() > 6 && item.substr(3, 4) == "to") begin
        last  = hex_digit(item[6]) * 16 + hex_digit(item[7]);
        forms = item.substr(9, item.len() - 1);
      end else begin
        forms = item.substr(3, item.len() - 1);
      end
      for (int unsigned f = first; f <= last; f++) begin
        for (int unsigned c = 0; c < forms.len(); c++) begin
          case (forms[c])
            "V": vec_legal[category][f][FormV] = 1;
            "X": vec_legal[category][f][FormX] = 1;
            "I": vec_legal[category][f][FormI] = 1;
            "F": vec_legal[category][f][FormF] = 1;
            default: ;
          endcase
        end
      end
    end
  endfunction

  function automatic void init_vec_table();
    if (vec_table_ready) return;
    parse_vec_list(0, {
                   "00 VXI, 02 VX, 03 XI, 04 VX, 05 VX, 06 VX, 07 VX, 09 VXI, ",
                   "0A VXI, 0B VXI, 0C VXI, 0E VXI, 0F XI, 10 VXI, 11 VXI, 12 VX, ",
                   "13 VX, 17 VXI, 18 VXI, 19 VXI, 1A VX, 1B VX, 1C VXI, 1D VXI, ",
                   "1E XI, 1F XI, 20 VXI, 21 VXI, 22 VX, 23 VX, 25 VXI, 27 VX, ",
                   "28 VXI, 29 VXI, 2A VXI, 2B VXI, 2C VXI, 2D VXI, 2E VXI, 2F VXI, ",
                   "30 V, 31 V"
                   });
    parse_vec_list(1, {
                   "00 to 07 V, 08 to 0B VX, 0E X, 0F X, 10 VX, 12 V, 14 V, 17 V, ",
                   "18 to 1F V, 20 to 27 VX, 29 VX, 2B VX, 2D VX, 2F VX, ",
                   "30 to 38 VX, 3A VX, 3B VX, 3C VX, 3D VX, 3E X, 3F VX"
                   });
    parse_vec_list(2, {
                   "00 VF, 01 V, 02 VF, 03 V, 04 VF, 05 V, 06 VF, 07 V, 08 VF, ",
                   "09 VF, 0A VF, 0E F, 0F F, 10 VF, 12 V, 13 V, 17 F, 18 VF, 19 VF, ",
                   "1B VF, 1C VF, 1D F, 1F F, 20 VF, 21 F, 24 VF, 27 F, 28 to 2F VF, ",
                   "30 VF, 31 V, 32 VF, 33 V, 34 VF, 36 VF, 38 VF, 3C to 3F VF"
                   });
    vec_table_ready = 1;
  endfunction

  // OPERAND HELPERS
  function automatic cfe_reg_t reg_of(cfe_rclass_e cls, logic [4:0] idx);
    cfe_reg_t r;
    r.cls = cls;
    r.idx = {1'b0, idx};
    return r;
  endfunction

  function automatic cfe_reg_t no_reg();
    return reg_of(RegNone, 5'd0);
  endfunction

  function automatic cfe_uop_t body(cfe_unit_e unit, logic [7:0] op, cfe_reg_t rd, cfe_reg_t rs1,
                                    cfe_reg_t rs2, cfe_reg_t rs3, bit use_imm, logic [31:0] imm,
                                    logic [15:0] aux);
    cfe_uop_t u = '0;
    u.unit    = unit;
    u.op      = op;
    u.rd      = rd;
    u.rs1     = rs1;
    u.rs2     = rs2;
    u.rs3     = rs3;
    u.use_imm = use_imm;
    u.imm     = imm;
    u.aux     = aux;
    return u;
  endfunction

  function automatic logic [31:0] imm_i(logic [31:0] i);
    return {{20{i[31]}}, i[31:20]};
  endfunction
  function automatic logic [31:0] imm_s(logic [31:0] i);
    return {{20{i[31]}}, i[31:25], i[11:7]};
  endfunction
  function automatic logic [31:0] imm_b(logic [31:0] i);
    return {{19{i[31]}}, i[31], i[7], i[30:25], i[11:8], 1'b0};
  endfunction
  function automatic logic [31:0] imm_u(logic [31:0] i);
    return {i[31:12], 12'b0};
  endfunction
  function automatic logic [31:0] imm_j(logic [31:0] i);
    return {{11{i[31]}}, i[31], i[19:12], i[20], i[30:21], 1'b0};
  endfunction

  // COMPRESSED EXPANSION
  // Returns 0 for a reserved or illegal encoding
  function automatic bit rvc_expand(logic [15:0] c, output logic [31:0] x);
    logic [ 4:0] rd_full = c[11:7];
    logic [ 4:0] rs2_full = c[6:2];
    logic [ 4:0] rdp = {2'b01, c[4:2]};
    logic [ 4:0] rs1p = {2'b01, c[9:7]};
    logic [11:0] imm12;
    logic [ 5:0] shamt = {c[12], c[6:2]};
    x = 32'h0;
    case ({
      c[1:0], c[15:13]
    })
      5'b00_000: begin
        logic [9:0] nzuimm = {c[10:7], c[12:11], c[5], c[6], 2'b00};
        if (nzuimm == 0) return 0;
        x = {2'b00, nzuimm, 5'd2, 3'b000, rdp, OpcOpImm};
      end
      5'b00_001: x = {4'b0, c[6:5], c[12:10], 3'b000, rs1p, 3'b011, rdp, OpcLoadFp};
      5'b00_010: x = {5'b0, c[5], c[12:10], c[6], 2'b00, rs1p, 3'b010, rdp, OpcLoad};
      5'b00_011: x = {4'b0, c[6:5], c[12:10], 3'b000, rs1p, 3'b011, rdp, OpcLoad};
      5'b00_100: return 0;
      5'b00_101: begin
        imm12 = {4'b0, c[6:5], c[12:10], 3'b000};
        x = {imm12[11:5], rdp, rs1p, 3'b011, imm12[4:0], OpcStoreFp};
      end
      5'b00_110: begin
        imm12 = {5'b0, c[5], c[12:10], c[6], 2'b00};
        x = {imm12[11:5], rdp, rs1p, 3'b010, imm12[4:0], OpcStore};
      end
      5'b00_111: begin
        imm12 = {4'b0, c[6:5], c[12:10], 3'b000};
        x = {imm12[11:5], rdp, rs1p, 3'b011, imm12[4:0], OpcStore};
      end
      5'b01_000: begin
        imm12 = {{6{c[12]}}, c[12], c[6:2]};
        x = {imm12, rd_full, 3'b000, rd_full, OpcOpImm};
      end
      5'b01_001: begin
        if (rd_full == 0) return 0;
        imm12 = {{6{c[12]}}, c[12], c[6:2]};
        x = {imm12, rd_full, 3'b000, rd_full, OpcOpImm32};
      end
      5'b01_010: begin
        imm12 = {{6{c[12]}}, c[12], c[6:2]};
        x = {imm12, 5'd0, 3'b000, rd_full, OpcOpImm};
      end
      5'b01_011: begin
        if (rd_full == 5'd2) begin
          logic [9:0] nzimm = {c[12], c[4:3], c[5], c[2], c[6], 4'b0};
          if (nzimm == 0) return 0;
          imm12 = {{2{nzimm[9]}}, nzimm};
          x = {imm12, 5'd2, 3'b000, 5'd2, OpcOpImm};
        end else begin
          logic [17:0] nzimm = {c[12], c[6:2], 12'b0};
          if (nzimm == 0) return 0;
          x = {{14{nzimm[17]}}, nzimm[17:12], rd_full, OpcLui};
        end
      end
      5'b01_100: begin
        case (c[11:10])
          2'b00: x = {6'b000000, shamt, rs1p, 3'b101, rs1p, OpcOpImm};
          2'b01: x = {6'b010000, shamt, rs1p, 3'b101, rs1p, OpcOpImm};
          2'b10: begin
            imm12 = {{6{c[12]}}, c[12], c[6:2]};
            x = {imm12, rs1p, 3'b111, rs1p, OpcOpImm};
          end
          default: begin
            case ({
              c[12], c[6:5]
            })
              3'b000:  x = {7'b0100000, rdp, rs1p, 3'b000, rs1p, OpcOp};
              3'b001:  x = {7'b0000000, rdp, rs1p, 3'b100, rs1p, OpcOp};
              3'b010:  x = {7'b0000000, rdp, rs1p, 3'b110, rs1p, OpcOp};
              3'b011:  x = {7'b0000000, rdp, rs1p, 3'b111, rs1p, OpcOp};
              3'b100:  x = {7'b0100000, rdp, rs1p, 3'b000, rs1p, OpcOp32};
              3'b101:  x = {7'b0000000, rdp, rs1p, 3'b000, rs1p, OpcOp32};
              default: return 0;
            endcase
          end
        endcase
      end
      5'b01_101: begin
        logic [11:0] off = {c[12], c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0};
        logic [20:0] j = {{9{off[11]}}, off};
        x = {j[20], j[10:1], j[11], j[19:12], 5'd0, OpcJal};
      end
      5'b01_110, 5'b01_111: begin
        logic [ 8:0] off = {c[12], c[6:5], c[2], c[11:10], c[4:3], 1'b0};
        logic [12:0] b = {{4{off[8]}}, off};
        x = {b[12], b[10:5], 5'd0, rs1p, 2'b00, c[13], b[4:1], b[11], OpcBranch};
      end
      5'b10_000: x = {6'b000000, shamt, rd_full, 3'b001, rd_full, OpcOpImm};
      5'b10_001: x = {3'b0, c[4:2], c[12], c[6:5], 3'b000, 5'd2, 3'b011, rd_full, OpcLoadFp};
      5'b10_010: begin
        if (rd_full == 0) return 0;
        x = {4'b0, c[3:2], c[12], c[6:4], 2'b00, 5'd2, 3'b010, rd_full, OpcLoad};
      end
      5'b10_011: begin
        if (rd_full == 0) return 0;
        x = {3'b0, c[4:2], c[12], c[6:5], 3'b000, 5'd2, 3'b011, rd_full, OpcLoad};
      end
      5'b10_100: begin
        if (c[12] == 1'b0) begin
          if (rs2_full == 0) begin
            if (rd_full == 0) return 0;
            x = {12'd0, rd_full, 3'b000, 5'd0, OpcJalr};
          end else begin
            x = {7'b0, rs2_full, 5'd0, 3'b000, rd_full, OpcOp};
          end
        end else begin
          if (rs2_full == 0 && rd_full == 0) x = 32'h00100073;
          else if (rs2_full == 0) x = {12'd0, rd_full, 3'b000, 5'd1, OpcJalr};
          else x = {7'b0, rs2_full, rd_full, 3'b000, rd_full, OpcOp};
        end
      end
      5'b10_101: begin
        imm12 = {3'b0, c[9:7], c[12:10], 3'b000};
        x = {imm12[11:5], rs2_full, 5'd2, 3'b011, imm12[4:0], OpcStoreFp};
      end
      5'b10_110: begin
        imm12 = {4'b0, c[8:7], c[12:9], 2'b00};
        x = {imm12[11:5], rs2_full, 5'd2, 3'b010, imm12[4:0], OpcStore};
      end
      5'b10_111: begin
        imm12 = {3'b0, c[9:7], c[12:10], 3'b000};
        x = {imm12[11:5], rs2_full, 5'd2, 3'b011, imm12[4:0], OpcStore};
      end
      default:   return 0;
    endcase
    return 1;
  endfunction

  // SERIALIZING CSR WRITES
  function automatic bit csr_serializing(logic [11:0] csr);
    return csr == 12'h100 || csr == 12'h10a || csr == 12'h180 || csr == 12'h300 ||
        csr == 12'h301 || csr == 12'h30a || (csr >= 12'h3a0 && csr <= 12'h3ef);
  endfunction

  // VECTOR MEMORY
  function automatic void dec_vmem(logic [31:0] i, bit is_store, ref dec_result_t r);
    logic [2:0] nf = i[31:29];
    logic mew = i[28];
    logic [1:0] mop = i[27:26];
    logic vm = i[25];
    logic [4:0] lumop = i[24:20];
    logic [2:0] width = i[14:12];
    logic [15:0] aux = {2'b00, i[24:20], i[19:15], i[25], i[14:12]};
    logic [7:0] op;
    bit nr_ok = (nf == 3'd0 || nf == 3'd1 || nf == 3'd3 || nf == 3'd7);
    cfe_reg_t rs2;
    if (mew) return;  // illegal
    if (mop == 2'b00 && lumop == 5'b01000) begin
      if (!is_store && vm && nr_ok) begin
        r.kind  = KindUcode;
        r.entry = UcVlr;
      end else if (is_store && vm && nr_ok && width == 3'b000) begin
        r.kind  = KindUcode;
        r.entry = UcVsr;
      end
      return;
    end
    if (nf != 0) begin
      if (mop == 2'b00) begin
        if (!is_store && (lumop == 5'b00000 || lumop == 5'b10000)) begin
          r.kind  = KindUcode;
          r.entry = UcVlseg;
        end else if (is_store && lumop == 5'b00000) begin
          r.kind  = KindUcode;
          r.entry = UcVsseg;
        end
      end else if (mop == 2'b10) begin
        r.kind  = KindUcode;
        r.entry = is_store ? UcVssseg : UcVlsseg;
      end else begin
        r.kind  = KindUcode;
        r.entry = is_store ? UcVsxseg : UcVlxseg;
      end
      return;
    end
    rs2 = no_reg();
    case (mop)
      2'b00: begin
        if (lumop == 5'b00000) op = 8'h00;
        else if (lumop == 5'b01011 && width == 3'b000 && vm) op = 8'h01;
        else if (lumop == 5'b10000 && !is_store) op = 8'h02;
        else return;
      end
      2'b10: begin
        op  = 8'h04;
        rs2 = reg_of(RegInt, i[24:20]);
      end
      2'b01: begin
        op  = 8'h08;
        rs2 = reg_of(RegVec, i[24:20]);
      end
      default: begin
        op  = 8'h0c;
        rs2 = reg_of(RegVec, i[24:20]);
      end
    endcase
    r.kind  = KindUops;
    r.count = 1;
    if (is_store)
      r.uop[0] = body(
          UnitVstore,
          op,
          no_reg(),
          reg_of(
              RegInt, i[19:15]
          ),
          rs2,
          reg_of(
              RegVec, i[11:7]
          ),
          0,
          32'h0,
          aux
      );
    else
      r.uop[0] = body(
          UnitVload,
          op,
          reg_of(
              RegVec, i[11:7]
          ),
          reg_of(
              RegInt, i[19:15]
          ),
          rs2,
          no_reg(),
          0,
          32'h0,
          aux
      );
  endfunction

  // VECTOR ARITHMETIC AND CONFIGURATION
  function automatic void dec_opv(logic [31:0] i, ref dec_result_t r);
    logic [2:0] f3 = i[14:12];
    logic [5:0] funct6 = i[31:26];
    logic [4:0] vs1 = i[19:15];
    logic [4:0] vs2 = i[24:20];
    logic [15:0] aux = {2'b00, i[24:20], i[19:15], i[25], i[14:12]};
    int unsigned category;
    int unsigned form;
    cfe_reg_t rd;
    cfe_reg_t rs1;
    cfe_reg_t rs2;
    bit use_imm = 0;
    logic [31:0] imm = 32'h0;
    init_vec_table();

    if (f3 == 3'b111) begin
      r.kind  = KindUops;
      r.count = 1;
      if (i[31] == 1'b0)
        r.uop[0] = body(
            UnitVec,
            8'hc0,
            reg_of(
                RegInt, i[11:7]
            ),
            reg_of(
                RegInt, i[19:15]
            ),
            no_reg(),
            no_reg(),
            1,
            {
              21'b0, i[30:20]
            },
            aux
        );
      else if (i[31:30] == 2'b11)
        r.uop[0] = body(
            UnitVec,
            8'hc1,
            reg_of(
                RegInt, i[11:7]
            ),
            no_reg(),
            no_reg(),
            no_reg(),
            1,
            {
              22'b0, i[29:20]
            },
            aux
        );
      else if (i[31:25] == 7'b1000000)
        r.uop[0] = body(
            UnitVec,
            8'hc2,
            reg_of(
                RegInt, i[11:7]
            ),
            reg_of(
                RegInt, i[19:15]
            ),
            reg_of(
                RegInt, i[24:20]
            ),
            no_reg(),
            0,
            32'h0,
            aux
        );
      else r.kind = KindIllegal;
      return;
    end

    case (f3)
      3'b000: begin
        category = 0;
        form = FormV;
      end
      3'b100: begin
        category = 0;
        form = FormX;
      end
      3'b011: begin
        category = 0;
        form = FormI;
      end
      3'b010: begin
        category = 1;
        form = FormV;
      end
      3'b110: begin
        category = 1;
        form = FormX;
      end
      3'b001: begin
        category = 2;
        form = FormV;
      end
      default: begin
        category = 2;
        form = FormF;
      end
    endcase

    // Whole-register move
    if (category == 0 && funct6 == 6'h27 && form == FormI) begin
      if (i[25] && (vs1 == 5'd0 || vs1 == 5'd1 || vs1 == 5'd3 || vs1 == 5'd7)) begin
        r.kind  = KindUcode;
        r.entry = UcVmvr;
      end
      return;
    end
    if (!vec_legal[category][funct6][form]) return;

    // Sub-coded groups
    if (category == 1 && funct6 == 6'h10 && form == FormV &&
        !(vs1 == 5'b00000 || vs1 == 5'b10000 || vs1 == 5'b10001))
      return;
    if (category == 1 && funct6 == 6'h10 && form == FormX && vs2 != 5'b00000) return;
    if (category == 1 && funct6 == 6'h12 && form == FormV && !(vs1 >= 5'b00010 && vs1 <= 5'b00111))
      return;
    if (category == 1 && funct6 == 6'h14 && form == FormV &&
        !(vs1 == 5'b00001 || vs1 == 5'b00010 || vs1 == 5'b00011 || vs1 == 5'b10000 ||
          vs1 == 5'b10001))
      return;
    if (category == 2 && funct6 == 6'h10 && form == FormV && vs1 != 5'b00000) return;
    if (category == 2 && funct6 == 6'h10 && form == FormF && vs2 != 5'b00000) return;
    if (category == 2 && funct6 == 6'h12 && form == FormV &&
        !(vs1 <= 5'b00011 || (vs1 >= 5'b00110 && vs1 <= 5'b01100) ||
          (vs1 >= 5'b01110 && vs1 <= 5'b10111)))
      return;
    if (category == 2 && funct6 == 6'h13 && form == FormV &&
        !(vs1 == 5'b00000 || vs1 == 5'b00100 || vs1 == 5'b00101 || vs1 == 5'b10000))
      return;

    // Operands
    rd  = reg_of(RegVec, i[11:7]);
    rs2 = reg_of(RegVec, vs2);
    case (form)
      FormV: rs1 = reg_of(RegVec, vs1);
      FormX: rs1 = reg_of(RegInt, vs1);
      FormF: rs1 = reg_of(RegFp, vs1);
      default: begin
        rs1 = no_reg();
        use_imm = 1;
        imm = {{27{vs1[4]}}, vs1};
      end
    endcase
    if (category == 1 && funct6 == 6'h10 && form == FormV) rd = reg_of(RegInt, i[11:7]);
    if (category == 2 && funct6 == 6'h10 && form == FormV) rd = reg_of(RegFp, i[11:7]);
    if ((category == 1 && funct6 == 6'h10 && form == FormX) ||
        (category == 2 && funct6 == 6'h10 && form == FormF))
      rs2 = no_reg();
    if (form == FormV &&
        ((category == 1 && (funct6 == 6'h10 || funct6 == 6'h12 || funct6 == 6'h14)) ||
         (category == 2 && (funct6 == 6'h10 || funct6 == 6'h12 || funct6 == 6'h13))))
      rs1 = no_reg();

    r.kind   = KindUops;
    r.count  = 1;
    r.uop[0] = body(UnitVec, {category[1:0], funct6}, rd, rs1, rs2, no_reg(), use_imm, imm, aux);
  endfunction

  // FLOATING POINT
  function automatic void dec_opfp(logic [31:0] i, ref dec_result_t r);
    logic [4:0] funct5 = i[31:27];
    logic [1:0] fmt = i[26:25];
    logic [4:0] rs2f = i[24:20];
    logic [2:0] f3 = i[14:12];
    logic [7:0] d = {fmt[0], 7'b0};
    logic [15:0] aux = {13'b0, f3};
    cfe_reg_t fd = reg_of(RegFp, i[11:7]);
    cfe_reg_t xd = reg_of(RegInt, i[11:7]);
    cfe_reg_t fs1 = reg_of(RegFp, i[19:15]);
    cfe_reg_t xs1 = reg_of(RegInt, i[19:15]);
    cfe_reg_t fs2 = reg_of(RegFp, i[24:20]);
    if (fmt[1]) return;
    r.kind  = KindUops;
    r.count = 1;
    case (funct5)
      5'b00000: r.uop[0] = body(UnitFpu, d | 8'h04, fd, fs1, fs2, no_reg(), 0, 0, aux);
      5'b00001: r.uop[0] = body(UnitFpu, d | 8'h05, fd, fs1, fs2, no_reg(), 0, 0, aux);
      5'b00010: r.uop[0] = body(UnitFpu, d | 8'h06, fd, fs1, fs2, no_reg(), 0, 0, aux);
      5'b00011: r.uop[0] = body(UnitFdiv, d | 8'h00, fd, fs1, fs2, no_reg(), 0, 0, aux);
      5'b01011: begin
        if (rs2f != 0) r.kind = KindIllegal;
        else r.uop[0] = body(UnitFdiv, d | 8'h01, fd, fs1, no_reg(), no_reg(), 0, 0, aux);
      end
      5'b00100: begin
        if (f3 > 3'd2) r.kind = KindIllegal;
        else r.uop[0] = body(UnitFpu, d | (8'h08 + 8'(f3)), fd, fs1, fs2, no_reg(), 0, 0, aux);
      end
      5'b00101: begin
        if (f3 > 3'd1) r.kind = KindIllegal;
        else r.uop[0] = body(UnitFpu, d | (8'h0b + 8'(f3)), fd, fs1, fs2, no_reg(), 0, 0, aux);
      end
      5'b01000: begin
        if ((fmt == 2'b00 && rs2f == 5'd1) || (fmt == 2'b01 && rs2f == 5'd0))
          r.uop[0] = body(UnitFpu, d | 8'h0d, fd, fs1, no_reg(), no_reg(), 0, 0, aux);
        else r.kind = KindIllegal;
      end
      5'b10100: begin
        if (f3 == 3'd2) r.uop[0] = body(UnitFpu, d | 8'h0e, xd, fs1, fs2, no_reg(), 0, 0, aux);
        else if (f3 == 3'd1) r.uop[0] = body(UnitFpu, d | 8'h0f, xd, fs1, fs2, no_reg(), 0, 0, aux);
        else if (f3 == 3'd0) r.uop[0] = body(UnitFpu, d | 8'h10, xd, fs1, fs2, no_reg(), 0, 0, aux);
        else r.kind = KindIllegal;
      end
      5'b11100: begin
        if (rs2f == 0 && f3 == 3'd0)
          r.uop[0] = body(UnitFpu, d | 8'h12, xd, fs1, no_reg(), no_reg(), 0, 0, aux);
        else if (rs2f == 0 && f3 == 3'd1)
          r.uop[0] = body(UnitFpu, d | 8'h11, xd, fs1, no_reg(), no_reg(), 0, 0, aux);
        else r.kind = KindIllegal;
      end
      5'b11000: begin
        if (rs2f > 5'd3) r.kind = KindIllegal;
        else
          r.uop[0] = body(UnitFpu, d | (8'h14 + 8'(rs2f)), xd, fs1, no_reg(), no_reg(), 0, 0, aux);
      end
      5'b11010: begin
        if (rs2f > 5'd3) r.kind = KindIllegal;
        else
          r.uop[0] = body(UnitFpu, d | (8'h18 + 8'(rs2f)), fd, xs1, no_reg(), no_reg(), 0, 0, aux);
      end
      5'b11110: begin
        if (rs2f == 0 && f3 == 3'd0)
          r.uop[0] = body(UnitFpu, d | 8'h1c, fd, xs1, no_reg(), no_reg(), 0, 0, aux);
        else r.kind = KindIllegal;
      end
      default:  r.kind = KindIllegal;
    endcase
  endfunction

  // TABLE DECODE OF A 32-BIT FORM
  // Leaves r.kind = KindIllegal for any encoding the table does not define.
  function automatic void dec_table(logic [31:0] i, bit rvc, ref dec_result_t r);
    logic [6:0] opc = i[6:0];
    logic [2:0] f3 = i[14:12];
    logic [6:0] f7 = i[31:25];
    cfe_reg_t rd = reg_of(RegInt, i[11:7]);
    cfe_reg_t rs1 = reg_of(RegInt, i[19:15]);
    cfe_reg_t rs2 = reg_of(RegInt, i[24:20]);
    logic [31:0] len = rvc ? 32'd2 : 32'd4;
    r.kind  = KindIllegal;
    r.count = 0;
    if (i[1:0] != 2'b11) return;
    case (opc)
      OpcLui: begin
        r.kind   = KindUops;
        r.count  = 1;
        r.uop[0] = body(UnitAlu, AluLui, rd, no_reg(), no_reg(), no_reg(), 1, imm_u(i), 0);
      end
      OpcAuipc: begin
        r.kind   = KindUops;
        r.count  = 1;
        r.uop[0] = body(UnitAlu, AluAuipc, rd, no_reg(), no_reg(), no_reg(), 1, imm_u(i), 0);
      end
      OpcJal: begin
        r.kind   = KindUops;
        r.count  = 1;
        r.uop[0] = body(UnitBranch, BrJal, no_reg(), no_reg(), no_reg(), no_reg(), 1, imm_j(i), 0);
        if (i[11:7] != 0) begin
          r.count  = 2;
          r.uop[1] = body(UnitAlu, AluLink, rd, no_reg(), no_reg(), no_reg(), 1, len, 0);
        end
      end
      OpcJalr: begin
        if (f3 != 3'b000) return;
        r.kind   = KindUops;
        r.count  = 1;
        r.uop[0] = body(UnitBranch, BrJalr, no_reg(), rs1, no_reg(), no_reg(), 1, imm_i(i), 0);
        if (i[11:7] != 0) begin
          r.count  = 2;
          r.uop[1] = body(UnitAlu, AluLink, rd, no_reg(), no_reg(), no_reg(), 1, len, 0);
        end
      end
      OpcBranch: begin
        if (f3 == 3'b010 || f3 == 3'b011) return;
        r.kind   = KindUops;
        r.count  = 1;
        r.uop[0] = body(UnitBranch, {5'b0, f3}, no_reg(), rs1, rs2, no_reg(), 1, imm_b(i), 0);
      end
      OpcLoad: begin
        if (f3 == 3'b111) return;
        r.kind   = KindUops;
        r.count  = 1;
        r.uop[0] = body(UnitLoad, {5'b0, f3}, rd, rs1, no_reg(), no_reg(), 1, imm_i(i), 0);
      end
      OpcStore: begin
        if (f3[2]) return;
        r.kind = KindUops;
        r.count = 2;
        r.uop[0] = body(UnitStore, {5'b0, f3}, no_reg(), rs1, no_reg(), no_reg(), 1, imm_s(i), 0);
        r.uop[1] =
            body(UnitStore, StoreDataBit | {5'b0, f3}, no_reg(), no_reg(), rs2, no_reg(), 0, 0, 0);
      end
      OpcLoadFp: begin
        if (f3 == 3'b010 || f3 == 3'b011) begin
          r.kind = KindUops;
          r.count = 1;
          r.uop[0] = body(
              UnitLoad,
              8'h10 | {5'b0, f3},
              reg_of(
                  RegFp, i[11:7]
              ),
              rs1,
              no_reg(),
              no_reg(),
              1,
              imm_i(
                  i
              ),
              0
          );
        end else if (f3 == 3'b000 || f3 == 3'b101 || f3 == 3'b110 || f3 == 3'b111) begin
          dec_vmem(i, 0, r);
        end
      end
      OpcStoreFp: begin
        if (f3 == 3'b010 || f3 == 3'b011) begin
          r.kind = KindUops;
          r.count = 2;
          r.uop[0] = body(UnitStore, 8'h10 | {5'b0, f3}, no_reg(), rs1, no_reg(), no_reg(), 1,
                          imm_s(i), 0);
          r.uop[1] = body(
              UnitStore,
              8'h90 | {5'b0, f3},
              no_reg(),
              no_reg(),
              reg_of(
                  RegFp, i[24:20]
              ),
              no_reg(),
              0,
              0,
              0
          );
        end else if (f3 == 3'b000 || f3 == 3'b101 || f3 == 3'b110 || f3 == 3'b111) begin
          dec_vmem(i, 1, r);
        end
      end
      OpcOpImm: begin
        logic [ 7:0] op;
        logic [31:0] imm = imm_i(i);
        case (f3)
          3'b000: op = 8'h00;
          3'b010: op = 8'h04;
          3'b011: op = 8'h06;
          3'b100: op = 8'h08;
          3'b110: op = 8'h0c;
          3'b111: op = 8'h0e;
          3'b001: begin
            if (i[31:26] != 6'b000000) return;
            op  = 8'h02;
            imm = {26'b0, i[25:20]};
          end
          default: begin
            if (i[31:26] == 6'b000000) op = 8'h0a;
            else if (i[31:26] == 6'b010000) op = 8'h0b;
            else return;
            imm = {26'b0, i[25:20]};
          end
        endcase
        r.kind   = KindUops;
        r.count  = 1;
        r.uop[0] = body(UnitAlu, op, rd, rs1, no_reg(), no_reg(), 1, imm, 0);
      end
      OpcOpImm32: begin
        logic [ 7:0] op;
        logic [31:0] imm = imm_i(i);
        case (f3)
          3'b000:  op = AluAddw;
          3'b001: begin
            if (f7 != 7'b0000000) return;
            op  = 8'h12;
            imm = {27'b0, i[24:20]};
          end
          3'b101: begin
            if (f7 == 7'b0000000) op = 8'h1a;
            else if (f7 == 7'b0100000) op = 8'h1b;
            else return;
            imm = {27'b0, i[24:20]};
          end
          default: return;
        endcase
        r.kind   = KindUops;
        r.count  = 1;
        r.uop[0] = body(UnitAlu, op, rd, rs1, no_reg(), no_reg(), 1, imm, 0);
      end
      OpcOp: begin
        r.count = 1;
        if (f7 == 7'b0000000) begin
          r.uop[0] = body(UnitAlu, {4'b0000, f3, 1'b0}, rd, rs1, rs2, no_reg(), 0, 0, 0);
        end else if (f7 == 7'b0100000 && (f3 == 3'b000 || f3 == 3'b101)) begin
          r.uop[0] = body(UnitAlu, {4'b0000, f3, 1'b1}, rd, rs1, rs2, no_reg(), 0, 0, 0);
        end else if (f7 == 7'b0000001) begin
          r.uop[0] = body(f3[2] ? UnitDiv : UnitMul, {5'b0, f3}, rd, rs1, rs2, no_reg(), 0, 0, 0);
        end else return;
        r.kind = KindUops;
      end
      OpcOp32: begin
        r.count = 1;
        if (f7 == 7'b0000000 && (f3 == 3'b000 || f3 == 3'b001 || f3 == 3'b101)) begin
          r.uop[0] = body(UnitAlu, {4'b0001, f3, 1'b0}, rd, rs1, rs2, no_reg(), 0, 0, 0);
        end else if (f7 == 7'b0100000 && (f3 == 3'b000 || f3 == 3'b101)) begin
          r.uop[0] = body(UnitAlu, {4'b0001, f3, 1'b1}, rd, rs1, rs2, no_reg(), 0, 0, 0);
        end else if (f7 == 7'b0000001 && (f3 == 3'b000 || f3[2])) begin
          r.uop[0] =
              body(f3[2] ? UnitDiv : UnitMul, {5'b00010, f3}, rd, rs1, rs2, no_reg(), 0, 0, 0);
        end else return;
        r.kind = KindUops;
      end
      OpcMiscMem: begin
        if (f3 == 3'b000) begin
          r.kind  = KindUcode;
          r.entry = UcFence;
        end else if (f3 == 3'b001) begin
          r.kind  = KindUcode;
          r.entry = UcFenceI;
        end
      end
      OpcAmo: begin
        logic [4:0] f5 = i[31:27];
        bit known = (f5 == 5'h00 || f5 == 5'h01 || f5 == 5'h02 || f5 == 5'h03 || f5 == 5'h04 ||
                     f5 == 5'h08 || f5 == 5'h0c || f5 == 5'h10 || f5 == 5'h14 || f5 == 5'h18 ||
                     f5 == 5'h1c);
        if (!(f3 == 3'b010 || f3 == 3'b011) || !known) return;
        if (f5 == 5'h02 && i[24:20] != 0) return;
        r.kind = KindUops;
        r.count = 1;
        r.uop[0] = body(
            UnitAmo,
            {
              2'b00, f3[0], f5
            },
            rd,
            rs1,
            (f5 == 5'h02) ? no_reg() : rs2,
            no_reg(),
            0,
            0,
            {
              14'b0, i[26], i[25]
            }
        );
      end
      OpcMadd, OpcMsub, OpcNmsub, OpcNmadd: begin
        if (i[26]) return;
        r.kind = KindUops;
        r.count = 1;
        r.uop[0] = body(
            UnitFpu,
            {
              i[25], 5'b0, opc[3:2]
            },
            reg_of(
                RegFp, i[11:7]
            ),
            reg_of(
                RegFp, i[19:15]
            ),
            reg_of(
                RegFp, i[24:20]
            ),
            reg_of(
                RegFp, i[31:27]
            ),
            0,
            0,
            {
              13'b0, f3
            }
        );
      end
      OpcOpFp: dec_opfp(i, r);
      OpcOpV:  dec_opv(i, r);
      OpcSystem: begin
        if (f3 == 3'b000) begin
          if (i == 32'h00000073 || i == 32'h00100073 || i == 32'h10500073) begin
            r.kind = KindUops;
            r.count = 1;
            r.uop[0] = body(
                UnitSystem,
                (i == 32'h00000073) ? 8'h00 : (i == 32'h00100073) ? 8'h01 : 8'h02,
                no_reg(),
                no_reg(),
                no_reg(),
                no_reg(),
                0,
                0,
                0
            );
          end else if (i == 32'h30200073) begin
            r.kind  = KindUcode;
            r.entry = UcMret;
          end else if (i == 32'h10200073) begin
            r.kind  = KindUcode;
            r.entry = UcSret;
          end else if (i[31:25] == 7'b0001001 && i[14:7] == 8'h00) begin
            r.kind  = KindUcode;
            r.entry = UcSfenceVma;
          end
        end else if (f3 != 3'b100) begin
          bit writes = (f3[1:0] == 2'b01) || (i[19:15] != 5'd0);
          if (writes && csr_serializing(i[31:20])) begin
            r.kind  = KindUcode;
            r.entry = UcCsrSerial;
          end else begin
            r.kind  = KindUops;
            r.count = 1;
            if (f3[2])
              r.uop[0] = body(
                  UnitCsr,
                  {
                    5'b0, f3
                  },
                  rd,
                  no_reg(),
                  no_reg(),
                  no_reg(),
                  1,
                  {
                    27'b0, i[19:15]
                  },
                  {
                    4'b0, i[31:20]
                  }
              );
            else
              r.uop[0] = body(
                  UnitCsr, {5'b0, f3}, rd, rs1, no_reg(), no_reg(), 0, 0, {4'b0, i[31:20]}
              );
          end
        end
      end
      default: ;
    endcase
  endfunction

  // WHOLE INSTRUCTION
  // raw holds the fetched bits (low half for a 16-bit instruction). The encoding
  // match entries are those of the image the instruction was translated under.
  function automatic dec_result_t decode(logic [31:0] raw, bit rvc, cfe_enc_match_t enc[EncMatchN]);
    dec_result_t r;
    r.kind = KindIllegal;
    r.count = 0;
    r.entry = '0;
    r.has_form32 = 1;
    r.inst32 = raw;
    if (rvc) r.has_form32 = rvc_expand(raw[15:0], r.inst32);
    if (!r.has_form32) return r;
    for (int e = 0; e < EncMatchN; e++) begin
      if (enc[e].valid && ((r.inst32 & enc[e].mask) == (enc[e].value & enc[e].mask))) begin
        r.kind  = KindUcode;
        r.entry = enc[e].entry;
        return r;
      end
    end
    dec_table(r.inst32, rvc, r);
    return r;
  endfunction

  // FUSION
  // Pair rules of the decode table on two table-decoded 32-bit forms. Returns the fused
  // body, or 0 when the pair does not fuse.
  function automatic bit fuse_pair(logic [31:0] a, logic [31:0] b, output cfe_uop_t f);
    logic [4:0] a_rd = a[11:7];
    logic [4:0] b_rd = b[11:7];
    logic [4:0] b_rs1 = b[19:15];
    bit a_lui = (a[6:0] == OpcLui);
    bit a_auipc = (a[6:0] == OpcAuipc);
    bit a_slli = (a[6:0] == OpcOpImm && a[14:12] == 3'b001 && a[31:26] == 6'b0);
    bit b_addi = (b[6:0] == OpcOpImm && b[14:12] == 3'b000);
    bit b_addiw = (b[6:0] == OpcOpImm32 && b[14:12] == 3'b000);
    bit b_jalr = (b[6:0] == OpcJalr && b[14:12] == 3'b000);
    bit b_srli = (b[6:0] == OpcOpImm && b[14:12] == 3'b101 && b[31:26] == 6'b0);
    cfe_reg_t rd = reg_of(RegInt, a_rd);
    logic [15:0] aux = {4'b0, b[31:20]};
    f = '0;
    if (a_rd == 0 || a_rd != b_rd || a_rd != b_rs1) return 0;
    if (a_lui && b_addi)
      f = body(UnitAlu, AluFuseLi, rd, no_reg(), no_reg(), no_reg(), 1, imm_u(a), aux);
    else if (a_lui && b_addiw)
      f = body(UnitAlu, AluFuseLiw, rd, no_reg(), no_reg(), no_reg(), 1, imm_u(a), aux);
    else if (a_auipc && b_addi)
      f = body(UnitAlu, AluFuseAuipc, rd, no_reg(), no_reg(), no_reg(), 1, imm_u(a), aux);
    else if (a_auipc && b_jalr)
      f = body(UnitBranch, BrFuseCall, rd, no_reg(), no_reg(), no_reg(), 1, imm_u(a), aux);
    else if (a_slli && b_srli && a[25:20] == b[25:20])
      f = body(
          UnitAlu,
          AluFuseZext,
          rd,
          reg_of(
              RegInt, a[19:15]
          ),
          no_reg(),
          no_reg(),
          1,
          {
            26'b0, a[25:20]
          },
          0
      );
    else return 0;
    return 1;
  endfunction

  // CONTROL TRANSFER CLASS
  function automatic cfe_br_e br_kind_of(logic [31:0] i32);
    bit rd_link = (i32[11:7] == 5'd1 || i32[11:7] == 5'd5);
    bit rs1_link = (i32[19:15] == 5'd1 || i32[19:15] == 5'd5);
    case (i32[6:0])
      OpcBranch: return BrCond;
      OpcJal: return rd_link ? BrCall : BrJump;
      OpcJalr: begin
        if (rd_link) return BrCall;
        if (rs1_link) return BrRet;
        return BrIndir;
      end
      default: return BrNone;
    endcase
  endfunction

endpackage
