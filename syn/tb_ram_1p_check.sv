// Random check of one macro-mapped one-port RAM against a plain array.
module tb_ram_1p_check #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64
) (
    input  logic        clk_i,
    output int unsigned errors_o
);

  logic                     en;
  logic                     we;
  logic [$clog2(Depth)-1:0] addr;
  logic [        Width-1:0] wdata;
  logic [        Width-1:0] rdata;
  logic [        Width-1:0] model                 [Depth];
  logic [        Width-1:0] expected;
  logic                     expected_valid = 1'b0;
  logic [        Depth-1:0] written = '0;

  initial errors_o = 0;

  cfe_ram_1p #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // STIMULUS
  always @(negedge clk_i) begin
    en   = ($urandom_range(3) != 0);
    addr = $clog2(Depth)'($urandom_range(Depth - 1));
    we   = ($urandom_range(2) == 0);
    for (int unsigned word = 0; word < (Width + 31) / 32; word++) begin
      wdata[word*32+:32] = $urandom();
    end
  end

  // CHECK
  always @(posedge clk_i) begin
    if (expected_valid && rdata !== expected) begin
      errors_o <= errors_o + 1;
    end
    // The output holds through writes and idle cycles.
    if (en && we) begin
      model[addr]   <= wdata;
      written[addr] <= 1'b1;
    end else if (en && written[addr]) begin
      expected       <= model[addr];
      expected_valid <= 1'b1;
    end else if (en) begin
      expected_valid <= 1'b0;
    end
  end

endmodule
