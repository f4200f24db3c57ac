// elb_test_interference: interference monitor of the port arbiter (arbiter specification,
// "Interference monitor"). Port 0 streams raster reads, port 1 makes random reads and full
// granule writes in rows of the same banks; both at LOW QoS. The monitor runs with a window of
// WIN core cycles. The test finds a window edge from the first nonzero QOS_INTF_CNT and then
// reads QOS_INTF_CNT, QOS_INTF_GAP and QOS_INTF_STATUS once per window. Its own model, from the
// specification: per port and bank the row the port would have open alone, updated by the
// port's own granules in the arbiter's transfer order (a read before a write of the same
// cycle), a standalone hit when the granule's row is that row; shared hits from the DFI event
// log: a column command that is not the first to its bank since the bank's last ACT, counted
// for the port whose granules use that row (the ports use disjoint rows). Asserted: per phase
// (fill, boost off, boost on), the sums of ALONE and SHARED over the phase's windows equal the
// model's counts (granules in flight at a window edge count in different windows at transfer
// and at column issue, so only the sums over quiet-bounded phases are exact); in every window
// GAP = max(ALONE - SHARED, 0) and BOOST = EN & (GAP > threshold); with the boost on, port 0's
// gap crosses the threshold (half its mean gap with the boost off) and the boost engages.
// QOS_INTF_CTRL.IRQ_EN stays 0 throughout and no other interrupt source is enabled, so irq is
// asserted low in every core cycle, boosted or not (the interrupt follows the boost only with
// its enable). Printed: port 0's row-hit rate with and without the boost.
class elb_test_interference extends elb_test_base;
  localparam int unsigned WIN = 4096;
  localparam int unsigned N_PH = 3;  // fill, boost off, boost on
  localparam int unsigned TRAFFIC_WINDOWS = 8;

  int unsigned np;
  bit poll_stop;
  bit locked;
  // one entry per polled window
  longint unsigned w_time[$];
  int unsigned w_alone[$];  // window i, port p at i * DV_MAX_PORTS + p
  int unsigned w_shared[$];
  int unsigned w_gap[$];
  int unsigned w_boost[$];
  bit w_en[$];
  int unsigned w_thr[$];
  bit cur_en;
  int unsigned cur_thr;
  longint unsigned bound[N_PH+1];

  longint unsigned n_irq;  // core cycles with irq high
  longint unsigned first_irq;

  function new(elb_tb_env e);
    super.new(e, "interference");
  endfunction

  function void check(bit ok, string msg);
    if (ok) env.sb.n_pass++;
    else env.error(msg);
  endfunction

  task rd_cnt(output int unsigned al[DV_MAX_PORTS], output int unsigned sh[DV_MAX_PORTS]);
    bit [31:0] v;
    for (int unsigned p = 0; p < np; p++) begin
      env.fw.rd(12'(elb_reg_pkg::ELB_REG_QOS_INTF_CNT_OFFSET + 4 * p), v);
      al[p] = v[15:0];
      sh[p] = v[31:16];
    end
  endtask

  // Polls until a window latches a nonzero count (every window before it is then known to be
  // all zero), then reads every window once, WIN cycles apart, inside the window after its edge.
  task poller();
    int unsigned al[DV_MAX_PORTS];
    int unsigned sh[DV_MAX_PORTS];
    int unsigned gp[DV_MAX_PORTS];
    bit [31:0] v;
    longint unsigned c2, t;
    bit nz;
    locked = 0;
    while (!poll_stop) begin
      rd_cnt(al, sh);
      nz = 0;
      for (int unsigned p = 0; p < np; p++) if (al[p] != 0 || sh[p] != 0) nz = 1;
      if (nz) break;
      env.wait_core(WIN / 8);
    end
    if (poll_stop) return;
    locked = 1;
    c2 = env.vif.core_cycle;
    for (int unsigned k = 0; !poll_stop; k++) begin
      t = env.vif.core_cycle;
      if (k > 0) begin
        if (t > c2 + longint'(k) * WIN) begin
          env.error($sformatf("poll of window %0d late at cycle %0d", k, t));
          return;
        end
        env.wait_core(int'(c2 + longint'(k) * WIN - t));
      end
      t = env.vif.core_cycle;
      rd_cnt(al, sh);
      for (int unsigned p = 0; p < np; p++) begin
        env.fw.rd(12'(elb_reg_pkg::ELB_REG_QOS_INTF_GAP_OFFSET + 4 * p), v);
        gp[p] = v[15:0];
      end
      env.fw.rd(elb_reg_pkg::ELB_REG_QOS_INTF_STATUS_OFFSET, v);
      if (env.vif.core_cycle - t > WIN / 4)
        env.error($sformatf(
                  "a window poll took %0d core cycles, more than WIN / 4", env.vif.core_cycle - t));
      w_time.push_back(t);
      for (int unsigned p = 0; p < DV_MAX_PORTS; p++) begin
        w_alone.push_back((p < np) ? al[p] : 0);
        w_shared.push_back((p < np) ? sh[p] : 0);
        w_gap.push_back((p < np) ? gp[p] : 0);
      end
      w_boost.push_back(v[7:0]);
      w_en.push_back(cur_en);
      w_thr.push_back(cur_thr);
    end
  endtask

  // irq with QOS_INTF_CTRL.IRQ_EN off: counts the core cycles with irq high until poll_stop.
  task irq_mon();
    n_irq = 0;
    while (!poll_stop) begin
      @(posedge env.vif.core_clk);
      if (env.vif.irq === 1'b1 || $isunknown(env.vif.irq)) begin
        if (n_irq == 0) first_irq = env.vif.core_cycle;
        n_irq++;
      end
    end
  endtask

  task set_boost(bit en, int unsigned thr);
    env.fw.wr(elb_reg_pkg::ELB_REG_QOS_INTF_THRESHOLD_OFFSET, thr);
    env.fw.wr(elb_reg_pkg::ELB_REG_QOS_INTF_CTRL_OFFSET, 32'(en));
    cur_en  = en;
    cur_thr = thr;
    // the boost of a window follows the registers latched at its edge
    env.wait_core(2 * WIN);
  endtask

  // Phase of a cycle by the quiet boundaries between phases; N_PH for none.
  function int unsigned phase_of(longint unsigned c);
    for (int unsigned ph = 0; ph < N_PH; ph++) if (c >= bound[ph] && c < bound[ph+1]) return ph;
    return N_PH;
  endfunction

  task traffic(elb_traffic g0, elb_traffic g1);
    fork
      env.feed(0, g0, 8);
      env.feed(1, g1, 8);
    join_none
    env.wait_core(TRAFFIC_WINDOWS * WIN);
    env.feed_stop[0] = 1;
    env.feed_stop[1] = 1;
    finish(200000);
    env.wait_core(3 * WIN / 2);
  endtask

  virtual task run();
    bit [63:0] reg0, reg1;
    elb_traffic_raster g0;
    elb_traffic_random g1;
    longint unsigned m_alone[N_PH][DV_MAX_PORTS];
    longint unsigned m_shared[N_PH][DV_MAX_PORTS];
    longint unsigned m_cas[N_PH][DV_MAX_PORTS];
    longint unsigned s_alone[N_PH][DV_MAX_PORTS];
    longint unsigned s_shared[N_PH][DV_MAX_PORTS];
    int unsigned owner[longint];
    int unsigned shadow[longint];
    longint unsigned open_row[longint];
    int unsigned n_cas[longint];
    bit mpr_on[int unsigned];  // per rank: in MPR mode (training reads)
    longint unsigned gap_sum;
    int unsigned gap_n, thr, n_boost, n_cross;
    np = env.cfg.num_ports;
    if (np < 2) begin
      env.error("interference needs two ports");
      return;
    end
    reg0 = 64'h0040_0000;
    reg1 = 64'h0050_0000;
    env.dfi_ev_max = 4000000;
    env.qos_log_on = 1;
    bring_up();
    // The DFI log starts after training (its MPR reads are no bank accesses); every bank is
    // closed then.
    env.dfi_log_on = 1;
    cur_en = 0;
    cur_thr = 16'hFFFF;
    env.fw.wr(elb_reg_pkg::ELB_REG_QOS_INTF_WINDOW_OFFSET, WIN);
    set_boost(0, 16'hFFFF);
    bound[0]  = env.vif.core_cycle;
    poll_stop = 0;
    fork
      poller();
      irq_mon();
    join_none
    env.fill(0, reg0, 64'h10000, 4096);
    env.fill(1, reg1, 64'h10000, 4096);
    env.wait_core(3 * WIN / 2);
    bound[1] = env.vif.core_cycle;
    env.wait_core(3 * WIN / 2);
    g0 = new(env.cfg, 0, "raster", 0, reg0, 4096, 16, 4096);
    g0.qos = 4'd0;
    g1 = new(env.cfg, 1, "random", reg1, 64'h10000);
    g1.rd_pct = 70;
    g1.qos = 4'd0;
    traffic(g0, g1);
    bound[2] = env.vif.core_cycle;
    // threshold: half of port 0's mean gap over the boost-off windows
    gap_sum = 0;
    gap_n = 0;
    foreach (w_time[i])
      if (phase_of(w_time[i]) == 1 && w_alone[i*DV_MAX_PORTS] != 0) begin
        gap_sum += w_gap[i*DV_MAX_PORTS];
        gap_n++;
      end
    thr = (gap_n != 0) ? int'(gap_sum / gap_n / 2) : 0;
    note($sformatf("boost threshold %0d (half of port 0's mean gap over %0d windows)", thr, gap_n));
    set_boost(1, thr);
    env.wait_core(WIN);
    traffic(g0, g1);
    set_boost(0, thr);
    bound[3]  = env.vif.core_cycle;
    poll_stop = 1;
    env.wait_core(WIN);
    env.dfi_log_on = 0;
    env.qos_log_on = 0;
    check(locked, "no window latched a nonzero count: the monitor's windows were not found");
    check(env.dfi_ev_lost == 0, $sformatf("%0d DFI events lost", env.dfi_ev_lost));

    // the model: shadow rows in transfer order, row owners
    for (int unsigned ph = 0; ph < N_PH; ph++)
      for (int unsigned p = 0; p < DV_MAX_PORTS; p++) begin
        m_alone[ph][p] = 0;
        m_shared[ph][p] = 0;
        m_cas[ph][p] = 0;
        s_alone[ph][p] = 0;
        s_shared[ph][p] = 0;
      end
    foreach (env.qos_cycle[i]) begin
      longint bank, brow, sk;
      int unsigned row, p, ph;
      p = env.qos_port[i];
      bank = env.qos_key[i] >>> 32;
      row = int'((env.qos_key[i] >>> 8) & 64'hFF_FFFF);
      brow = (bank << 24) | longint'(row);
      if (owner.exists(brow) && owner[brow] != p)
        env.error(
            $sformatf(
            "ports %0d and %0d use one DRAM row: shared hits cannot be told apart", owner[brow], p
            ));
      owner[brow] = p;
      sk = (longint'(p) << 48) | bank;
      ph = phase_of(env.qos_cycle[i]);
      if (shadow.exists(sk) && shadow[sk] == row && ph < N_PH) m_alone[ph][p]++;
      shadow[sk] = row;
    end
    // shared hits from the DFI event log; the MPR reads of training (MR3 A2 set) read no row
    foreach (env.dfi_ev[i]) begin
      elb_dfi_ev e;
      longint bank, brow;
      int unsigned ph;
      e = env.dfi_ev[i];
      bank = elb_tb_env::gkey(e.rank, e.bg, e.ba, 0, 0) >>> 32;
      case (e.kind)
        elb_dfi_ev::EV_ACT: begin
          open_row[bank] = e.addr;
          n_cas[bank] = 0;
        end
        elb_dfi_ev::EV_PRE: open_row.delete(bank);
        elb_dfi_ev::EV_PREA, elb_dfi_ev::EV_REF: begin
          longint closed[$];
          foreach (open_row[b]) if ((b >>> 8) == longint'(e.rank)) closed.push_back(b);
          foreach (closed[j]) open_row.delete(closed[j]);
        end
        elb_dfi_ev::EV_MRS: if (e.bg == 0 && e.ba == 3) mpr_on[e.rank] = e.addr[2];
        elb_dfi_ev::EV_RD, elb_dfi_ev::EV_RDA, elb_dfi_ev::EV_WR, elb_dfi_ev::EV_WRA: begin
          ph = phase_of(e.cycle);
          if (mpr_on.exists(e.rank) && mpr_on[e.rank]) continue;
          if (!open_row.exists(bank)) begin
            env.error($sformatf("DFI column command to a closed bank: %s", e.sprint()));
            continue;
          end
          brow = (bank << 24) | longint'(open_row[bank]);
          if (ph < N_PH) begin
            if (!owner.exists(brow))
              env.error($sformatf("column command to a row no port used: %s", e.sprint()));
            else begin
              m_cas[ph][owner[brow]]++;
              if (n_cas[bank] != 0) m_shared[ph][owner[brow]]++;
            end
          end
          n_cas[bank]++;
          if (e.kind == elb_dfi_ev::EV_RDA || e.kind == elb_dfi_ev::EV_WRA) open_row.delete(bank);
        end
        default: ;
      endcase
    end
    // the monitor's windows: per-window rules, per-phase sums
    n_boost = 0;
    n_cross = 0;
    foreach (w_time[i]) begin
      int unsigned ph;
      ph = phase_of(w_time[i]);
      for (int unsigned p = 0; p < np; p++) begin
        int unsigned al, sh, gp, g;
        bit b;
        al = w_alone[i*DV_MAX_PORTS+p];
        sh = w_shared[i*DV_MAX_PORTS+p];
        gp = w_gap[i*DV_MAX_PORTS+p];
        g  = (al > sh) ? al - sh : 0;
        check(
            gp == g, $sformatf(
            "window at cycle %0d, port %0d: GAP %0d, ALONE %0d SHARED %0d", w_time[i], p, gp, al, sh
            ));
        b = w_en[i] && (gp > w_thr[i]);
        check(w_boost[i][p] == b, $sformatf(
              "window at cycle %0d, port %0d: BOOST %0d with EN %0d, GAP %0d, threshold %0d",
              w_time[i],
              p,
              w_boost[i][p],
              w_en[i],
              gp,
              w_thr[i]
              ));
        if (ph < N_PH) begin
          s_alone[ph][p] += al;
          s_shared[ph][p] += sh;
        end
      end
      if (ph == 2 && w_en[i] && w_gap[i*DV_MAX_PORTS] > w_thr[i]) n_cross++;
      if (ph == 2 && w_boost[i][0]) n_boost++;
    end
    for (int unsigned ph = 0; ph < N_PH; ph++)
      for (int unsigned p = 0; p < np; p++) begin
        check(s_alone[ph][p] == m_alone[ph][p], $sformatf(
              "phase %0d port %0d: monitor ALONE sum %0d, model standalone hits %0d",
              ph,
              p,
              s_alone[ph][p],
              m_alone[ph][p]
              ));
        check(s_shared[ph][p] == m_shared[ph][p], $sformatf(
              "phase %0d port %0d: monitor SHARED sum %0d, row hits at column issue %0d",
              ph,
              p,
              s_shared[ph][p],
              m_shared[ph][p]
              ));
        note($sformatf(
             "phase %0d port %0d: standalone %0d/%0d, shared %0d/%0d (monitor/model), %0d columns",
             ph,
             p,
             s_alone[ph][p],
             m_alone[ph][p],
             s_shared[ph][p],
             m_shared[ph][p],
             m_cas[ph][p]
             ));
      end
    check(
        n_cross > 0, $sformatf(
        "with the boost on, port 0's gap never crossed the threshold %0d: boost not exercised", thr
        ));
    check(n_boost > 0, "port 0 was never boosted with the boost on");
    check(n_irq == 0, $sformatf(
          "irq high or unknown in %0d core cycles (first at %0d) with QOS_INTF_CTRL.IRQ_EN 0",
          n_irq,
          first_irq
          ));
    for (int unsigned ph = 1; ph < N_PH; ph++)
      note($sformatf(
           "port 0 (raster) row-hit rate with the boost %s: %.1f %% (%0d of %0d)",
           str_if(
               ph == 2, "on", "off"
           ),
           (m_cas[ph][0] != 0) ? 100.0 * real'(m_shared[ph][0]) / real'(m_cas[ph][0]) : 0.0,
           m_shared[ph][0],
           m_cas[ph][0]
           ));
    note($sformatf(
         "%0d windows polled, %0d with port 0 boosted in the boost-on phase", w_time.size(), n_boost
         ));
  endtask
endclass
