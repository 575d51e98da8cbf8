  // STEPS
  // Inputs change just after the edge and handshakes are read before the next one.
  int    errors;
  int    step_count;
  string scene;

  assign dec_idle = !dec_valid;

  task automatic idle_inputs();
    redirect  = '0;
    flush     = '0;
    uc_valid  = 1'b0;
    uc_group  = '0;
    dec_valid = 1'b0;
    dec_group = '0;
    seq_valid = 1'b0;
    seq_group = '0;
  endtask

  task automatic finish_step();
    @(posedge clk_i);
    #1;
    step_count++;
    idle_inputs();
  endtask

  // MICRO-OPS
  // imm holds the instruction number and the micro-op number, as in the random test.
  // Window and Entry are the including bench's own.
  function automatic cfe_uop_t window_uop(int id, int u, int slot);
    cfe_uop_t m;
    m         = '0;
    m.unit    = UnitAlu;
    m.imm     = {id[23:0], 8'(u)};
    m.pc      = Window + VaW'(2 * slot);
    m.ftq_idx = Entry;
    m.slot    = SlotW'(slot);
    m.first   = 1'b1;
    m.last    = 1'b1;
    return m;
  endfunction

  // RENAME SIDE
  // Every micro-op that reaches rename is kept in order for the scene's compare.
  logic [    31:0] seen_imm   [$];
  logic [GenW-1:0] seen_gen   [$];
  int              boundaries;

  always @(negedge clk_i) begin
    if (rst_n && uop_ready && !redirect.valid) begin
      for (int k = 0; k < DeliverW; k++) begin
        if (uop.valid[k]) begin
          seen_imm.push_back(uop.uop[k].imm);
          seen_gen.push_back(uop.uop[k].gen);
        end
      end
    end
    if (rst_n && commit_boundary) begin
      boundaries++;
    end
  end

  // Reset, then settle steps with rename ready or stalled
  task automatic reset_queue(logic build, logic ready, int settle);
    idle_inputs();
    rst_n          = 1'b0;
    fe_build       = build;
    uc_idle        = 1'b1;
    seq_idle       = 1'b1;
    commit_pending = 1'b0;
    uop_ready      = ready;
    p2_done        = '1;
    repeat (2) @(posedge clk_i);
    #1 rst_n = 1'b1;
    // Mode taken once the stream side is found empty
    repeat (settle) finish_step();
    seen_imm.delete();
    seen_gen.delete();
    boundaries = 0;
    step_count = 0;
  endtask

  // MAIN
  task automatic start_test();
    done_o     = 1'b0;
    errors     = 0;
    errors_o   = 0;
    step_count = 0;
    boundaries = 0;
    scene      = "reset";
    rst_n      = 1'b0;
    idle_inputs();
    wait (start_i);
  endtask

  task automatic end_test(string name, int scenes);
    $display("%s test: %0d scenes, errors %0d", name, scenes, errors);
    errors_o = errors;
    done_o   = 1'b1;
  endtask
