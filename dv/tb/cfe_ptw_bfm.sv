// Page walker model: Sv39 and Sv48 walks over the shared testbench memory.
module cfe_ptw_bfm
  import cfe_pkg::*;
  import cfe_tb_mem_pkg::*;
#(
    parameter type req_t  = cfe_ptw_req_t,
    parameter type resp_t = cfe_ptw_resp_t
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  req_t  req_i,
    output resp_t resp_o
);

  localparam int unsigned PteBytes = 8;
  localparam int unsigned LevelBits = 9;
  localparam int unsigned PtePpnW = 44;
  localparam int unsigned MaxFaultRanges = 16;

  // PTE FIELDS
  localparam int unsigned PteV = 0;
  localparam int unsigned PteR = 1;
  localparam int unsigned PteW = 2;
  localparam int unsigned PteX = 3;

  // SETTINGS
  logic [PtePpnW-1:0] root_ppn = '0;  // satp.PPN
  int unsigned lat_min = 2;
  int unsigned lat_max = 12;
  int unsigned ready_stall_pct = 10;
  bit stale_after_reset = 1'b0;  // answer after reset a walk that the reset dropped

  // COUNTERS
  int unsigned walk_count = 0;
  int unsigned page_fault_count = 0;
  int unsigned access_fault_count = 0;
  int unsigned protocol_errors = 0;
  int unsigned stale_responses = 0;  // answers to walks from before a reset

  logic [63:0] fault_base[MaxFaultRanges];
  logic [63:0] fault_limit[MaxFaultRanges];
  int unsigned fault_ranges = 0;

  task automatic set_root(input logic [PtePpnW-1:0] ppn);
    root_ppn = ppn;
  endtask

  // Full satp value, as in the trace
  task automatic set_satp(input logic [63:0] satp);
    root_ppn = satp[PtePpnW-1:0];
  endtask

  task automatic set_latency(input int unsigned min_cycles, input int unsigned max_cycles);
    lat_min = min_cycles;
    lat_max = (max_cycles < min_cycles) ? min_cycles : max_cycles;
  endtask

  task automatic set_ready_stall(input int unsigned pct);
    ready_stall_pct = pct;
  endtask

  task automatic set_stale_after_reset(input bit on);
    stale_after_reset = on;
  endtask

  // Page-table reads in [base, limit] fail with an access fault
  task automatic add_access_fault_range(input logic [63:0] base, input logic [63:0] limit);
    if (fault_ranges == MaxFaultRanges) begin
      $fatal(1, "cfe_ptw_bfm: more than %0d fault ranges", MaxFaultRanges);
    end
    fault_base[fault_ranges]  = base;
    fault_limit[fault_ranges] = limit;
    fault_ranges++;
  endtask

  task automatic clear_access_fault_ranges();
    fault_ranges = 0;
  endtask

  initial begin
    logic [63:0] value;
    int unsigned number;
    if ($value$plusargs("ptw_root=%h", value)) root_ppn = value[PtePpnW-1:0];
    if ($value$plusargs("ptw_lat_min=%d", number)) lat_min = number;
    if ($value$plusargs("ptw_lat_max=%d", number)) lat_max = number;
    if ($value$plusargs("ptw_stall=%d", number)) ready_stall_pct = number;
    if (lat_max < lat_min) lat_max = lat_min;
  end

  // WALK
  typedef struct {
    logic [PpnW-1:0] ppn;
    cfe_page_e       size;
    logic [7:0]      perm;
    logic            page_fault;
    logic            access_fault;
  } walk_result_t;

  function automatic bit fault_range_hit(input logic [63:0] addr);
    for (int unsigned i = 0; i < fault_ranges; i++) begin
      if (addr >= fault_base[i] && addr <= fault_limit[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Reserved, PBMT and NAPOT bits must be zero. The A bit is left to the ITLB to check.
  function automatic walk_result_t walk(input logic [VpnW-1:0] vpn, input cfe_satp_mode_e mode);
    walk_result_t result = '{
        ppn: '0,
        size: Page4K,
        perm: '0,
        page_fault: 1'b0,
        access_fault: 1'b0
    };
    int levels = (mode == SatpSv48) ? 4 : 3;
    logic [63:0] table_addr = {8'd0, root_ppn, 12'd0};

    if (mode != SatpSv39 && mode != SatpSv48) begin
      protocol_errors++;
      $error("cfe_ptw_bfm: walk requested with satp mode %0d", mode);
      result.page_fault = 1'b1;
      return result;
    end
    if (mode == SatpSv39 && vpn[VpnW-1:27] != {(VpnW - 27) {vpn[26]}}) begin
      result.page_fault = 1'b1;
      return result;
    end

    for (int level = levels - 1; level >= 0; level--) begin
      logic [63:0] pte_addr = table_addr + 64'(vpn[LevelBits*level+:LevelBits]) * PteBytes;
      logic [63:0] pte;
      logic [PtePpnW-1:0] ppn;
      if (fault_range_hit(pte_addr)) begin
        result.access_fault = 1'b1;
        return result;
      end
      pte = mem_read64(pte_addr);
      ppn = pte[10+:PtePpnW];
      if (!pte[PteV] || (!pte[PteR] && pte[PteW]) || pte[63:54] != '0) begin
        result.page_fault = 1'b1;
        return result;
      end
      if (pte[PteR] || pte[PteX]) begin
        if (level > 2 || (ppn & ((44'(1) << (LevelBits * level)) - 1)) != '0) begin
          result.page_fault = 1'b1;
          return result;
        end
        if (ppn[PtePpnW-1:PpnW] != '0) begin
          result.access_fault = 1'b1;
          return result;
        end
        result.ppn  = ppn[PpnW-1:0];
        result.size = (level == 0) ? Page4K : (level == 1) ? Page2M : Page1G;
        result.perm = pte[7:0];
        return result;
      end
      if (level == 0) begin
        result.page_fault = 1'b1;
        return result;
      end
      table_addr = {8'd0, ppn, 12'd0};
    end
    result.page_fault = 1'b1;
    return result;
  endfunction

  // REQUEST AND RESPONSE
  // Walks answer in order, at most one per cycle.
  class walk_c;
    logic [VpnW-1:0] vpn;
    cfe_satp_mode_e mode;
    longint unsigned ready_cycle;
  endclass

  walk_c walks[$];

  longint unsigned cycle = 0;

  // Answer to a walk that the reset dropped, with the PPN moved to the next page of its
  // size, so that a design which installs it fetches the wrong bytes
  bit stale_armed = 1'b0;
  walk_result_t stale_result;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (stale_after_reset && !stale_armed && walks.size() != 0) begin
        stale_result = walk(walks[0].vpn, walks[0].mode);
        case (stale_result.size)
          Page2M:  stale_result.ppn = stale_result.ppn ^ PpnW'(1 << LevelBits);
          Page1G:  stale_result.ppn = stale_result.ppn ^ PpnW'(1 << (2 * LevelBits));
          default: stale_result.ppn = stale_result.ppn ^ PpnW'(1);
        endcase
        stale_armed = 1'b1;
      end
      walks.delete();
      cycle = 0;
      resp_o <= '0;
    end else begin
      walk_c        w;
      walk_result_t result;
      cycle++;

      // Fetch under a bare satp is untranslated, so such a state never walks
      if (req_i.req_valid && req_i.mode != SatpSv39 && req_i.mode != SatpSv48) begin
        protocol_errors++;
        $error("cfe_ptw_bfm: walk request for VPN %h with satp mode %0d and ASID %h at cycle %0d",
               req_i.vpn, req_i.mode, req_i.asid, cycle);
      end

      if (req_i.req_valid && resp_o.req_ready) begin
        if (walks.size() != 0) begin
          protocol_errors++;
          $error("cfe_ptw_bfm: second request while a walk is outstanding");
        end
        w = new();
        w.vpn = req_i.vpn;
        w.mode = req_i.mode;
        w.ready_cycle = cycle + longint'($urandom_range(lat_max, lat_min));
        walks.push_back(w);
      end

      resp_o.resp_valid <= 1'b0;
      if (walks.size() != 0 && walks[0].ready_cycle <= cycle) begin
        w = walks.pop_front();
        result = walk(w.vpn, w.mode);
        walk_count++;
        if (result.page_fault) page_fault_count++;
        if (result.access_fault) access_fault_count++;
        resp_o.resp_valid <= 1'b1;
        resp_o.ppn <= result.ppn;
        resp_o.size <= result.size;
        resp_o.perm <= result.perm;
        resp_o.page_fault <= result.page_fault;
        resp_o.access_fault <= result.access_fault;
      end

      resp_o.req_ready <= $urandom_range(99, 0) >= ready_stall_pct;
    end
  end

  // First cycle after reset: the stale answer, or REQ_READY high. A request is not taken
  // beside the stale answer, because the port has no request ID to tell the two apart.
  always @(posedge rst_ni) begin
    resp_o.req_ready <= !stale_armed;
    if (stale_armed) begin
      resp_o.resp_valid <= 1'b1;
      resp_o.ppn <= stale_result.ppn;
      resp_o.size <= stale_result.size;
      resp_o.perm <= stale_result.perm;
      resp_o.page_fault <= stale_result.page_fault;
      resp_o.access_fault <= stale_result.access_fault;
      stale_armed = 1'b0;
      stale_responses++;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  req_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.req_valid && !resp_o.req_ready |=>
                   req_i.req_valid && $stable(
      req_i.vpn
  ) && $stable(
      req_i.mode
  ))
  else begin
    protocol_errors++;
    $error("cfe_ptw_bfm: request changed or dropped while not ready");
  end

  req_valid_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_i.req_valid))
  else $error("cfe_ptw_bfm: request valid unknown");
`endif

endmodule
