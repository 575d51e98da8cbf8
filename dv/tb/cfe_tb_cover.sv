// Cover points of the test plan, bound into the fetch unit top.
module cfe_tb_cover
  import cfe_pkg::*;
#(
    parameter cfe_cfg_t Cfg = CfeDefaultCfg
) (
    input logic           clk_i,
    input logic           rst_ni,
    input cfe_redirect_t  redirect_i,
    input cfe_uop_group_t uop_o,
    input logic           uop_ready_i,
    input cfe_ptw_req_t   ptw_req_o,
    input cfe_ptw_resp_t  ptw_resp_i,
    input cfe_apb_req_t   apb_req_i,
    input cfe_apb_resp_t  apb_resp_o,
    input cfe_axi_resp_t  axi_resp_i,
    input cfe_events_t    events_o,
    input logic           uc_fill_valid,
    input logic           seq_idle,
    input logic           commit_pending,
    input logic           patch_swap,
    input cfe_enc_match_t [EncMatchN-1:0] enc_match,
    input logic [$clog2(Cfg.uop_queue_entries):0] uq_wr_ptr,  // queue pointers with the wrap bit
    input logic [$clog2(Cfg.uop_queue_entries):0] uq_rd_ptr,
    input logic           ftq_empty,
    input logic           mshr_all_busy,
    input logic           train_valid,
    input cfe_br_e        train_kind        // kind of the trained block's taken transfer
);

  localparam logic [ApbAddrW-1:0] OffCommit = 12'h008;
  localparam int unsigned NestWindow = 256;  // cycles between the two return mispredicts

  // QUEUE LEVEL
  logic [$clog2(Cfg.uop_queue_entries):0] uq_used;
  logic                                   uq_full;
  logic                                   uq_empty;

  assign uq_used  = uq_wr_ptr - uq_rd_ptr;
  assign uq_full  = (uq_used == ($clog2(Cfg.uop_queue_entries) + 1)'(Cfg.uop_queue_entries));
  assign uq_empty = (uq_used == '0);

  // PIPELINE STATES
  logic stream;
  logic build;
  logic seq_busy;
  logic fill_busy;

  assign stream    = events_o.uq.stream_mode;
  assign build     = !events_o.uq.stream_mode;
  assign seq_busy  = !seq_idle;
  assign fill_busy = uc_fill_valid || events_o.uc.fill;

  // REDIRECT KINDS
  logic mispredict;
  logic exception;
  logic fence_i;
  logic sfence;
  logic resume;

  assign mispredict = redirect_i.valid && (redirect_i.kind == RedirMispredict);
  assign exception  = redirect_i.valid && (redirect_i.kind == RedirException);
  assign fence_i    = redirect_i.valid && (redirect_i.kind == RedirFenceI);
  assign sfence     = redirect_i.valid && (redirect_i.kind == RedirSfenceVma);
  assign resume     = redirect_i.valid && (redirect_i.kind == RedirResume);

  // DELIVERED FAULTS
  logic [DeliverW-1:0] taken;
  logic                fault_access;
  logic                fault_page;
  logic                fault_illegal;
  logic                fault_access_upper;
  logic                fault_page_upper;
  logic                straddler_page_end;

  always_comb begin
    fault_access       = 1'b0;
    fault_page         = 1'b0;
    fault_illegal      = 1'b0;
    fault_access_upper = 1'b0;
    fault_page_upper   = 1'b0;
    straddler_page_end = 1'b0;
    for (int unsigned k = 0; k < DeliverW; k++) begin
      taken[k] = uop_o.valid[k] && uop_ready_i;
      if (taken[k]) begin
        fault_access |= (uop_o.uop[k].fault == FaultInstAccess) && !uop_o.uop[k].fault_upper;
        fault_page |= (uop_o.uop[k].fault == FaultInstPage) && !uop_o.uop[k].fault_upper;
        fault_illegal |= (uop_o.uop[k].fault == FaultIllegal);
        fault_access_upper |= (uop_o.uop[k].fault == FaultInstAccess) && uop_o.uop[k].fault_upper;
        fault_page_upper |= (uop_o.uop[k].fault == FaultInstPage) && uop_o.uop[k].fault_upper;
        straddler_page_end |= !uop_o.uop[k].rvc && (uop_o.uop[k].pc[11:1] == '1)
            && (uop_o.uop[k].fault == FaultNone) && (last_walk_vpn_q == uop_o.uop[k].pc[VaW-1:12] + 1'b1);
      end
    end
  end

  // Page of the last walk, for the straddler whose upper half missed the ITLB
  logic [VpnW-1:0] last_walk_vpn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_walk_vpn_q <= '0;
    end else if (ptw_req_o.req_valid && ptw_resp_i.req_ready) begin
      last_walk_vpn_q <= ptw_req_o.vpn;
    end
  end

  // CORNER CASES
  logic enc_active;
  logic commit_write;
  logic uc_hit_seen_q;  // micro-op cache hit since the last fence.i
  logic uc_hit_before_swap_q;  // micro-op cache hit before the last swap with a match entry
  logic patched_from_uc;
  logic ras_deep_q;
  logic [15:0] call_depth_q;
  logic [$clog2(NestWindow+1)-1:0] since_ret_miss_q;
  logic ret_mispredict;

  assign commit_write = apb_req_i.psel && apb_req_i.penable && apb_resp_o.pready
      && !apb_resp_o.pslverr && apb_req_i.pwrite
      && (apb_req_i.paddr == OffCommit) && apb_req_i.pwdata[0];
  assign ret_mispredict = mispredict && (redirect_i.br_kind == BrRet);

  always_comb begin
    enc_active = 1'b0;
    for (int unsigned e = 0; e < EncMatchN; e++) begin
      enc_active |= enc_match[e].valid;
    end
  end

  always_comb begin
    patched_from_uc = 1'b0;
    for (int unsigned k = 0; k < DeliverW; k++) begin
      patched_from_uc |= taken[k] && uop_o.uop[k].from_patch && !uop_o.uop[k].from_rom;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uc_hit_seen_q        <= 1'b0;
      uc_hit_before_swap_q <= 1'b0;
      ras_deep_q           <= 1'b0;
      call_depth_q         <= '0;
      since_ret_miss_q     <= '1;
    end else begin
      if (fence_i) begin
        uc_hit_seen_q <= 1'b0;
      end else if (events_o.uc.hit) begin
        uc_hit_seen_q <= 1'b1;
      end
      if (patch_swap) begin
        uc_hit_before_swap_q <= uc_hit_seen_q;
      end
      if (train_valid && (train_kind == BrCall)) begin
        call_depth_q <= call_depth_q + 1'b1;
      end else if (train_valid && (train_kind == BrRet) && (call_depth_q != '0)) begin
        call_depth_q <= call_depth_q - 1'b1;
      end
      if (call_depth_q > 16'(Cfg.ras_entries)) begin
        ras_deep_q <= 1'b1;
      end
      if (ret_mispredict) begin
        since_ret_miss_q <= '0;
      end else if (since_ret_miss_q != '1) begin
        since_ret_miss_q <= since_ret_miss_q + 1'b1;
      end
    end
  end

  // COVER POINTS
`define CFE_COVER(name, expr) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (expr));

  `CFE_COVER(c_mispredict_stream, mispredict && stream)
  `CFE_COVER(c_mispredict_build, mispredict && build)
  `CFE_COVER(c_mispredict_seq, mispredict && seq_busy)
  `CFE_COVER(c_mispredict_commit, mispredict && commit_pending)
  `CFE_COVER(c_mispredict_fill, mispredict && fill_busy)
  `CFE_COVER(c_exception_stream, exception && stream)
  `CFE_COVER(c_exception_build, exception && build)
  `CFE_COVER(c_exception_seq, exception && seq_busy)
  `CFE_COVER(c_exception_commit, exception && commit_pending)
  `CFE_COVER(c_exception_fill, exception && fill_busy)
  `CFE_COVER(c_fence_i_stream, fence_i && stream)
  `CFE_COVER(c_fence_i_build, fence_i && build)
  `CFE_COVER(c_fence_i_seq, fence_i && seq_busy)
  `CFE_COVER(c_fence_i_commit, fence_i && commit_pending)
  `CFE_COVER(c_fence_i_fill, fence_i && fill_busy)
  `CFE_COVER(c_sfence_stream, sfence && stream)
  `CFE_COVER(c_sfence_build, sfence && build)
  `CFE_COVER(c_sfence_seq, sfence && seq_busy)
  `CFE_COVER(c_sfence_commit, sfence && commit_pending)
  `CFE_COVER(c_sfence_fill, sfence && fill_busy)
  `CFE_COVER(c_resume_stream, resume && stream)
  `CFE_COVER(c_resume_build, resume && build)
  `CFE_COVER(c_resume_seq, resume && seq_busy)
  `CFE_COVER(c_resume_commit, resume && commit_pending)
  `CFE_COVER(c_resume_fill, resume && fill_busy)

  `CFE_COVER(c_uq_full, uq_full)
  `CFE_COVER(c_uq_empty, uq_empty)
  `CFE_COVER(c_ftq_full, events_o.pred.ftq_full)
  `CFE_COVER(c_ftq_empty, ftq_empty)
  `CFE_COVER(c_mshr_all_busy, mshr_all_busy)

  `CFE_COVER(c_fault_access, fault_access)
  `CFE_COVER(c_fault_page, fault_page)
  `CFE_COVER(c_fault_illegal, fault_illegal)
  `CFE_COVER(c_fault_access_upper, fault_access_upper)
  `CFE_COVER(c_fault_page_upper, fault_page_upper)
  `CFE_COVER(c_walk_page_fault, ptw_resp_i.resp_valid && ptw_resp_i.page_fault)
  `CFE_COVER(c_walk_access_fault, ptw_resp_i.resp_valid && ptw_resp_i.access_fault)
  `CFE_COVER(c_bus_error, axi_resp_i.r_valid && axi_resp_i.r.resp[1])

  `CFE_COVER(c_straddler_itlb_miss, straddler_page_end)
  `CFE_COVER(c_commit_midflight, commit_write && seq_busy)
  `CFE_COVER(c_fence_i_cached, fence_i && uc_hit_seen_q)
  `CFE_COVER(c_redirect_fill, redirect_i.valid && fill_busy)
  `CFE_COVER(c_back_inval_live, events_o.uc.back_inval)
  `CFE_COVER(c_ras_overflow_nested, ret_mispredict && ras_deep_q && (since_ret_miss_q < NestWindow))
  `CFE_COVER(c_enc_divert_cached, patched_from_uc && enc_active && uc_hit_before_swap_q)

`undef CFE_COVER

endmodule

`ifndef CFE_GATE
bind cfe_ifu_top cfe_tb_cover #(
    .Cfg(Cfg)
) u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .redirect_i   (redirect_i),
    .uop_o        (uop_o),
    .uop_ready_i  (uop_ready_i),
    .ptw_req_o    (ptw_req_o),
    .ptw_resp_i   (ptw_resp_i),
    .apb_req_i    (apb_req_i),
    .apb_resp_o   (apb_resp_o),
    .axi_resp_i   (axi_resp_i),
    .events_o     (events_o),
    .uc_fill_valid(uc_fill_valid),
    .seq_idle     (seq_idle),
    .commit_pending(commit_pending),
    .patch_swap   (patch_swap),
    .enc_match    (enc_match),
    .uq_wr_ptr    (u_uop_queue.state_q.wr_ptr),
    .uq_rd_ptr    (u_uop_queue.state_q.rd_ptr),
    .ftq_empty    (u_ftq.count == '0),
    .mshr_all_busy(!u_icache.mshr_free_valid),
    .train_valid  (pred_train.valid),
    .train_kind   (pred_train.blk.taken ? pred_train.blk.taken_kind : BrNone)
);
`endif
