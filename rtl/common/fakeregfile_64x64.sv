// Simulation model of the ASAP7 one-read one-write macro fakeregfile_64x64.
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  // A read of the row written in the same cycle returns the old contents.
  logic [63:0] mem_q[64];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      for (int unsigned bit_index = 0; bit_index < 64; bit_index++) begin
        if (wmask_in[bit_index]) begin
          mem_q[waddr_in][bit_index] <= wdata_in[bit_index];
        end
      end
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end
  end

endmodule
