// elb_test_wr_crc_rd_hold: reads right behind suspect writes (safety monitor specification,
// "Write-CRC retry", "Read hold": a read issued after a retained write to the same granule
// holds its data until that write leaves the window and is re-issued after a retry). Write CRC
// on, forwarding from the write buffer off (SCHED_CTRL.FWD_EN = 0, so a read behind a write goes
// to the DRAM right after the write's column command). Per case, the PHY model inverts three data
// bits of the next write burst; a write to a granule and, as soon as its B is back, reads of the
// same granule on every port (cases alternate the device model's CRC alert delay between its
// latest value, so that the reads issue before the pulse, and the standard's range); every fourth
// case writes the granule once before, without error (the reads must see the second data), every
// fourth also reads the previous case's granule; at the end every case's granule is read back.
// Checks: every read beat against the reference model; the device model's retry tracker saw
// reads of failed bursts before their repair (else the case did not test the hold) and re-issued
// reads after it, and no failed burst left open; one CRC pulse per case; CRC_WIN_FIRST and
// CRC_WIN_LAST name the case's write; WRITE_CRC correctable; issue running.
class elb_test_wr_crc_rd_hold extends elb_test_wr_crc_base;
  int unsigned n_case_max = 16;

  function new(elb_tb_env e);
    super.new(e, "wr_crc_rd_hold");
  endfunction

  virtual task run();
    bit [63:0] base, a;
    int unsigned gb, np, n_ue0, c0, p0, c1, p1;
    int st[7];
    int unsigned len[$];
    elb_axi_txn w, w2;
    elb_axi_txn rd[$];
    int dmax;
    bit [31:0] f, l;
    crc_on();
    env.cfg.fwd_en = 0;
    bring_up();
    crc_setup();
    gb = env.cfg.gran_bytes;
    np = env.cfg.num_ports;
    base = 64'h0030_0000;
    dmax = 13000 / env.cfg.tm.tck_ps;  // the device model's latest CRC alert (tCRC_ALERT)
    n_ue0 = env.fault_ue_rise_q.size();
    alert_counts(c0, p0);
    for (int unsigned k = 0; k < n_case_max; k++) begin
      a = base + 64'(k * 4 * gb);
      if (k % 2 == 0) env.set_crc_alert(dmax, dmax, -1, -1);
      else env.set_crc_alert(-1, -1, -1, -1);
      if (k % 4 == 3) begin
        // Two writes to the granule, the second corrupted: the read must see the second data.
        w2 = burst(0, 1, a, gb, 8'h1);
        env.axi[0].push(w2);
        while (w2.t_done == 0) env.wait_core(1);
        env.wait_core(200);  // B is posted: let the first write reach the DRAM before the error
      end
      env.wr_err(0, 1, 3, 1);
      w = burst(k % np, 1, a, gb, 8'h1);
      env.axi[k%np].push(w);
      while (w.t_done == 0) env.wait_core(1);
      rd.delete();
      for (int unsigned p = 0; p < np; p++) begin
        rd.push_back(burst(p, 0, a, gb, 8'(2 + p)));
        env.axi[p].push(rd[$]);
      end
      if (k % 4 == 2) begin
        rd.push_back(burst(0, 0, a - 64'(4 * gb), gb, 8'h3));
        env.axi[0].push(rd[$]);
      end
      foreach (rd[i]) while (rd[i].t_done == 0) env.wait_core(1);
      env.wait_core(300);
      // The retry re-issued the granule's write only: the last alert's window is that write.
      rd_reg(REG_CRC_WIN_FIRST, f);
      rd_reg(REG_CRC_WIN_LAST, l);
      if (f != gran_addr(a) || l != gran_addr(a))
        env.error($sformatf(
                  "case %0d: CRC_WIN_FIRST %08h, CRC_WIN_LAST %08h, the suspect write is %08h",
                  k,
                  f,
                  l,
                  gran_addr(
                      a
                  )
                  ));
      else env.sb.n_pass++;
    end
    finish();
    env.set_crc_alert(-1, -1, -1, -1);
    // Every case's granule read back once more, after every retry.
    for (int unsigned k = 0; k < n_case_max; k++)
      env.axi[k%np].push(burst(k % np, 0, base + 64'(k * 4 * gb), gb, 8'h3));
    finish();
    alert_counts(c1, p1);
    if (c1 - c0 != n_case_max)
      env.error($sformatf("ALERT_CNT.CRC + %0d, expected one per case (%0d)", c1 - c0, n_case_max));
    else env.sb.n_pass++;
    env.crc_retry(st, len);
    if (st[4] == 0)
      env.error("no read reached the DRAM between a failed write and its retry: hold untested");
    else env.sb.n_pass++;
    if (st[5] == 0) env.error("no read of a failed granule was re-issued after its retry");
    else env.sb.n_pass++;
    check_tracker("rd_hold");
    check_crc_ce("rd_hold", n_ue0);
    check_running("rd_hold");
    check_ecc("rd_hold");
  endtask
endclass
