// Random check of one macro-mapped one-read one-write RAM against a plain array.
module tb_ram_1r1w_check #(
    parameter int unsigned Depth      = 64,
    parameter int unsigned Width      = 64,
    parameter bit          WriteFirst = 1'b0
) (
    input  logic        clk_i,
    output int unsigned errors_o
);

  logic                     re;
  logic                     we;
  logic [$clog2(Depth)-1:0] raddr;
  logic [$clog2(Depth)-1:0] waddr;
  logic [        Width-1:0] wdata;
  logic [        Width-1:0] rdata;
  logic [        Width-1:0] model                 [Depth];
  logic [        Width-1:0] expected;
  logic                     expected_valid = 1'b0;
  logic [        Depth-1:0] written = '0;

  initial errors_o = 0;

  cfe_ram_1r1w #(
      .Depth     (Depth),
      .Width     (Width),
      .WriteFirst(WriteFirst)
  ) u_dut (
      .clk_i  (clk_i),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata)
  );

  // STIMULUS
  always @(negedge clk_i) begin
    re    = ($urandom_range(2) != 0);
    we    = ($urandom_range(1) != 0);
    raddr = $clog2(Depth)'($urandom_range(Depth - 1));
    waddr = $clog2(Depth)'($urandom_range(Depth - 1));
    for (int unsigned word = 0; word < (Width + 31) / 32; word++) begin
      wdata[word*32+:32] = $urandom();
    end
  end

  // CHECK
  // A read of the row written in the same cycle returns the old contents, or the
  // new word with WriteFirst set.
  always @(posedge clk_i) begin
    if (expected_valid && rdata !== expected) begin
      errors_o <= errors_o + 1;
    end
    if (we) begin
      model[waddr]   <= wdata;
      written[waddr] <= 1'b1;
    end
    if (re && WriteFirst && we && (waddr == raddr)) begin
      expected       <= wdata;
      expected_valid <= 1'b1;
    end else if (re && written[raddr]) begin
      expected       <= model[raddr];
      expected_valid <= 1'b1;
    end else if (re) begin
      expected_valid <= 1'b0;
    end
  end

endmodule
