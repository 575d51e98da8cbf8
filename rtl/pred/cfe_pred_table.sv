// Banked single-port predictor table with a small training write buffer and a reset sweep.
module cfe_pred_table #(
    parameter int unsigned             Depth     = 1024,
    parameter int unsigned             Width     = 64,
    parameter int unsigned             Banks     = 2,
    parameter int unsigned             BufDepth  = 3,
    parameter int unsigned             ForceFrom = 2,     // buffered writes that force the oldest
    parameter logic        [Width-1:0] SweepData = '0
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     sweep_i,
    // Banked tables sweep one row of every bank per cycle
    // verilator lint_off UNUSEDSIGNAL
    input  logic [$clog2(Depth)-1:0] sweep_addr_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     rd_req_i,      // a read is wanted this cycle
    input  logic                     rd_en_i,       // the read goes ahead (no stall anywhere)
    input  logic [$clog2(Depth)-1:0] rd_addr_i,
    output logic [        Width-1:0] rd_data_o,
    output logic                     rd_block_o,    // a forced write takes the bank this cycle
    input  logic                     read_first_i,  // no write is forced
    input  logic                     wr_valid_i,
    input  logic [$clog2(Depth)-1:0] wr_addr_i,
    input  logic [        Width-1:0] wr_data_i,
    output logic                     wr_room_o,     // the buffer has a free entry
    output logic                     wr_busy_o      // ForceFrom or more writes are buffered
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned RowW = AddrW - $clog2(Banks);
  localparam int unsigned BufPtrW = (BufDepth > 1) ? $clog2(BufDepth) : 1;
  localparam int unsigned BufCntW = $clog2(BufDepth + 1);

  typedef struct packed {
    logic [AddrW-1:0] addr;
    logic [Width-1:0] data;
  } write_t;

  function automatic logic [BankW-1:0] bank_of(logic [AddrW-1:0] addr);
    return (Banks > 1) ? BankW'(addr % Banks) : '0;
  endfunction

  function automatic logic [RowW-1:0] row_of(logic [AddrW-1:0] addr);
    return RowW'(addr >> $clog2(Banks));
  endfunction

  // WRITE BUFFER
  write_t               buf_q     [BufDepth];
  logic   [BufPtrW-1:0] head_q;
  logic   [BufPtrW-1:0] tail_q;
  logic   [BufCntW-1:0] count_q;
  logic                 buf_full;
  logic                 buf_force;
  logic                 buf_empty;
  write_t               head;
  logic                 drain;
  logic                 push;

  assign buf_full = (count_q == BufCntW'(BufDepth));
  assign buf_empty = (count_q == '0);
  assign head = buf_q[head_q];

  // A buffer that holds ForceFrom or more writes forces its oldest write onto
  // the port, so a read of that bank stalls the prediction pipeline for one
  // cycle. The entries above ForceFrom take the writes that arrive while no
  // write is forced.
  assign wr_busy_o = count_q >= BufCntW'(ForceFrom);
  assign buf_force = wr_busy_o && !read_first_i;
  assign rd_block_o = rd_req_i && buf_force && (bank_of(head.addr) == bank_of(rd_addr_i));
  assign wr_room_o = !buf_full;
  assign drain = !buf_empty && !sweep_i && (buf_force || !rd_en_i || (bank_of(
      head.addr
  ) != bank_of(
      rd_addr_i
  )));
  assign push = wr_valid_i && !sweep_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= (tail_q == BufPtrW'(BufDepth - 1)) ? '0 : tail_q + 1'b1;
      end
      if (drain) begin
        head_q <= (head_q == BufPtrW'(BufDepth - 1)) ? '0 : head_q + 1'b1;
      end
      count_q <= count_q + BufCntW'(push) - BufCntW'(drain);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      buf_q[tail_q] <= '{addr: wr_addr_i, data: wr_data_i};
    end
  end

  // BANKS
  logic [Banks-1:0][Width-1:0] bank_rdata;
  logic [BankW-1:0]            rd_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= '0;
    end else if (rd_en_i) begin
      rd_bank_q <= bank_of(rd_addr_i);
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic             bank_rd;
    logic             bank_wr;
    logic [ RowW-1:0] bank_addr;
    logic [Width-1:0] bank_wdata;

    assign bank_rd = rd_en_i && (bank_of(rd_addr_i) == BankW'(b)) && !sweep_i;
    assign bank_wr = sweep_i || (drain && (bank_of(head.addr) == BankW'(b)));

    always_comb begin
      bank_addr  = row_of(rd_addr_i);
      bank_wdata = head.data;
      if (sweep_i) begin
        bank_addr  = RowW'(sweep_addr_i);
        bank_wdata = SweepData;
      end else if (bank_wr) begin
        bank_addr = row_of(head.addr);
      end
    end

    cfe_ram_1p #(
        .Depth(Depth / Banks),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (bank_rd || bank_wr),
        .we_i   (bank_wr),
        .addr_i (bank_addr),
        .wdata_i(bank_wdata),
        .rdata_o(bank_rdata[b])
    );
  end

  assign rd_data_o = bank_rdata[rd_bank_q];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial assert (Depth % Banks == 0);
  initial assert (ForceFrom >= 1 && ForceFrom <= BufDepth);
  if (2 ** BufCntW - 1 > BufDepth) begin : g_count_bound
    a_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= BufCntW'(BufDepth));
  end
  a_force_drains :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_force && !sweep_i |-> drain);
  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && buf_full |-> drain);
  a_no_block_read_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_first_i |-> !rd_block_o);
  a_no_read_when_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_block_o |-> !rd_en_i);
  a_no_read_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_i |-> !rd_en_i);
`endif

endmodule
