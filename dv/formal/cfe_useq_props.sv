// Sequencer checks that a routine runs on one patch image, shared by the proof and the top-level testbench.
module cfe_useq_props
  import cfe_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input cfe_redirect_t             redirect_i,
    input cfe_flush_t                flush_i,
    input logic                      seq_valid_o,
    input cfe_seq_group_t            seq_group_o,
    input logic                      seq_ready_i,
    input logic                      keep_i,
    input logic                      idle_o,
    input logic           [GenW-1:0] gen_i,
    input logic                      commit_pending_i,
    input logic                      begin_start,
    input logic                      begin_trap,
    input logic                      run_q,
    input logic                      q1_valid_q,
    input logic                      q2_valid_q,
    input logic           [     1:0] carry_count_q
);

  // WORK IN THE STAGES
  // Any stage or the carry holding part of a routine. The generation must not step
  // from one cycle to the next while there is work, because the patch RAM and CAM
  // are read under the image of the cycle. A back-end redirect empties every stage.
  logic            work;
  logic            work_q;
  logic            redirect_q;
  logic [GenW-1:0] gen_q;

  assign work = run_q || q1_valid_q || q2_valid_q || (carry_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_q     <= 1'b0;
      redirect_q <= 1'b0;
      gen_q      <= '0;
    end else begin
      work_q     <= work;
      redirect_q <= redirect_i.valid;
      gen_q      <= gen_i;
    end
  end

  // GENERATION PER ROUTINE
  // Routine micro-ops as they leave for the queue, from first to last. A flush
  // that keeps the oldest routine lets its group leave.
  logic            take;
  logic            open_q;
  logic [GenW-1:0] open_gen_q;
  logic            open_d;
  logic [GenW-1:0] open_gen_d;
  logic            mixed;

  assign take = seq_valid_o && seq_ready_i && !redirect_i.valid && (!flush_i.valid || keep_i);

  always_comb begin
    open_d     = open_q;
    open_gen_d = open_gen_q;
    mixed      = 1'b0;
    for (int unsigned k = 0; k < SeqLanes; k++) begin
      if (take && seq_group_o.valid[k]) begin
        if (open_d && !seq_group_o.uop[k].first && (seq_group_o.uop[k].gen != open_gen_d)) begin
          mixed = 1'b1;
        end
        open_gen_d = seq_group_o.uop[k].gen;
        open_d     = !seq_group_o.uop[k].last;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q     <= 1'b0;
      open_gen_q <= '0;
    end else if (redirect_i.valid) begin
      open_q <= 1'b0;
    end else begin
      open_q     <= open_d;
      open_gen_q <= open_gen_d;
    end
  end

  // ASSERTIONS
  a_seq_no_begin_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(commit_pending_i && (begin_start || begin_trap)));

  a_seq_idle_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(idle_o && work));

  a_seq_one_image :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (gen_i == gen_q) || !work_q || redirect_q);

  a_seq_one_generation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mixed);

endmodule

`ifndef CFE_GATE
bind cfe_useq cfe_useq_props u_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .redirect_i      (redirect_i),
    .flush_i         (flush_i),
    .seq_valid_o     (seq_valid_o),
    .seq_group_o     (seq_group_o),
    .seq_ready_i     (seq_ready_i),
    .keep_i          (keep_i),
    .idle_o          (idle_o),
    .gen_i           (gen_i),
    .commit_pending_i(commit_pending_i),
    .begin_start     (begin_start),
    .begin_trap      (begin_trap),
    .run_q           (run_q),
    .q1_valid_q      (q1_valid_q),
    .q2_valid_q      (q2_valid_q),
    .carry_count_q   (carry_count_q)
);
`endif
