// Unit testbench of the instruction cache at full size and at the small size.
module tb_icache;
  import cfe_pkg::*;

  bit          done_full;
  bit          done_small;
  int unsigned errors_full;
  int unsigned errors_small;
  int unsigned windows_full;
  int unsigned windows_small;

  tb_icache_env #(
      .Cfg (CfeDefaultCfg),
      .Name("full")
  ) u_full (
      .done_o   (done_full),
      .errors_o (errors_full),
      .windows_o(windows_full)
  );

  tb_icache_env #(
      .Cfg (CfeSmallCfg),
      .Name("small")
  ) u_small (
      .done_o   (done_small),
      .errors_o (errors_small),
      .windows_o(windows_small)
  );

  initial begin
    wait (done_full && done_small);
    if (errors_full == 0 && errors_small == 0) begin
      $display("PASS tb_icache: %0d windows checked (full %0d, small %0d)",
               windows_full + windows_small, windows_full, windows_small);
      $finish;
    end else begin
      $display("FAIL tb_icache: %0d errors", errors_full + errors_small);
      $fatal(1);
    end
  end

endmodule
