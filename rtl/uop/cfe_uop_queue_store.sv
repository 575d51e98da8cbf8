// Banked entry RAMs of the micro-op queue, with the rebuild of full micro-ops.
module cfe_uop_queue_store
  import cfe_pkg::*;
#(
    parameter int unsigned Rows = 8
) (
    input  logic                                   clk_i,
    input  logic                                   write_i,
    input  logic     [$clog2(DeliverW * Rows)-1:0] wr_idx_i,
    input  logic     [       $clog2(DeliverW)-1:0] wr_lane_i,  // lane written to entry wr_idx_i
    input  logic     [               DeliverW-1:0] wr_mask_i,
    input  cfe_uop_t [               DeliverW-1:0] wr_uop_i,
    input  logic                                   read_i,
    input  logic     [$clog2(DeliverW * Rows)-1:0] rd_idx_i,
    input  logic     [       $clog2(DeliverW)-1:0] rd_bank_i,  // first bank of the group read last
    output cfe_uop_t [               DeliverW-1:0] rd_uop_o
);

  // SIZES
  localparam int unsigned Banks = DeliverW;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned RowW = $clog2(Rows);

  typedef struct packed {
    cfe_uop_store_t uop;
    logic [VaW-1:1] pc;
    logic [VaW-1:0] target;
  } entry_t;

  // Row of bank b among eight consecutive entries from first on
  function automatic int unsigned row_from(int unsigned first, int unsigned bank);
    return (first / Banks) + ((bank < (first % Banks)) ? 1 : 0);
  endfunction

  // ENTRY BANKS
  // Bank b holds the entries whose index is b modulo 8, so the lanes of a write
  // or of a read meet eight different banks. A write that continues a group
  // written in part starts at lane wr_lane_i.
  entry_t [Banks-1:0]           bank_rdata;
  logic   [Banks-1:0]           bank_we;
  logic   [Banks-1:0][RowW-1:0] bank_wr_row;
  entry_t [Banks-1:0]           bank_wdata;
  logic   [Banks-1:0][RowW-1:0] bank_rd_row;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      logic [BankW-1:0] lane;
      lane                 = BankW'(b) - wr_idx_i[BankW-1:0] + wr_lane_i;
      bank_we[b]           = write_i && wr_mask_i[lane];
      bank_wr_row[b]       = RowW'(row_from(int'(wr_idx_i), b));
      bank_wdata[b].uop    = cfe_uop_pack(wr_uop_i[lane]);
      bank_wdata[b].pc     = wr_uop_i[lane].pc[VaW-1:1];
      bank_wdata[b].target = wr_uop_i[lane].pred_target;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      bank_rd_row[b] = RowW'(row_from(int'(rd_idx_i), b));
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    cfe_ram_1r1w #(
        .Depth     (Rows),
        .Width     ($bits(entry_t)),
        .WriteFirst(1'b1)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (read_i),
        .raddr_i(bank_rd_row[b]),
        .rdata_o(bank_rdata[b]),
        .we_i   (bank_we[b]),
        .waddr_i(bank_wr_row[b]),
        .wdata_i(bank_wdata[b])
    );
  end

  // READ AND REBUILD
  always_comb begin
    for (int unsigned k = 0; k < DeliverW; k++) begin
      entry_t entry;
      entry          = bank_rdata[rd_bank_i+BankW'(k)];
      rd_uop_o[k]    = cfe_uop_unpack(entry.uop, {entry.pc, 1'b0}, entry.target);
      rd_uop_o[k].pc = {entry.pc, 1'b0};
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Rows >= 2 && (Rows & (Rows - 1)) == 0)
    else $error("queue banks need a power of two of rows, two or more");
  end
`endif

endmodule
