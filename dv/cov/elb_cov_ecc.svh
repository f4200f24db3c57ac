// elb_cov_ecc: functional coverage of ECC read-modify-write, write-back and the patrol
// scrubber, sampled by the testbench top at the DUT's unit boundaries: every write granule
// inserted into the write pool (partial or full strobes), every read-modify-write merge (merged,
// or poisoned after an uncorrectable read: it must be written with the poison pattern), every
// corrected
// line and its fate (inserted into the write pool, dropped at the insertion for a newer write,
// not captured because the holder was busy), and the scrubber's pass wraps. Plain crosses only.
class elb_cov_ecc;
  bit full;
  int unsigned merge;  // 0 merged clean, 1 poisoned (uncorrectable read or slot parity error)
  int unsigned wb;  // 0 inserted, 1 dropped at insertion, 2 not captured (holder busy)
  int unsigned wraps;

  covergroup cg_rmw_wr;
    cp_full: coverpoint full {bins partial = {0}; bins full = {1};}
  endgroup

  covergroup cg_rmw_merge;
    cp_merge: coverpoint merge {bins merged = {0}; bins ue_in_rmw = {1};}
  endgroup

  covergroup cg_wb;
    cp_wb: coverpoint wb {bins inserted = {0}; bins dropped = {1}; bins not_captured = {2};}
  endgroup

  covergroup cg_scrub;
    cp_wrap: coverpoint wraps {bins first = {1}; bins more = {[2 : $]};}
  endgroup

  function new();
    cg_rmw_wr = new;
    cg_rmw_merge = new;
    cg_wb = new;
    cg_scrub = new;
    wraps = 0;
  endfunction

  function void sample_wr(bit f);
    full = f;
    cg_rmw_wr.sample();
  endfunction

  function void sample_merge(bit ue);
    merge = ue ? 1 : 0;
    cg_rmw_merge.sample();
  endfunction

  function void sample_wb(int unsigned what);
    wb = what;
    cg_wb.sample();
  endfunction

  function void sample_wrap();
    wraps++;
    cg_scrub.sample();
  endfunction
endclass
