// Micro-op cache coherence checks on back-invalidations and fill writes, shared by the proof and the top-level testbench.
module cfe_uc_store_props
  import cfe_pkg::*;
#(
    parameter cfe_cfg_t    Cfg    = CfeDefaultCfg,
    parameter int unsigned UpperW = 3  // line set bits a source record keeps
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic                                                 flash_i,
    input logic         [EpochW-1:0]                            epoch_i,
    input logic         [  EpochW:0]                            age_i,
    input cfe_binv_t                                            binv_i,
    input logic                                                 fill_valid_i,
    input cfe_uc_fill_t                                         fill_i,
    input logic                                                 append,     // group joins the assembling fill
    input logic                                                 asm_to_wr,  // assembled fill moves on to be written
    input logic                                                 w1_write,
    input logic         [Cfg.uc_sets-1:0][Cfg.uc_ways-1:0]      valid_q,
    input logic         [Cfg.uc_sets-1:0][Cfg.uc_ways-1:0][1:0] src_valid_q,
    input logic         [Cfg.uc_sets-1:0][Cfg.uc_ways-1:0][1:0][IcWayW-1:0] src_way_q,
    input logic         [Cfg.uc_sets-1:0][Cfg.uc_ways-1:0][1:0][UpperW-1:0] src_upper_q
);

  localparam int unsigned Sets = Cfg.uc_sets;
  localparam int unsigned Ways = Cfg.uc_ways;
  localparam int unsigned Steps = 2 ** EpochW;
  localparam int unsigned LowW = IcSetW - UpperW;

  typedef logic [EpochW:0] age_t;

  // EPOCH STEPS
  // The last 16 epoch steps, newest first. A window read n steps ago saw exactly the
  // steps in entries 0 to n-1, so those decide whether its line changed after the read.
  typedef struct packed {
    logic         flash;
    logic         binv;
    cfe_line_id_t line;
  } step_t;

  step_t [Steps-1:0] hist_q;
  step_t             step_now;
  logic              step;

  assign step = flash_i || binv_i.valid;
  assign step_now = '{flash: flash_i, binv: binv_i.valid, line: binv_i.line};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q <= '0;
    end else if (step) begin
      hist_q <= {hist_q[Steps-2:0], step_now};
    end
  end

  // FILLS IN THE BUFFER
  // Each fill is followed with its own source lines and the steps since its oldest
  // window was read. A fill is stale once a flash or a back-invalidation of one of
  // its lines follows a read, once the epoch may have come round, or when it names
  // more lines than a micro-op line can record.
  typedef struct packed {
    logic               stale;
    logic [1:0]         line_valid;
    cfe_line_id_t [1:0] line;
    age_t               age;
  } ghost_t;

  function automatic logic names(ghost_t fill, cfe_line_id_t line);
    return (fill.line_valid[0] && (fill.line[0] == line))
        || (fill.line_valid[1] && (fill.line[1] == line));
  endfunction

  function automatic age_t aged(age_t age, logic now);
    return (now && !age[EpochW]) ? age + 1'b1 : age;
  endfunction

  // Events of this cycle, after which the fill is kept
  function automatic ghost_t passed(ghost_t fill);
    ghost_t next;
    next = fill;
    if (flash_i || (binv_i.valid && names(fill, binv_i.line))) begin
      next.stale = 1'b1;
    end
    next.age = aged(fill.age, step);
    return next;
  endfunction

  // The read age of an arriving group follows from its epoch, because the front end
  // bounds it by age_i and a bound below 16 leaves no wrap.
  ghost_t              group;
  logic   [EpochW-1:0] read_steps;
  age_t                read_age;

  assign read_steps = epoch_i - fill_i.epoch;

  always_comb begin
    read_age = age_i[EpochW] ? age_t'(Steps) : {1'b0, read_steps};
    group = '0;
    group.line_valid = fill_i.line_valid;
    group.line = fill_i.line;
    group.age = read_age;
    group.stale = read_age[EpochW];
    for (int unsigned k = 0; k < Steps; k++) begin
      logic changed;
      changed = hist_q[k].flash || (hist_q[k].binv && names(group, hist_q[k].line));
      if (changed && (age_t'(k) < read_age)) begin
        group.stale = 1'b1;
      end
    end
  end

  function automatic ghost_t merged(ghost_t fill, ghost_t add);
    ghost_t next;
    next = fill;
    next.stale = fill.stale || add.stale;
    if (add.age > fill.age) begin
      next.age = add.age;
    end
    for (int unsigned j = 0; j < 2; j++) begin
      if (add.line_valid[j] && !names(next, add.line[j])) begin
        if (!next.line_valid[0]) begin
          next.line_valid[0] = 1'b1;
          next.line[0] = add.line[j];
        end else if (!next.line_valid[1]) begin
          next.line_valid[1] = 1'b1;
          next.line[1] = add.line[j];
        end else begin
          next.stale = 1'b1;
        end
      end
    end
    return next;
  endfunction

  ghost_t asm_q;
  ghost_t wr_q;
  ghost_t asm_d;

  always_comb begin
    asm_d = asm_q;
    if (fill_valid_i && fill_i.block_first && !append) begin
      asm_d = '0;
    end
    if (fill_valid_i && (append || fill_i.block_first)) begin
      asm_d = merged(asm_d, group);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_q <= '0;
      wr_q  <= '0;
    end else begin
      asm_q <= passed(asm_d);
      wr_q  <= asm_to_wr ? passed(asm_q) : passed(wr_q);
    end
  end

  logic wr_line_hit;
  logic stale_write;

  assign wr_line_hit = binv_i.valid && names(wr_q, binv_i.line);
  assign stale_write = w1_write && (wr_q.stale || wr_q.age[EpochW] || flash_i || wr_line_hit);

  // LINES LEFT AFTER A BACK-INVALIDATION
  cfe_binv_t binv_q;
  logic      binv_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      binv_q <= '0;
    end else begin
      binv_q <= binv_i;
    end
  end

  // A record keeps the way and the set bits above LowW. The set index gives the low
  // bits, one higher for the next line.
  function automatic cfe_line_id_t record_line(int unsigned s, int unsigned j,
                                               logic [IcWayW-1:0] way, logic [UpperW-1:0] upper);
    cfe_line_id_t line;
    logic [IcSetW-1:0] low;
    low = IcSetW'((s >> 1) + j) & IcSetW'((1 << LowW) - 1);
    line.way = way;
    line.set = (IcSetW'(upper) << LowW) | low;
    return line;
  endfunction

  always_comb begin
    binv_left = 1'b0;
    for (int unsigned s = 0; s < Sets; s++) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        for (int unsigned j = 0; j < 2; j++) begin
          if (binv_q.valid && valid_q[s][w] && src_valid_q[s][w][j]
              && (record_line(s, j, src_way_q[s][w][j], src_upper_q[s][w][j]) == binv_q.line)) begin
            binv_left = 1'b1;
          end
        end
      end
    end
  end

  // ASSERTIONS
  a_uc_binv_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !binv_left);

  a_uc_no_stale_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !stale_write);

endmodule

bind cfe_uc_store cfe_uc_store_props #(
    .Cfg   (Cfg),
    .UpperW(UpperW)
) u_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flash_i     (flash_i),
    .epoch_i     (epoch_i),
    .age_i       (age_i),
    .binv_i      (binv_i),
    .fill_valid_i(fill_valid_i),
    .fill_i      (fill_i),
    .append      (u_fill_buffer.append),
    .asm_to_wr   (u_fill_buffer.asm_to_wr),
    .w1_write    (w1_write),
    .valid_q     (valid_q),
    .src_valid_q (src_valid_q),
    .src_way_q   (src_way_q),
    .src_upper_q (src_upper_q)
);
