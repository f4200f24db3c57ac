// elb_test_ecc_writeback: write-back of corrected data. A window of granules is filled with
// full writes; their stored code words must be clean by the testbench's own SECDED (the
// encoder and address fold against the code definition). Then:
// A. a single-bit error (data or check bit, random beat) is planted in each of eight granules,
//    which ports then read one at a time: each read is corrected (OKAY, data checked by the
//    scoreboard, ECC_CE and the log's first record with its address, beat and syndrome), one
//    DRAM write follows each, and every stored code word is clean again with the model's data;
//    then the same with the reads back to back from every port, where the specification lets a
//    corrected line that finds the write-back queue full go unwritten: each stored word is
//    clean or still holds only its single-bit error, and a read alone then cleans it;
// B. in eight more granules a single-bit error is planted and the granule is read by one port
//    while another port (or another ID) writes new full data to it right behind the read: the
//    newer write must win, so the stored word is clean and holds the new data whatever the
//    order in which the write-back and the write met.
// C. the write-back queue (doc/units/ecc.rst, "Write-back of corrected data", "Queue"): four
//    granules with a single-bit error each are read by one burst, so that their corrected fills
//    come in quick succession: all four are written back (stored clean, WB_CNT + 4, no drop);
// D. with RMW_CTRL.WB_QUOTA = 1 (one write-back slot at a time, so the queue drains slowly),
//    twelve such granules by one burst: a granule is either written back (clean) or still holds
//    exactly its error; at least the queue depth (4) are written back, the drops are exactly
//    WB_DROP_CNT's increment and the write-backs WB_CNT's, and at least one drop happened (the
//    full queue was reached); then reads one at a time clean the rest.
// The DRAM WR commands beyond the port writes of each part are printed.
class elb_test_ecc_writeback extends elb_test_ecc_base;
  function new(elb_tb_env e);
    super.new(e, "ecc_writeback");
  endfunction

  // Plants one single-bit error in each of n granules from qb, reads them with one burst of
  // port 0 and returns how many are stored clean afterwards; every other one must still hold
  // exactly its planted error with the model's data.
  task burst_of_corrected(bit [63:0] qb, int unsigned n, string what, output int unsigned n_clean);
    n_clean = 0;
    for (int unsigned i = 0; i < n; i++)
      plant(gaddr(qb, i), $urandom_range(7), '{rand_bit($urandom_range(1))});
    env.axi[0].push(burst(0, 0, qb, n * env.cfg.gran_bytes, 8'h5));
    settle();
    for (int unsigned i = 0; i < n; i++) begin
      elb_ref_secded::gran_dec_t r;
      bit [7:0] bytes[];
      bit [7:0] wr;
      string d;
      env.stored_class(gaddr(qb, i), r, bytes, wr);
      d = data_diff(gaddr(qb, i), bytes);
      check(d == "" && !r.ue && $countones(r.nz) <= 1, $sformatf(
            "%s: granule %0h: %s %s", what, gaddr(qb, i), env.secded().dec_str(r), d));
      if (r.nz == 0) n_clean++;
    end
  endtask

  task queue_parts(bit [63:0] qb);
    int unsigned nq, nd, n_clean, depth;
    bit [31:0] c_rmw, c_rmw_ue, wb0, drop0, wb1, drop1;
    depth = 4;  // the write-back queue depth of the specification (ELB_WB_DEPTH)
    nq = 4;
    nd = 12;
    env.fill(0, qb, (nq + nd) * env.cfg.gran_bytes);
    settle();
    clear_log();
    // C: four corrected fills in quick succession, all written back.
    rmw_counts(c_rmw, c_rmw_ue, wb0, drop0);
    burst_of_corrected(qb, nq, "C", n_clean);
    rmw_counts(c_rmw, c_rmw_ue, wb1, drop1);
    note($sformatf(
         "C: %0d of %0d corrected reads of one burst written back; WB_CNT +%0d, %s +%0d",
         n_clean,
         nq,
         wb1 - wb0,
         "WB_DROP_CNT",
         drop1 - drop0
         ));
    check(n_clean == nq && wb1 - wb0 == nq && drop1 == drop0, $sformatf(
          "C: %0d of %0d corrected reads written back (WB_CNT +%0d, WB_DROP_CNT +%0d): %s",
          n_clean,
          nq,
          wb1 - wb0,
          drop1 - drop0,
          "the queue holds four"
          ));
    check_fault(elb_pkg::ELB_FLT_ECC_CE, 1, "C");
    clear_log();
    // D: one write-back slot at a time, twelve corrected fills of one burst.
    env.fw.wr(elb_reg_pkg::ELB_REG_RMW_CTRL_OFFSET,
              (32'(1) << elb_reg_pkg::ELB_REG_RMW_CTRL_WB_QUOTA_LSB) |
              (32'(1) << elb_reg_pkg::ELB_REG_RMW_CTRL_WB_EN_LSB));
    rmw_counts(c_rmw, c_rmw_ue, wb0, drop0);
    burst_of_corrected(qb + 64'(nq * env.cfg.gran_bytes), nd, "D", n_clean);
    rmw_counts(c_rmw, c_rmw_ue, wb1, drop1);
    note($sformatf(
         "D: WB_QUOTA 1, %0d of %0d corrected reads of one burst written back; %s +%0d, %s +%0d",
         n_clean,
         nd,
         "WB_CNT",
         wb1 - wb0,
         "WB_DROP_CNT",
         drop1 - drop0
         ));
    check(wb1 - wb0 == n_clean, $sformatf(
          "D: WB_CNT +%0d, %0d granules written back", wb1 - wb0, n_clean));
    check(drop1 - drop0 == nd - n_clean, $sformatf(
          "D: WB_DROP_CNT +%0d, %0d corrected reads not written back", drop1 - drop0, nd - n_clean
          ));
    check(n_clean >= depth, $sformatf(
          "D: %0d written back, fewer than the queue depth %0d (a drop only when it is full)",
          n_clean,
          depth
          ));
    check(n_clean < nd, $sformatf(
          "D: all %0d written back with one slot at a time: the full queue was not reached", nd));
    // Reads one at a time clean the rest (restored quota).
    env.fw.wr(elb_reg_pkg::ELB_REG_RMW_CTRL_OFFSET,
              (32'(4) << elb_reg_pkg::ELB_REG_RMW_CTRL_WB_QUOTA_LSB) |
              (32'(1) << elb_reg_pkg::ELB_REG_RMW_CTRL_WB_EN_LSB));
    for (int unsigned i = 0; i < nd; i++) begin
      bit [63:0] a;
      a = gaddr(qb, nq + i);
      env.axi[0].push(burst(0, 0, a, env.cfg.gran_bytes, 8'(i)));
      settle();
      check_stored_clean(a, "D, after a read alone");
    end
    check_fault(elb_pkg::ELB_FLT_ECC_CE, 1, "D");
    clear_log();
    for (int unsigned i = 0; i < nq + nd; i++)
      env.axi[0].push(burst(0, 0, gaddr(qb, i), env.cfg.gran_bytes));
    finish();
  endtask

  virtual task run();
    bit [63:0] base;
    int unsigned gb, np, n, wr0, wb;
    int unsigned beat0, bit0;
    bit [31:0] c_rmw, c_rmw_ue, c_wb, c_drop;
    gb = env.cfg.gran_bytes;
    np = env.cfg.num_ports;
    n  = 8;
    bring_up();
    base = 64'h0006_0000;
    env.fill(0, base, 2 * n * gb);
    settle();
    for (int unsigned i = 0; i < 2 * n; i++) check_stored_clean(gaddr(base, i), "after the fill");
    clear_log();
    check_fault(elb_pkg::ELB_FLT_ECC_CE, 0, "after the fill");

    // A: corrected reads, one at a time, write the corrected line back.
    beat0 = 0;
    bit0  = 0;
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned beat, b;
      beat = $urandom_range(7);
      b = rand_bit(i % 2 == 1);
      if (i == 0) begin
        beat0 = beat;
        bit0  = b;
      end
      plant(gaddr(base, i), beat, '{b});
    end
    wr0 = env.perf.cnt_now[3];
    for (int unsigned i = 0; i < n; i++) begin
      env.axi[i%np].push(burst(i % np, 0, gaddr(base, i), gb, 8'(i)));
      settle();
      if (i == 0) check_log(gaddr(base, 0), 0, 8'd1 << beat0, single_syndrome(bit0), "A, first");
      check_stored_clean(gaddr(base, i), "A, after the corrected read");
    end
    wb = env.perf.cnt_now[3] - wr0;
    note($sformatf(
         "A: %0d DRAM writes after %0d corrected reads (one write-back each expected)", wb, n));
    check(wb == n, $sformatf("A: %0d DRAM writes for %0d corrected reads", wb, n));
    rmw_counts(c_rmw, c_rmw_ue, c_wb, c_drop);
    check(c_wb == n && c_drop == 0, $sformatf(
          "A: WB_CNT %0d, WB_DROP_CNT %0d after %0d corrected reads one at a time", c_wb, c_drop, n
          ));
    check_fault(elb_pkg::ELB_FLT_ECC_CE, 1, "A");
    clear_log();

    // A2: corrected reads back to back from every port. A corrected line that finds the
    // write-back queue full is not written back (the specification's drop rule), so each
    // stored word is either clean or still holds exactly its planted single-bit error; reads
    // one at a time then clean the rest.
    for (int unsigned i = 0; i < n; i++)
      plant(gaddr(base, i), $urandom_range(7), '{rand_bit($urandom_range(1))});
    for (int unsigned i = 0; i < n; i++)
      env.axi[i%np].push(burst(i % np, 0, gaddr(base, i), gb, 8'(i)));
    settle();
    begin
      int unsigned n_clean;
      n_clean = 0;
      for (int unsigned i = 0; i < n; i++) begin
        elb_ref_secded::gran_dec_t r;
        bit [7:0] bytes[];
        bit [7:0] wr;
        string d;
        env.stored_class(gaddr(base, i), r, bytes, wr);
        d = data_diff(gaddr(base, i), bytes);
        check(d == "" && !r.ue && $countones(r.nz) <= 1, $sformatf(
              "A2: granule %0h: %s %s", gaddr(base, i), env.secded().dec_str(r), d));
        if (r.nz == 0) n_clean++;
      end
      note($sformatf("A2: %0d of %0d back-to-back corrected reads written back", n_clean, n));
    end
    for (int unsigned i = 0; i < n; i++) begin
      env.axi[0].push(burst(0, 0, gaddr(base, i), gb, 8'(i)));
      settle();
      check_stored_clean(gaddr(base, i), "A2, after a read alone");
    end
    check_fault(elb_pkg::ELB_FLT_ECC_CE, 1, "A2");
    clear_log();

    // B: a newer write to the granule wins over the write-back.
    for (int unsigned i = n; i < 2 * n; i++)
      plant(gaddr(base, i), $urandom_range(7), '{rand_bit($urandom_range(1))});
    wr0 = env.perf.cnt_now[3];
    for (int unsigned i = n; i < 2 * n; i++) begin
      int unsigned pr, pw;
      pr = i % np;
      pw = (i + 1) % np;
      env.axi[pr].push(burst(pr, 0, gaddr(base, i), gb, 8'(2 * i)));
      env.axi[pw].push(burst(pw, 1, gaddr(base, i), gb, 8'(2 * i + 1)));
      env.wait_core($urandom_range(40));
    end
    settle();
    wb = env.perf.cnt_now[3] - wr0;
    rmw_counts(c_rmw, c_rmw_ue, c_wb, c_drop);
    note($sformatf(
         "B: %0d DRAM writes for %0d port writes racing %0d corrected reads; WB_CNT %0d, %s %0d",
         wb,
         n,
         n,
         c_wb,
         "WB_DROP_CNT",
         c_drop
         ));
    for (int unsigned i = n; i < 2 * n; i++) check_stored_clean(gaddr(base, i), "B, newer write");
    // C and D: the write-back queue.
    queue_parts(base + 64'(2 * n * gb));
    // Read everything back through the ports: the scoreboard checks the data.
    for (int unsigned i = 0; i < 2 * n; i++)
      env.axi[i%np].push(burst(i % np, 0, gaddr(base, i), gb));
    finish();
    check_fault(elb_pkg::ELB_FLT_ECC_UE, 0, "end");
  endtask
endclass
