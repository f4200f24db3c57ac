// elb_test_row_hammer: activation counting against row hammer (doc/units/rhm.rst). Port 0
// hammers two aggressor rows of one bank (reads that alternate between the rows, at most two
// outstanding, so that the bank sees a row conflict at every read) while the other ports run
// random bursts in another window; three phases, each with a fresh counter clear:
// 1. victim refresh, blast radius 1, two interior rows of rank 0;
// 2. victim refresh, blast radius 2, rows 0, 1 and the last two rows of another bank (victims
//    clipped at the array's ends: rows -2, -1 and the two past the last do not exist, and a
//    victim row that wrapped around would be no victim of the phase's rows; rows 0 and the last
//    are victims of their neighbours);
// 3. extra REF, two interior rows of the last rank.
// A low threshold (32, 16 in REF mode) and a window of 4 tREFI make several triggers and window
// ends per phase. The device model checks every ACT against the guarantee and logs every
// activation without a column command (elb_test_rh_base::phase_check lists the checks); the
// scoreboard checks every beat, the timing checker every victim ACT and PRE (tRAS, tRP, tRC,
// tRRD, tFAW), and the window ends are checked to be RHM_WINDOW tREFI apart.
class elb_test_row_hammer extends elb_test_rh_base;
  int unsigned n_reads = 700;
  int unsigned win = 4;

  function new(elb_tb_env e);
    super.new(e, "row_hammer");
  endfunction

  task one_phase(string what, bit mode, int unsigned bl, int unsigned t, int unsigned rank,
                 int unsigned bg, int unsigned ba, int unsigned rows[$], int unsigned seq[$] = {});
    bit [63:0] base;
    rows_used.delete();
    rh_program(1, mode, bl, t, win);
    phase_start();
    fill_rows(0, rank, bg, ba, rows, 4);
    base = 64'h0040_0000;
    note_rows(base, 32 * 1024);
    rt_stop = 0;
    random_traffic(1, base, 32 * 1024);
    hammer(0, rank, bg, ba, rows, 4, n_reads, seq);
    rt_stop = 1;
    finish(100000);
    wait_window_end(rank, win + 2);
    phase_check(what, flat(rank, bg, ba));
  endtask

  virtual task run();
    int unsigned last_rank;
    int unsigned rows[$];
    last_rank = env.cfg.hw.num_ranks - 1;
    bring_up();
    env.fill(1, 64'h0040_0000, 32 * 1024);
    rows = '{16'h0123, 16'h0126};
    one_phase("victim refresh, blast radius 1", 0, 1, 32, 0, 0, 1, rows);
    // Rows 0 and the last take two reads in six each (they must pass the bound of the bank's
    // ACTs in the window), rows 1 and the last but one one each.
    rows = '{0, 1, nrows - 2, nrows - 1};
    one_phase("victim refresh, blast radius 2, array ends", 0, 2, 32, 0, 1, 2, rows,
              '{0, 3, 0, 3, 1, 2});
    rows = '{16'h0411, 16'h0417};
    one_phase("extra REF", 1, 1, 16, last_rank, env.cfg.hw.num_bg - 1, 3, rows);
    for (int unsigned r = 0; r < env.cfg.hw.num_ranks; r++) check_window_period(r, win);
    // Off again: no further trigger
    rh_program(0, 0, 1, 32, win);
    finish();
  endtask
endclass
