// Reset check of the gate-level netlist from an unknown start.
`timescale 1ps / 1ps
module cfe_gate_xstart;

  // Port widths come from the netlist, and the AXI field widths from the package,
  // because Icarus cannot read the package itself.
  parameter int unsigned BootAddrW = 1;
  parameter int unsigned CsrW = 1;
  parameter int unsigned RedirectW = 1;
  parameter int unsigned CommitW = 1;
  parameter int unsigned UopW = 1;
  parameter int unsigned AxiReqW = 1;
  parameter int unsigned AxiRespW = 1;
  parameter int unsigned PtwReqW = 1;
  parameter int unsigned PtwRespW = 1;
  parameter int unsigned ApbReqW = 1;
  parameter int unsigned ApbRespW = 1;
  parameter int unsigned EventsW = 1;
  parameter int unsigned DeliverW = 0;
  parameter int unsigned AxiIdW = 0;
  parameter int unsigned AxiDataW = 0;
  parameter int unsigned PaW = 0;
  parameter int unsigned ResetCycles = 8;
  parameter int unsigned CheckCycles = 200;

  localparam int unsigned ClockHalf = 1563;
  localparam logic [31:0] Nop = 32'h0000_0013;
  localparam int unsigned ReadDelay = 6;

  // AR fields below the id, from prot up to len
  localparam int unsigned ArLenLsb = 3 + 4 + 2 + 3;
  localparam int unsigned ArIdLsb = ArLenLsb + 8 + PaW;

  logic                        clk;
  logic                        rst_n;
  logic                        inputs_known;
  logic        [BootAddrW-1:0] boot_addr;
  logic        [     CsrW-1:0] csr;
  logic        [RedirectW-1:0] redirect;
  logic        [  CommitW-1:0] commit;
  logic        [     UopW-1:0] uop;
  logic        [  AxiReqW-1:0] axi_req;
  logic        [ AxiRespW-1:0] axi_resp;
  logic        [  PtwReqW-1:0] ptw_req;
  logic        [ PtwRespW-1:0] ptw_resp;
  logic        [  ApbReqW-1:0] apb_req;
  logic        [ ApbRespW-1:0] apb_resp;
  logic        [  EventsW-1:0] events;

  // AXI responder state
  logic                        ar_ready;
  logic                        r_valid;
  logic                        r_last;
  logic        [   AxiIdW-1:0] r_id;
  logic        [          7:0] beats_left;
  int unsigned                 wait_left;
  bit                          busy;

  // CLOCK
  initial clk = 1'b0;
  always #(ClockHalf) clk = ~clk;

  // DESIGN
  cfe_ifu_small u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .test_en_i  (inputs_known ? 1'b0 : 1'bx),
      .boot_addr_i(boot_addr),
      .csr_i      (csr),
      .redirect_i (redirect),
      .commit_i   (commit),
      .uop_o      (uop),
      .uop_ready_i(inputs_known ? 1'b1 : 1'bx),
      .axi_req_o  (axi_req),
      .axi_resp_i (axi_resp),
      .ptw_req_o  (ptw_req),
      .ptw_resp_i (ptw_resp),
      .apb_req_i  (apb_req),
      .apb_resp_o (apb_resp),
      .events_o   (events)
  );

  // IDLE INPUTS
  // Every input but the clock and reset is X for the first half of reset.
  always_comb begin
    boot_addr = inputs_known ? BootAddrW'(48'h8000_0000) : 'x;
    csr = inputs_known ? '0 : 'x;
    redirect = inputs_known ? '0 : 'x;
    commit = inputs_known ? '0 : 'x;
    ptw_resp = inputs_known ? '0 : 'x;
    apb_req = inputs_known ? '0 : 'x;
    axi_resp = 'x;
    if (inputs_known) begin
      axi_resp = '0;
      axi_resp[AxiRespW-1] = ar_ready;
      axi_resp[AxiRespW-2] = r_valid;
      axi_resp[AxiRespW-3-:AxiIdW] = r_id;
      for (int word = 0; word < AxiDataW / 32; word++) begin
        axi_resp[3+32*word+:32] = Nop;
      end
      axi_resp[0] = r_last;
    end
  end

  // AXI RESPONDER
  // One read at a time, answered with NOPs after a short delay.
  assign ar_ready = !busy;
  assign r_last   = (beats_left == 8'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      r_valid <= 1'b0;
      r_id <= '0;
      beats_left <= '0;
      wait_left <= 0;
    end else if (!busy) begin
      if (axi_req[AxiReqW-1] === 1'b1) begin
        busy <= 1'b1;
        r_id <= axi_req[ArIdLsb+:AxiIdW];
        beats_left <= axi_req[ArLenLsb+:8];
        wait_left <= ReadDelay;
      end
    end else if (!r_valid) begin
      if (wait_left == 0) r_valid <= 1'b1;
      else wait_left <= wait_left - 1;
    end else if (axi_req[0] === 1'b1) begin
      if (r_last) begin
        busy <= 1'b0;
        r_valid <= 1'b0;
      end else begin
        beats_left <= beats_left - 8'd1;
      end
    end
  end

  // CONTROL OUTPUTS
  int unsigned cycle;
  string       phase;
  int unsigned failures;
  int unsigned uops_valid;

  task automatic check_known(string name, logic [UopW-1:0] value, int unsigned width);
    string bits;
    if ((^value) !== 1'bx) return;
    failures++;
    bits = "";
    for (int index = width - 1; index >= 0; index--) begin
      if (value[index] === 1'bx || value[index] === 1'bz) bits = {bits, $sformatf(" %0d", index)};
    end
    if (failures <= 20)
      $display("[xstart] %s, cycle %0d: %s unknown in bits%s", phase, cycle, name, bits);
  endtask

  task automatic check_outputs();
    check_known("uop_o.valid", UopW'(uop[UopW-1-:DeliverW]), DeliverW);
    check_known("axi_req_o.ar_valid", UopW'(axi_req[AxiReqW-1]), 1);
    check_known("axi_req_o.r_ready", UopW'(axi_req[0]), 1);
    check_known("ptw_req_o.req_valid", UopW'(ptw_req[PtwReqW-1]), 1);
    check_known("apb_resp_o.pready", UopW'(apb_resp[ApbRespW-1]), 1);
    check_known("apb_resp_o.pslverr", UopW'(apb_resp[0]), 1);
    check_known("events_o", UopW'(events), EventsW);
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    inputs_known = 1'b0;
    failures = 0;
    uops_valid = 0;
    if (DeliverW == 0 || AxiIdW == 0 || AxiDataW == 0 || PaW == 0 || UopW % DeliverW != 0) begin
      $display("FAIL widths not given (DeliverW %0d, AxiIdW %0d, AxiDataW %0d, PaW %0d, UopW %0d)",
               DeliverW, AxiIdW, AxiDataW, PaW, UopW);
      $finish(1);
    end

    // Reset, inputs known from its second half
    phase = "in reset";
    for (cycle = 0; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      if (cycle == ResetCycles / 2) inputs_known = 1'b1;
    end
    check_outputs();
    rst_n = 1'b1;

    phase = "after reset";
    for (cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      check_outputs();
      if ((^uop[UopW-1-:DeliverW]) !== 1'bx && uop[UopW-1-:DeliverW] != '0) uops_valid++;
    end

    $display(
        "[xstart] %0d reset cycles, %0d cycles checked, %0d with micro-ops out, %0d unknown outputs",
        ResetCycles, CheckCycles, uops_valid, failures);
    if (failures != 0) begin
      $display("FAIL control outputs unknown after reset");
      $finish(1);
    end
    $display("PASS xstart");
    $finish(0);
  end

endmodule
