// Banked entry and block-record arrays of the micro-op queue, with the rebuild of full micro-ops.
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
    input  logic     [     $clog2(Entries)-1:0]                     rd_idx_i,
    output cfe_uop_t [            DeliverW-1:0]                     rd_uop_o,
    output logic     [            DeliverW-1:0][$clog2(Blocks)-1:0] rd_block_o
);

  // SIZES
  localparam int unsigned Banks = DeliverW;
  localparam int unsigned Rows = Entries / Banks;
  localparam int unsigned IdxW = $clog2(Entries);
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned LaneW = $clog2(DeliverW + 1);
  localparam int unsigned BlockW = $clog2(Blocks);
  localparam int unsigned BlockRows = Blocks / Banks;
  localparam int unsigned BlockRowW = (BlockRows > 1) ? $clog2(BlockRows) : 1;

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

  function automatic logic [RowW-1:0] row_of(logic [IdxW-1:0] entry);
    return (Rows > 1) ? RowW'(entry >> BankW) : '0;
  endfunction

  function automatic logic [BlockRowW-1:0] block_row_of(block_idx_t block);
    return (BlockRows > 1) ? BlockRowW'(block >> BankW) : '0;
  endfunction

  // ENTRY BANKS
  // Bank b holds the entries whose index is b modulo 8, so the lanes of a write
  // or of a read meet eight different banks.
  entry_t [Banks-1:0]           bank_rdata;
  logic   [Banks-1:0]           bank_we;
  logic   [Banks-1:0][RowW-1:0] bank_wr_row;
  entry_t [Banks-1:0]           bank_wdata;
  logic   [Banks-1:0][RowW-1:0] bank_rd_row;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      logic [BankW-1:0] lane;
      logic [ IdxW-1:0] entry;
      lane                = BankW'(b) - wr_idx_i[BankW-1:0];
      entry               = wr_idx_i + IdxW'(lane);
      bank_we[b]          = write_i && wr_mask_i[lane];
      bank_wr_row[b]      = row_of(entry);
      bank_wdata[b].uop   = cfe_uop_pack(wr_uop_i[lane]);
      bank_wdata[b].block = wr_block_i[lane];
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      logic [BankW-1:0] lane;
      logic [ IdxW-1:0] entry;
      lane           = BankW'(b) - rd_idx_i[BankW-1:0];
      entry          = rd_idx_i + IdxW'(lane);
      bank_rd_row[b] = row_of(entry);
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    entry_t mem_q[Rows];

    always_ff @(posedge clk_i) begin
      if (bank_we[b]) begin
        mem_q[bank_wr_row[b]] <= bank_wdata[b];
      end
    end

    assign bank_rdata[b] = mem_q[bank_rd_row[b]];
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
      logic       [BankW-1:0] offset;
      logic       [LaneW-1:0] seen;
      block_idx_t             block;
      offset           = BankW'(c) - block_wr_i[BankW-1:0];
      block            = block_wr_i + BlockW'(offset);
      record_we[c]     = write_i && (LaneW'(offset) < new_blocks_i);
      record_wr_row[c] = block_row_of(block);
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

  for (genvar c = 0; c < Banks; c++) begin : g_record
    block_t mem_q[BlockRows];

    always_ff @(posedge clk_i) begin
      if (record_we[c]) begin
        mem_q[record_wr_row[c]] <= record_wdata[c];
      end
    end

    assign record_rdata[c] = mem_q[record_rd_row[c]];
  end

  // READ AND REBUILD
  // The lanes of a group use at most eight records from that of lane 0 on, so
  // every record bank reads one row and each lane picks a bank.
  entry_t [DeliverW-1:0] rd_entry;

  always_comb begin
    block_idx_t first;
    for (int unsigned k = 0; k < DeliverW; k++) begin
      rd_entry[k]   = bank_rdata[BankW'(rd_idx_i[BankW-1:0]+BankW'(k))];
      rd_block_o[k] = rd_entry[k].block;
    end
    first = rd_entry[0].block;
    for (int unsigned c = 0; c < Banks; c++) begin
      logic       [BankW-1:0] offset;
      block_idx_t             block;
      offset           = BankW'(c) - first[BankW-1:0];
      block            = first + BlockW'(offset);
      record_rd_row[c] = block_row_of(block);
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < DeliverW; k++) begin
      block_t record;
      record = record_rdata[rd_entry[k].block[BankW-1:0]];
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
    assert ((Entries % Banks) == 0 && (Blocks % Banks) == 0)
    else $error("queue depth and record count must be multiples of %0d", Banks);
  end

  a_one_record_per_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> LaneW'($countones(
      wr_starts_i
  )) == new_blocks_i);
`endif

endmodule
