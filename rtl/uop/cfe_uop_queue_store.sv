// Banked entry and block-record RAMs of the micro-op queue, with the rebuild of full micro-ops.
module cfe_uop_queue_store
  import cfe_pkg::*;
#(
    parameter int unsigned Entries = 64,
    parameter int unsigned Blocks  = 16
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    write_i,
    input  logic     [     $clog2(Entries)-1:0]                     wr_idx_i,
    input  logic     [            DeliverW-1:0]                     wr_mask_i,
    input  logic     [            DeliverW-1:0]                     wr_starts_i,
    input  cfe_uop_t [            DeliverW-1:0]                     wr_uop_i,
    input  logic     [            DeliverW-1:0][$clog2(Blocks)-1:0] wr_block_i,
    input  logic                                                    wr_whole_pc_i,
    input  logic     [      $clog2(Blocks)-1:0]                     block_wr_i,
    input  logic     [$clog2(DeliverW + 1)-1:0]                     new_blocks_i,
    // bank of the head, the next head, and the record before each head
    input  logic     [    $clog2(DeliverW)-1:0]                     rd_bank_i,
    input  logic     [     $clog2(Entries)-1:0]                     rd_next_idx_i,
    input  logic     [      $clog2(Blocks)-1:0]                     done_block_i,
    input  logic     [      $clog2(Blocks)-1:0]                     done_next_i,
    output cfe_uop_t [            DeliverW-1:0]                     rd_uop_o,
    output logic     [            DeliverW-1:0][$clog2(Blocks)-1:0] rd_block_o
);

  // SIZES
  localparam int unsigned Banks = DeliverW;
  localparam int unsigned Rows = Entries / Banks;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned LaneW = $clog2(DeliverW + 1);
  localparam int unsigned BlockW = $clog2(Blocks);
  localparam int unsigned BlockRows = Blocks / Banks;
  localparam int unsigned BlockRowW = $clog2(BlockRows);

  typedef logic [BlockW-1:0] block_idx_t;

  typedef struct packed {
    cfe_uop_store_t uop;
    block_idx_t     block;
  } entry_t;

  // Sequencer records keep the whole PC, because a trap-entry routine carries the
  // trap PC with the slot of the instruction that the redirect named.
  typedef struct packed {
    logic           whole_pc;
    logic [VaW-2:0] pc;
    logic [VaW-1:0] target;
  } block_t;

  // Row of bank b among eight consecutive items from first on
  function automatic int unsigned row_from(int unsigned first, int unsigned bank);
    return (first / Banks) + ((bank < (first % Banks)) ? 1 : 0);
  endfunction

  // ENTRY BANKS
  // Bank b holds the entries whose index is b modulo 8, so the lanes of a write
  // or of a read meet eight different banks. The banks are read a cycle ahead at
  // the next head.
  entry_t [Banks-1:0]           bank_rdata;
  logic   [Banks-1:0]           bank_we;
  logic   [Banks-1:0][RowW-1:0] bank_wr_row;
  entry_t [Banks-1:0]           bank_wdata;
  logic   [Banks-1:0][RowW-1:0] bank_rd_row;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      logic [BankW-1:0] lane;
      lane                = BankW'(b) - wr_idx_i[BankW-1:0];
      bank_we[b]          = write_i && wr_mask_i[lane];
      bank_wr_row[b]      = RowW'(row_from(int'(wr_idx_i), b));
      bank_wdata[b].uop   = cfe_uop_pack(wr_uop_i[lane]);
      bank_wdata[b].block = wr_block_i[lane];
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      bank_rd_row[b] = RowW'(row_from(int'(rd_next_idx_i), b));
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    cfe_ram_1r1w #(
        .Depth     (Rows),
        .Width     ($bits(entry_t)),
        .WriteFirst(1'b1)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (1'b1),
        .raddr_i(bank_rd_row[b]),
        .rdata_o(bank_rdata[b]),
        .we_i   (bank_we[b]),
        .waddr_i(bank_wr_row[b]),
        .wdata_i(bank_wdata[b])
    );
  end

  // RECORD BANKS
  // New records of a write are numbered in lane order from block_wr_i on.
  block_t [Banks-1:0]                record_rdata;
  logic   [Banks-1:0]                record_we;
  logic   [Banks-1:0][BlockRowW-1:0] record_wr_row;
  block_t [Banks-1:0]                record_wdata;
  logic   [Banks-1:0][BlockRowW-1:0] record_rd_row;

  always_comb begin
    for (int unsigned c = 0; c < Banks; c++) begin
      logic [BankW-1:0] offset;
      logic [LaneW-1:0] seen;
      offset           = BankW'(c) - block_wr_i[BankW-1:0];
      record_we[c]     = write_i && (LaneW'(offset) < new_blocks_i);
      record_wr_row[c] = BlockRowW'(row_from(int'(block_wr_i), c));
      record_wdata[c]  = '0;
      seen             = '0;
      for (int unsigned k = 0; k < DeliverW; k++) begin
        seen = seen + LaneW'(wr_starts_i[k]);
        if (wr_starts_i[k] && (seen == LaneW'(offset) + 1'b1)) begin
          record_wdata[c].whole_pc = wr_whole_pc_i;
          record_wdata[c].pc       = wr_uop_i[k].pc[VaW-1:1];
          record_wdata[c].target   = wr_uop_i[k].pred_target;
        end
      end
    end
  end

  // The head entry uses the record before it or the one after, so a group needs
  // nine records at most. The eight after done_next_i are read from the banks, and
  // a copy of the record before the head is kept beside them.
  always_comb begin
    block_idx_t first;
    first = done_next_i + 1'b1;
    for (int unsigned c = 0; c < Banks; c++) begin
      record_rd_row[c] = BlockRowW'(row_from(int'(first), c));
    end
  end

  for (genvar c = 0; c < Banks; c++) begin : g_record
    cfe_ram_1r1w #(
        .Depth     (BlockRows),
        .Width     ($bits(block_t)),
        .WriteFirst(1'b1)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (1'b1),
        .raddr_i(record_rd_row[c]),
        .rdata_o(record_rdata[c]),
        .we_i   (record_we[c]),
        .waddr_i(record_wr_row[c]),
        .wdata_i(record_wdata[c])
    );
  end

  // RECORD BEFORE THE HEAD
  // A lane that goes on in this record is never predicted taken, because such a
  // lane always starts a record. Only the PC is kept. A record written in this
  // cycle is taken from the write data.
  logic             done_whole_pc_q;
  logic [  VaW-2:0] done_pc_q;
  logic [BankW-1:0] done_bank;
  logic             done_written;

  assign done_bank = done_next_i[BankW-1:0];
  assign done_written = record_we[done_bank]
      && (record_wr_row[done_bank] == BlockRowW'(done_next_i >> BankW));

  always_ff @(posedge clk_i) begin
    if (done_next_i != done_block_i) begin
      done_whole_pc_q <= done_written ? record_wdata[done_bank].whole_pc
          : record_rdata[done_bank].whole_pc;
      done_pc_q <= done_written ? record_wdata[done_bank].pc : record_rdata[done_bank].pc;
    end
  end

  // READ AND REBUILD
  entry_t [DeliverW-1:0] rd_entry;

  always_comb begin
    for (int unsigned k = 0; k < DeliverW; k++) begin
      rd_entry[k]   = bank_rdata[rd_bank_i+BankW'(k)];
      rd_block_o[k] = rd_entry[k].block;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < DeliverW; k++) begin
      block_t record;
      if (rd_entry[k].block == done_block_i) begin
        record          = '0;
        record.whole_pc = done_whole_pc_q;
        record.pc       = done_pc_q;
      end else begin
        record = record_rdata[rd_entry[k].block[BankW-1:0]];
      end
      rd_uop_o[k] = cfe_uop_unpack(rd_entry[k].uop, {record.pc, 1'b0},
                                   rd_entry[k].uop.pred_taken ? record.target : '0);
      if (record.whole_pc) begin
        rd_uop_o[k].pc = {record.pc, 1'b0};
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert ((Entries % Banks) == 0 && (Blocks % Banks) == 0 && Rows >= 2 && BlockRows >= 2)
    else $error("queue depth and record count must be multiples of %0d, two rows or more", Banks);
  end

  a_one_record_per_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> LaneW'($countones(
      wr_starts_i
  )) == new_blocks_i);
`endif

endmodule
