// elb_cov_ecc: functional coverage of ECC read-modify-write, write-back and the patrol
// scrubber, sampled by the testbench top at the DUT's unit boundaries: every write granule
// inserted into the write pool (partial or full strobes), every read-modify-write merge (old
// line clean, corrected or uncorrectable: the last must be written poisoned), every corrected
// line offered for write-back (written or dropped for a newer write), and the scrubber's pass
// wraps. Plain crosses only.
class elb_cov_ecc;
  bit full;
  int unsigned merge;  // 0 clean, 1 corrected, 2 uncorrectable
  bit wb_drop;
  bit wb_scrub;  // the corrected read came from the scrubber
  int unsigned wraps;

  covergroup cg_rmw_wr;
    cp_full: coverpoint full {bins partial = {0}; bins full = {1};}
  endgroup

  covergroup cg_rmw_merge;
    cp_merge: coverpoint merge {bins clean = {0}; bins corrected = {1}; bins ue_in_rmw = {2};}
  endgroup

  covergroup cg_wb;
    cp_drop: coverpoint wb_drop {bins written = {0}; bins dropped = {1};}
    cp_src: coverpoint wb_scrub {bins port = {0}; bins scrub = {1};}
    x_src_drop: cross cp_src, cp_drop;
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

  function void sample_merge(bit ce, bit ue);
    merge = ue ? 2 : (ce ? 1 : 0);
    cg_rmw_merge.sample();
  endfunction

  function void sample_wb(bit scrub, bit drop);
    wb_scrub = scrub;
    wb_drop  = drop;
    cg_wb.sample();
  endfunction

  function void sample_wrap();
    wraps++;
    cg_scrub.sample();
  endfunction
endclass
