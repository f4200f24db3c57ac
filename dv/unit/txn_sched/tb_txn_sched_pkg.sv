// tb_txn_sched_pkg: stimulus knobs and random functions of the transaction scheduler unit test.
// The knobs steer the arbiter-side, bank-machine and data-buffer models of one test phase.
// Percentages are per cycle (insertion offers, drain toggles) or per bank and cycle (commands).
package tb_txn_sched_pkg;

  typedef struct packed {
    int rd_pct;  // a read is offered in a cycle
    int wr_pct;  // a write is offered in a cycle
    int full_pct;  // a write has every strobe set
    int hp_pct;  // a read is of class HIGH
    int cls3_pct;  // a read carries the unused class code 3
    int nrows;  // distinct rows per bank
    int ncols;  // distinct granule columns per row
    int max_ins;  // insertions of the phase (0: unlimited)
    int cmd_pct;  // the command model grants a requested command slot
    int ap_pct;  // a column command uses auto-precharge
    int idle_pre_pct;  // an open bank without candidate is precharged (per bank, per mille)
    int prea_pct;  // a PREA / REF / maintenance ACT to one rank (per mille per cycle)
    int stall_pct;  // a bank machine holds back in a cycle
    int fwd_rdy_pct;  // the data buffers take a forwarding request in a cycle
    int drain_pct;  // drain_req_i toggles (per mille per cycle)
    int rcd;  // ACT -> column, core cycles
    int rp;  // PRE -> ACT, core cycles
    int hold_cycles;  // command model paused at the phase start (cycles)
    int greedy;  // 1: grant every allowed column and row command at once
    int nids;  // AXI IDs used (0: any), so that sources repeat for grouping
    int max_wr;  // write insertions of the phase (0: unlimited)
    int split_cols;  // 1: reads use even and writes odd granule columns (no shared address)
    int col_hold;  // 1: no read column commands, write columns only up to wr_col_budget
    int wr_col_budget;  // write column commands allowed while col_hold is set
    int rr_banks;  // 1: the banks of bank_mask receive the requests in turn
    logic [63:0] bank_mask;  // banks that receive requests
  } knobs_t;

  function automatic int unsigned urange(input int unsigned lo, input int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(input int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic bit chance_pm(input int pm);
    return ($urandom % 1000) < pm;
  endfunction

endpackage : tb_txn_sched_pkg
