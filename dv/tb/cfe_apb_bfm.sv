// APB4 master model for the patch port, with patch staging and commit tasks.
module cfe_apb_bfm
  import cfe_pkg::*;
#(
    parameter type req_t  = cfe_apb_req_t,
    parameter type resp_t = cfe_apb_resp_t
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    output req_t  req_o,
    input  resp_t resp_i
);

  // REGISTER MAP
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h004;
  localparam logic [ApbAddrW-1:0] RegCommit = 12'h008;
  localparam logic [ApbAddrW-1:0] RegRamAddr = 12'h010;
  localparam logic [ApbAddrW-1:0] RegRamDataLo = 12'h014;
  localparam logic [ApbAddrW-1:0] RegRamDataHi = 12'h018;  // write steps RAM_ADDR
  localparam logic [ApbAddrW-1:0] RegCamBase = 12'h100;
  localparam logic [ApbAddrW-1:0] RegEncBase = 12'h200;
  localparam int unsigned CamStride = 8;
  localparam int unsigned EncStride = 16;
  localparam int unsigned EntryValidBit = 31;
  localparam int unsigned CamTargetLsb = 16;
  localparam int unsigned StatusPendingBit = 0;

  localparam int unsigned CamEntries = 32;
  localparam logic [2:0] ProtSecure = 3'b001;  // privileged, secure, data
  localparam logic [3:0] StrbAll = 4'hf;
  localparam int unsigned ReadyTimeout = 1000;

  // COUNTERS
  int unsigned write_count = 0;
  int unsigned read_count = 0;
  int unsigned error_count = 0;
  int unsigned aborted_count = 0;  // transfers cut short by reset

  initial req_o = '0;

  // Outputs change on the falling edge with blocking assignments, because NBAs from a
  // task that waits on the clock are not reliably ordered in Verilator.
  task automatic idle();
    req_o.psel    = 1'b0;
    req_o.penable = 1'b0;
  endtask

  // One transfer: setup phase, then access phase until PREADY. A reset during the
  // transfer drops PSEL and reports an error.
  task automatic apb_transfer(input logic write, input logic [ApbAddrW-1:0] addr,
                              input logic [31:0] wdata, input logic [3:0] strb,
                              input logic [2:0] prot, output logic [31:0] rdata, output logic err);
    int unsigned waited = 0;
    rdata = '0;
    err   = 1'b1;
    @(negedge clk_i);
    while (!rst_ni) @(negedge clk_i);

    req_o.psel    = 1'b1;
    req_o.penable = 1'b0;
    req_o.pwrite  = write;
    req_o.paddr   = addr;
    req_o.pwdata  = write ? wdata : '0;
    req_o.pstrb   = write ? strb : '0;
    req_o.pprot   = prot;
    @(negedge clk_i);
    req_o.penable = 1'b1;

    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        aborted_count++;
        idle();
        return;
      end
      if (resp_i.pready) break;
      waited++;
      if (waited == ReadyTimeout) begin
        $error("cfe_apb_bfm: no PREADY for %0d cycles at %h", ReadyTimeout, addr);
        idle();
        return;
      end
    end

    rdata = resp_i.prdata;
    err   = resp_i.pslverr;
    if (err) error_count++;
    if (write) write_count++;
    else read_count++;
    @(negedge clk_i);
    idle();
  endtask

  task automatic apb_write(input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strb, input logic [2:0] prot, output logic err);
    logic [31:0] unused_rdata;
    apb_transfer(1'b1, addr, data, strb, prot, unused_rdata, err);
  endtask

  task automatic apb_read(input logic [ApbAddrW-1:0] addr, output logic [31:0] data,
                          output logic err);
    apb_transfer(1'b0, addr, '0, '0, ProtSecure, data, err);
  endtask

  // PATCH STAGING
  // Patch RAM words from index first on, through RAM_ADDR and the data pair
  task automatic stage_ram(input int unsigned first, input logic [63:0] words[$], output logic err);
    logic step_err;
    apb_write(RegRamAddr, 32'(first), StrbAll, ProtSecure, err);
    foreach (words[i]) begin
      apb_write(RegRamDataLo, words[i][31:0], StrbAll, ProtSecure, step_err);
      err |= step_err;
      apb_write(RegRamDataHi, words[i][63:32], StrbAll, ProtSecure, step_err);
      err |= step_err;
    end
  endtask

  // Raw CAM_ADDR and CAM_MAP words, so detour fields pass through
  task automatic stage_cam(input int unsigned index, input logic [31:0] addr_word,
                           input logic [31:0] map_word, output logic err);
    logic [ApbAddrW-1:0] base = RegCamBase + ApbAddrW'(index * CamStride);
    logic step_err;
    apb_write(base, addr_word, StrbAll, ProtSecure, err);
    apb_write(base + 4, map_word, StrbAll, ProtSecure, step_err);
    err |= step_err;
  endtask

  // Plain substitution entry: ADDR with MASK maps to patch RAM word TARGET
  task automatic stage_cam_simple(input int unsigned index, input logic [UaddrW-1:0] addr,
                                  input logic [UaddrW-1:0] mask, input logic [8:0] target,
                                  output logic err);
    logic [31:0] addr_word = '0;
    logic [31:0] map_word = '0;
    addr_word[EntryValidBit] = 1'b1;
    addr_word[UaddrW-1:0] = addr;
    map_word[CamTargetLsb+:9] = target;
    map_word[UaddrW-1:0] = mask;
    stage_cam(index, addr_word, map_word, err);
  endtask

  task automatic stage_enc(input int unsigned index, input cfe_enc_match_t entry, output logic err);
    logic [ApbAddrW-1:0] base = RegEncBase + ApbAddrW'(index * EncStride);
    logic [31:0] entry_word = '0;
    logic step_err;
    entry_word[EntryValidBit] = entry.valid;
    entry_word[UaddrW-1:0] = entry.entry;
    apb_write(base, entry.value, StrbAll, ProtSecure, err);
    apb_write(base + 4, entry.mask, StrbAll, ProtSecure, step_err);
    err |= step_err;
    apb_write(base + 8, entry_word, StrbAll, ProtSecure, step_err);
    err |= step_err;
  endtask

  // Every CAM and encoding-match entry invalid, because after a swap the staging
  // copy holds the previous image
  task automatic clear_staging(output logic err);
    logic step_err;
    err = 1'b0;
    for (int unsigned i = 0; i < CamEntries; i++) begin
      apb_write(RegCamBase + ApbAddrW'(i * CamStride), '0, StrbAll, ProtSecure, step_err);
      err |= step_err;
    end
    for (int unsigned i = 0; i < EncMatchN; i++) begin
      apb_write(RegEncBase + ApbAddrW'(i * EncStride + 8), '0, StrbAll, ProtSecure, step_err);
      err |= step_err;
    end
  endtask

  // Image file, one entry a line, hexadecimal fields, "#" starts a comment:
  //   ram INDEX WORD
  //   cam INDEX CAM_ADDR CAM_MAP
  //   enc INDEX VALUE MASK ENC_ENTRY
  // Entries the file does not name are left invalid.
  task automatic stage_image(input string path, output logic err);
    int fd;
    string line;
    string kind;
    logic [63:0] field[4];
    logic [63:0] run[$];
    int unsigned run_first = 0;
    logic step_err;
    cfe_enc_match_t enc;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cfe_apb_bfm: cannot open patch image %s", path);
    end
    clear_staging(err);
    while ($fgets(
        line, fd
    ) != 0) begin
      kind = "";
      void'($sscanf(line, "%s", kind));
      if (kind.len() == 0 || kind[0] == "#") continue;
      if (kind == "ram" && $sscanf(line, "%s %h %h", kind, field[0], field[1]) == 3) begin
        if (run.size() != 0 && int'(field[0]) != run_first + run.size()) begin
          stage_ram(run_first, run, step_err);
          err |= step_err;
          run.delete();
        end
        if (run.size() == 0) run_first = int'(field[0]);
        run.push_back(field[1]);
      end else if (kind == "cam" && $sscanf(
              line, "%s %h %h %h", kind, field[0], field[1], field[2]
          ) == 4) begin
        stage_cam(int'(field[0]), field[1][31:0], field[2][31:0], step_err);
        err |= step_err;
      end else if (kind == "enc" && $sscanf(
              line, "%s %h %h %h %h", kind, field[0], field[1], field[2], field[3]
          ) == 5) begin
        enc.value = field[1][31:0];
        enc.mask  = field[2][31:0];
        enc.valid = field[3][EntryValidBit];
        enc.entry = field[3][UaddrW-1:0];
        stage_enc(int'(field[0]), enc, step_err);
        err |= step_err;
      end else begin
        $fatal(1, "cfe_apb_bfm: bad line in %s: %s", path, line);
      end
    end
    if (run.size() != 0) begin
      stage_ram(run_first, run, step_err);
      err |= step_err;
    end
    $fclose(fd);
  endtask

  task automatic commit(output logic err);
    apb_write(RegCommit, 32'd1, StrbAll, ProtSecure, err);
  endtask

  // Polls STATUS until the pending bit clears
  task automatic wait_commit_done(input int unsigned max_polls, output logic err);
    logic [31:0] status;
    for (int unsigned poll = 0; poll < max_polls; poll++) begin
      apb_read(RegStatus, status, err);
      if (err || !status[StatusPendingBit]) return;
    end
    err = 1'b1;
    $error("cfe_apb_bfm: commit still pending after %0d polls", max_polls);
  endtask

  // ASSERTIONS
`ifndef SYNTHESIS
  penable_after_setup_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_o.psel && !req_o.penable |=> req_o.psel && req_o.penable);

  pslverr_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_o.psel && req_o.penable && resp_i.pready |-> !$isunknown(
      resp_i.pslverr
  ));
`endif

endmodule
