// Latch-based clock gate wrapper with a test enable.
module cfe_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

  // LATCH AND GATE
  // The enable is latched while the clock is low so a change in the high phase
  // cannot clip the gated pulse. Synthesis maps this to the platform's ICG cell.
  logic en_latched;

  always_latch begin
    if (!clk_i) begin
      en_latched = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & en_latched;

endmodule
