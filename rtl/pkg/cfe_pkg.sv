// Shared configuration, micro-op, fetch-block and port types of the fetch unit.
package cfe_pkg;

  // ADDRESS AND INDEX WIDTHS
  // Type widths are fixed at the full-size maxima; a reduced configuration uses fewer entries.
  localparam int unsigned XlenW = 64;
  localparam int unsigned VaW = 48;
  localparam int unsigned PaW = 48;
  localparam int unsigned FtqIdxW = 6;
  localparam int unsigned WinBytes = 32;
  localparam int unsigned WinSlots = 16;  // halfwords per window
  localparam int unsigned SlotW = 4;
  localparam int unsigned IcSetW = 8;
  localparam int unsigned IcWayW = 2;
  localparam int unsigned AsidW = 16;
  localparam int unsigned EpochW = 4;
  localparam int unsigned GenW = 8;
  localparam int unsigned UaddrW = 12;  // microcode address, ROM 0-2047 and patch RAM 2048-2559
  localparam int unsigned DeliverW = 8;  // micro-op lanes to rename
  localparam int unsigned SeqLanes = 4;
  localparam int unsigned DecodeW = 6;
  localparam int unsigned EncMatchN = 8;
  localparam int unsigned AxiIdW = 3;
  localparam int unsigned AxiDataW = 256;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned VpnW = VaW - 12;
  localparam int unsigned PpnW = PaW - 12;

  // CONFIGURATION
  typedef struct packed {
    int unsigned ubtb_entries;
    int unsigned btb_sets;
    int unsigned btb_ways;
    int unsigned bimodal_entries;
    int unsigned tage_tables;
    int unsigned tage_entries;
    int unsigned tage_max_hist;
    int unsigned ras_entries;
    int unsigned itt_entries;
    int unsigned ftq_entries;
    int unsigned ic_sets;
    int unsigned ic_ways;
    int unsigned mshr_entries;
    int unsigned itlb_entries;
    int unsigned uc_sets;
    int unsigned uc_ways;
    int unsigned uc_slots;
    int unsigned uc_group_ways;
    int unsigned rom_words;
    int unsigned patch_words;
    int unsigned patch_cam_entries;
    int unsigned uop_queue_entries;
    int unsigned sweep_cycles;
  } cfe_cfg_t;

  localparam cfe_cfg_t CfeDefaultCfg = '{
      ubtb_entries: 64,
      btb_sets: 1024,
      btb_ways: 4,
      bimodal_entries: 8192,
      tage_tables: 6,
      tage_entries: 1024,
      tage_max_hist: 256,
      ras_entries: 32,
      itt_entries: 512,
      ftq_entries: 48,
      ic_sets: 256,
      ic_ways: 4,
      mshr_entries: 8,
      itlb_entries: 48,
      uc_sets: 64,
      uc_ways: 8,
      uc_slots: 8,
      uc_group_ways: 3,
      rom_words: 2048,
      patch_words: 512,
      patch_cam_entries: 32,
      uop_queue_entries: 64,
      sweep_cycles: 1024
  };

  // Small sizes for proofs and layout trials
  localparam cfe_cfg_t CfeSmallCfg = '{
      ubtb_entries: 8,
      btb_sets: 64,
      btb_ways: 2,
      bimodal_entries: 512,
      tage_tables: 6,
      tage_entries: 64,
      tage_max_hist: 256,
      ras_entries: 8,
      itt_entries: 32,
      ftq_entries: 8,
      ic_sets: 16,
      ic_ways: 2,
      mshr_entries: 2,
      itlb_entries: 4,
      uc_sets: 64,
      uc_ways: 4,
      uc_slots: 8,
      uc_group_ways: 3,
      rom_words: 2048,
      patch_words: 512,
      patch_cam_entries: 4,
      uop_queue_entries: 16,
      sweep_cycles: 64
  };

  // CSR STATE
  typedef enum logic [1:0] {
    PrivU = 2'd0,
    PrivS = 2'd1,
    PrivM = 2'd3
  } cfe_priv_e;

  typedef enum logic [3:0] {
    SatpBare = 4'd0,
    SatpSv39 = 4'd8,
    SatpSv48 = 4'd9
  } cfe_satp_mode_e;

  typedef struct packed {
    cfe_priv_e        priv;
    cfe_satp_mode_e   satp_mode;
    logic [AsidW-1:0] asid;
  } cfe_csr_t;

  // MICRO-OP
  typedef enum logic [3:0] {
    UnitAlu    = 4'd0,
    UnitBranch = 4'd1,
    UnitMul    = 4'd2,
    UnitDiv    = 4'd3,
    UnitLoad   = 4'd4,
    UnitStore  = 4'd5,
    UnitAmo    = 4'd6,
    UnitFpu    = 4'd7,
    UnitFdiv   = 4'd8,
    UnitVec    = 4'd9,
    UnitVload  = 4'd10,
    UnitVstore = 4'd11,
    UnitCsr    = 4'd12,
    UnitSystem = 4'd13,
    UnitNone   = 4'd14,  // fault and illegal-instruction micro-ops
    UnitUcode  = 4'd15   // placeholder for a microcoded instruction, never delivered
  } cfe_unit_e;

  typedef enum logic [1:0] {
    RegNone = 2'd0,
    RegInt  = 2'd1,
    RegFp   = 2'd2,
    RegVec  = 2'd3
  } cfe_rclass_e;

  // Index 0-31 is architectural; 32-63 are microcode temporaries of the integer class
  typedef struct packed {
    cfe_rclass_e cls;
    logic [5:0]  idx;
  } cfe_reg_t;

  typedef enum logic [2:0] {
    FaultNone       = 3'd0,
    FaultInstAccess = 3'd1,
    FaultInstPage   = 3'd2,
    FaultIllegal    = 3'd3
  } cfe_fault_e;

  // The operation code is read together with the unit; the decode table lists every value
  typedef logic [7:0] cfe_op_t;

  // Branch unit operations that the micro-op cache reads back from its lines
  localparam cfe_op_t BrJal = 8'h08;
  localparam cfe_op_t BrJalr = 8'h09;

  typedef struct packed {
    cfe_unit_e unit;
    cfe_op_t op;
    cfe_reg_t rd;
    cfe_reg_t rs1;
    cfe_reg_t rs2;
    cfe_reg_t rs3;
    logic use_imm;
    logic [31:0] imm;
    logic [15:0] aux;
    logic [VaW-1:0] pc;
    logic rvc;  // 16-bit instruction
    logic [FtqIdxW-1:0] ftq_idx;
    logic [SlotW-1:0] slot;  // halfword of the instruction's start in its window
    logic first;
    logic last;
    logic fused;
    logic from_rom;
    logic from_patch;
    logic serialize;
    logic pred_taken;
    logic [VaW-1:0] pred_target;
    cfe_fault_e fault;
    logic fault_upper;  // fault on the second half of a straddler; the faulting address is pc + 2
    logic [GenW-1:0] gen;
  } cfe_uop_t;

  typedef struct packed {
    logic [DeliverW-1:0] valid;  // valid prefix
    cfe_uop_t [DeliverW-1:0] uop;
  } cfe_uop_group_t;

  // Micro-op as stored in the micro-op cache and the queue. The PC follows from the
  // window base and the slot, and the predicted target belongs to the fetch block.
  typedef struct packed {
    cfe_unit_e unit;
    cfe_op_t op;
    cfe_reg_t rd;
    cfe_reg_t rs1;
    cfe_reg_t rs2;
    cfe_reg_t rs3;
    logic use_imm;
    logic [31:0] imm;
    logic [15:0] aux;
    logic rvc;
    logic [FtqIdxW-1:0] ftq_idx;
    logic [SlotW-1:0] slot;
    logic first;
    logic last;
    logic fused;
    logic from_rom;
    logic from_patch;
    logic serialize;
    logic pred_taken;
    cfe_fault_e fault;
    logic fault_upper;
    logic [GenW-1:0] gen;
  } cfe_uop_store_t;

  function automatic cfe_uop_store_t cfe_uop_pack(cfe_uop_t uop);
    cfe_uop_store_t stored;
    stored.unit        = uop.unit;
    stored.op          = uop.op;
    stored.rd          = uop.rd;
    stored.rs1         = uop.rs1;
    stored.rs2         = uop.rs2;
    stored.rs3         = uop.rs3;
    stored.use_imm     = uop.use_imm;
    stored.imm         = uop.imm;
    stored.aux         = uop.aux;
    stored.rvc         = uop.rvc;
    stored.ftq_idx     = uop.ftq_idx;
    stored.slot        = uop.slot;
    stored.first       = uop.first;
    stored.last        = uop.last;
    stored.fused       = uop.fused;
    stored.from_rom    = uop.from_rom;
    stored.from_patch  = uop.from_patch;
    stored.serialize   = uop.serialize;
    stored.pred_taken  = uop.pred_taken;
    stored.fault       = uop.fault;
    stored.fault_upper = uop.fault_upper;
    stored.gen         = uop.gen;
    return stored;
  endfunction

  // Window base is the address of the instruction's 32-byte window
  function automatic cfe_uop_t cfe_uop_unpack(cfe_uop_store_t stored, logic [VaW-1:0] win_base,
                                              logic [VaW-1:0] pred_target);
    cfe_uop_t uop;
    uop.unit        = stored.unit;
    uop.op          = stored.op;
    uop.rd          = stored.rd;
    uop.rs1         = stored.rs1;
    uop.rs2         = stored.rs2;
    uop.rs3         = stored.rs3;
    uop.use_imm     = stored.use_imm;
    uop.imm         = stored.imm;
    uop.aux         = stored.aux;
    uop.pc          = {win_base[VaW-1:SlotW+1], stored.slot, 1'b0};
    uop.rvc         = stored.rvc;
    uop.ftq_idx     = stored.ftq_idx;
    uop.slot        = stored.slot;
    uop.first       = stored.first;
    uop.last        = stored.last;
    uop.fused       = stored.fused;
    uop.from_rom    = stored.from_rom;
    uop.from_patch  = stored.from_patch;
    uop.serialize   = stored.serialize;
    uop.pred_taken  = stored.pred_taken;
    uop.pred_target = pred_target;
    uop.fault       = stored.fault;
    uop.fault_upper = stored.fault_upper;
    uop.gen         = stored.gen;
    return uop;
  endfunction

  typedef struct packed {
    logic [SeqLanes-1:0] valid;  // valid prefix
    cfe_uop_t [SeqLanes-1:0] uop;
  } cfe_seq_group_t;

  // FETCH BLOCKS
  typedef enum logic [2:0] {
    BrNone  = 3'd0,
    BrCond  = 3'd1,
    BrJump  = 3'd2,  // direct jump without link
    BrCall  = 3'd3,  // direct or indirect jump that writes ra or t0
    BrRet   = 3'd4,
    BrIndir = 3'd5   // other indirect jump
  } cfe_br_e;

  typedef struct packed {
    logic [FtqIdxW-1:0] ftq_idx;
    logic [VaW-1:0]     pc;          // first byte to deliver, halfword aligned
    logic [SlotW-1:0]   end_slot;    // last halfword at which an instruction of the block can start
    logic               taken;
    logic               taken_rvc;
    cfe_br_e            taken_kind;
    logic [VaW-1:0]     target;
  } cfe_fetch_block_t;

  typedef struct packed {
    logic [IcSetW-1:0] set;
    logic [IcWayW-1:0] way;
  } cfe_line_id_t;

  // One 32-byte window from the instruction cache
  typedef struct packed {
    cfe_fetch_block_t    blk;
    logic                extra;      // sequential window fetched only for a straddler's second half
    logic [AxiDataW-1:0] data;
    cfe_fault_e          fault;
    cfe_line_id_t        line;
    logic                installed;  // bytes come from a line that is installed in the cache
    logic [EpochW-1:0]   epoch;
  } cfe_fetch_window_t;

  // REDIRECTS AND COMMIT
  typedef enum logic [2:0] {
    RedirMispredict = 3'd0,
    RedirException  = 3'd1,
    RedirFenceI     = 3'd2,
    RedirSfenceVma  = 3'd3,
    RedirResume     = 3'd4
  } cfe_redir_kind_e;

  typedef enum logic [3:0] {
    TrapInstMisaligned  = 4'd0,
    TrapInstAccess      = 4'd1,
    TrapIllegal         = 4'd2,
    TrapBreakpoint      = 4'd3,
    TrapLoadMisaligned  = 4'd4,
    TrapLoadAccess      = 4'd5,
    TrapStoreMisaligned = 4'd6,
    TrapStoreAccess     = 4'd7,
    TrapEcallU          = 4'd8,
    TrapEcallS          = 4'd9,
    TrapEcallM          = 4'd11,
    TrapInstPage        = 4'd12,
    TrapLoadPage        = 4'd13,
    TrapStorePage       = 4'd15
  } cfe_trap_e;

  typedef struct packed {
    logic               valid;
    cfe_redir_kind_e    kind;
    logic [FtqIdxW-1:0] ftq_idx;
    logic [SlotW-1:0]   slot;             // the redirecting instruction
    logic               rvc;
    cfe_br_e            br_kind;
    logic               taken;
    logic [VaW-1:0]     target;
    cfe_trap_e          trap;             // exception code, or interrupt code with trap_intr
    logic               trap_intr;
    cfe_priv_e          trap_priv;        // privilege the trap enters, after delegation
    logic [XlenW-1:0]   trap_value;       // written to xtval
    logic [VaW-1:0]     sfence_va;
    logic [AsidW-1:0]   sfence_asid;
    logic               sfence_all_va;
    logic               sfence_all_asid;
  } cfe_redirect_t;

  typedef struct packed {
    logic valid;
    logic [FtqIdxW-1:0] ftq_idx;  // youngest block whose instructions have all committed
  } cfe_commit_t;

  // Redirect raised by pre-decode, or by the micro-op cache in stream mode
  typedef enum logic [1:0] {
    PdMissedJump  = 2'd0,  // direct jump, call or return the prediction missed
    PdNoBranch    = 2'd1,  // predicted-taken slot holds no control transfer
    PdWrongEnd    = 2'd2,  // block predicted to end where no instruction ends
    PdFirstReturn = 2'd3  // missed return that starts a not-taken block, handed on
  } cfe_pd_kind_e;

  typedef struct packed {
    logic               valid;
    cfe_pd_kind_e       kind;
    logic [FtqIdxW-1:0] ftq_idx;
    logic [SlotW-1:0]   slot;     // instruction at which the block now ends
    logic               rvc;
    cfe_br_e            br_kind;
    logic               taken;
    logic [VaW-1:0]     target;
  } cfe_pd_redirect_t;

  // Branch slots found by pre-decode, written back into the FTQ entry for training
  typedef struct packed {
    logic                valid;
    logic [FtqIdxW-1:0]  ftq_idx;
    logic [WinSlots-1:0] cond_mask;   // conditional branches starting at each halfword
    logic [WinSlots-1:0] cond_rvc;    // the compressed ones among them
    logic [WinSlots-1:0] other_mask;  // other control transfers
  } cfe_slot_wb_t;

  // Fetch-side flush: every fetch-side unit drops all its work, and the FTQ rewinds
  // its fetch pointer to the delivery point. The queue keeps its contents except on
  // a back-end redirect.
  typedef enum logic [1:0] {
    FlushBackend  = 2'd0,
    FlushPatch    = 2'd1,
    FlushPredecode = 2'd2,
    FlushOverride = 2'd3
  } cfe_flush_src_e;

  typedef struct packed {
    logic           valid;
    cfe_flush_src_e src;
  } cfe_flush_t;

  // The youngest instruction written into the micro-op queue this cycle
  typedef struct packed {
    logic valid;
    logic [FtqIdxW-1:0] ftq_idx;
    logic [5:0] end_byte;  // end of the instruction relative to its window, 2 to 34
  } cfe_deliver_t;

  // PRE-DECODED INSTRUCTIONS
  typedef struct packed {
    logic [31:0]        inst;         // a 16-bit instruction sits in the low half
    logic [VaW-1:0]     pc;
    logic               rvc;
    logic [FtqIdxW-1:0] ftq_idx;
    logic [SlotW-1:0]   slot;
    cfe_fault_e         fault;
    logic               fault_upper;
    logic               pred_taken;
    logic [VaW-1:0]     pred_target;
    logic               block_first;
    logic               block_last;
    logic [1:0]         line_valid;
    cfe_line_id_t [1:0] line;
    logic               installed;
    logic [EpochW-1:0]  epoch;
  } cfe_inst_t;

  typedef struct packed {
    logic [DecodeW-1:0] valid;  // valid prefix
    cfe_inst_t [DecodeW-1:0] inst;
  } cfe_inst_group_t;

  // MICROCODE
  // Routine entry addresses in the ROM. A trap-entry routine starts at
  // UcTrapBase + 16 * trap class.
  localparam logic [UaddrW-1:0] UcVlseg = 12'h040;  // unit-stride segment load
  localparam logic [UaddrW-1:0] UcVlsseg = 12'h060;  // strided segment load
  localparam logic [UaddrW-1:0] UcVlxseg = 12'h080;  // indexed segment load
  localparam logic [UaddrW-1:0] UcVsseg = 12'h0a0;
  localparam logic [UaddrW-1:0] UcVssseg = 12'h0c0;
  localparam logic [UaddrW-1:0] UcVsxseg = 12'h0e0;
  localparam logic [UaddrW-1:0] UcVlr = 12'h100;  // whole-register load
  localparam logic [UaddrW-1:0] UcVsr = 12'h120;  // whole-register store
  localparam logic [UaddrW-1:0] UcVmvr = 12'h140;  // whole-register move
  localparam logic [UaddrW-1:0] UcMret = 12'h160;
  localparam logic [UaddrW-1:0] UcSret = 12'h180;
  localparam logic [UaddrW-1:0] UcFence = 12'h1a0;
  localparam logic [UaddrW-1:0] UcFenceI = 12'h1c0;
  localparam logic [UaddrW-1:0] UcSfenceVma = 12'h1e0;
  localparam logic [UaddrW-1:0] UcCsrSerial = 12'h200;  // serializing CSR write
  localparam logic [UaddrW-1:0] UcTrapBase = 12'h400;
  localparam logic [UaddrW-1:0] UcPatchBase = 12'h800;  // first patch RAM word

  // Start of a routine, from decode 1 or from the micro-op cache data stage
  typedef struct packed {
    logic [UaddrW-1:0]  entry;
    logic [31:0]        inst;     // 32-bit form of the instruction
    logic [VaW-1:0]     pc;
    logic               rvc;
    logic [FtqIdxW-1:0] ftq_idx;
    logic [SlotW-1:0]   slot;
  } cfe_seq_start_t;

  typedef struct packed {
    logic              valid;
    logic [31:0]       value;
    logic [31:0]       mask;
    logic [UaddrW-1:0] entry;
  } cfe_enc_match_t;

  // MICRO-OP CACHE FILL
  // One decode group of whole instructions from one fetch block, in program order.
  // A microcoded instruction travels as one UnitUcode placeholder lane.
  typedef struct packed {
    cfe_uop_group_t     group;
    logic [VaW-1:5]     window;
    logic [SlotW-1:0]   start_slot;   // start halfword of the group's first instruction
    logic               block_first;  // group holds the block's first instruction
    logic               block_last;   // group holds the block's last instruction
    logic [1:0]         line_valid;
    cfe_line_id_t [1:0] line;         // source lines, the second for a straddler
    logic               installed;
    logic [EpochW-1:0]  epoch;
    logic               cacheable;    // no fault, no wrong-path end
  } cfe_uc_fill_t;

  typedef struct packed {
    logic         valid;
    cfe_line_id_t line;
  } cfe_binv_t;

  // BUS STRUCTS (defaults for the top's type parameters)
  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [PaW-1:0]    addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
    logic [3:0]        cache;
    logic [2:0]        prot;
  } cfe_axi_ar_t;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiDataW-1:0] data;
    logic [1:0]          resp;
    logic                last;
  } cfe_axi_r_t;

  typedef struct packed {
    logic        ar_valid;
    cfe_axi_ar_t ar;
    logic        r_ready;
  } cfe_axi_req_t;

  typedef struct packed {
    logic       ar_ready;
    logic       r_valid;
    cfe_axi_r_t r;
  } cfe_axi_resp_t;

  localparam logic [1:0] AxiBurstWrap = 2'b10;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

  typedef enum logic [1:0] {
    Page4K = 2'd0,
    Page2M = 2'd1,
    Page1G = 2'd2
  } cfe_page_e;

  typedef struct packed {
    logic             req_valid;
    logic [VpnW-1:0]  vpn;
    logic [AsidW-1:0] asid;
    cfe_satp_mode_e   mode;
  } cfe_ptw_req_t;

  typedef struct packed {
    logic            req_ready;
    logic            resp_valid;
    logic [PpnW-1:0] ppn;
    cfe_page_e       size;
    logic [7:0]      perm;          // D A G U X W R V as in the leaf entry
    logic            page_fault;
    logic            access_fault;
  } cfe_ptw_resp_t;

  typedef struct packed {
    logic                psel;
    logic                penable;
    logic                pwrite;
    logic [ApbAddrW-1:0] paddr;
    logic [31:0]         pwdata;
    logic [3:0]          pstrb;
    logic [2:0]          pprot;
  } cfe_apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } cfe_apb_resp_t;

  // EVENTS
  typedef struct packed {
    logic overrides;
    logic ftq_full;
    logic pd_redirect;
    logic be_mispredict;
  } cfe_pred_events_t;

  typedef struct packed {
    logic [1:0] data_reads;      // data-way half reads this cycle
    logic       demand_miss;
    logic       prefetch;
    logic       itlb_miss;
    logic       way_mispredict;
  } cfe_ic_events_t;

  typedef struct packed {
    logic hit;
    logic miss;
    logic fill;
    logic back_inval;
  } cfe_uc_events_t;

  typedef struct packed {
    logic [3:0] from_uc;
    logic [3:0] from_decode;
    logic [3:0] from_seq;
    logic       stream_mode;
  } cfe_queue_events_t;

  typedef struct packed {
    logic patch_hit;
    logic commit;
  } cfe_seq_events_t;

  typedef struct packed {
    logic [3:0] uops_out;  // handed to rename
    logic [3:0] insts_out;  // instructions whose last micro-op was handed to rename
    cfe_pred_events_t  pred;
    cfe_ic_events_t    ic;
    cfe_uc_events_t    uc;
    cfe_queue_events_t uq;
    cfe_seq_events_t   seq;
  } cfe_events_t;

endpackage
