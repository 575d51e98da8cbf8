// Instruction TLB, fully associative in flops, with one page walk in flight.
module cfe_itlb
  import cfe_pkg::*;
#(
    parameter cfe_cfg_t Cfg        = CfeDefaultCfg,
    parameter type      ptw_req_t  = cfe_ptw_req_t,
    parameter type      ptw_resp_t = cfe_ptw_resp_t
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  cfe_csr_t                 csr_i,
    // verilator lint_off UNUSEDSIGNAL
    input  cfe_redirect_t            redirect_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     kill_i,
    input  logic                     lookup_valid_i,
    input  logic          [VpnW-1:0] lookup_vpn_i,
    output logic                     lookup_hit_o,
    output logic          [PpnW-1:0] lookup_ppn_o,
    output cfe_fault_e               lookup_fault_o,
    input  logic                     walk_valid_i,
    input  logic          [VpnW-1:0] walk_vpn_i,
    output logic                     walk_done_o,
    output cfe_fault_e               walk_fault_o,
    output logic                     walk_start_o,
    output ptw_req_t                 ptw_req_o,
    input  ptw_resp_t                ptw_resp_i
);

  localparam int unsigned Entries = Cfg.itlb_entries;
  localparam int unsigned EntryW = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned PageOffW = 12;
  localparam int unsigned LevelW = 9;  // VPN bits per page-table level

  // Leaf permission bits as in the page-table entry
  localparam int unsigned PermV = 0;
  localparam int unsigned PermX = 3;
  localparam int unsigned PermU = 4;
  localparam int unsigned PermG = 5;
  localparam int unsigned PermA = 6;

  typedef enum logic [1:0] {
    WalkIdle,
    WalkRequest,
    WalkWait
  } walk_state_e;

  typedef struct packed {
    logic [VpnW-1:0]  vpn;
    logic [AsidW-1:0] asid;
    logic             is_global;
    cfe_page_e        size;
    logic [PpnW-1:0]  ppn;
    logic [7:0]       perm;
  } entry_t;

  // ENTRY STATE
  logic           [Entries-1:0] valid_q;
  logic           [Entries-1:0] used_q;
  entry_t         [Entries-1:0] entry_q;

  // WALK STATE
  walk_state_e                  walk_state_q;
  logic                         walk_stale_q;
  logic           [   VpnW-1:0] walk_vpn_q;
  logic           [  AsidW-1:0] walk_asid_q;
  cfe_satp_mode_e               walk_mode_q;
  logic           [  AsidW-1:0] look_asid_q;  // translation state of the last lookup
  cfe_satp_mode_e               look_mode_q;

  logic                         bare;

  assign bare = (csr_i.priv == PrivM) || (csr_i.satp_mode == SatpBare);

  function automatic logic vpn_match(input logic [VpnW-1:0] a, input logic [VpnW-1:0] b,
                                     input cfe_page_e size);
    logic [VpnW-1:0] mask;
    mask = '1;
    if (size == Page2M) begin
      mask[LevelW-1:0] = '0;
    end else if (size == Page1G) begin
      mask[2*LevelW-1:0] = '0;
    end
    return ((a ^ b) & mask) == '0;
  endfunction

  // LOOKUP
  logic   [Entries-1:0] match;
  entry_t               hit_entry;
  logic   [   PpnW-1:0] hit_ppn;

  always_comb begin
    hit_entry = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      match[i] = valid_q[i] && vpn_match(lookup_vpn_i, entry_q[i].vpn, entry_q[i].size) &&
          (entry_q[i].is_global || (entry_q[i].asid == csr_i.asid));
      if (match[i]) begin
        hit_entry = hit_entry | entry_q[i];
      end
    end
  end

  always_comb begin
    hit_ppn = hit_entry.ppn;
    if (hit_entry.size == Page2M) begin
      hit_ppn[LevelW-1:0] = lookup_vpn_i[LevelW-1:0];
    end else if (hit_entry.size == Page1G) begin
      hit_ppn[2*LevelW-1:0] = lookup_vpn_i[2*LevelW-1:0];
    end
  end

  always_comb begin
    lookup_hit_o   = bare || (|match);
    lookup_ppn_o   = bare ? PpnW'(lookup_vpn_i) : hit_ppn;
    lookup_fault_o = FaultNone;
    if (!bare) begin
      if (!hit_entry.perm[PermV] || !hit_entry.perm[PermX] || !hit_entry.perm[PermA]) begin
        lookup_fault_o = FaultInstPage;
      end else if ((csr_i.priv == PrivU) != hit_entry.perm[PermU]) begin
        lookup_fault_o = FaultInstPage;
      end
    end
  end

  // WALK
  // A walk carries the satp mode and ASID of the lookup that missed. The back end
  // changes csr_i only ahead of a redirect, so once csr_i no longer matches, the
  // lookup gets no walk and the answer of a walk in flight is dropped as stale.
  logic look_current;
  logic walk_current;
  logic resp_take;
  logic resp_fault;
  logic install;

  assign look_current = !bare && (csr_i.satp_mode == look_mode_q) && (csr_i.asid == look_asid_q);
  assign walk_current = !bare && (csr_i.satp_mode == walk_mode_q) && (csr_i.asid == walk_asid_q);

  assign walk_start_o = walk_valid_i && (walk_state_q == WalkIdle) && !kill_i && look_current;
  assign resp_take = (walk_state_q == WalkWait) && ptw_resp_i.resp_valid;
  assign resp_fault = ptw_resp_i.page_fault || ptw_resp_i.access_fault;
  assign walk_done_o = resp_take && !walk_stale_q && !kill_i && walk_current;
  assign install = walk_done_o && !resp_fault;

  always_comb begin
    walk_fault_o = FaultNone;
    if (ptw_resp_i.access_fault) begin
      walk_fault_o = FaultInstAccess;
    end else if (ptw_resp_i.page_fault) begin
      walk_fault_o = FaultInstPage;
    end
  end

  always_comb begin
    ptw_req_o           = '0;
    ptw_req_o.req_valid = (walk_state_q == WalkRequest);
    ptw_req_o.vpn       = walk_vpn_q;
    ptw_req_o.asid      = walk_asid_q;
    ptw_req_o.mode      = walk_mode_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_state_q <= WalkIdle;
      walk_stale_q <= 1'b0;
    end else begin
      unique case (walk_state_q)
        WalkIdle: begin
          if (walk_start_o) begin
            walk_state_q <= WalkRequest;
            walk_stale_q <= 1'b0;
          end
        end
        WalkRequest: begin
          if (ptw_resp_i.req_ready) begin
            walk_state_q <= WalkWait;
          end
          if (kill_i || !walk_current) begin
            walk_stale_q <= 1'b1;
          end
        end
        WalkWait: begin
          if (resp_take) begin
            walk_state_q <= WalkIdle;
          end else if (kill_i || !walk_current) begin
            walk_stale_q <= 1'b1;
          end
        end
        default: walk_state_q <= WalkIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_i) begin
      look_asid_q <= csr_i.asid;
      look_mode_q <= csr_i.satp_mode;
    end
    if (walk_start_o) begin
      walk_vpn_q  <= walk_vpn_i;
      walk_asid_q <= look_asid_q;
      walk_mode_q <= look_mode_q;
    end
  end

  // REPLACEMENT
  // Bit pseudo-LRU: an entry's used bit is set on every hit and install, and
  // all other bits clear once every entry is used.
  // Hits are marked a cycle late from registered matches, because the lookup
  // valid arrives late through the request bypass. The victim may then ignore
  // the hit of the cycle before, which only weakens the LRU order.
  logic [Entries-1:0] touch;
  logic               looked_up_q;
  logic [Entries-1:0] match_q;
  logic [ EntryW-1:0] victim;
  logic               any_invalid;

  always_comb begin
    victim = '0;
    any_invalid = 1'b0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        victim = EntryW'(i);
        any_invalid = 1'b1;
      end
    end
    if (!any_invalid) begin
      for (int i = Entries - 1; i >= 0; i--) begin
        if (!used_q[i]) begin
          victim = EntryW'(i);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      looked_up_q <= 1'b0;
    end else begin
      looked_up_q <= lookup_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    match_q <= bare ? '0 : match;
  end

  always_comb begin
    touch = looked_up_q ? match_q : '0;
    if (install) begin
      touch[victim] = 1'b1;
    end
  end

  // SFENCE.VMA
  logic               sfence;
  logic [Entries-1:0] sfence_hit;

  assign sfence = redirect_i.valid && (redirect_i.kind == RedirSfenceVma);

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      sfence_hit[i] = (redirect_i.sfence_all_va || vpn_match(redirect_i.sfence_va[PageOffW+:VpnW],
                                                             entry_q[i].vpn, entry_q[i].size)) &&
          (redirect_i.sfence_all_asid ||
           (!entry_q[i].is_global && (entry_q[i].asid == redirect_i.sfence_asid)));
    end
  end

  // ENTRY UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      used_q  <= '0;
    end else begin
      if (sfence) begin
        valid_q <= valid_q & ~sfence_hit;
      end else if (install) begin
        valid_q[victim] <= 1'b1;
      end
      if (touch != '0) begin
        used_q <= ((used_q | touch) == '1) ? touch : (used_q | touch);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (install) begin
      entry_q[victim].vpn    <= walk_vpn_q;
      entry_q[victim].asid   <= walk_asid_q;
      entry_q[victim].is_global <= ptw_resp_i.perm[PermG];
      entry_q[victim].size   <= ptw_resp_i.size;
      entry_q[victim].ppn    <= ptw_resp_i.ppn;
      entry_q[victim].perm   <= ptw_resp_i.perm;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_walk_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ptw_req_o.req_valid && !ptw_resp_i.req_ready |=>
      ptw_req_o.req_valid && $stable(
      ptw_req_o.vpn
  ) && $stable(
      ptw_req_o.asid
  ));
  // A response with no walk waiting answers a request from before a reset
  a_unasked_response_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ptw_resp_i.resp_valid && walk_state_q != WalkWait |-> !walk_done_o && !install);
  a_no_start_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_start_o |-> walk_state_q == WalkIdle);
  a_one_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(match));
  a_walk_translated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ptw_req_o.req_valid |-> ptw_req_o.mode != SatpBare);
  a_install_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install |-> !bare && (csr_i.asid == walk_asid_q) && (csr_i.satp_mode == walk_mode_q));
`endif

endmodule
