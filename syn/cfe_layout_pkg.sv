// Layout size of the fetch unit: full-size arrays with smaller flop structures.
package cfe_layout_pkg;
  import cfe_pkg::*;

  // The ITLB, the miss buffers and the ways take the small sizes, which keeps
  // the I-cache under the cell limit of a single layout while its tag and data
  // RAMs keep their full depth in macros.
  function automatic cfe_cfg_t layout_cfg();
    cfe_cfg_t cfg;
    cfg              = CfeDefaultCfg;
    cfg.itlb_entries = CfeSmallCfg.itlb_entries;
    cfg.mshr_entries = CfeSmallCfg.mshr_entries;
    cfg.ic_ways      = CfeSmallCfg.ic_ways;
    return cfg;
  endfunction

  localparam cfe_cfg_t CfeLayoutCfg = layout_cfg();
endpackage
