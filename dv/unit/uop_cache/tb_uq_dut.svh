  // DUT PORTS
  logic                                    rst_n;
  cfe_redirect_t                           redirect;
  cfe_flush_t                              flush;
  logic              [Cfg.ftq_entries-1:0] p2_done;
  logic                                    fe_build;
  logic                                    uc_idle;
  logic                                    stream;
  logic                                    uc_valid;
  cfe_uop_group_t                          uc_group;
  logic                                    uc_ready;
  logic                                    dec_valid;
  cfe_uop_group_t                          dec_group;
  logic                                    dec_ready;
  logic                                    seq_valid;
  cfe_seq_group_t                          seq_group;
  logic                                    seq_ready;
  logic                                    seq_keep;
  logic                                    seq_idle;
  logic                                    dec_idle;
  logic                                    commit_pending;
  logic                                    commit_boundary;
  cfe_uop_group_t                          uop;
  logic                                    uop_ready;
  cfe_deliver_t                            deliver;
  logic                                    dec_clk_en;
  logic                                    ic_data_en;
  logic              [                3:0] uops_out;
  logic              [                3:0] insts_out;
  cfe_queue_events_t                       events;

  cfe_uop_queue #(
      .Cfg(Cfg)
  ) u_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .redirect_i       (redirect),
      .flush_i          (flush),
      .p2_done_i        (p2_done),
      .fe_build_i       (fe_build),
      .uc_idle_i        (uc_idle),
      .stream_o         (stream),
      .uc_valid_i       (uc_valid),
      .uc_group_i       (uc_group),
      .uc_ready_o       (uc_ready),
      .dec_valid_i      (dec_valid),
      .dec_group_i      (dec_group),
      .dec_ready_o      (dec_ready),
      .seq_valid_i      (seq_valid),
      .seq_group_i      (seq_group),
      .seq_ready_o      (seq_ready),
      .seq_keep_o       (seq_keep),
      .claim_offer_o    (),
      .claim_i          (1'b0),
      .seq_idle_i       (seq_idle),
      .dec_idle_i       (dec_idle),
      .commit_pending_i (commit_pending),
      .commit_boundary_o(commit_boundary),
      .uop_o            (uop),
      .uop_ready_i      (uop_ready),
      .deliver_o        (deliver),
      .dec_clk_en_o     (dec_clk_en),
      .ic_data_en_o     (ic_data_en),
      .uops_out_o       (uops_out),
      .insts_out_o      (insts_out),
      .events_o         (events)
  );
