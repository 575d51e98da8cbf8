// Unit testbench of pre-decode and decode against a reference decode of the decode table.
module tb_decode;
  import cfe_pkg::*;

  localparam int unsigned Programs = 6;
  localparam int unsigned SegmentsPerProgram = 70;
  localparam int unsigned CycleLimit = 400000;
  localparam int unsigned StallLimit = 2000;  // cycles without a delivered instruction
  localparam logic [VaW-1:0] JunkBase = 48'h7000_0000_0000;
  localparam logic [VaW-1:0] HintBase = 48'h6000_0000_0000;  // targets of not-taken blocks

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  cfe_flush_t                        flush;
  logic                              win_valid;
  logic                              win_ready;
  cfe_fetch_window_t                 win;
  logic                              streamed;
  logic                              pd_valid;
  logic                              pd_ready;
  cfe_inst_group_t                   pd_group;
  cfe_pd_redirect_t                  pd_redirect;
  logic                              pd_keep;
  logic                              pd_straddler;
  cfe_slot_wb_t                      slot_wb;
  cfe_enc_match_t    [EncMatchN-1:0] enc_match;
  logic              [     GenW-1:0] gen;
  logic                              dec_valid;
  logic                              dec_ready;
  cfe_uop_group_t                    dec_group;
  logic                              start_valid;
  logic                              start_ready;
  cfe_seq_start_t                    start;
  logic                              fill_valid;
  cfe_uc_fill_t                      fill;
  logic                              idle;

  cfe_predecode u_predecode (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .flush_i       (flush),
      .win_valid_i   (win_valid),
      .win_i         (win),
      .win_ready_o   (win_ready),
      .streamed_i    (streamed),
      .enc_match_i   (enc_match),
      .inst_valid_o  (pd_valid),
      .inst_group_o  (pd_group),
      .inst_ready_i  (pd_ready),
      .pd_redirect_o (pd_redirect),
      .pd_keep_o     (pd_keep),
      .pd_straddler_o(pd_straddler),
      .slot_wb_o     (slot_wb)
  );

  // Decoder clock gated as in the top level while the micro-op cache streams
  logic dec_clk;

  cfe_clock_gate u_dec_clk_gate (
      .clk_i    (clk),
      .en_i     (!idle || flush.valid),
      .test_en_i(1'b0),
      .clk_o    (dec_clk)
  );

  cfe_decode u_decode (
      .clk_i        (dec_clk),
      .rst_ni       (rst_n),
      .flush_i      (flush),
      .inst_valid_i (pd_valid),
      .inst_group_i (pd_group),
      .inst_ready_o (pd_ready),
      .enc_match_i  (enc_match),
      .gen_i        (gen),
      .dec_valid_o  (dec_valid),
      .dec_group_o  (dec_group),
      .dec_ready_i  (dec_ready),
      .start_valid_o(start_valid),
      .start_o      (start),
      .start_ready_i(start_ready),
      .fill_valid_o (fill_valid),
      .fill_o       (fill),
      .idle_o       (idle)
  );

  // ERRORS AND COVERAGE
  int errors = 0;
  int cov[string];

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR t=%0t: %s", $time, msg);
  endfunction

  function automatic void hit(string name);
    if (cov.exists(name)) cov[name]++;
    else cov[name] = 1;
  endfunction

  // ENCODING HELPERS
  function automatic logic [31:0] enc_r(logic [6:0] f7, logic [4:0] rs2, logic [4:0] rs1,
                                        logic [2:0] f3, logic [4:0] rd, logic [6:0] op);
    return {f7, rs2, rs1, f3, rd, op};
  endfunction

  function automatic logic [31:0] enc_i(logic [11:0] imm, logic [4:0] rs1, logic [2:0] f3,
                                        logic [4:0] rd, logic [6:0] op);
    return {imm, rs1, f3, rd, op};
  endfunction

  function automatic logic [31:0] enc_s(logic [11:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                        logic [2:0] f3, logic [6:0] op);
    return {imm[11:5], rs2, rs1, f3, imm[4:0], op};
  endfunction

  function automatic logic [31:0] enc_b(logic [12:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                        logic [2:0] f3);
    return {imm[12], imm[10:5], rs2, rs1, f3, imm[4:1], imm[11], 7'h63};
  endfunction

  function automatic logic [31:0] enc_j(logic [20:0] imm, logic [4:0] rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, 7'h6f};
  endfunction

  // Gathers inst[hi:lo] into the immediate bit positions listed in spec, MSB first,
  // written as in the compressed immediate table ("5:4|9:6|2|3").
  function automatic logic [31:0] scat(logic [15:0] h, int hi, int lo, string spec);
    int pos[$];
    int k;
    int a;
    int b;
    string tok;
    logic [31:0] v;
    tok = "";
    for (int c = 0; c <= spec.len(); c++) begin
      if (c == spec.len() || spec[c] == "|") begin
        a = -1;
        b = -1;
        for (int d = 0; d < tok.len(); d++) begin
          if (tok[d] == ":") begin
            a = tok.substr(0, d - 1).atoi();
            b = tok.substr(d + 1, tok.len() - 1).atoi();
          end
        end
        if (a < 0) begin
          a = tok.atoi();
          b = a;
        end
        for (int p = a; p >= b; p--) pos.push_back(p);
        tok = "";
      end else begin
        tok = {tok, spec.substr(c, c)};
      end
    end
    if (pos.size() != hi - lo + 1) $fatal(1, "scat width %s", spec);
    v = '0;
    k = 0;
    for (int bit_idx = hi; bit_idx >= lo; bit_idx--) begin
      v[pos[k]] = h[bit_idx];
      k++;
    end
    return v;
  endfunction

  function automatic logic [31:0] sext(logic [31:0] v, int top);
    logic [31:0] r;
    r = v;
    for (int k = top + 1; k < 32; k++) r[k] = v[top];
    return r;
  endfunction

  // REFERENCE: COMPRESSED EXPANSION
  function automatic bit rvc_ref(logic [15:0] h, output logic [31:0] w);
    logic [ 4:0] rd;
    logic [ 4:0] rs2;
    logic [ 4:0] rdp;
    logic [ 4:0] rs2p;
    logic [31:0] imm;
    logic [31:0] u;
    rd = h[11:7];
    rs2 = h[6:2];
    rdp = 5'd8 + 5'(h[9:7]);
    rs2p = 5'd8 + 5'(h[4:2]);
    w = '0;
    case ({
      h[1:0], h[15:13]
    })
      5'b00_000: begin
        u = scat(h, 12, 5, "5:4|9:6|2|3");
        w = enc_i(u[11:0], 5'd2, 3'd0, rs2p, 7'h13);
        return u == 0;
      end
      5'b00_001: begin
        u = scat(h, 12, 10, "5:3") | scat(h, 6, 5, "7:6");
        w = enc_i(u[11:0], rdp, 3'd3, rs2p, 7'h07);
      end
      5'b00_010: begin
        u = scat(h, 12, 10, "5:3") | scat(h, 6, 5, "2|6");
        w = enc_i(u[11:0], rdp, 3'd2, rs2p, 7'h03);
      end
      5'b00_011: begin
        u = scat(h, 12, 10, "5:3") | scat(h, 6, 5, "7:6");
        w = enc_i(u[11:0], rdp, 3'd3, rs2p, 7'h03);
      end
      5'b00_100: return 1;
      5'b00_101: begin
        u = scat(h, 12, 10, "5:3") | scat(h, 6, 5, "7:6");
        w = enc_s(u[11:0], rs2p, rdp, 3'd3, 7'h27);
      end
      5'b00_110: begin
        u = scat(h, 12, 10, "5:3") | scat(h, 6, 5, "2|6");
        w = enc_s(u[11:0], rs2p, rdp, 3'd2, 7'h23);
      end
      5'b00_111: begin
        u = scat(h, 12, 10, "5:3") | scat(h, 6, 5, "7:6");
        w = enc_s(u[11:0], rs2p, rdp, 3'd3, 7'h23);
      end
      5'b01_000, 5'b01_001, 5'b01_010: begin
        imm = sext(scat(h, 12, 12, "5") | scat(h, 6, 2, "4:0"), 5);
        if (h[15:13] == 3'b000) w = enc_i(imm[11:0], rd, 3'd0, rd, 7'h13);
        else if (h[15:13] == 3'b001) w = enc_i(imm[11:0], rd, 3'd0, rd, 7'h1b);
        else w = enc_i(imm[11:0], 5'd0, 3'd0, rd, 7'h13);
        return (h[15:13] == 3'b001) && (rd == 0);
      end
      5'b01_011: begin
        if (rd == 5'd2) begin
          imm = sext(scat(h, 12, 12, "9") | scat(h, 6, 2, "4|6|8:7|5"), 9);
          w   = enc_i(imm[11:0], 5'd2, 3'd0, 5'd2, 7'h13);
        end else begin
          imm = sext(scat(h, 12, 12, "17") | scat(h, 6, 2, "16:12"), 17);
          w   = {imm[31:12], rd, 7'h37};
        end
        return imm == 0;
      end
      5'b01_100: begin
        u = scat(h, 12, 12, "5") | scat(h, 6, 2, "4:0");
        case (h[11:10])
          2'b00: w = {6'b000000, u[5:0], rdp, 3'd5, rdp, 7'h13};
          2'b01: w = {6'b010000, u[5:0], rdp, 3'd5, rdp, 7'h13};
          2'b10: w = enc_i(sext(u, 5), rdp, 3'd7, rdp, 7'h13);
          default: begin
            case ({
              h[12], h[6:5]
            })
              3'b000:  w = enc_r(7'h20, rs2p, rdp, 3'd0, rdp, 7'h33);
              3'b001:  w = enc_r(7'h00, rs2p, rdp, 3'd4, rdp, 7'h33);
              3'b010:  w = enc_r(7'h00, rs2p, rdp, 3'd6, rdp, 7'h33);
              3'b011:  w = enc_r(7'h00, rs2p, rdp, 3'd7, rdp, 7'h33);
              3'b100:  w = enc_r(7'h20, rs2p, rdp, 3'd0, rdp, 7'h3b);
              3'b101:  w = enc_r(7'h00, rs2p, rdp, 3'd0, rdp, 7'h3b);
              default: return 1;
            endcase
          end
        endcase
      end
      5'b01_101: begin
        imm = sext(scat(h, 12, 2, "11|4|9:8|10|6|7|3:1|5"), 11);
        w   = enc_j(imm[20:0], 5'd0);
      end
      5'b01_110, 5'b01_111: begin
        imm = sext(scat(h, 12, 10, "8|4:3") | scat(h, 6, 2, "7:6|2:1|5"), 8);
        w   = enc_b(imm[12:0], 5'd0, rdp, {2'b00, h[13]});
      end
      5'b10_000: begin
        u = scat(h, 12, 12, "5") | scat(h, 6, 2, "4:0");
        w = {6'b000000, u[5:0], rd, 3'd1, rd, 7'h13};
      end
      5'b10_001: begin
        u = scat(h, 12, 12, "5") | scat(h, 6, 2, "4:3|8:6");
        w = enc_i(u[11:0], 5'd2, 3'd3, rd, 7'h07);
      end
      5'b10_010: begin
        u = scat(h, 12, 12, "5") | scat(h, 6, 2, "4:2|7:6");
        w = enc_i(u[11:0], 5'd2, 3'd2, rd, 7'h03);
        return rd == 0;
      end
      5'b10_011: begin
        u = scat(h, 12, 12, "5") | scat(h, 6, 2, "4:3|8:6");
        w = enc_i(u[11:0], 5'd2, 3'd3, rd, 7'h03);
        return rd == 0;
      end
      5'b10_100: begin
        if (!h[12] && rs2 == 0) begin
          w = enc_i(12'd0, rd, 3'd0, 5'd0, 7'h67);
          return rd == 0;
        end else if (!h[12]) begin
          w = enc_r(7'h00, rs2, 5'd0, 3'd0, rd, 7'h33);
        end else if (rs2 == 0 && rd == 0) begin
          w = 32'h0010_0073;
        end else if (rs2 == 0) begin
          w = enc_i(12'd0, rd, 3'd0, 5'd1, 7'h67);
        end else begin
          w = enc_r(7'h00, rs2, rd, 3'd0, rd, 7'h33);
        end
      end
      5'b10_101: begin
        u = scat(h, 12, 7, "5:3|8:6");
        w = enc_s(u[11:0], rs2, 5'd2, 3'd3, 7'h27);
      end
      5'b10_110: begin
        u = scat(h, 12, 7, "5:2|7:6");
        w = enc_s(u[11:0], rs2, 5'd2, 3'd2, 7'h23);
      end
      5'b10_111: begin
        u = scat(h, 12, 7, "5:3|8:6");
        w = enc_s(u[11:0], rs2, 5'd2, 3'd3, 7'h23);
      end
      default:   return 1;
    endcase
    return 0;
  endfunction

  // REFERENCE: SCALAR TABLE
  // name, mask, match as in the RISC-V opcode listings
  string        tbl_name [$];
  logic  [31:0] tbl_mask [$];
  logic  [31:0] tbl_match[$];

  function automatic void add(string name, logic [31:0] mask, logic [31:0] match);
    tbl_name.push_back(name);
    tbl_mask.push_back(mask);
    tbl_match.push_back(match);
  endfunction

  initial begin
    string rn[10] = '{"add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and"};
    logic [31:0] rm[10] = '{
        32'h33,
        32'h40000033,
        32'h1033,
        32'h2033,
        32'h3033,
        32'h4033,
        32'h5033,
        32'h40005033,
        32'h6033,
        32'h7033
    };
    string mn[8] = '{"mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu"};
    string amo[11] = '{
        "amoadd",
        "amoswap",
        "lr",
        "sc",
        "amoxor",
        "amoor",
        "amoand",
        "amomin",
        "amomax",
        "amominu",
        "amomaxu"
    };
    int amo_f5[11] = '{0, 1, 2, 3, 4, 8, 12, 16, 20, 24, 28};
    for (int k = 0; k < 10; k++) add(rn[k], 32'hfe00707f, rm[k]);
    add("addw", 32'hfe00707f, 32'h3b);
    add("subw", 32'hfe00707f, 32'h4000003b);
    add("sllw", 32'hfe00707f, 32'h103b);
    add("srlw", 32'hfe00707f, 32'h503b);
    add("sraw", 32'hfe00707f, 32'h4000503b);
    for (int k = 0; k < 8; k++) add(mn[k], 32'hfe00707f, 32'h02000033 | (k << 12));
    add("mulw", 32'hfe00707f, 32'h0200003b);
    add("divw", 32'hfe00707f, 32'h0200403b);
    add("divuw", 32'hfe00707f, 32'h0200503b);
    add("remw", 32'hfe00707f, 32'h0200603b);
    add("remuw", 32'hfe00707f, 32'h0200703b);
    add("addi", 32'h707f, 32'h13);
    add("slti", 32'h707f, 32'h2013);
    add("sltiu", 32'h707f, 32'h3013);
    add("xori", 32'h707f, 32'h4013);
    add("ori", 32'h707f, 32'h6013);
    add("andi", 32'h707f, 32'h7013);
    add("slli", 32'hfc00707f, 32'h1013);
    add("srli", 32'hfc00707f, 32'h5013);
    add("srai", 32'hfc00707f, 32'h40005013);
    add("addiw", 32'h707f, 32'h1b);
    add("slliw", 32'hfe00707f, 32'h101b);
    add("srliw", 32'hfe00707f, 32'h501b);
    add("sraiw", 32'hfe00707f, 32'h4000501b);
    add("lui", 32'h7f, 32'h37);
    add("auipc", 32'h7f, 32'h17);
    add("jal", 32'h7f, 32'h6f);
    add("jalr", 32'h707f, 32'h67);
    add("beq", 32'h707f, 32'h63);
    add("bne", 32'h707f, 32'h1063);
    add("blt", 32'h707f, 32'h4063);
    add("bge", 32'h707f, 32'h5063);
    add("bltu", 32'h707f, 32'h6063);
    add("bgeu", 32'h707f, 32'h7063);
    add("lb", 32'h707f, 32'h03);
    add("lh", 32'h707f, 32'h1003);
    add("lw", 32'h707f, 32'h2003);
    add("ld", 32'h707f, 32'h3003);
    add("lbu", 32'h707f, 32'h4003);
    add("lhu", 32'h707f, 32'h5003);
    add("lwu", 32'h707f, 32'h6003);
    add("sb", 32'h707f, 32'h23);
    add("sh", 32'h707f, 32'h1023);
    add("sw", 32'h707f, 32'h2023);
    add("sd", 32'h707f, 32'h3023);
    add("flw", 32'h707f, 32'h2007);
    add("fld", 32'h707f, 32'h3007);
    add("fsw", 32'h707f, 32'h2027);
    add("fsd", 32'h707f, 32'h3027);
    for (int d = 0; d < 2; d++) begin
      add(amo[2], 32'hf9f0707f, 32'h1000202f | (d << 12));
      for (int k = 0; k < 11; k++) begin
        if (k != 2) add(amo[k], 32'hf800707f, 32'h0000202f | (d << 12) | (amo_f5[k] << 27));
      end
    end
    for (int d = 0; d < 2; d++) begin
      logic [31:0] f;
      f = d ? 32'h02000000 : 32'h0;
      add("fmadd", 32'h0600007f, 32'h43 | f);
      add("fmsub", 32'h0600007f, 32'h47 | f);
      add("fnmsub", 32'h0600007f, 32'h4b | f);
      add("fnmadd", 32'h0600007f, 32'h4f | f);
      add("fadd", 32'hfe00007f, 32'h53 | f);
      add("fsub", 32'hfe00007f, 32'h08000053 | f);
      add("fmul", 32'hfe00007f, 32'h10000053 | f);
      add("fdiv", 32'hfe00007f, 32'h18000053 | f);
      add("fsqrt", 32'hfff0007f, 32'h58000053 | f);
      add("fsgnj", 32'hfe00707f, 32'h20000053 | f);
      add("fsgnjn", 32'hfe00707f, 32'h20001053 | f);
      add("fsgnjx", 32'hfe00707f, 32'h20002053 | f);
      add("fmin", 32'hfe00707f, 32'h28000053 | f);
      add("fmax", 32'hfe00707f, 32'h28001053 | f);
      add("feq", 32'hfe00707f, 32'ha0002053 | f);
      add("flt", 32'hfe00707f, 32'ha0001053 | f);
      add("fle", 32'hfe00707f, 32'ha0000053 | f);
      add("fclass", 32'hfff0707f, 32'he0001053 | f);
      add("fmv.x", 32'hfff0707f, 32'he0000053 | f);
      add("fcvt.w", 32'hfff0007f, 32'hc0000053 | f);
      add("fcvt.wu", 32'hfff0007f, 32'hc0100053 | f);
      add("fcvt.l", 32'hfff0007f, 32'hc0200053 | f);
      add("fcvt.lu", 32'hfff0007f, 32'hc0300053 | f);
      add("fcvt.f.w", 32'hfff0007f, 32'hd0000053 | f);
      add("fcvt.f.wu", 32'hfff0007f, 32'hd0100053 | f);
      add("fcvt.f.l", 32'hfff0007f, 32'hd0200053 | f);
      add("fcvt.f.lu", 32'hfff0007f, 32'hd0300053 | f);
      add("fmv.f", 32'hfff0707f, 32'hf0000053 | f);
    end
    add("fcvt.s.d", 32'hfff0007f, 32'h40100053);
    add("fcvt.d.s", 32'hfff0007f, 32'h42000053);
    add("csrrw", 32'h707f, 32'h1073);
    add("csrrs", 32'h707f, 32'h2073);
    add("csrrc", 32'h707f, 32'h3073);
    add("csrrwi", 32'h707f, 32'h5073);
    add("csrrsi", 32'h707f, 32'h6073);
    add("csrrci", 32'h707f, 32'h7073);
    add("ecall", 32'hffffffff, 32'h00000073);
    add("ebreak", 32'hffffffff, 32'h00100073);
    add("wfi", 32'hffffffff, 32'h10500073);
    add("mret", 32'hffffffff, 32'h30200073);
    add("sret", 32'hffffffff, 32'h10200073);
    add("sfence.vma", 32'hfe007fff, 32'h12000073);
    add("fence", 32'h707f, 32'h0f);
    add("fence.i", 32'h707f, 32'h100f);
  end

  // Operation values of the decode table
  function automatic int op_of(string n);
    case (n)
      "add", "addi", "mul", "beq", "lb", "sb", "ecall": return 'h00;
      "sub", "mulh", "bne", "lh", "sh", "ebreak": return 'h01;
      "sll", "slli", "mulhsu", "lw", "sw", "wfi": return 'h02;
      "mulhu", "ld", "sd": return 'h03;
      "slt", "slti", "div", "blt", "lbu": return 'h04;
      "divu", "bge", "lhu": return 'h05;
      "sltu", "sltiu", "rem", "bltu", "lwu": return 'h06;
      "remu", "bgeu": return 'h07;
      "xor", "xori", "jal": return 'h08;
      "jalr": return 'h09;
      "srl", "srli": return 'h0A;
      "sra", "srai": return 'h0B;
      "or", "ori": return 'h0C;
      "and", "andi": return 'h0E;
      "addw", "addiw", "mulw": return 'h10;
      "subw": return 'h11;
      "sllw", "slliw": return 'h12;
      "srlw", "srliw": return 'h1A;
      "sraw", "sraiw": return 'h1B;
      "divw": return 'h14;
      "divuw": return 'h15;
      "remw": return 'h16;
      "remuw": return 'h17;
      "auipc": return 'h20;
      "lui": return 'h21;
      "flw", "fsw": return 'h12;
      "fld", "fsd": return 'h13;
      "csrrw": return 1;
      "csrrs": return 2;
      "csrrc": return 3;
      "csrrwi": return 5;
      "csrrsi": return 6;
      "csrrci": return 7;
      "fmadd", "fdiv": return 'h00;
      "fsqrt": return 'h01;
      "fmsub": return 'h01;
      "fnmsub": return 'h02;
      "fnmadd": return 'h03;
      "fadd": return 'h04;
      "fsub": return 'h05;
      "fmul": return 'h06;
      "fsgnj": return 'h08;
      "fsgnjn": return 'h09;
      "fsgnjx": return 'h0A;
      "fmin": return 'h0B;
      "fmax": return 'h0C;
      "fcvt.s.d", "fcvt.d.s": return 'h0D;
      "feq": return 'h0E;
      "flt": return 'h0F;
      "fle": return 'h10;
      "fclass": return 'h11;
      "fmv.x": return 'h12;
      "fcvt.w": return 'h14;
      "fcvt.wu": return 'h15;
      "fcvt.l": return 'h16;
      "fcvt.lu": return 'h17;
      "fcvt.f.w": return 'h18;
      "fcvt.f.wu": return 'h19;
      "fcvt.f.l": return 'h1A;
      "fcvt.f.lu": return 'h1B;
      "fmv.f": return 'h1C;
      default: return -1;
    endcase
  endfunction

  typedef enum int {
    RoleNone,
    RoleLui,
    RoleAuipc,
    RoleSlli,
    RoleAddi,
    RoleAddiw,
    RoleJalr,
    RoleSrli
  } role_e;

  typedef struct {
    int          n;
    cfe_uop_t    u0;
    cfe_uop_t    u1;
    bit          illegal;
    bit          ucode;
    logic [11:0] entry;
    role_e       role;
    logic [4:0]  rd;
    logic [4:0]  rs1;
    logic [31:0] fimm;
    string       name;
  } ref_t;

  function automatic cfe_reg_t ri(logic [4:0] x);
    return '{cls: RegInt, idx: {1'b0, x}};
  endfunction

  function automatic cfe_reg_t rf(logic [4:0] x);
    return '{cls: RegFp, idx: {1'b0, x}};
  endfunction

  function automatic cfe_reg_t rv(logic [4:0] x);
    return '{cls: RegVec, idx: {1'b0, x}};
  endfunction

  function automatic bit csr_is_serial(logic [11:0] a);
    int list[6] = '{'h100, 'h10A, 'h180, 'h300, 'h301, 'h30A};
    foreach (list[k]) if (a == list[k]) return 1;
    return (a >= 'h3A0) && (a <= 'h3EF);
  endfunction

  // Scalar semantics by instruction name
  function automatic void scalar_ref(string n, logic [31:0] i, bit rvc, inout ref_t r);
    logic [ 4:0] rd;
    logic [ 4:0] rs1;
    logic [ 4:0] rs2;
    logic [31:0] iimm;
    logic [31:0] simm;
    rd = i[11:7];
    rs1 = i[19:15];
    rs2 = i[24:20];
    iimm = sext({20'b0, i[31:20]}, 11);
    simm = sext({20'b0, i[31:25], i[11:7]}, 11);
    r.u0.op = cfe_op_t'(op_of(n));
    r.u0.use_imm = 1'b0;
    r.rd = rd;
    r.rs1 = rs1;
    r.fimm = iimm;
    case (n)
      "add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and",
      "addw", "subw", "sllw", "srlw", "sraw": begin
        r.u0.unit = UnitAlu;
        r.u0.rd   = ri(rd);
        r.u0.rs1  = ri(rs1);
        r.u0.rs2  = ri(rs2);
      end
      "mul", "mulh", "mulhsu", "mulhu", "mulw", "div", "divu", "rem", "remu", "divw", "divuw",
      "remw", "remuw": begin
        r.u0.unit = (n.substr(0, 2) == "mul") ? UnitMul : UnitDiv;
        r.u0.rd   = ri(rd);
        r.u0.rs1  = ri(rs1);
        r.u0.rs2  = ri(rs2);
      end
      "addi", "slti", "sltiu", "xori", "ori", "andi", "addiw": begin
        r.u0.unit = UnitAlu;
        r.u0.rd = ri(rd);
        r.u0.rs1 = ri(rs1);
        r.u0.use_imm = 1'b1;
        r.u0.imm = iimm;
        if (n == "addi") r.role = RoleAddi;
        if (n == "addiw") r.role = RoleAddiw;
      end
      "slli", "srli", "srai", "slliw", "srliw", "sraiw": begin
        r.u0.unit = UnitAlu;
        r.u0.rd = ri(rd);
        r.u0.rs1 = ri(rs1);
        r.u0.use_imm = 1'b1;
        r.u0.imm = (n.len() == 5) ? {27'b0, i[24:20]} : {26'b0, i[25:20]};
        r.fimm = r.u0.imm;
        if (n == "slli") r.role = RoleSlli;
        if (n == "srli") r.role = RoleSrli;
      end
      "lui", "auipc": begin
        r.u0.unit = UnitAlu;
        r.u0.rd = ri(rd);
        r.u0.use_imm = 1'b1;
        r.u0.imm = {i[31:12], 12'b0};
        r.fimm = r.u0.imm;
        r.role = (n == "lui") ? RoleLui : RoleAuipc;
      end
      "jal", "jalr": begin
        r.u0.unit = UnitBranch;
        r.u0.use_imm = 1'b1;
        if (n == "jal") begin
          r.u0.imm = sext({11'b0, i[31], i[19:12], i[20], i[30:21], 1'b0}, 20);
        end else begin
          r.u0.rs1 = ri(rs1);
          r.u0.imm = iimm;
          r.role   = RoleJalr;
        end
        if (rd != 0) begin
          r.n = 2;
          r.u1.unit = UnitAlu;
          r.u1.op = 8'h22;
          r.u1.rd = ri(rd);
          r.u1.use_imm = 1'b1;
          r.u1.imm = rvc ? 2 : 4;
        end
      end
      "beq", "bne", "blt", "bge", "bltu", "bgeu": begin
        r.u0.unit = UnitBranch;
        r.u0.rs1 = ri(rs1);
        r.u0.rs2 = ri(rs2);
        r.u0.use_imm = 1'b1;
        r.u0.imm = sext({19'b0, i[31], i[7], i[30:25], i[11:8], 1'b0}, 12);
      end
      "lb", "lh", "lw", "ld", "lbu", "lhu", "lwu", "flw", "fld": begin
        r.u0.unit = UnitLoad;
        r.u0.rd = (n[0] == "f") ? rf(rd) : ri(rd);
        r.u0.rs1 = ri(rs1);
        r.u0.use_imm = 1'b1;
        r.u0.imm = iimm;
      end
      "sb", "sh", "sw", "sd", "fsw", "fsd": begin
        r.n = 2;
        r.u0.unit = UnitStore;
        r.u0.rs1 = ri(rs1);
        r.u0.use_imm = 1'b1;
        r.u0.imm = simm;
        r.u1.unit = UnitStore;
        r.u1.op = r.u0.op + 8'h80;
        r.u1.rs2 = (n[0] == "f") ? rf(rs2) : ri(rs2);
      end
      "lr", "sc", "amoadd", "amoswap", "amoxor", "amoor", "amoand", "amomin", "amomax",
      "amominu", "amomaxu": begin
        r.u0.unit = UnitAmo;
        r.u0.op   = {2'b0, i[12], i[31:27]};
        r.u0.rd   = ri(rd);
        r.u0.rs1  = ri(rs1);
        if (n != "lr") r.u0.rs2 = ri(rs2);
        r.u0.aux = {14'b0, i[26], i[25]};
      end
      "csrrw", "csrrs", "csrrc", "csrrwi", "csrrsi", "csrrci": begin
        r.u0.unit = UnitCsr;
        r.u0.rd   = ri(rd);
        r.u0.aux  = {4'b0, i[31:20]};
        if (n.len() == 6) begin
          r.u0.use_imm = 1'b1;
          r.u0.imm = {27'b0, rs1};
        end else begin
          r.u0.rs1 = ri(rs1);
        end
        if (((n == "csrrw") || (n == "csrrwi") || (rs1 != 0)) && csr_is_serial(i[31:20])) begin
          r.ucode = 1;
          r.entry = UcCsrSerial;
        end
      end
      "ecall", "ebreak", "wfi": r.u0.unit = UnitSystem;
      "mret": begin
        r.ucode = 1;
        r.entry = UcMret;
      end
      "sret": begin
        r.ucode = 1;
        r.entry = UcSret;
      end
      "sfence.vma": begin
        r.ucode = 1;
        r.entry = UcSfenceVma;
      end
      "fence": begin
        r.ucode = 1;
        r.entry = UcFence;
      end
      "fence.i": begin
        r.ucode = 1;
        r.entry = UcFenceI;
      end
      default: begin
        // floating point
        r.u0.unit = UnitFpu;
        r.u0.op   = {i[25], 7'(op_of(n))};
        r.u0.aux  = {13'b0, i[14:12]};
        if (n == "fdiv" || n == "fsqrt") r.u0.unit = UnitFdiv;
        if (n == "fcvt.s.d" || n == "fcvt.d.s") r.u0.op = {i[25], 7'h0D};
        case (n)
          "fmadd", "fmsub", "fnmsub", "fnmadd": begin
            r.u0.rd  = rf(rd);
            r.u0.rs1 = rf(rs1);
            r.u0.rs2 = rf(rs2);
            r.u0.rs3 = rf(i[31:27]);
          end
          "fadd", "fsub", "fmul", "fdiv", "fsgnj", "fsgnjn", "fsgnjx", "fmin", "fmax": begin
            r.u0.rd  = rf(rd);
            r.u0.rs1 = rf(rs1);
            r.u0.rs2 = rf(rs2);
          end
          "fsqrt", "fcvt.s.d", "fcvt.d.s": begin
            r.u0.rd  = rf(rd);
            r.u0.rs1 = rf(rs1);
          end
          "feq", "flt", "fle": begin
            r.u0.rd  = ri(rd);
            r.u0.rs1 = rf(rs1);
            r.u0.rs2 = rf(rs2);
          end
          "fclass", "fmv.x", "fcvt.w", "fcvt.wu", "fcvt.l", "fcvt.lu": begin
            r.u0.rd  = ri(rd);
            r.u0.rs1 = rf(rs1);
          end
          default: begin
            r.u0.rd  = rf(rd);
            r.u0.rs1 = ri(rs1);
          end
        endcase
      end
    endcase
  endfunction

  // REFERENCE: VECTOR TABLE
  bit vlegal[int];  // category, form letter and funct6, see vkey

  function automatic int vkey(int cat, string form, int f6);
    int fi;
    case (form)
      "V": fi = 0;
      "X": fi = 1;
      "I": fi = 2;
      default: fi = 3;
    endcase
    return cat * 1024 + fi * 64 + f6;
  endfunction

  function automatic void parse_legal(int cat, string spec);
    string tok;
    string item;
    int a;
    int b;
    string forms;
    int sp;
    tok = "";
    for (int c = 0; c <= spec.len(); c++) begin
      if (c == spec.len() || spec[c] == ",") begin
        item = tok;
        tok  = "";
        while (item.len() > 0 && item[0] == " ") item = item.substr(1, item.len() - 1);
        if (item.len() == 0) continue;
        sp = -1;
        for (int d = item.len() - 1; d >= 0; d--) begin
          if (item[d] == " " && sp < 0) sp = d;
        end
        forms = item.substr(sp + 1, item.len() - 1);
        item = item.substr(0, sp - 1);
        a = item.substr(0, 1).atohex();
        b = a;
        if (item.len() > 2) b = item.substr(item.len() - 2, item.len() - 1).atohex();
        for (int f = a; f <= b; f++) begin
          for (int l = 0; l < forms.len(); l++) vlegal[vkey(cat, forms.substr(l, l), f)] = 1;
        end
      end else begin
        tok = {tok, spec.substr(c, c)};
      end
    end
  endfunction

  initial begin
    parse_legal(0, {
                "00 VXI, 02 VX, 03 XI, 04 VX, 05 VX, 06 VX, 07 VX, 09 VXI, 0A VXI, 0B VXI, ",
                "0C VXI, 0E VXI, 0F XI, 10 VXI, 11 VXI, 12 VX, 13 VX, 17 VXI, 18 VXI, 19 VXI, ",
                "1A VX, 1B VX, 1C VXI, 1D VXI, 1E XI, 1F XI, 20 VXI, 21 VXI, 22 VX, 23 VX, ",
                "25 VXI, 27 VX, 28 to 2F VXI, 30 V, 31 V"
                });
    parse_legal(1, {
                "00 to 07 V, 08 to 0B VX, 0E X, 0F X, 10 VX, 12 V, 14 V, 17 V, 18 to 1F V, ",
                "20 to 27 VX, 29 VX, 2B VX, 2D VX, 2F VX, 30 to 38 VX, 3A VX, 3B VX, 3C VX, ",
                "3D VX, 3E X, 3F VX"
                });
    parse_legal(2, {
                "00 VF, 01 V, 02 VF, 03 V, 04 VF, 05 V, 06 VF, 07 V, 08 VF, 09 VF, 0A VF, ",
                "0E F, 0F F, 10 VF, 12 V, 13 V, 17 F, 18 VF, 19 VF, 1B VF, 1C VF, 1D F, 1F F, ",
                "20 VF, 21 F, 24 VF, 27 F, 28 to 2F VF, 30 VF, 31 V, 32 VF, 33 V, 34 VF, ",
                "36 VF, 38 VF, 3C to 3F VF"
                });
  end

  function automatic bit in_list(int v, int list[$]);
    foreach (list[k]) if (list[k] == v) return 1;
    return 0;
  endfunction

  function automatic void vector_ref(logic [31:0] i, inout ref_t r);
    int f6;
    int f3;
    int vs1;
    int vs2;
    bit vm;
    int cat;
    string form;
    f6 = i[31:26];
    f3 = i[14:12];
    vs1 = i[19:15];
    vs2 = i[24:20];
    vm = i[25];
    r.u0.aux = {2'b0, i[24:20], i[19:15], i[25], i[14:12]};
    r.name = "vector";
    if (i[6:0] == 7'h57) begin
      r.u0.unit = UnitVec;
      if (f3 == 7) begin
        r.u0.rd = ri(i[11:7]);
        if (!i[31]) begin
          r.u0.op = 8'hC0;
          r.u0.rs1 = ri(i[19:15]);
          r.u0.use_imm = 1;
          r.u0.imm = {21'b0, i[30:20]};
        end else if (i[30]) begin
          r.u0.op = 8'hC1;
          r.u0.use_imm = 1;
          r.u0.imm = {22'b0, i[29:20]};
        end else begin
          r.u0.op   = 8'hC2;
          r.u0.rs1  = ri(i[19:15]);
          r.u0.rs2  = ri(i[24:20]);
          r.illegal = (i[29:25] != 0);
        end
        return;
      end
      case (f3)
        0: begin
          cat  = 0;
          form = "V";
        end
        4: begin
          cat  = 0;
          form = "X";
        end
        3: begin
          cat  = 0;
          form = "I";
        end
        2: begin
          cat  = 1;
          form = "V";
        end
        6: begin
          cat  = 1;
          form = "X";
        end
        1: begin
          cat  = 2;
          form = "V";
        end
        default: begin
          cat  = 2;
          form = "F";
        end
      endcase
      r.u0.op  = 8'(cat * 64 + f6);
      r.u0.rd  = rv(i[11:7]);
      r.u0.rs2 = rv(i[24:20]);
      case (form)
        "V": r.u0.rs1 = rv(i[19:15]);
        "X": r.u0.rs1 = ri(i[19:15]);
        "F": r.u0.rs1 = rf(i[19:15]);
        default: begin
          r.u0.use_imm = 1;
          r.u0.imm = sext({27'b0, i[19:15]}, 4);
        end
      endcase
      r.illegal = !vlegal.exists(vkey(cat, form, f6));
      if (cat == 0 && form == "I" && f6 == 'h27) begin
        r.illegal = !(vm && in_list(vs1, '{0, 1, 3, 7}));
        r.ucode   = !r.illegal;
        r.entry   = UcVmvr;
      end
      if (cat == 1 && form == "V" && f6 == 'h10) begin
        r.u0.rd   = ri(i[11:7]);
        r.u0.rs1  = '0;
        r.illegal = !in_list(vs1, '{0, 16, 17});
      end
      if (cat == 1 && form == "X" && f6 == 'h10) begin
        r.u0.rs2  = '0;
        r.illegal = vs2 != 0;
      end
      if (cat == 1 && form == "V" && f6 == 'h12) begin
        r.u0.rs1  = '0;
        r.illegal = !in_list(vs1, '{2, 3, 4, 5, 6, 7});
      end
      if (cat == 1 && form == "V" && f6 == 'h14) begin
        r.u0.rs1  = '0;
        r.illegal = !in_list(vs1, '{1, 2, 3, 16, 17});
      end
      if (cat == 2 && form == "V" && f6 == 'h10) begin
        r.u0.rd   = rf(i[11:7]);
        r.u0.rs1  = '0;
        r.illegal = vs1 != 0;
      end
      if (cat == 2 && form == "F" && f6 == 'h10) begin
        r.u0.rs2  = '0;
        r.illegal = vs2 != 0;
      end
      if (cat == 2 && form == "V" && f6 == 'h12) begin
        r.u0.rs1  = '0;
        r.illegal = !((vs1 <= 3) || (vs1 >= 6 && vs1 <= 12) || (vs1 >= 14 && vs1 <= 23));
      end
      if (cat == 2 && form == "V" && f6 == 'h13) begin
        r.u0.rs1  = '0;
        r.illegal = !in_list(vs1, '{0, 4, 5, 16});
      end
    end else begin
      // vector memory
      bit st;
      int nf;
      int mop;
      st = (i[6:0] == 7'h27);
      nf = i[31:29];
      mop = i[27:26];
      r.u0.unit = st ? UnitVstore : UnitVload;
      if (st) r.u0.rs3 = rv(i[11:7]);
      else r.u0.rd = rv(i[11:7]);
      r.u0.rs1  = ri(i[19:15]);
      r.illegal = i[28];
      if (mop == 0) begin
        if (vs2 == 0) begin
          r.u0.op = 0;
          r.ucode = nf != 0;
          r.entry = st ? UcVsseg : UcVlseg;
        end else if (vs2 == 'h10 && !st) begin
          r.u0.op = 2;
          r.ucode = nf != 0;
          r.entry = UcVlseg;
        end else if (vs2 == 'h08) begin
          r.ucode = 1;
          r.entry = st ? UcVsr : UcVlr;
          if (!vm || !in_list(nf, '{0, 1, 3, 7}) || (st && f3 != 0)) r.illegal = 1;
        end else if (vs2 == 'h0B) begin
          r.u0.op = 1;
          if (!vm || nf != 0 || f3 != 0) r.illegal = 1;
        end else begin
          r.illegal = 1;
        end
      end else if (mop == 2) begin
        r.u0.op  = 4;
        r.u0.rs2 = ri(i[24:20]);
        r.ucode  = nf != 0;
        r.entry  = st ? UcVssseg : UcVlsseg;
      end else begin
        r.u0.op  = (mop == 1) ? 8 : 12;
        r.u0.rs2 = rv(i[24:20]);
        r.ucode  = nf != 0;
        r.entry  = st ? UcVsxseg : UcVlxseg;
      end
      if (r.illegal) r.ucode = 0;
    end
  endfunction

  // Decode of one 32-bit form; body fields only
  function automatic ref_t decode_ref(logic [31:0] i, bit rvc);
    ref_t r;
    int   hits;
    r.n = 1;
    r.u0 = '0;
    r.u1 = '0;
    r.illegal = 0;
    r.ucode = 0;
    r.entry = '0;
    r.role = RoleNone;
    r.rd = 0;
    r.rs1 = 0;
    r.fimm = 0;
    r.name = "";
    hits = 0;
    for (int k = 0; k < tbl_name.size(); k++) begin
      if ((i & tbl_mask[k]) == tbl_match[k]) begin
        hits++;
        r.name = tbl_name[k];
      end
    end
    if (hits > 1) $fatal(1, "reference table overlap at %08x", i);
    if (hits == 1) begin
      scalar_ref(r.name, i, rvc, r);
    end else if ((i[6:0] == 7'h57) ||
                 ((i[6:0] == 7'h07 || i[6:0] == 7'h27) && (i[14:12] inside {0, 5, 6, 7}))) begin
      vector_ref(i, r);
    end else begin
      r.illegal = 1;
    end
    if (r.illegal || r.ucode) r.role = RoleNone;
    return r;
  endfunction

  // PROGRAM
  typedef struct {
    logic [31:0]    bits;
    bit             rvc;
    logic [VaW-1:0] pc;
    bit             seg_end;
    logic [VaW-1:0] target;
  } prog_inst_t;

  prog_inst_t prog[$];
  logic [15:0] mem[logic [VaW-1:0]];

  function automatic logic [15:0] hw_at(logic [VaW-1:0] a);
    logic [31:0] x;
    if (mem.exists(a >> 1)) return mem[a>>1];
    x = 32'(a >> 1) * 32'h9e37_79b1;
    return x[23:8];
  endfunction

  function automatic bit is_return(logic [31:0] w, bit rvc);
    if (rvc)
      return (w[1:0] == 2'b10) && (w[15:12] == 4'b1000) && (w[6:2] == 0)
                    && (w[11:7] == 1 || w[11:7] == 5);
    return (w[6:0] == 7'h67) && (w[19:15] == 1 || w[19:15] == 5) && !(w[11:7] == 1 || w[11:7] == 5);
  endfunction

  // A missed return goes on in its block's head, with the block's target, when it is
  // the block's first instruction, the block is not predicted taken and its window
  // does not complete a straddler of the block before
  function automatic bit return_in_head(bit first, bit blk_taken, bit after_straddler);
    return first && !blk_taken && !after_straddler;
  endfunction

  function automatic bit is_direct_jump(logic [31:0] w, bit rvc);
    if (rvc) return (w[1:0] == 2'b01) && (w[15:13] == 3'b101);
    return w[6:0] == 7'h6f;
  endfunction

  function automatic bit is_call(logic [31:0] w, bit rvc);
    if (rvc) return (w[1:0] == 2'b10) && (w[15:12] == 4'b1001) && (w[6:2] == 0) && (w[11:7] != 0);
    return ((w[6:0] == 7'h6f) || (w[6:0] == 7'h67)) && (w[11:7] == 1 || w[11:7] == 5);
  endfunction

  // Control-transfer classes as pre-decode sees them
  function automatic bit is_cond(logic [31:0] w, bit rvc);
    if (rvc) return (w[1:0] == 2'b01) && (w[15:14] == 2'b11);
    return w[6:0] == 7'h63;
  endfunction

  function automatic bit is_cti(logic [31:0] w, bit rvc);
    if (rvc) begin
      return is_cond(w, 1) || is_direct_jump(w, 1) ||
          ((w[1:0] == 2'b10) && (w[15:13] == 3'b100) && (w[6:2] == 0) && (w[11:7] != 0));
    end
    return (w[6:0] == 7'h63) || (w[6:0] == 7'h6f) || (w[6:0] == 7'h67);
  endfunction

  // An instruction that an encoding-match entry turns into a placeholder
  function automatic bit enc_matched(logic [31:0] w, bit rvc);
    logic [31:0] w32;
    if (rvc) begin
      if (rvc_ref(w[15:0], w32)) return 0;
    end else begin
      w32 = w;
    end
    for (int k = 0; k < EncMatchN; k++) begin
      if (enc_match[k].valid && ((w32 & enc_match[k].mask) == (enc_match[k].value & enc_match[k].mask)))
        return 1;
    end
    return 0;
  endfunction

  // Pre-decode classifies a 32-bit instruction at halfword 15 by its lower half,
  // before the upper half arrives, and a matched one elsewhere as no transfer
  function automatic bit pd_transfer(prog_inst_t p);
    return is_cti(p.bits, p.rvc) && !(enc_matched(p.bits, p.rvc) && (p.rvc || p.pc[4:1] != 4'hF));
  endfunction

  function automatic logic [31:0] pick_table();
    int k;
    logic [31:0] w;
    k = $urandom_range(tbl_name.size() - 1);
    w = tbl_match[k] | ($urandom & ~tbl_mask[k]);
    return w;
  endfunction

  // One random instruction or fusion pair, appended to the list
  function automatic void gen_insts(inout logic [31:0] bits[$], inout bit rvcs[$]);
    int c;
    logic [31:0] w;
    logic [4:0] rd;
    bit good;
    c  = $urandom_range(99);
    rd = 5'($urandom_range(1, 31));
    if (c < 30) begin
      do w = pick_table(); while (is_direct_jump(w, 0) || is_return(w, 0));
      bits.push_back(w);
      rvcs.push_back(0);
    end else if (c < 52) begin
      do
      w = {16'b0, 16'($urandom)};
      while (w[1:0] == 2'b11 || is_direct_jump(
          w, 1
      ) || is_return(
          w, 1
      ));
      bits.push_back(w);
      rvcs.push_back(1);
    end else if (c < 62) begin
      if ($urandom_range(1)) begin
        w = {$urandom} & ~32'h7f | 32'h57;
      end else begin
        w = $urandom;
        w[6:0] = $urandom_range(1) ? 7'h07 : 7'h27;
        w[14:12] = $urandom_range(1) ? 3'd0 : 3'($urandom_range(5, 7));
        if ($urandom_range(3) != 0) w[28] = 1'b0;
        if ($urandom_range(1)) w[31:29] = 3'd0;
        case ($urandom_range(
            4
        ))
          0: w[24:20] = 5'h00;
          1: w[24:20] = 5'h08;
          2: w[24:20] = 5'h0B;
          3: w[24:20] = 5'h10;
          default: ;
        endcase
      end
      bits.push_back(w);
      rvcs.push_back(0);
    end else if (c < 66) begin
      do w = $urandom | 32'h3; while (is_direct_jump(w, 0) || is_return(w, 0));
      bits.push_back(w);
      rvcs.push_back(0);
    end else if (c < 84) begin
      // fusion candidates, sometimes with a register mismatch
      logic [4:0] rd2;
      logic [5:0] sh;
      if ($urandom_range(7) == 0) rd = 5'd0;
      rd2 = ($urandom_range(7) == 0) ? 5'($urandom_range(31)) : rd;
      sh  = 6'($urandom_range(63));
      case ($urandom_range(
          6
      ))
        0: begin
          bits.push_back({20'($urandom), rd, 7'h37});
          bits.push_back(enc_i(12'($urandom), rd2, 3'd0, rd, $urandom_range(1) ? 7'h13 : 7'h1b));
          rvcs.push_back(0);
          rvcs.push_back(0);
        end
        1: begin
          bits.push_back({20'($urandom), rd, 7'h17});
          if ($urandom_range(1)) bits.push_back(enc_i(12'($urandom), rd2, 3'd0, rd, 7'h13));
          else bits.push_back(enc_i(12'($urandom), rd2, 3'd0, rd, 7'h67));
          rvcs.push_back(0);
          rvcs.push_back(0);
        end
        2: begin
          bits.push_back({6'b0, sh, 5'($urandom), 3'd1, rd, 7'h13});
          bits.push_back({6'b0, ($urandom_range(3) == 0) ? 6'($urandom) : sh, rd2, 3'd5, rd, 7'h13
                         });
          rvcs.push_back(0);
          rvcs.push_back(0);
        end
        3: begin
          // c.lui then c.addi or c.addiw on the same register
          logic [4:0] r3;
          r3 = 5'($urandom_range(3, 31));
          bits.push_back({16'b0, 3'b011, 1'($urandom), r3, 5'($urandom_range(1, 31)), 2'b01});
          bits.push_back(
              {16'b0, $urandom_range(1) ? 3'b000 : 3'b001, 1'($urandom), r3, 5'($urandom), 2'b01});
          rvcs.push_back(1);
          rvcs.push_back(1);
        end
        4: begin
          // c.slli then c.srli with equal shift
          logic [2:0] rp;
          rp = 3'($urandom);
          bits.push_back({16'b0, 3'b000, sh[5], 2'b01, rp, sh[4:0], 2'b10});
          bits.push_back({16'b0, 3'b100, sh[5], 2'b00, rp, sh[4:0], 2'b01});
          rvcs.push_back(1);
          rvcs.push_back(1);
        end
        5: begin
          // lui then c.addi
          bits.push_back({20'($urandom), rd, 7'h37});
          bits.push_back({16'b0, 3'b000, 1'($urandom), rd, 5'($urandom), 2'b01});
          rvcs.push_back(0);
          rvcs.push_back(1);
        end
        default: begin
          // three in a row to exercise the pairing order
          bits.push_back({20'($urandom), rd, 7'h37});
          bits.push_back(enc_i(12'($urandom), rd, 3'd0, rd, 7'h13));
          bits.push_back(enc_i(12'($urandom), rd, 3'd0, rd, 7'h13));
          rvcs.push_back(0);
          rvcs.push_back(0);
          rvcs.push_back(0);
        end
      endcase
    end else if (c < 92) begin
      int serial[8] = '{'h100, 'h10A, 'h180, 'h300, 'h301, 'h30A, 'h3A5, 'h3C0};
      case ($urandom_range(
          6
      ))
        0, 1: begin
          w = enc_i(
              12'($urandom_range(
                  1
              ) ? serial[$urandom_range(
                  7
              )] : $urandom),
              5'($urandom_range(
                  1
              ) ? 0 : $urandom),
              3'($urandom_range(
                  1, 7
              )),
              5'($urandom),
              7'h73
          );
          if (w[14:12] == 3'd4) w[14:12] = 3'd1;
        end
        2: w = $urandom_range(1) ? 32'h30200073 : 32'h10200073;
        3: w = {$urandom} & ~32'h707f | 32'h000f;
        4: w = {$urandom} & ~32'h707f | 32'h100f;
        5: w = {7'b0001001, 5'($urandom), 5'($urandom), 3'b000, 5'b0, 7'h73};
        default: w = $urandom_range(1) ? 32'h00000073 : 32'h10500073;
      endcase
      bits.push_back(w);
      rvcs.push_back(0);
    end else begin
      case ($urandom_range(
          3
      ))
        0:
        w = enc_b(13'($urandom) & ~13'h1, 5'($urandom), 5'($urandom),
                  $urandom_range(1) ? 3'd0 : 3'd7);
        1: begin
          w = {16'b0, $urandom_range(1) ? 3'b110 : 3'b111, 11'($urandom), 2'b01};
        end
        2: begin
          do w = enc_i(12'($urandom), 5'($urandom), 3'd0, 5'($urandom), 7'h67);
              while (is_return(w, 0));
        end
        default: w = {16'b0, 3'b100, 1'b1, 5'($urandom_range(1, 31)), 5'b0, 2'b10};
      endcase
      bits.push_back(w);
      rvcs.push_back(w[1:0] != 2'b11);
    end
    good = 1;
  endfunction

  function automatic void place(logic [VaW-1:0] pc, logic [31:0] w, bit rvc, bit seg_end,
                                logic [VaW-1:0] target);
    prog_inst_t p;
    p.bits = rvc ? {16'b0, w[15:0]} : w;
    p.rvc = rvc;
    p.pc = pc;
    p.seg_end = seg_end;
    p.target = target;
    prog.push_back(p);
    mem[pc>>1] = w[15:0];
    if (!rvc) mem[(pc>>1)+1] = w[31:16];
  endfunction

  // One microcoded instruction for a run of placeholders
  function automatic logic [31:0] pick_ucode();
    logic [31:0] w;
    case ($urandom_range(
        4
    ))
      0: w = {$urandom} & ~32'h707f | 32'h000f;
      1: w = {$urandom} & ~32'h707f | 32'h100f;
      2: w = $urandom_range(1) ? 32'h30200073 : 32'h10200073;
      default: begin
        // unit-stride segment load or store
        int widths[4] = '{0, 5, 6, 7};
        w = $urandom;
        w[6:0] = $urandom_range(1) ? 7'h07 : 7'h27;
        w[14:12] = 3'(widths[$urandom_range(3)]);
        w[24:20] = 5'h00;
        w[27:26] = 2'b00;
        w[28] = 1'b0;
        w[31:29] = 3'($urandom_range(1, 7));
      end
    endcase
    return w;
  endfunction

  function automatic void build_program();
    logic [VaW-1:0] pc;
    logic [VaW-1:0] next;
    logic [31:0] bits[$];
    bit rvcs[$];
    int len;
    bit short_jump;
    bit landed;  // the end is a 32-bit jump at halfword 15
    int gap;
    logic [31:0] off;
    prog.delete();
    mem.delete();
    pc = 48'h8000_0000 + 48'($urandom_range(0, 1023) * 2);
    for (int s = 0; s < SegmentsPerProgram; s++) begin
      len = $urandom_range(3, 40);
      bits.delete();
      rvcs.delete();
      if ($urandom_range(7) == 0) begin
        // A window of 6 to 8 microcoded instructions, so one pre-decode group is all placeholders
        for (logic [VaW-1:0] a = pc; a[4:0] != 5'd0; a += 2) begin
          bits.push_back(32'h0000_0001);
          rvcs.push_back(1);
        end
        repeat ($urandom_range(
            6, 8
        )) begin
          bits.push_back(pick_ucode());
          rvcs.push_back(0);
        end
      end
      while (bits.size() < len) gen_insts(bits, rvcs);
      foreach (bits[k]) begin
        if (is_direct_jump(bits[k], rvcs[k]) || is_return(bits[k], rvcs[k])) begin
          bits[k] = 32'h0000_0013;
          rvcs[k] = 0;
        end
      end
      short_jump = $urandom_range(1);
      landed = 0;
      if ($urandom_range(3) == 0) begin
        // Land the jump on the last halfword of its window
        logic [VaW-1:0] endpc;
        endpc = pc;
        foreach (bits[k]) endpc += rvcs[k] ? 2 : 4;
        while (endpc[4:1] != 4'hF) begin
          bits.push_back(32'h0000_0001);
          rvcs.push_back(1);
          endpc += 2;
        end
        short_jump = 0;
        landed = 1;
      end
      foreach (bits[k]) begin
        place(pc, bits[k], rvcs[k], 0, '0);
        pc += rvcs[k] ? 2 : 4;
      end
      // A straddling end goes to its own fall-through more often, for the matched ends
      gap  = (($urandom_range(3) == 0) || (landed && $urandom_range(1))) ? 0 : $urandom_range(0, 300) * 2;
      next = pc + (short_jump ? 2 : 4) + gap;
      off  = 32'(next - pc);
      if (gap == 0 && $urandom_range(2) == 0) begin
        // A branch to its own fall-through, so a matched one keeps the trace
        if (short_jump) begin
          logic [15:0] h;
          h = {2'b11, 1'($urandom), 3'b000, 3'($urandom), 2'b00, 2'b01, 1'b0, 2'b01};
          place(pc, {16'b0, h}, 1, 1, next);
        end else begin
          place(pc, enc_b(13'd4, 5'($urandom), 5'($urandom), $urandom_range(1) ? 3'd0 : 3'd1), 0, 1,
                next);
        end
      end else if ($urandom_range(landed ? 1 : 5) == 0) begin
        // A return to the next segment, as a routine called from there would end, more
        // often as a straddler
        place(pc, short_jump ? 32'h0000_8082 : 32'h0000_8067, short_jump, 1, next);
      end else if (short_jump) begin
        logic [11:0] o;
        logic [15:0] h;
        o = off[11:0];
        h = {3'b101, o[11], o[4], o[9:8], o[10], o[6], o[7], o[3:1], o[5], 2'b01};
        place(pc, {16'b0, h}, 1, 1, next);
      end else begin
        place(pc, enc_j(off[20:0], $urandom_range(1) ? 5'd0 : 5'd1), 0, 1, next);
      end
      pc = next;
    end
  endfunction

  // Jumps, calls and returns of both lengths at every halfword of a window. Each
  // sits in its own window, reached by the jump before it, behind 16- and 32-bit
  // fillers.
  localparam int unsigned EndForms = 7;  // c.j, c.jalr, jal x0, jal x1, jalr x1, c.jr ra, ret
  localparam int unsigned EndCases = WinSlots * 6;  // halfword, length, jump, call or return

  function automatic void build_slot_program();
    logic [VaW-1:0] pc;
    logic [VaW-1:0] next;
    logic [31:0] off;
    logic [11:0] o;
    logic [15:0] cj;
    logic [4:0] rs1;
    prog.delete();
    mem.delete();
    pc = 48'h8000_0000;
    for (int s = 0; s < WinSlots; s++) begin
      for (int form = 0; form < EndForms; form++) begin
        int at;
        at = 0;
        while (at < s) begin
          if (s - at >= 2 && $urandom_range(1)) begin
            place(pc, enc_i(12'($urandom), 5'($urandom), 3'd0, 5'($urandom_range(1, 31)), 7'h13), 0,
                  0, '0);
            pc += 4;
            at += 2;
          end else begin
            place(pc, 32'h0000_0001, 1, 0, '0);
            pc += 2;
            at += 1;
          end
        end
        // Skip a window, so a straddler never runs into the next segment
        next = {pc[VaW-1:5] + 43'($urandom_range(2, 5)), 5'b0};
        off  = 32'(next - pc);
        o    = off[11:0];
        cj   = {3'b101, o[11], o[4], o[9:8], o[10], o[6], o[7], o[3:1], o[5], 2'b01};
        rs1  = 5'($urandom_range(6, 31));
        case (form)
          0: place(pc, {16'b0, cj}, 1, 1, next);
          1: place(pc, {16'b0, 4'b1001, rs1, 5'b0, 2'b10}, 1, 1, next);
          2: place(pc, enc_j(off[20:0], 5'd0), 0, 1, next);
          3: place(pc, enc_j(off[20:0], 5'd1), 0, 1, next);
          4: place(pc, enc_i(12'd0, rs1, 3'd0, 5'd1, 7'h67), 0, 1, next);
          5: place(pc, 32'h0000_8082, 1, 1, next);
          default: place(pc, 32'h0000_8067, 0, 1, next);
        endcase
        pc = next;
      end
    end
  endfunction

  // FETCH TARGET QUEUE AND INSTRUCTION CACHE MODEL
  typedef struct {
    bit used;
    bit wrong;  // wrong-path block, nothing expected
    int first;
    int last;
    bit taken;
    int inject;  // 0 none, 1 missed jump, 2 no branch, 3 wrong end, 4 length, 5 branch length,
                 // 6 taken length
    int len_bin;  // slot, length and kind of the end, for the slot program
    cfe_pd_redirect_t exp_redirect;
    bit redirected;
    bit fault;
    bit next_fault;  // the window after this block's window faulted
    bit fall_extra;  // not taken at the window end, with the extra window
    int groups;  // pre-decode groups handed over
    bit waited;  // a group of the block was offered and not taken
    logic [WinSlots-1:0] cond_mask;
    logic [WinSlots-1:0] cond_rvc;
    logic [WinSlots-1:0] other_mask;
    cfe_line_id_t line;
    bit installed;
    logic [EpochW-1:0] epoch;
    cfe_line_id_t next_line;
    bit next_installed;
  } blk_rec_t;

  blk_rec_t                    blk          [64];
  cfe_fetch_window_t           winq         [ $];
  int                          ftq_ctr;
  int                          cur_idx;
  logic              [VaW-1:0] next_pc;
  bit                          wrong_mode;
  logic              [VaW-1:0] wrong_pc;
  int                          last_win_ftq;
  int                          deliver_idx;
  int                          exp_ftq      [int];
  bit                          exp_first    [int];
  bit                          exp_last     [int];
  bit                          exp_pt       [int];
  logic              [VaW-1:0] exp_ptgt     [int];
  int                          inject_pct;
  int                          fault_pct;
  bit                          slot_prog;
  bit                          strad_open;  // the next block's window completes a straddler
  bit                          mseg         [int];  // matched segment end to its fall-through
  bit                          mtrained     [int];  // its block end is no longer predicted
  bit                          len_done     [int];
  int                          len_bins     [int];

  function automatic cfe_fetch_window_t make_window(logic [VaW-1:0] base_pc, cfe_fetch_block_t b,
                                                    bit extra, int ftq, bit allow_fault);
    cfe_fetch_window_t w;
    logic [VaW-1:0] base;
    base = {base_pc[VaW-1:5], 5'b0};
    w = '0;
    w.blk = b;
    w.extra = extra;
    for (int k = 0; k < WinSlots; k++) w.data[k*16+:16] = hw_at(base + 48'(2 * k));
    w.fault = (allow_fault && ($urandom_range(99) < fault_pct)) ?
        ($urandom_range(1) ? FaultInstPage : FaultInstAccess) : FaultNone;
    w.line.set = base[13:6];
    w.line.way = 2'($urandom);
    w.installed = $urandom_range(9) != 0;
    w.epoch = 4'($urandom);
    // Bookkeeping for the straddler of the block before
    if (last_win_ftq >= 0) begin
      blk[last_win_ftq].next_fault = (w.fault != FaultNone);
      blk[last_win_ftq].next_line = w.line;
      blk[last_win_ftq].next_installed = w.installed;
    end
    if (!extra) begin
      blk[ftq].fault = (w.fault != FaultNone);
      blk[ftq].line = w.line;
      blk[ftq].installed = w.installed;
      blk[ftq].epoch = w.epoch;
    end
    last_win_ftq = extra ? -1 : ftq;
    if (w.fault != FaultNone) hit(extra ? "fault_extra" : "fault_window");
    return w;
  endfunction

  function automatic void gen_block();
    cfe_fetch_block_t b;
    int ftq;
    int first;
    int last;
    int i;
    logic [VaW-1:5] wa;
    int choice;
    int cands[$];
    int pick;
    bit extra;
    bit fall_extra;
    int fault_base;
    bit ret_head;
    logic [VaW-1:0] hint;
    cfe_fetch_window_t w;
    ftq = ftq_ctr % 64;
    ftq_ctr++;
    // The predictor sends a block that is not taken with the return stack top as its
    // target, which any value stands for here
    hint = HintBase + 48'(ftq_ctr) * 48'd6;
    blk[ftq] = '{default: '0};
    blk[ftq].used = 1;
    b = '0;
    b.ftq_idx = 6'(ftq);
    b.end_slot = 4'hF;

    if (wrong_mode) begin
      b.pc = wrong_pc;
      blk[ftq].wrong = 1;
      winq.push_back(make_window(wrong_pc, b, 0, ftq, 0));
      wrong_pc = {wrong_pc[VaW-1:5] + 1'b1, 5'b0};
      return;
    end
    if (cur_idx >= prog.size()) return;

    b.pc = next_pc;
    wa = next_pc[VaW-1:5];
    first = cur_idx;
    last = cur_idx;
    i = cur_idx;
    while (i < prog.size() && prog[i].pc[VaW-1:5] == wa) begin
      last = i;
      if (prog[i].seg_end && !(mseg.exists(i) && mtrained.exists(i))) break;
      i++;
    end
    if (prog[first].pc[VaW-1:5] != wa) $fatal(1, "block model lost the program at %x", next_pc);
    blk[ftq].first = first;
    blk[ftq].last  = last;
    for (int k = first; k <= last; k++) begin
      int s;
      s = prog[k].pc[4:1];
      if (!pd_transfer(prog[k])) continue;
      if (is_cond(prog[k].bits, prog[k].rvc)) begin
        blk[ftq].cond_mask[s] = 1;
        blk[ftq].cond_rvc[s]  = prog[k].rvc;
      end else blk[ftq].other_mask[s] = 1;
    end
    if (prog[last].seg_end && !mtrained.exists(last)) begin
      b.taken = 1;
      b.end_slot = prog[last].pc[4:1];
      b.taken_rvc = prog[last].rvc;
      b.taken_kind = is_cond(prog[last].bits, prog[last].rvc) ? BrCond : BrJump;
      b.target = prog[last].target;
    end

    // Wrong prediction on purpose
    // Every end of the slot program is predicted with the other length until its
    // redirect has been seen.
    choice = 0;
    if (b.taken && mseg.exists(last)) begin
      // Matched end still predicted taken
      choice = 8;
    end else if (slot_prog) begin
      if (b.taken && !len_done.exists(last)) begin
        choice = (b.end_slot == 4'hF && !b.taken_rvc) ? 4 : 6;
      end
    end else if (b.taken && b.end_slot == 4'hF && !b.taken_rvc && $urandom_range(3) == 0) begin
      choice = ($urandom_range(1) && b.taken_kind != BrCond) ? 1 : 4;
    end else if ($urandom_range(99) < inject_pct) begin
      choice = $urandom_range(1, 4);
      if (choice == 1 && (!b.taken || b.taken_kind == BrCond)) choice = 0;
      if (choice == 4 && !(b.taken && b.end_slot == 4'hF && !b.taken_rvc)) choice = 0;
      if (choice == 2 || choice == 3) begin
        for (int k = first; k <= last; k++) begin
          if (choice == 2 && !is_cti(prog[k].bits, prog[k].rvc)) cands.push_back(k);
          if (choice == 3 && !prog[k].rvc && !prog[k].seg_end && prog[k].pc[4:1] != 4'hF)
            cands.push_back(k);
        end
        if (cands.size() == 0) choice = 0;
        else pick = cands[$urandom_range(cands.size()-1)];
      end
    end
    // Block cut at a conditional branch, not taken, with the wrong length, more often
    // when a branch sits at halfword 15
    if (choice == 0 && !slot_prog) begin
      int pct;
      pct = inject_pct;
      for (int k = first; k <= last; k++) begin
        if (is_cond(prog[k].bits, prog[k].rvc) && !prog[k].seg_end) begin
          cands.push_back(k);
          if (prog[k].pc[4:1] == 4'hF) pct = 30;
        end
      end
      if (cands.size() != 0 && $urandom_range(99) < pct) begin
        choice = 5;
        pick = cands[$urandom_range(cands.size()-1)];
        if (prog[cands[$]].pc[4:1] == 4'hF && $urandom_range(1)) pick = cands[$];
      end
    end
    // End slot before the block's first instruction, as after a straddler of the
    // block before
    if (choice == 0 && !slot_prog && prog[first].pc[4:1] != 4'h0 && $urandom_range(
            99
        ) < inject_pct) begin
      choice = 7;
    end
    // Taken end predicted with the other length
    if (choice == 0 && !slot_prog && b.taken && !(b.end_slot == 4'hF && !b.taken_rvc)
        && b.taken_kind != BrCond && $urandom_range(
            99
        ) < inject_pct) begin
      choice = 6;
    end
    blk[ftq].inject = choice;
    blk[ftq].len_bin = int'(prog[last].pc[4:1]) * 6 + (prog[last].rvc ? 3 : 0) +
        (is_call(prog[last].bits, prog[last].rvc) ? 1 :
         is_return(prog[last].bits, prog[last].rvc) ? 2 : 0);
    blk[ftq].exp_redirect = '0;
    blk[ftq].exp_redirect.valid = 1'b1;
    blk[ftq].exp_redirect.ftq_idx = 6'(ftq);
    case (choice)
      1: begin
        hit("inject_missed_jump");
        if (prog[last].pc[4:1] == 4'hF && !prog[last].rvc) hit("inject_missed_jump_straddle");
        ret_head = is_return(prog[last].bits, prog[last].rvc)
            && return_in_head(first == last, 0, strad_open);
        blk[ftq].exp_redirect.kind = ret_head ? PdFirstReturn : PdMissedJump;
        blk[ftq].exp_redirect.slot = prog[last].pc[4:1];
        blk[ftq].exp_redirect.rvc = prog[last].rvc;
        blk[ftq].exp_redirect.br_kind = is_return(prog[last].bits, prog[last].rvc) ? BrRet :
            (!prog[last].rvc && prog[last].bits[11:7] == 5'd1) ? BrCall : BrJump;
        blk[ftq].exp_redirect.taken = 1;
        blk[ftq].exp_redirect.target =
            ret_head ? hint : is_return(prog[last].bits, prog[last].rvc) ? '0 : prog[last].target;
        if (is_return(prog[last].bits, prog[last].rvc)) hit("inject_missed_return");
        if (ret_head) hit("inject_first_return");
        b.taken = 0;
        b.end_slot = 4'hF;
        b.target = '0;
        wrong_mode = 1;
        wrong_pc = {wa + 1'b1, 5'b0};
      end
      2, 3: begin
        hit(choice == 2 ? "inject_no_branch" : "inject_wrong_end");
        blk[ftq].exp_redirect.kind = (choice == 2) ? PdNoBranch : PdWrongEnd;
        blk[ftq].exp_redirect.slot = prog[pick].pc[4:1];
        blk[ftq].exp_redirect.rvc = prog[pick].rvc;
        blk[ftq].exp_redirect.br_kind = BrNone;
        blk[ftq].exp_redirect.taken = 0;
        blk[ftq].exp_redirect.target = prog[pick].pc + (prog[pick].rvc ? 2 : 4);
        b.taken = 1;
        b.end_slot = prog[pick].pc[4:1] + ((choice == 3) ? 4'd1 : 4'd0);
        b.taken_rvc = prog[pick].rvc;
        b.target = JunkBase + 48'($urandom_range(0, 4095) * 2);
        last = pick;
        wrong_mode = 1;
        wrong_pc = b.target;
      end
      5: begin
        hit("inject_branch_length");
        if (prog[pick].pc[4:1] == 4'hF) hit("inject_branch_length_last");
        blk[ftq].exp_redirect.kind = PdWrongEnd;
        blk[ftq].exp_redirect.slot = prog[pick].pc[4:1];
        blk[ftq].exp_redirect.rvc = prog[pick].rvc;
        blk[ftq].exp_redirect.br_kind = BrCond;
        blk[ftq].exp_redirect.taken = 0;
        blk[ftq].exp_redirect.target = prog[pick].pc + (prog[pick].rvc ? 2 : 4);
        b.taken = 0;
        b.end_slot = prog[pick].pc[4:1];
        b.taken_rvc = !prog[pick].rvc;
        b.taken_kind = BrCond;
        b.target = '0;
        last = pick;
        wrong_mode = 1;
        wrong_pc = prog[pick].pc + (prog[pick].rvc ? 4 : 2);
      end
      6: begin
        hit("inject_taken_length");
        if (b.end_slot == 4'hF) hit("inject_taken_length_last");
        if (is_call(prog[last].bits, prog[last].rvc))
          hit(prog[last].rvc ? "inject_taken_length_call_rvc" : "inject_taken_length_call_32");
        if (is_return(prog[last].bits, prog[last].rvc)) hit("inject_taken_length_return");
        b.taken_kind = is_call(prog[last].bits, prog[last].rvc) ? BrCall :
            is_return(prog[last].bits, prog[last].rvc) ? BrRet : BrJump;
        b.taken_rvc = !prog[last].rvc;
        blk[ftq].exp_redirect.kind = PdWrongEnd;
        blk[ftq].exp_redirect.slot = b.end_slot;
        blk[ftq].exp_redirect.rvc = prog[last].rvc;
        blk[ftq].exp_redirect.br_kind = b.taken_kind;
        blk[ftq].exp_redirect.taken = 1;
        blk[ftq].exp_redirect.target = b.target;
        wrong_mode = 1;
        wrong_pc = b.target;
      end
      7: begin
        hit("inject_end_before_start");
        if (first > 0 && !prog[first-1].rvc && prog[first-1].pc[4:1] == 4'hF
            && prog[first-1].pc[VaW-1:5] + 1'b1 == wa)
          hit("inject_end_before_start_straddle");
        blk[ftq].exp_redirect.kind = PdWrongEnd;
        blk[ftq].exp_redirect.slot = prog[first].pc[4:1];
        blk[ftq].exp_redirect.rvc = prog[first].rvc;
        blk[ftq].exp_redirect.br_kind = BrNone;
        blk[ftq].exp_redirect.taken = 0;
        blk[ftq].exp_redirect.target = prog[first].pc + (prog[first].rvc ? 2 : 4);
        b.taken = 0;
        b.end_slot = 4'($urandom_range(int'(prog[first].pc[4:1]) - 1));
        b.taken_kind = BrNone;
        b.target = '0;
        last = first;
        wrong_mode = 1;
        wrong_pc = {wa + 1'b1, 5'b0};
      end
      8: begin
        hit(b.taken_kind == BrCond ? "match_end_branch" : "match_end_jump");
        if (b.end_slot == 4'hF && !b.taken_rvc) hit("match_end_straddle");
        blk[ftq].exp_redirect.kind = PdNoBranch;
        blk[ftq].exp_redirect.slot = b.end_slot;
        blk[ftq].exp_redirect.rvc = prog[last].rvc;
        blk[ftq].exp_redirect.br_kind = BrNone;
        blk[ftq].exp_redirect.taken = 0;
        blk[ftq].exp_redirect.target = prog[last].pc + (prog[last].rvc ? 2 : 4);
        wrong_mode = 1;
        wrong_pc = b.target;
      end
      4: begin
        hit("inject_length");
        blk[ftq].exp_redirect.kind = PdWrongEnd;
        blk[ftq].exp_redirect.slot = 4'hF;
        blk[ftq].exp_redirect.rvc = 0;
        blk[ftq].exp_redirect.br_kind = BrNone;
        blk[ftq].exp_redirect.taken = 0;
        blk[ftq].exp_redirect.target = prog[last].pc + 4;
        b.taken_rvc = 1;
        wrong_mode = 1;
        wrong_pc = b.target;
      end
      default: ;
    endcase
    if (!b.taken) b.target = hint;

    for (int k = first; k <= last; k++) begin
      if (mseg.exists(k) && mtrained.exists(k)) hit(k == last ? "match_end_kept" : "match_inside");
      if (mseg.exists(k) && mtrained.exists(k) && !prog[k].rvc && prog[k].pc[4:1] == 4'hF)
        hit("match_straddle_inside");
      exp_ftq[k] = ftq;
      exp_first[k] = (k == first);
      exp_last[k] = (k == last);
      exp_pt[k] = b.taken && (k == last);
      exp_ptgt[k] = b.target;
    end

    extra = b.taken && b.end_slot == 4'hF && !b.taken_rvc;
    // Half the blocks that fall through at the window end ask for the extra window
    // too, as the first block after a redirect does, and its fault is more likely
    fall_extra = !b.taken && b.end_slot == 4'hF && $urandom_range(1);
    blk[ftq].fall_extra = fall_extra;
    winq.push_back(make_window(next_pc, b, 0, ftq, choice == 0));
    if (extra) begin
      hit("extra_window");
      winq.push_back(make_window({wa + 1'b1, 5'b0}, b, 1, ftq, choice == 0));
    end
    if (fall_extra) begin
      fault_base = fault_pct;
      if (fault_pct != 0) fault_pct = 25;
      w = make_window({wa + 1'b1, 5'b0}, b, 1, ftq, choice == 0);
      fault_pct = fault_base;
      winq.push_back(w);
      if (choice == 0 && !blk[ftq].fault) begin
        bit strad;
        strad = !prog[last].rvc && prog[last].pc[4:1] == 4'hF;
        hit(strad ? "extra_fall_straddler" : "extra_fall_none");
        if (w.fault != FaultNone)
          hit(strad ? "extra_fall_fault_straddler" : "extra_fall_fault_none");
      end
    end
    if (choice == 0) begin
      cur_idx = last + 1;
      next_pc = b.taken ? b.target : {wa + 1'b1, 5'b0};
    end
    strad_open = (choice == 0) && !b.taken && !fall_extra && !prog[last].rvc
        && (prog[last].pc[4:1] == 4'hF);
  endfunction

  // REFERENCE DECODE OF AN OBSERVED GROUP
  typedef struct {
    cfe_uop_t uop;
    int       idx;
    bit       fetch_fault;
    bit       block_first;
    bit       block_last;
    bit       straddler;
    bit       installed;
  } exp_uop_t;

  exp_uop_t exp_uops[$];
  int holders_passed;  // placeholders handed over by the pre-decode since the last flush
  int starts_taken;
  cfe_seq_start_t starts[$];
  int pd_ptr;
  bit pd_ignore;

  function automatic void expect_group(cfe_inst_group_t g, int idx[DecodeW]);
    ref_t r[DecodeW];
    cfe_uop_t common[DecodeW];
    bit holder[DecodeW];
    bit fuse_head[DecodeW];
    bit fuse_tail[DecodeW];
    logic [31:0] w32[DecodeW];
    exp_uop_t e;
    for (int l = 0; l < DecodeW; l++) begin
      cfe_inst_t in;
      bit ill16;
      fuse_head[l] = 0;
      fuse_tail[l] = 0;
      holder[l] = 0;
      if (!g.valid[l]) continue;
      in = g.inst[l];
      common[l] = '0;
      common[l].pc = in.pc;
      common[l].rvc = in.rvc;
      common[l].ftq_idx = in.ftq_idx;
      common[l].slot = in.slot;
      common[l].first = 1;
      common[l].last = 1;
      common[l].gen = gen;
      ill16 = 0;
      if (in.rvc) ill16 = rvc_ref(in.inst[15:0], w32[l]);
      else w32[l] = in.inst;
      r[l] = decode_ref(w32[l], in.rvc);
      if (ill16) begin
        r[l].illegal = 1;
        r[l].ucode = 0;
        r[l].role = RoleNone;
      end
      if (in.fault != FaultNone) begin
        r[l].role = RoleNone;
        continue;
      end
      if (!ill16) begin
        for (int k = 0; k < EncMatchN; k++) begin
          if (enc_match[k].valid && ((w32[l] & enc_match[k].mask) == (enc_match[k].value & enc_match[k].mask))) begin
            r[l].ucode = 1;
            r[l].illegal = 0;
            r[l].entry = enc_match[k].entry;
            r[l].role = RoleNone;
            hit("encoding_match");
            break;
          end
        end
      end
      holder[l] = r[l].ucode;
    end
    if (holder.sum() with (int'(item)) == DecodeW) hit("placeholder_window");
    holders_passed += holder.sum() with (int'(item));

    // Pairs from the oldest lane up
    for (int l = 0; l + 1 < DecodeW; l++) begin
      role_e a;
      role_e b;
      bit ok;
      if (!g.valid[l] || !g.valid[l+1] || fuse_tail[l]) continue;
      if (g.inst[l].fault != FaultNone || g.inst[l+1].fault != FaultNone) continue;
      a = r[l].role;
      b = r[l+1].role;
      ok = (a == RoleLui && (b == RoleAddi || b == RoleAddiw))
        || (a == RoleAuipc && (b == RoleAddi || b == RoleJalr))
        || (a == RoleSlli && b == RoleSrli && r[l].fimm == r[l+1].fimm);
      ok = ok && r[l].rd != 0 && r[l].rd == r[l+1].rs1 && r[l].rd == r[l+1].rd;
      if (ok) begin
        fuse_head[l]   = 1;
        fuse_tail[l+1] = 1;
      end
    end

    for (int l = 0; l < DecodeW; l++) begin
      cfe_inst_t in;
      if (!g.valid[l] || fuse_tail[l]) continue;
      in = g.inst[l];
      e.idx = idx[l];
      e.fetch_fault = 0;
      e.uop = common[l];
      e.block_first = in.block_first;
      e.block_last = in.block_last;
      e.straddler = in.line_valid[1];
      e.installed = in.installed;
      if (fuse_head[l]) begin
        e.block_first = in.block_first || g.inst[l+1].block_first;
        e.block_last  = in.block_last || g.inst[l+1].block_last;
        e.straddler   = in.line_valid[1] || g.inst[l+1].line_valid[1];
        e.installed   = in.installed && g.inst[l+1].installed;
      end
      if (in.fault != FaultNone) begin
        e.uop.unit = UnitNone;
        e.uop.fault = in.fault;
        e.uop.fault_upper = in.fault_upper;
        e.fetch_fault = 1;
        exp_uops.push_back(e);
      end else if (fuse_head[l]) begin
        cfe_uop_t u;
        u = common[l+1];
        e.idx = idx[l+1];
        u.fused = 1;
        u.unit = UnitAlu;
        u.rd = ri(r[l].rd);
        u.use_imm = 1;
        u.imm = r[l].fimm;
        u.aux = {4'b0, r[l+1].fimm[11:0]};
        case (r[l].role)
          RoleLui: begin
            u.op = (r[l+1].role == RoleAddiw) ? 8'h31 : 8'h30;
            hit(r[l+1].role == RoleAddiw ? "fuse_liw" : "fuse_li");
          end
          RoleAuipc: begin
            if (r[l+1].role == RoleAddi) begin
              u.op = 8'h32;
              hit("fuse_auipc_addi");
            end else begin
              u.unit = UnitBranch;
              u.op = 8'h0A;
              u.pred_taken = g.inst[l+1].pred_taken;
              u.pred_target = g.inst[l+1].pred_taken ? g.inst[l+1].pred_target : '0;
              hit("fuse_call");
            end
          end
          default: begin
            u.op  = 8'h33;
            u.rs1 = ri(r[l].rs1);
            u.aux = '0;
            hit("fuse_zext");
          end
        endcase
        if (g.inst[l].rvc || g.inst[l+1].rvc) hit("fuse_compressed");
        e.uop = u;
        exp_uops.push_back(e);
      end else if (holder[l]) begin
        e.uop.unit = UnitUcode;
        e.uop.imm  = w32[l];
        e.uop.aux  = {4'b0, r[l].entry};
        hit("placeholder");
        exp_uops.push_back(e);
      end else if (r[l].illegal) begin
        e.uop.unit  = UnitNone;
        e.uop.fault = FaultIllegal;
        e.uop.imm   = in.rvc ? {16'b0, in.inst[15:0]} : in.inst;
        hit(in.rvc ? "illegal_rvc" : "illegal_32");
        exp_uops.push_back(e);
      end else begin
        cfe_uop_t u;
        u = common[l] | r[l].u0;
        if (u.unit == UnitBranch && in.pred_taken) begin
          u.pred_taken  = 1;
          u.pred_target = in.pred_target;
          hit("pred_taken_branch");
        end
        if (r[l].n == 2) begin
          u.last = 0;
          hit(r[l].u0.unit == UnitStore ? "crack_store" : "crack_link");
        end
        e.uop = u;
        exp_uops.push_back(e);
        if (r[l].n == 2) begin
          u = common[l] | r[l].u1;
          u.first = 0;
          e.uop = u;
          exp_uops.push_back(e);
        end
        if (in.rvc) hit("rvc_decoded");
        if (r[l].u0.unit == UnitVec || r[l].u0.unit == UnitVload || r[l].u0.unit == UnitVstore)
          hit("vector");
      end
    end
  endfunction

  // PRE-DECODE CHECK
  function automatic void check_pd_group(cfe_inst_group_t g);
    int idx[DecodeW];
    for (int l = 0; l < DecodeW; l++) begin
      cfe_inst_t  in;
      prog_inst_t p;
      bit         exp_taken;
      bit         exp_end;
      logic [VaW-1:0] exp_target;
      idx[l] = -1;
      if (!g.valid[l]) continue;
      if (l > 0 && g.inst[l].ftq_idx != g.inst[0].ftq_idx) fail("pre-decode group spans blocks");
      if (pd_ignore) continue;
      in = g.inst[l];
      if (pd_ptr >= prog.size()) begin
        fail($sformatf("pre-decode delivered past the program end, pc %x", in.pc));
        pd_ignore = 1;
        continue;
      end
      p = prog[pd_ptr];
      idx[l] = pd_ptr;
      if (in.pc != p.pc) begin
        fail($sformatf("pre-decode pc %x expected %x (index %0d)", in.pc, p.pc, pd_ptr));
        pd_ignore = 1;
        continue;
      end
      if (in.ftq_idx != 6'(exp_ftq[pd_ptr]))
        fail($sformatf("ftq_idx %0d expected %0d at %x", in.ftq_idx, exp_ftq[pd_ptr], in.pc));
      if (in.slot != p.pc[4:1]) fail("slot");
      if (in.fault != FaultNone) begin
        if (in.fault_upper) begin
          hit("fault_upper");
          if (blk[exp_ftq[pd_ptr]].fall_extra) hit("fault_upper_fall_extra");
          if (p.rvc || p.pc[4:1] != 4'hF || !blk[exp_ftq[pd_ptr]].next_fault)
            fail($sformatf("unexpected upper-half fault at %x", in.pc));
        end else if (!blk[exp_ftq[pd_ptr]].fault || !exp_first[pd_ptr]) begin
          fail($sformatf("unexpected fetch fault at %x", in.pc));
        end
        pd_ignore = 1;
        continue;
      end
      if (blk[exp_ftq[pd_ptr]].fault) fail($sformatf("fault missing at %x", in.pc));
      if (in.rvc != p.rvc || in.inst != p.bits) begin
        fail($sformatf(
             "pre-decode bits %x rvc %0d expected %x rvc %0d at %x",
             in.inst,
             in.rvc,
             p.bits,
             p.rvc,
             in.pc
             ));
      end
      exp_taken = exp_pt[pd_ptr];
      exp_target = exp_ptgt[pd_ptr];
      exp_end = exp_last[pd_ptr];
      // A redirecting window may send the block on up to the redirect slot, where the
      // block then ends with the redirect's prediction
      if (blk[exp_ftq[pd_ptr]].inject != 0 && in.slot == blk[exp_ftq[pd_ptr]].exp_redirect.slot) begin
        if (blk[exp_ftq[pd_ptr]].exp_redirect.br_kind == BrRet
            && blk[exp_ftq[pd_ptr]].exp_redirect.taken
            && blk[exp_ftq[pd_ptr]].exp_redirect.kind != PdFirstReturn)
          fail($sformatf("missed return at %x handed over", in.pc));
        hit("redirect_keep");
        exp_taken = blk[exp_ftq[pd_ptr]].exp_redirect.taken;
        exp_target = blk[exp_ftq[pd_ptr]].exp_redirect.target;
        exp_end = 1;
      end
      if (in.pred_taken != exp_taken || (in.pred_taken && in.pred_target != exp_target))
        fail($sformatf("pred_taken at %x", in.pc));
      if (in.block_first != exp_first[pd_ptr] || in.block_last != exp_end)
        fail($sformatf(
             "block_first/last %0d%0d expected %0d%0d at %x",
             in.block_first,
             in.block_last,
             exp_first[pd_ptr],
             exp_end,
             in.pc
             ));
      if (!p.rvc && p.pc[4:1] == 4'hF) begin
        bit exp_installed;
        hit("straddler");
        if (blk[exp_ftq[pd_ptr]].fall_extra) hit("straddler_fall_extra");
        exp_installed = blk[exp_ftq[pd_ptr]].installed && blk[exp_ftq[pd_ptr]].next_installed;
        // Not installed is right only for a straddler handed over with a redirect,
        // kept or held
        if (!in.installed && exp_installed && !redirect_out) straddler_uncached = 1;
        if (in.installed) straddler_cached = 1;
        if (in.line_valid != 2'b11 || in.line[1] != blk[exp_ftq[pd_ptr]].next_line
            || (in.installed && !exp_installed))
          fail($sformatf(
               "straddler source lines at %x: %b %p %0d, expected %p %0d",
               in.pc,
               in.line_valid,
               in.line,
               in.installed,
               blk[exp_ftq[pd_ptr]].next_line,
               blk[exp_ftq[pd_ptr]].installed && blk[exp_ftq[pd_ptr]].next_installed
               ));
      end else if (in.line_valid != 2'b01 || in.installed != blk[exp_ftq[pd_ptr]].installed) begin
        fail($sformatf("source line at %x", in.pc));
      end
      if (in.line[0] != blk[exp_ftq[pd_ptr]].line || in.epoch != blk[exp_ftq[pd_ptr]].epoch)
        fail($sformatf("line or epoch at %x", in.pc));
      pd_ptr++;
    end
    expect_group(g, idx);
  endfunction

  // KEPT HEAD
  // With pd_keep_o the instructions handed over end at the redirect slot, or right
  // before a missed return that is cut, whose block has handed over an instruction
  // before it. A kept straddler of the block before ends that block.
  function automatic void check_kept_head(cfe_pd_redirect_t r, bit strad);
    int f;
    int at;
    bit ret;
    bit ok;
    f = int'(r.ftq_idx);
    ret = !strad && r.taken && (r.br_kind == BrRet) && (r.kind != PdFirstReturn);
    at = ret ? pd_ptr : pd_ptr - 1;
    ok = (at >= 0) && (at < prog.size()) && exp_ftq.exists(at);
    if (ok && strad) begin
      ok = (exp_ftq[at] == (f + 63) % 64) && (prog[at].pc[4:1] == 4'hF) && !prog[at].rvc;
    end else if (ok) begin
      ok = (exp_ftq[at] == f) && (prog[at].pc[4:1] == r.slot);
      if (ret) ok = ok && (at > 0) && exp_ftq.exists(at - 1) && (exp_ftq[at-1] == f);
    end
    if (!ok) begin
      fail($sformatf("kept head of block %0d does not end at its redirect, %s slot %0d, next %x",
                     f, r.kind.name(), r.slot, (pd_ptr < prog.size()) ? prog[pd_ptr].pc : '0));
      return;
    end
    if (ret) hit("kept_return");
    if (r.kind == PdFirstReturn) hit((r.slot == 4'hF && !r.rvc) ? "kept_straddle_first_return" :
                                     "kept_first_return");
    else if (!strad && r.slot == 4'hF && !r.rvc)
      hit(ret ? "kept_straddle_return" : "kept_straddle_jump");
    else if (!strad && blk[f].groups > 1) hit("kept_multi_group");
    if (!strad && blk[f].waited) hit("kept_head_waited");
  endfunction

  // SEQUENCER AND QUEUE MODEL
  // The sequencer runs one routine and holds one start beyond it. A routine ends only
  // after the queue has taken its placeholder, and the queue takes no decode group
  // until the routine has ended.
  bit seq_run;
  bit seq_held;
  int seq_wait;
  bit queue_in_routine;

  function automatic void seq_step(bit start_taken);
    if (seq_run && seq_wait > 0) seq_wait--;
    if (seq_run && queue_in_routine && seq_wait == 0) begin
      queue_in_routine = 0;
      seq_run = seq_held;
      seq_held = 0;
      seq_wait = $urandom_range(3, 6);
      hit("routine_done");
    end
    if (start_taken) begin
      if (!seq_run) begin
        seq_run  = 1;
        seq_wait = $urandom_range(3, 6);
      end else begin
        seq_held = 1;
      end
    end
  endfunction

  // DECODE CHECK
  bit flush_req;
  int flush_delay;
  bit hold_dec;

  function automatic void check_dec_group(cfe_uop_group_t g, cfe_uc_fill_t f, bit fv);
    int n;
    bit seen_fault;
    bit any_fault;
    bit bf;
    bit bl;
    bit st;
    bit inst_ok;
    bf = 0;
    bl = 0;
    st = 0;
    inst_ok = 1;
    n = 0;
    seen_fault = 0;
    any_fault = 0;
    if (!fv) fail("no fill with a decode group");
    if (f.group != g) fail("fill group differs from the decode group");
    for (int l = 0; l < DeliverW; l++) begin
      exp_uop_t e;
      if (!g.valid[l]) continue;
      n++;
      if (g.uop[l].ftq_idx != g.uop[0].ftq_idx) fail("decode group spans blocks");
      if (l > 0 && g.uop[l-1].unit == UnitUcode) fail("placeholder not last");
      if (g.uop[l].fault != FaultNone) any_fault = 1;
      if (exp_uops.size() == 0) begin
        fail($sformatf("unexpected micro-op at %x", g.uop[l].pc));
        continue;
      end
      e = exp_uops.pop_front();
      bf |= e.block_first;
      bl |= e.block_last;
      st |= e.straddler;
      inst_ok &= e.installed;
      if (g.uop[l] !== e.uop) begin
        fail($sformatf(
             "micro-op at %x lane %0d\n   seen %p\n   exp  %p", e.uop.pc, l, g.uop[l], e.uop));
      end
      if (g.uop[l].unit == UnitUcode) begin
        queue_in_routine = 1;
        if (starts.size() == 0) begin
          fail("placeholder without a sequencer start");
        end else begin
          cfe_seq_start_t s;
          s = starts.pop_front();
          if (s.entry != g.uop[l].aux[11:0] || s.inst != g.uop[l].imm || s.pc != g.uop[l].pc
              || s.rvc != g.uop[l].rvc || s.ftq_idx != g.uop[l].ftq_idx || s.slot != g.uop[l].slot)
            fail($sformatf("sequencer start %p for placeholder at %x", s, g.uop[l].pc));
        end
      end
      if (e.fetch_fault) begin
        seen_fault  = 1;
        deliver_idx = e.idx;
      end else if (g.uop[l].last && !seen_fault) begin
        deliver_idx = e.idx + 1;
      end
    end
    if (n > 1) hit("decode_group_multi");
    if (n == DeliverW) hit("decode_group_full");
    if (f.cacheable == any_fault) fail("fill cacheable");
    if (f.window != g.uop[0].pc[VaW-1:5]) fail("fill window");
    if (f.block_first != bf || f.block_last != bl)
      fail($sformatf("fill block flags at %x", g.uop[0].pc));
    if (f.line_valid != {st, 1'b1} || f.installed != inst_ok)
      fail($sformatf("fill sources at %x", g.uop[0].pc));
    if (f.block_last) hit("fill_block_last");
    if (seen_fault) begin
      hold_dec = 1;
      flush_req = 1;
      flush_delay = 0;
    end
  endfunction

  // MAIN LOOP
  int cycles;
  int flushes;
  int delivered_prog;
  int prog_start;
  bit reset_done;

  bit win_taken;
  bit lone_straddler;  // the group taken in the cycle before was a straddler alone
  bit straddler_uncached;  // and it came as not installed though its lines are
  bit straddler_cached;  // and it came as installed
  bit redirect_out;  // a pre-decode redirect waits for its flush
  int lone_straddler_ftq;
  int last_deliver;
  int stall;
  bit stuck;

  task automatic do_flush_model();
    winq.delete();
    win_valid = 0;
    win_taken = 0;
    lone_straddler = 0;
    straddler_uncached = 0;
    straddler_cached = 0;
    redirect_out = 0;
    exp_uops.delete();
    starts.delete();
    holders_passed = 0;
    starts_taken = 0;
    seq_run = 0;
    seq_held = 0;
    queue_in_routine = 0;
    wrong_mode = 0;
    cur_idx = deliver_idx;
    next_pc = (deliver_idx < prog.size()) ? prog[deliver_idx].pc : '0;
    strad_open = 0;
    pd_ptr = deliver_idx;
    pd_ignore = 0;
    last_win_ftq = -1;
    hold_dec = 0;
    foreach (blk[k]) blk[k].used = 0;
    flushes++;
  endtask

  // CARRIED END AFTER A STREAMED BLOCK
  // Block a ends at the not-taken branch at halfword 2 of a window and carries its
  // end, halfword 4. The next FTQ entry starts at halfword 0 of the same window, as
  // a later lap does when the blocks in between streamed from the micro-op cache
  // and the FTQ has come round. With the stream pulse in between the block starts
  // at its own first instruction, without it the carried end moves the start.
  task automatic carry_case(bit pulse);
    logic [VaW-1:0] base;
    cfe_fetch_block_t b;
    logic [VaW-1:0] seen[$];
    base = 48'h8100_0040;
    mem.delete();
    mem[base>>1] = 16'h0513;  // addi a0, x0, 0
    mem[(base>>1)+1] = 16'h0000;
    begin
      logic [31:0] br;
      br = enc_b(13'd8, 5'd0, 5'd10, 3'd0);  // beq a0, x0, +8
      mem[(base+4)>>1] = br[15:0];
      mem[(base+6)>>1] = br[31:16];
    end
    for (int k = 4; k < WinSlots; k++) mem[(base>>1)+k] = 16'h0001;  // c.nop
    @(negedge clk);
    flush.valid = 1;
    flush.src = FlushBackend;
    dec_ready = 1;
    start_ready = 1;
    win_valid = 0;
    @(negedge clk);
    flush.valid = 0;
    b = '0;
    b.ftq_idx = 6'd20;
    b.pc = base;
    b.end_slot = 4'd2;
    b.taken_kind = BrCond;
    last_win_ftq = -1;
    for (int n = 0; n < 2; n++) begin
      win = make_window(base, b, 0, int'(b.ftq_idx), 0);
      win_valid = 1;
      do @(posedge clk); while (!win_ready);
      @(negedge clk);
      win_valid = 0;
      if (n == 0) begin
        repeat (4) @(negedge clk);
        if (pulse) begin
          streamed = 1;
          @(negedge clk);
          streamed = 0;
        end
        seen.delete();
        b.ftq_idx = 6'd21;
      end
    end
    for (int c = 0; c < 6; c++) begin
      @(posedge clk);
      if (pd_valid && pd_ready) begin
        for (int l = 0; l < DecodeW; l++) if (pd_group.valid[l]) seen.push_back(pd_group.inst[l].pc);
      end
    end
    @(negedge clk);
    if (pulse) begin
      hit("carry_after_stream");
      if (seen.size() != 2 || seen[0] != base || seen[1] != base + 4)
        fail($sformatf("block after a streamed block delivered %p, expected %x and %x", seen, base,
                       base + 4));
    end else if (seen.size() != 0) begin
      fail($sformatf("next entry in the carried window delivered %p before the carried end", seen));
    end
    flush.valid = 1;
    @(negedge clk);
    flush.valid = 0;
    dec_ready = 0;
    start_ready = 0;
  endtask

  // MATCHED RETURN AS THE FIRST INSTRUCTION
  // An encoding-match entry turns a return into a routine, which is no control
  // transfer for the end checks. A block that starts at it hands it over at once,
  // kept with a PdNoBranch where the block is predicted taken there.
  task automatic matched_return_case(bit rvc, bit predicted);
    logic [VaW-1:0] base;
    cfe_fetch_block_t b;
    cfe_enc_match_t [EncMatchN-1:0] saved;
    bit seen;
    bit redirected;
    bit kept;
    base = 48'h8100_0080;
    mem.delete();
    mem[base>>1] = 16'h8082;
    if (!rvc) begin
      mem[base>>1] = 16'h8067;
      mem[(base>>1)+1] = 16'h0000;
    end
    for (int k = rvc ? 1 : 2; k < WinSlots; k++) mem[(base>>1)+k] = 16'h0001;  // c.nop
    saved = enc_match;
    enc_match = '0;
    enc_match[0].valid = 1;
    enc_match[0].mask = 32'hffff_ffff;
    enc_match[0].value = 32'h0000_8067;  // ret, and c.jr ra as decode expands it
    enc_match[0].entry = 12'h123;
    @(negedge clk);
    flush.valid = 1;
    flush.src = FlushBackend;
    dec_ready = 1;
    start_ready = 1;
    win_valid = 0;
    @(negedge clk);
    flush.valid = 0;
    b = '0;
    b.ftq_idx = 6'd30;
    b.pc = base;
    b.end_slot = 4'hF;
    if (predicted) begin
      b.taken = 1;
      b.end_slot = 4'd0;
      b.taken_rvc = rvc;
      b.taken_kind = BrRet;
      b.target = 48'h8100_1000;
    end
    last_win_ftq = -1;
    win = make_window(base, b, 0, int'(b.ftq_idx), 0);
    win_valid = 1;
    do @(posedge clk); while (!win_ready);
    @(negedge clk);
    win_valid = 0;
    seen = 0;
    redirected = 0;
    kept = 0;
    for (int c = 0; c < 8; c++) begin
      @(posedge clk);
      if (pd_valid && pd_ready && pd_group.valid[0] && pd_group.inst[0].pc == base) seen = 1;
      if (pd_redirect.valid) begin
        redirected = 1;
        kept = pd_keep;
        if (pd_redirect.kind != PdNoBranch || pd_redirect.slot != 4'd0 || pd_redirect.rvc != rvc)
          fail($sformatf("matched return at a predicted end: %s at slot %0d",
                         pd_redirect.kind.name(), pd_redirect.slot));
      end
    end
    @(negedge clk);
    if (!seen) fail($sformatf("matched return as the first instruction never handed over, rvc %0d",
                              rvc));
    if (redirected != predicted || (predicted && !kept))
      fail($sformatf("matched return, predicted %0d: redirect %0d keep %0d", predicted, redirected,
                     kept));
    if (seen && redirected == predicted) hit(predicted ? "match_return_first_end" : "match_return_first");
    flush.valid = 1;
    @(negedge clk);
    flush.valid = 0;
    dec_ready = 0;
    start_ready = 0;
    enc_match = saved;
  endtask

  // MISSED RETURN AS THE FIRST INSTRUCTION
  // Forms: c.jr ra at halfword 0 (0), ret at halfword 5 (1), ret at halfword 15
  // completed by the extra window (2) or by the next block's window (3), and c.jr ra
  // right after a straddler of the block before (4). The block is predicted not taken,
  // or taken at a later branch. The expected outcome comes from return_in_head.
  task automatic first_return_case(int form, bit predicted);
    logic [VaW-1:0] base;
    logic [VaW-1:0] ret_pc;
    logic [VaW-1:0] hint;
    cfe_fetch_block_t b;
    cfe_fetch_block_t prev_blk;
    cfe_fetch_window_t wins[$];
    cfe_pd_redirect_t exp;
    logic [VaW-1:0] exp_pcs[$];
    logic [VaW-1:0] seen_pcs[$];
    bit rvc;
    bit after;
    bit in_head;
    bit redirected;
    bit kept;
    bit kept_straddler;
    bit ret_ok;
    string name;
    base = 48'h8100_0100;
    rvc = (form == 0) || (form == 4);
    after = (form == 4);
    ret_pc = (form == 0) ? base : (form == 1) ? base + 10 : (form == 4) ? base + 34 : base + 30;
    hint = HintBase + 48'h1230 + 48'(form * 2);
    mem.delete();
    for (int k = 0; k < 3 * WinSlots; k++) mem[(base>>1)+48'(k)] = 16'h0001;  // c.nop
    if (after) begin
      mem[(base+30)>>1] = 16'h0513;  // addi a0, x0, 0 across the window end
      mem[(base+32)>>1] = 16'h0000;
    end
    mem[ret_pc>>1] = rvc ? 16'h8082 : 16'h8067;
    if (!rvc) mem[(ret_pc>>1)+1] = 16'h0000;

    // Blocks as the FTQ presents them
    b = '0;
    b.ftq_idx = 6'd40;
    b.pc = ret_pc;
    b.end_slot = 4'hF;
    b.target = hint;
    if (predicted) begin
      b.taken = 1;
      b.end_slot = ret_pc[4:1] + 4'd4;
      b.taken_rvc = 1;
      b.taken_kind = BrCond;
      b.target = 48'h8100_2000;
    end
    last_win_ftq = -1;
    if (after) begin
      prev_blk = '0;
      prev_blk.ftq_idx = 6'd39;
      prev_blk.pc = base + 2;
      prev_blk.end_slot = 4'hF;
      prev_blk.target = HintBase;
      b.pc = base + 32;
      wins.push_back(make_window(prev_blk.pc, prev_blk, 0, int'(prev_blk.ftq_idx), 0));
      for (int a = 2; a < 32; a += 2) exp_pcs.push_back(base + 48'(a));
    end
    wins.push_back(make_window(b.pc, b, 0, int'(b.ftq_idx), 0));
    if (form == 2) begin
      wins.push_back(make_window(base + 32, b, 1, int'(b.ftq_idx), 0));
    end else if (form == 3) begin
      cfe_fetch_block_t next;
      next = '0;
      next.ftq_idx = 6'd41;
      next.pc = base + 32;
      next.end_slot = 4'hF;
      wins.push_back(make_window(next.pc, next, 0, int'(next.ftq_idx), 0));
    end

    // Expected outcome from the model
    in_head = return_in_head(1, predicted, after);
    if (in_head) exp_pcs.push_back(ret_pc);
    exp = '0;
    exp.valid = 1;
    exp.kind = in_head ? PdFirstReturn : PdMissedJump;
    exp.ftq_idx = b.ftq_idx;
    exp.slot = ret_pc[4:1];
    exp.rvc = rvc;
    exp.br_kind = BrRet;
    exp.taken = 1;
    exp.target = in_head ? hint : '0;

    @(negedge clk);
    flush.valid = 1;
    flush.src = FlushBackend;
    dec_ready = 1;
    start_ready = 1;
    win_valid = 0;
    @(negedge clk);
    flush.valid = 0;
    redirected = 0;
    kept = 0;
    kept_straddler = 0;
    ret_ok = 1;
    for (int c = 0; c < 24; c++) begin
      win_valid = (wins.size() != 0);
      if (win_valid) win = wins[0];
      @(posedge clk);
      if (win_valid && win_ready) void'(wins.pop_front());
      if (pd_valid && pd_ready) begin
        for (int l = 0; l < DecodeW; l++) begin
          if (!pd_group.valid[l]) continue;
          seen_pcs.push_back(pd_group.inst[l].pc);
          if (pd_group.inst[l].pc == ret_pc
              && (!pd_group.inst[l].pred_taken || pd_group.inst[l].pred_target != hint
                  || !pd_group.inst[l].block_first || !pd_group.inst[l].block_last))
            ret_ok = 0;
        end
      end
      if (pd_redirect.valid) begin
        if (redirected || pd_redirect != exp)
          fail($sformatf("first return, form %0d, predicted %0d: redirect\n   seen %p\n   exp  %p",
                         form, predicted, pd_redirect, exp));
        redirected = 1;
        kept = pd_keep;
        kept_straddler = pd_straddler;
      end
      @(negedge clk);
    end
    win_valid = 0;
    if (!redirected) fail($sformatf("first return, form %0d, predicted %0d: no redirect", form,
                                    predicted));
    if (seen_pcs != exp_pcs)
      fail($sformatf("first return, form %0d, predicted %0d: handed over %p, expected %p", form,
                     predicted, seen_pcs, exp_pcs));
    if (!ret_ok) fail($sformatf("first return, form %0d: prediction or block flags", form));
    if (kept != (in_head || after) || kept_straddler != after)
      fail($sformatf("first return, form %0d, predicted %0d: keep %0d straddler %0d", form,
                     predicted, kept, kept_straddler));
    name = in_head ? "first_return_head" : after ? "first_return_after_straddler" :
        "first_return_cut";
    if (redirected && seen_pcs == exp_pcs && ret_ok) hit($sformatf("%s_%0d", name, form));
    flush.valid = 1;
    @(negedge clk);
    flush.valid = 0;
    dec_ready = 0;
    start_ready = 0;
  endtask

  initial begin
    flush = '0;
    win_valid = 0;
    win = '0;
    streamed = 0;
    dec_ready = 0;
    start_ready = 0;
    gen = 8'h11;
    enc_match = '0;
    cycles = 0;
    flushes = 0;
    inject_pct = 8;
    fault_pct = 2;
    repeat (3) @(posedge clk);
    rst_n = 1;

    // The slot program runs last, after the random ones
    for (int p = 0; p <= Programs; p++) begin
      slot_prog = (p == Programs);
      if (slot_prog) begin
        fault_pct = 0;
        build_slot_program();
      end else begin
        build_program();
      end
      deliver_idx = 0;
      ftq_ctr = 0;
      enc_match = '0;
      if (p > 0) begin
        for (int k = 0; k < EncMatchN; k++) begin
          int t;
          if ($urandom_range(2) != 0) continue;
          t = $urandom_range(tbl_name.size() - 1);
          enc_match[k].valid = 1;
          enc_match[k].mask = tbl_mask[t] | ($urandom_range(1) ? 32'h0000_0f80 : 32'h0);
          enc_match[k].value = tbl_match[t] | ($urandom & ~tbl_mask[t]);
          enc_match[k].entry = 12'($urandom);
        end
        // Entries 7 and 6 for the exact form of a segment end that jumps or branches to
        // its own fall-through, as a patch for one transfer would be written: entry 7
        // for a straddler, a branch or another jump in turn, entry 6 for another jump
        for (int slot = 0; slot < 2; slot++) begin
          int ends[$];
          int cat;
          cat = (slot == 0) ? p % 3 : 0;
          ends.delete();
          foreach (prog[i]) begin
            if (prog[i].seg_end && prog[i].target == prog[i].pc + (prog[i].rvc ? 2 : 4)
                && i + 1 < prog.size())
              ends.push_back(i);
          end
          if (ends.size() > 0) begin
            int i;
            int pref[$];
            logic [31:0] w32;
            pref.delete();
            foreach (ends[n]) begin
              prog_inst_t e;
              bit strad;
              e = prog[ends[n]];
              strad = !e.rvc && e.pc[4:1] == 4'hF;
              if ((cat == 1) && strad) pref.push_back(ends[n]);
              if ((cat == 2) && is_cond(e.bits, e.rvc)) pref.push_back(ends[n]);
              if ((cat == 0) && !strad && !is_cond(e.bits, e.rvc)) pref.push_back(ends[n]);
            end
            if (pref.size() > 0) ends = pref;
            i = ends[$urandom_range(ends.size() - 1)];
            w32 = prog[i].bits;
            if (prog[i].rvc) void'(rvc_ref(prog[i].bits[15:0], w32));
            enc_match[EncMatchN-1-slot].valid = 1;
            enc_match[EncMatchN-1-slot].mask = 32'hffff_ffff;
            if ($urandom_range(1)) begin
              // Any registers
              enc_match[EncMatchN-1-slot].mask = is_cond(prog[i].bits, prog[i].rvc) ?
                  32'hfe00_7fff : 32'hffff_f07f;
            end
            enc_match[EncMatchN-1-slot].value = w32;
            enc_match[EncMatchN-1-slot].entry = 12'($urandom);
          end
        end
        // An entry that matches a transfer away from its fall-through would leave the
        // trace, and one that matches the last transfer would leave nothing after it,
        // so it is left out
        for (int k = 0; k < EncMatchN; k++) begin
          foreach (prog[i]) begin
            logic [31:0] w32;
            if (!enc_match[k].valid || !prog[i].seg_end
                || (prog[i].target == prog[i].pc + (prog[i].rvc ? 2 : 4) && i + 1 < prog.size()))
              continue;
            w32 = prog[i].bits;
            if (prog[i].rvc && rvc_ref(prog[i].bits[15:0], w32)) continue;
            if ((w32 & enc_match[k].mask) == (enc_match[k].value & enc_match[k].mask))
              enc_match[k].valid = 0;
          end
        end
      end
      mseg.delete();
      mtrained.delete();
      foreach (prog[i]) begin
        if (prog[i].seg_end && enc_matched(prog[i].bits, prog[i].rvc)) begin
          mseg[i] = 1;
          if ($urandom_range(3) == 0) mtrained[i] = 1;
        end
      end
      if (mseg.size() > 0)
        $display("program %0d: %0d matched segment ends, %0d not predicted", p, mseg.size(),
                 mtrained.size());
      // Flush into the new program
      @(negedge clk);
      flush.valid = 1;
      @(posedge clk);
      do_flush_model();
      @(negedge clk);
      flush.valid = 0;
      last_deliver = deliver_idx;
      stall = 0;
      prog_start = cycles;

      while (deliver_idx < prog.size()) begin
        // Drive
        while (winq.size() < 4 && (wrong_mode || cur_idx < prog.size())) gen_block();
        if (!win_valid || win_taken) begin
          win_valid = (winq.size() > 0) && ($urandom_range(9) != 0);
          if (win_valid) win = winq[0];
        end
        win_taken   = 0;
        dec_ready   = !hold_dec && !queue_in_routine && ($urandom_range(9) < 7);
        start_ready = !seq_held && ($urandom_range(9) < 8);
        flush.valid = 0;
        if (flush_req && flush_delay == 0) begin
          flush.valid = 1;
          flush.src   = FlushPredecode;
          dec_ready   = 0;
          flush_req   = 0;
        end else if (flush_req) begin
          flush_delay--;
        end else if ($urandom_range(399) == 0) begin
          flush.valid = 1;
          flush.src   = FlushBackend;
          dec_ready   = 0;
          hit("random_flush");
        end
        if (flush.valid && $urandom_range(2) == 0) gen = 8'($urandom);
        if (p == 2 && !reset_done && cycles >= prog_start + 500 && !flush.valid) begin
          // Reset in mid-traffic; the model restarts like after a flush
          rst_n = 0;
          @(posedge clk);
          cycles++;
          hit("reset_in_traffic");
          reset_done = 1;
          if (dec_valid || pd_valid || start_valid || pd_redirect.valid || slot_wb.valid)
            fail("outputs valid in reset");
          do_flush_model();
          flush_req = 0;
          @(negedge clk);
          rst_n = 1;
          continue;
        end

        // Sample
        @(posedge clk);
        cycles++;
        if (cycles > CycleLimit) begin
          fail($sformatf("timeout, delivered %0d of %0d", deliver_idx, prog.size()));
          break;
        end
        if (idle && !flush.valid) hit("decoder_clock_gated");
        if (flush.valid) begin
          do_flush_model();
        end else begin
          if (win_valid && win_ready) begin
            void'(winq.pop_front());
            win_taken = 1;
          end
          if (start_valid && start_ready) begin
            starts.push_back(start);
            if (starts_taken < holders_passed) hit("start_after_group");
            starts_taken++;
          end
          // A straddler handed over in its completing window's redirect cycle is kept
          if (pd_redirect.valid && lone_straddler
              && int'(pd_redirect.ftq_idx) == (lone_straddler_ftq + 1) % 64) begin
            if (!pd_keep || !pd_straddler)
              fail($sformatf(
                   "straddler of block %0d handed over with the redirect of block %0d, keep %0d straddler %0d",
                   lone_straddler_ftq,
                   pd_redirect.ftq_idx,
                   pd_keep,
                   pd_straddler
                   ));
            else hit("straddler_kept");
          end else if (pd_straddler) begin
            fail($sformatf(
                 "pd_straddler_o without a straddler of the block before %0d in the redirect cycle",
                 pd_redirect.ftq_idx
                 ));
          end
          if (pd_straddler && !(pd_redirect.valid && pd_keep))
            fail("pd_straddler_o without a kept redirect");
          // A kept straddler is never cached, any other one as its lines are
          if (pd_straddler && straddler_cached)
            fail($sformatf(
                 "straddler kept with the redirect of block %0d offered as installed",
                 pd_redirect.ftq_idx
                 ));
          if (straddler_uncached && !pd_straddler)
            fail($sformatf(
                 "straddler of block %0d offered as not installed without a kept redirect",
                 lone_straddler_ftq
                 ));
          straddler_uncached = 0;
          straddler_cached = 0;
          if (pd_redirect.valid) redirect_out = 1;
          if (flush.valid) redirect_out = 0;
          lone_straddler = pd_valid && pd_ready && pd_group.valid == DecodeW'(1)
              && !pd_group.inst[0].rvc && pd_group.inst[0].slot == 4'hF
              && pd_group.inst[0].fault == FaultNone;
          lone_straddler_ftq = int'(pd_group.inst[0].ftq_idx);
          if (pd_valid && !pd_ready) blk[int'(pd_group.inst[0].ftq_idx)].waited = 1;
          if (pd_valid && pd_ready) blk[int'(pd_group.inst[0].ftq_idx)].groups++;
          if (pd_redirect.valid && pd_keep && !pd_ignore) check_kept_head(pd_redirect, pd_straddler);
          if (pd_valid && pd_ready) check_pd_group(pd_group);
          if (dec_valid && dec_ready) check_dec_group(dec_group, fill, fill_valid);
          else if (fill_valid) fail("fill without a decode handshake");
          seq_step(start_valid && start_ready);
          if (pd_redirect.valid) begin
            int f;
            f = int'(pd_redirect.ftq_idx);
            hit("redirect");
            if (!blk[f].used || blk[f].inject == 0 || blk[f].redirected) begin
              fail($sformatf("unexpected pre-decode redirect %p", pd_redirect));
            end else if (pd_redirect != blk[f].exp_redirect) begin
              fail($sformatf(
                   "pre-decode redirect\n   seen %p\n   exp  %p", pd_redirect, blk[f].exp_redirect
                   ));
            end
            if (blk[f].inject == 8 && pd_redirect == blk[f].exp_redirect) mtrained[blk[f].last] = 1;
            if (slot_prog && pd_redirect == blk[f].exp_redirect) begin
              len_bins[blk[f].len_bin] = 1;
              len_done[blk[f].last] = 1;
            end
            blk[f].redirected = 1;
            if (!flush_req) begin
              flush_req   = 1;
              flush_delay = $urandom_range(2);
            end
          end
          // The head has gone to decode before its redirect, and nothing follows it
          if (pd_redirect.valid && pd_valid)
            fail($sformatf("group offered after the redirect of block %0d", pd_redirect.ftq_idx));
          // A kept head writes back its slots up to the redirect slot, a kept straddler
          // nothing, because its completing block is fetched again
          // A matched straddler kept with its own redirect was written back with its
          // window
          if (pd_redirect.valid && pd_keep && !pd_straddler
              && !(pd_redirect.slot == 4'hF && !pd_redirect.rvc)
              && !(slot_wb.valid && slot_wb.ftq_idx == pd_redirect.ftq_idx))
            fail($sformatf("kept head of block %0d without slot write-back", pd_redirect.ftq_idx));
          if (pd_redirect.valid && pd_straddler && slot_wb.valid)
            fail($sformatf("slot write-back of block %0d with a kept straddler", slot_wb.ftq_idx));
          if (slot_wb.valid) begin
            int f;
            bit kept;
            bit strad_end;
            logic [WinSlots-1:0] upto;
            f = int'(slot_wb.ftq_idx);
            kept = pd_redirect.valid && pd_keep && !pd_straddler
                && (pd_redirect.ftq_idx == slot_wb.ftq_idx);
            // A straddling redirect is raised after its block's window was written back
            strad_end = (blk[f].inject == 1 || blk[f].inject == 8)
                && blk[f].exp_redirect.slot == 4'hF && !blk[f].exp_redirect.rvc;
            // A redirecting window writes back the slots before its redirect first
            upto = kept ? ~(16'hffff << pd_redirect.slot << 1) :
                (blk[f].inject != 0 && !strad_end) ? ~(16'hffff << blk[f].exp_redirect.slot) :
                16'hffff;
            hit(kept ? "slot_wb_kept" : (blk[f].inject != 0 && !strad_end) ? "slot_wb_head" : "slot_wb");
            if (!blk[f].used || blk[f].wrong || blk[f].fault) begin
              fail($sformatf("unexpected slot write-back for block %0d", f));
            end else if (slot_wb.cond_mask != (blk[f].cond_mask & upto)
                         || slot_wb.other_mask != (blk[f].other_mask & upto)
                         || slot_wb.cond_rvc != (blk[f].cond_rvc & upto)) begin
              fail($sformatf(
                   "slot write-back %04x/%04x/%04x expected %04x/%04x/%04x",
                   slot_wb.cond_mask,
                   slot_wb.cond_rvc,
                   slot_wb.other_mask,
                   blk[f].cond_mask & upto,
                   blk[f].cond_rvc & upto,
                   blk[f].other_mask & upto
                   ));
            end
          end
        end
        if (deliver_idx != last_deliver) begin
          last_deliver = deliver_idx;
          stall = 0;
        end else if (++stall > StallLimit) begin
          fail($sformatf(
               "no instruction delivered for %0d cycles, waiting at %x",
               StallLimit,
               prog[deliver_idx].pc
               ));
          stuck = 1;
          break;
        end
        @(negedge clk);
        if (errors > 20) break;
      end
      if (errors > 20 || stuck) break;
      delivered_prog++;
      $display("program %0d: %0d instructions, %0d cycles so far, %0d flushes", p, prog.size(),
               cycles, flushes);
    end

    if (errors <= 20 && !stuck) begin
      carry_case(0);
      carry_case(1);
      for (int k = 0; k < 4; k++) matched_return_case(k[0], k[1]);
      for (int form = 0; form < 5; form++) begin
        first_return_case(form, 0);
        if (form < 2) first_return_case(form, 1);
      end
    end

    // Reset in mid-traffic, then one more short check of idle
    @(negedge clk);
    rst_n = 0;
    @(negedge clk);
    if (dec_valid || pd_valid || start_valid) fail("outputs valid in reset");
    rst_n = 1;
    @(negedge clk);
    if (!idle) fail("decode not idle after reset");

    foreach (cov[k]) $display("  %-28s %0d", k, cov[k]);
    begin
      string need[$] = '{
          "straddler",
          "fault_upper",
          "fault_window",
          "extra_window",
          "extra_fall_straddler",
          "extra_fall_none",
          "extra_fall_fault_straddler",
          "extra_fall_fault_none",
          "fault_upper_fall_extra",
          "straddler_fall_extra",
          "fuse_li",
          "fuse_liw",
          "fuse_auipc_addi",
          "fuse_call",
          "fuse_zext",
          "fuse_compressed",
          "placeholder",
          "encoding_match",
          "illegal_rvc",
          "illegal_32",
          "crack_store",
          "crack_link",
          "inject_missed_jump",
          "inject_missed_jump_straddle",
          "inject_no_branch",
          "inject_wrong_end",
          "inject_length",
          "inject_branch_length",
          "inject_branch_length_last",
          "inject_taken_length",
          "inject_taken_length_last",
          "inject_taken_length_call_rvc",
          "inject_taken_length_call_32",
          "inject_taken_length_return",
          "inject_end_before_start",
          "inject_end_before_start_straddle",
          "inject_missed_return",
          "kept_multi_group",
          "kept_head_waited",
          "kept_return",
          "kept_straddle_jump",
          "kept_straddle_return",
          "redirect",
          "slot_wb",
          "slot_wb_kept",
          "slot_wb_head",
          "straddler_kept",
          "random_flush",
          "decode_group_full",
          "pred_taken_branch",
          "vector",
          "rvc_decoded",
          "reset_in_traffic",
          "fill_block_last",
          "placeholder_window",
          "routine_done",
          "start_after_group",
          "match_end_jump",
          "match_end_branch",
          "match_end_straddle",
          "match_inside",
          "carry_after_stream",
          "match_return_first",
          "match_return_first_end",
          "first_return_head_0",
          "first_return_head_1",
          "first_return_head_2",
          "first_return_head_3",
          "first_return_cut_0",
          "first_return_cut_1",
          "first_return_after_straddler_4"
      };
      foreach (need[k])
      if (!cov.exists(need[k])) fail($sformatf("case never reached: %s", need[k]));
    end
    $display("slot program: %0d end cases redirected", len_bins.size());
    if (len_bins.size() != EndCases)
      fail($sformatf("slot program: %0d of %0d end cases redirected", len_bins.size(), EndCases));
    if (errors == 0) begin
      $display("PASS tb_decode: %0d programs, %0d cycles, %0d flushes", delivered_prog, cycles,
               flushes);
      $finish;
    end else begin
      $display("FAIL tb_decode: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
