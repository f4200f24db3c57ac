// elb_test_row_hammer_many: more distinct aggressor rows in one bank than the table has entries
// (K + 3: two heavy rows and K + 1 light ones), so that the spillover count rises and light rows
// replace one another in the table (doc/units/rhm.rst, "Table update" case 2 and 3). Port 0
// reads in rounds of heavy, heavy, heavy, heavy, light (the light rows in turn), each read a row
// conflict; the other ports run random bursts. Victim refresh, blast radius 1, threshold 24,
// window 4 tREFI. The guarantee T + floor(W / (K + 1)) still holds for every row (device model),
// and the heavy rows exceed it without mitigation, so the check could fail; the other checks are
// those of elb_test_rh_base::phase_check (victim rows, RHM_VIC_CNT, ALARM, interrupt, last
// aggressor, window ACT counts) with the scoreboard on every beat.
class elb_test_row_hammer_many extends elb_test_rh_base;
  int unsigned n_reads = 900;
  int unsigned win = 4;

  function new(elb_tb_env e);
    super.new(e, "row_hammer_many");
  endfunction

  virtual task run();
    int unsigned rows[$];
    int unsigned seq[$];
    bit [63:0] base;
    bring_up();
    base = 64'h0040_0000;
    env.fill(1, base, 32 * 1024);
    // Heavy rows 0x200 and 0x208, light rows 0x210, 0x214, ... (no two within two rows).
    rows = '{16'h0200, 16'h0208};
    for (int unsigned i = 0; i < k + 1; i++) rows.push_back(16'h0210 + 4 * i);
    for (int unsigned i = 0; i < k + 1; i++) seq = {seq, 0, 1, 0, 1, 2 + i};
    rows_used.delete();
    rh_program(1, 0, 1, 24, win);
    phase_start();
    fill_rows(0, 0, 1, 1, rows, 2);
    note_rows(base, 32 * 1024);
    rt_stop = 0;
    random_traffic(1, base, 32 * 1024);
    hammer(0, 0, 1, 1, rows, 2, n_reads, seq);
    rt_stop = 1;
    finish(100000);
    wait_window_end(0, win + 2);
    phase_check($sformatf("%0d aggressor rows, K = %0d", rows.size(), k), flat(0, 1, 1));
    check_window_period(0, win);
  endtask
endclass
