// Reduced micro-op contents for the proof harnesses.
package cfe_fv_pkg;
  import cfe_pkg::*;

  typedef struct packed {
    logic                       placeholder;
    logic                       last;
    logic                       serialize;
    logic                       fault;
    logic [$clog2(CfeSmallCfg.ftq_entries)-1:0] ftq_idx;
    logic [3:0]                 tag;
  } uop_bits_t;

  function automatic cfe_uop_t uop_of(uop_bits_t bits);
    cfe_uop_t uop;
    uop         = '0;
    uop.unit    = bits.placeholder ? UnitUcode : UnitAlu;
    uop.last    = bits.last;
    uop.first   = 1'b1;
    uop.serialize = bits.serialize;
    uop.fault   = bits.fault ? FaultInstPage : FaultNone;
    uop.ftq_idx = FtqIdxW'(bits.ftq_idx);
    uop.imm     = 32'(bits.tag);
    return uop;
  endfunction
endpackage
