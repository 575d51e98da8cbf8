// Microcode word format and the sequencer-to-patch-unit types.
package cfe_ucode_pkg;
  import cfe_pkg::*;

  // SIZES
  localparam int unsigned UwordW = 64;
  localparam int unsigned UcBanks = 4;
  localparam int unsigned UcBankW = 2;
  localparam int unsigned RomRowW = 9;  // 512 rows of 4 banks
  localparam int unsigned PatchIdxW = 9;  // 512 patch RAM words
  localparam int unsigned PatchRowW = 7;  // 128 rows of 4 banks
  localparam int unsigned DetourLenW = 2;  // detour length minus 1
  localparam int unsigned CopyW = 4;  // copies of one word, 1 to 8
  localparam int unsigned OffsetW = 5;  // register offset of a copy
  localparam int unsigned StepW = 2;

  // WORD FIELDS
  typedef enum logic [1:0] {
    SeqNext      = 2'd0,
    SeqJump      = 2'd1,
    SeqEnd       = 2'd2,
    SeqEndSerial = 2'd3
  } cfe_useq_kind_e;

  typedef enum logic [1:0] {
    CountOnce     = 2'd0,
    CountNf       = 2'd1,
    CountNr       = 2'd2,
    CountReserved = 2'd3
  } cfe_ucount_e;

  typedef enum logic [1:0] {
    ImmNone    = 2'd0,
    ImmWord    = 2'd1,
    ImmContext = 2'd2,  // context word value[1:0]
    ImmOffset  = 2'd3
  } cfe_uimm_e;

  typedef enum logic [1:0] {
    CtxInst   = 2'd0,
    CtxCause  = 2'd1,
    CtxTvalLo = 2'd2,
    CtxTvalHi = 2'd3
  } cfe_uctx_e;

  typedef enum logic [1:0] {
    FieldRd  = 2'd0,
    FieldRs1 = 2'd1,
    FieldRs2 = 2'd2,
    FieldRs3 = 2'd3
  } cfe_ufield_e;

  // Fixed register, or instruction field (code[1:0]) with the copy offset (code[2])
  typedef struct packed {
    cfe_rclass_e cls;
    logic        field;
    logic [5:0]  code;
  } cfe_usel_t;

  typedef struct packed {
    cfe_rclass_e cls;
    logic        offset;
    cfe_ufield_e field;
  } cfe_usel_field_t;

  typedef struct packed {
    cfe_unit_e         unit;
    cfe_op_t           op;
    cfe_usel_t         rd;
    cfe_usel_t         rs1;
    cfe_usel_t         rs2;
    cfe_usel_field_t   rs3;
    cfe_useq_kind_e    seq;
    cfe_ucount_e       count;
    logic [StepW-1:0]  step;
    cfe_uimm_e         imm;
    logic [UaddrW-1:0] value;  // jump target or immediate
  } cfe_uword_t;

  // PATCH CAM
  typedef struct packed {
    logic                  valid;
    logic                  detour;
    logic [DetourLenW-1:0] length;
    logic [UaddrW-1:0]     ret;
    logic [UaddrW-1:0]     addr;
    logic [PatchIdxW-1:0]  target;
    logic [UaddrW-1:0]     mask;
  } cfe_cam_entry_t;

  // Lookup result for one bank address
  typedef struct packed {
    logic                  hit;
    logic [PatchIdxW-1:0]  index;
    logic                  detour;  // hit on the entry's exact address with a detour
    logic [DetourLenW-1:0] length;
    logic [UaddrW-1:0]     ret;
  } cfe_cam_result_t;

endpackage
