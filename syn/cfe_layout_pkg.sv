// Layout size of the fetch unit: full-size arrays with smaller flop structures.
package cfe_layout_pkg;
  import cfe_pkg::*;

  // Fields that set the depth of a RAM macro keep the full size, so the arrays
  // stay in macros, and fields that only size flop structures take the small one.
  function automatic cfe_cfg_t layout_cfg();
    cfe_cfg_t cfg;
    cfg              = CfeDefaultCfg;

    // I-cache
    cfg.itlb_entries = CfeSmallCfg.itlb_entries;
    cfg.mshr_entries = CfeSmallCfg.mshr_entries;
    cfg.ic_ways      = CfeSmallCfg.ic_ways;

    // Predictors and micro-op queue
    cfg.ftq_entries  = CfeSmallCfg.ftq_entries;
    cfg.ras_entries  = CfeSmallCfg.ras_entries;
    cfg.ubtb_entries = CfeSmallCfg.ubtb_entries;
    cfg.btb_ways     = CfeSmallCfg.btb_ways;

    // Micro-op cache
    cfg.uc_ways      = CfeSmallCfg.uc_ways;
    return cfg;
  endfunction

  localparam cfe_cfg_t CfeLayoutCfg = layout_cfg();
endpackage
