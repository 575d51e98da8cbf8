// Random check of the macro-mapped RAM wrappers against a plain array model.
module tb_ram_map;

  localparam int unsigned Cycles = 4000;

  logic clk = 1'b0;
  int unsigned errors = 0;

  always #5 clk = !clk;

  // ONE-PORT SHAPES
  // BTB bank, micro-op cache way, I-cache tag, predictor bank and a flop array
  tb_ram_1p_check #(
      .Depth(512),
      .Width(129)
  ) u_btb (
      .clk_i(clk),
      .errors_o()
  );
  tb_ram_1p_check #(
      .Depth(64),
      .Width(984)
  ) u_uop (
      .clk_i(clk),
      .errors_o()
  );
  tb_ram_1p_check #(
      .Depth(256),
      .Width(36)
  ) u_tag (
      .clk_i(clk),
      .errors_o()
  );
  tb_ram_1p_check #(
      .Depth(512),
      .Width(16)
  ) u_bim (
      .clk_i(clk),
      .errors_o()
  );
  tb_ram_1p_check #(
      .Depth(32),
      .Width(40)
  ) u_small (
      .clk_i(clk),
      .errors_o()
  );

  // ONE-READ ONE-WRITE SHAPES
  tb_ram_1r1w_check #(
      .Depth(48),
      .Width(277)
  ) u_ckpt (
      .clk_i(clk),
      .errors_o()
  );
  tb_ram_1r1w_check #(
      .Depth(48),
      .Width(52)
  ) u_ras (
      .clk_i(clk),
      .errors_o()
  );
  tb_ram_1r1w_check #(
      .Depth     (48),
      .Width     (277),
      .WriteFirst(1'b1)
  ) u_write_first (
      .clk_i(clk),
      .errors_o()
  );

  initial begin
    repeat (Cycles) @(posedge clk);
    #1;
    errors = u_btb.errors_o + u_uop.errors_o + u_tag.errors_o + u_bim.errors_o +
        u_small.errors_o + u_ckpt.errors_o + u_ras.errors_o + u_write_first.errors_o;
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL %0d mismatches", errors);
    end
    $finish;
  end

endmodule
