// Fetch target queue entry, entry rewrite and queue age helpers.
package cfe_ftq_pkg;
  import cfe_pkg::*;
  import cfe_pred_pkg::*;

  typedef struct packed {
    logic [VaW-1:0]                pc;
    logic [SlotW-1:0]              end_slot;
    logic                          taken;
    logic                          taken_rvc;
    cfe_br_e                       taken_kind;
    logic [PushMax-1:0]            cond_valid;
    logic [PushMax-1:0][SlotW-1:0] cond_slot;
    logic                          corrected;
    logic                          mispredict;
    logic                          no_branch;
    logic [SlotW-1:0]              no_branch_slot;
    logic                          exit_override;
    logic [SlotW-1:0]              exit_slot;
  } cfe_ftq_entry_t;

  // A winning redirect that rewrites one entry
  typedef struct packed {
    logic               valid;
    logic [FtqIdxW-1:0] idx;
    logic [SlotW-1:0]   slot;
    logic               rvc;
    cfe_br_e            kind;
    logic               taken;
    logic [VaW-1:0]     target;
    logic               resume;      // fence.i, sfence.vma or resume: continue at target
    logic               mispredict;
    logic               no_branch;
    logic               keep;        // decode already holds the block up to the slot
    logic               straddler;   // decode holds only the straddler of the entry before
    logic               cut_ret;     // missed return cut from the head, fetched again
  } cfe_ftq_rewrite_t;

  // Distance of an entry from the oldest one in a queue of n entries
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [FtqIdxW-1:0] ftq_age(logic [FtqIdxW-1:0] idx, logic [FtqIdxW-1:0] base,
                                                 int unsigned n);
    return idx - base + ((idx >= base) ? '0 : FtqIdxW'(n));
  endfunction

  function automatic logic ftq_held(logic [FtqIdxW-1:0] idx, logic [FtqIdxW:0] count,
                                    logic [FtqIdxW-1:0] base, int unsigned n);
    return (idx < FtqIdxW'(n)) && ({1'b0, ftq_age(idx, base, n)} < count);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
