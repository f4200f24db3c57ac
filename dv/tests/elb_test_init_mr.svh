// elb_test_init_mr: the power-up sequence of the init sequencer as the DRAM sees it. Firmware
// programs mode-register values that differ per rank and from the firmware model's defaults in
// the bits the DDR4 devices accept without a change of timing (drive strength, ODT values,
// VrefDQ, VrefDQ monitor, write command latency), then starts init. Checked: the MR values the
// device model decoded equal the programmed ones for every populated rank and MR (no bit
// hard-coded); on DFI RESET_n rises at least INIT_RESET_CYCLES after the start, CKE of each
// populated rank at least INIT_CKE_CYCLES later, then per rank in rank order MRS to MR3, MR6,
// MR5, MR4, MR2, MR1, MR0 with {BG, BA} = the MR number and A = MR[rank][n], the first at least
// tXPR after CKE, then ZQCL (A10 = 1) per rank, and no other command before the last ZQCL;
// STATUS.INIT_BUSY while it runs; the init-done interrupt (IRQ_STATUS.INIT_DONE with its enable,
// and TRAIN_DONE). A second INIT_CTRL.START with new MR values, on a quiesced channel, re-runs
// the sequence from RESET_n low. Traffic after each init is checked against the reference model.
class elb_test_init_mr extends elb_test_base;
  bit [17:0] mrv[2][7];
  longint unsigned t_start;  // core cycle of the INIT_CTRL.START write

  function new(elb_tb_env e);
    super.new(e, "init_mr");
  endfunction

  function void check(bit ok, string msg);
    if (ok) env.sb.n_pass++;
    else env.error(msg);
  endfunction

  // MR values: the firmware model's value of each MR with random bits in fields that carry no
  // timing the controller or the device model depends on.
  function void pick_mr();
    for (int r = 0; r < 2; r++) begin
      for (int n = 0; n < 7; n++) begin
        bit ok;
        bit [17:0] v;
        v = elb_mr_calc::mr(n, env.cfg.tm, ok);
        if (!ok) env.error($sformatf("MR%0d: no DDR4 encoding of the timing set", n));
        case (n)
          1: begin
            v[1] = 1'($urandom_range(1));  // output driver RZQ/7 or RZQ/5
            v[10:8] = 3'($urandom_range(7));  // RTT_NOM
          end
          2: v[11:9] = 3'($urandom_range(4));  // RTT_WR
          3: v[10:9] = 2'($urandom_range(3));  // write command latency (CRC and DM)
          4: v[4] = 1'($urandom_range(1));  // internal VrefDQ monitor
          5: v[8:6] = 3'($urandom_range(7));  // RTT_PARK
          6: begin
            v[6]   = 1'($urandom_range(1));  // VrefDQ range
            v[5:0] = 6'($urandom_range(63));  // VrefDQ value
          end
          default: ;
        endcase
        mrv[r][n] = v;
      end
    end
    // Rank 1 differs from rank 0 in MR6 at least.
    if (mrv[1][6] == mrv[0][6]) mrv[1][6][0] = ~mrv[1][6][0];
  endfunction

  task program_mr();
    for (int r = 0; r < env.cfg.hw.num_ranks; r++)
      for (int n = 0; n < 7; n++)
        env.fw.wr(
            12'(elb_reg_pkg::ELB_REG_MR_OFFSET + r * elb_reg_pkg::ELB_REG_MR_STRIDE0 +
                  n * elb_reg_pkg::ELB_REG_MR_STRIDE1),
            32'(mrv[r][n]));
  endtask

  // tXPR in core cycles as the register block converts it (row to any command: d = 0).
  function int unsigned xpr_core();
    int unsigned r;
    r = env.cfg.hw.dfi_ratio;
    return (env.cfg.tm.xpr + r - 1) / r;
  endfunction

  // Starts init, watches STATUS.INIT_BUSY and waits for the interrupt; checks the status bits.
  task run_init();
    bit [31:0] st;
    bit busy_seen;
    int unsigned n;
    env.fw.wr(elb_reg_pkg::ELB_REG_IRQ_ENABLE_OFFSET, 32'h3);
    env.dfi_ev.delete();
    env.dfi_log_on = 1;
    t_start = env.vif.core_cycle;
    env.fw.wr(elb_reg_pkg::ELB_REG_INIT_CTRL_OFFSET, 32'h1);
    // The start applies the timing set first (TIMING_PENDING), then the sequence runs
    // (INIT_BUSY); STATUS is polled until the interrupt.
    busy_seen = 0;
    n = 0;
    while (!env.vif.irq && n < 2000) begin
      env.fw.rd(elb_reg_pkg::ELB_REG_STATUS_OFFSET, st);
      if (st[0]) busy_seen = 1;
      n++;
    end
    check(env.vif.irq, "no init-done interrupt");
    check(busy_seen, "STATUS.INIT_BUSY never read as 1 between INIT_CTRL.START and the interrupt");
    env.fw.rd(elb_reg_pkg::ELB_REG_IRQ_STATUS_OFFSET, st);
    check(st[1:0] == 2'b11, $sformatf("IRQ_STATUS %08h at the interrupt: INIT_DONE, TRAIN_DONE", st
          ));
    env.fw.wr(elb_reg_pkg::ELB_REG_IRQ_STATUS_OFFSET, 32'h3);
    env.wait_core(16);
    check(!env.vif.irq, "irq still high after IRQ_STATUS was cleared");
    env.fw.rd(elb_reg_pkg::ELB_REG_STATUS_OFFSET, st);
    check(st[2:0] == 3'b110, $sformatf("STATUS %08h after init: INIT_DONE, TRAIN_DONE, not busy", st
          ));
    env.fw.rd(12'(elb_reg_pkg::ELB_REG_FAULT_STATUS_OFFSET), st);
    check(st[elb_pkg::ELB_FLT_INIT] == 0, $sformatf("FAULT_STATUS %08h after init", st));
  endtask

  // The DFI event log of the last init against the DDR4 power-up order. second = 1: RESET_n and
  // CKE were high before the start and must fall first.
  task check_sequence(bit second);
    longint unsigned t_rst;
    longint unsigned t_cke[2];
    longint unsigned t_zq_last;
    int unsigned nr;
    int unsigned k;
    int unsigned rank_en;
    int unsigned order[7] = '{3, 6, 5, 4, 2, 1, 0};
    int unsigned exp_r;
    int unsigned exp_i;
    int unsigned n_zq;
    bit reset_seen;
    bit done;
    bit fell;
    string bad;
    nr = env.cfg.hw.num_ranks;
    t_rst = 0;
    t_cke[0] = 0;
    t_cke[1] = 0;
    reset_seen = 0;
    exp_r = 0;
    exp_i = 0;
    n_zq = 0;
    t_zq_last = 0;
    bad = "";
    done = 0;
    fell = !second;
    foreach (env.dfi_ev[i]) begin
      elb_dfi_ev e;
      e = env.dfi_ev[i];
      if (done) break;
      if (e.kind == elb_dfi_ev::EV_RESET_N) begin
        if (!e.level) fell = 1;
        else if (fell && !reset_seen) begin
          t_rst = e.cycle;
          reset_seen = 1;
        end
        continue;
      end
      if (e.kind == elb_dfi_ev::EV_CKE) begin
        if (e.level && reset_seen && t_cke[e.rank] == 0) t_cke[e.rank] = e.cycle;
        if (e.level && !reset_seen)
          bad = $sformatf(
              "%s CKE of rank %0d rose at cycle %0d before RESET_n;", bad, e.rank, e.cycle
          );
        continue;
      end
      // a command; before RESET_n falls at a second start it belongs to the operation before
      // (refresh runs while the channel is idle)
      if (!fell) continue;
      if (!reset_seen || t_cke[e.rank] == 0) begin
        bad = $sformatf(
            "%s command %0d to rank %0d at cycle %0d before RESET_n and CKE;",
            bad,
            e.kind,
            e.rank,
            e.cycle
        );
        continue;
      end
      if (exp_r < nr) begin
        int unsigned n;
        n = order[exp_i];
        if (e.kind != elb_dfi_ev::EV_MRS || e.rank != exp_r || {e.bg[0], e.ba[1:0]} != 3'(n) ||
            e.addr != int'(mrv[exp_r][n]))
          bad = $sformatf(
              {
                "%s cycle %0d: command %0d rank %0d bg %0d ba %0d a %05h,",
                " expected MRS MR%0d = %05h to rank %0d;"
              },
              bad,
              e.cycle,
              e.kind,
              e.rank,
              e.bg,
              e.ba,
              e.addr,
              n,
              mrv[exp_r][n],
              exp_r
          );
        if (exp_r == 0 && exp_i == 0 && e.cycle < t_cke[0] + xpr_core())
          bad = $sformatf(
              "%s first MRS %0d cycles after CKE, tXPR is %0d;", bad, e.cycle - t_cke[0], xpr_core()
          );
        exp_i++;
        if (exp_i == 7) begin
          exp_i = 0;
          exp_r++;
        end
      end else if (n_zq < nr) begin
        if (e.kind != elb_dfi_ev::EV_ZQCL || e.rank != n_zq || e.addr[10] != 1)
          bad = $sformatf(
              "%s cycle %0d: command %0d rank %0d, expected ZQCL to rank %0d;",
              bad,
              e.cycle,
              e.kind,
              e.rank,
              n_zq
          );
        n_zq++;
        if (n_zq == nr) done = 1;
      end
    end
    check(fell, "RESET_n did not fall at the second start");
    check(reset_seen, "RESET_n never rose");
    check(env.dfi_ev_lost == 0, $sformatf("%0d DFI events lost", env.dfi_ev_lost));
    for (int r = 0; r < nr; r++) check(t_cke[r] != 0, $sformatf("CKE of rank %0d never rose", r));
    check(t_rst >= t_start + 64'(env.cfg.init_reset_cycles), $sformatf(
          "RESET_n rose %0d core cycles after the start, INIT_RESET_CYCLES %0d",
          t_rst - t_start,
          env.cfg.init_reset_cycles
          ));
    for (int r = 0; r < nr; r++)
      check(t_cke[r] >= t_rst + 64'(env.cfg.init_cke_cycles), $sformatf(
            "CKE of rank %0d %0d cycles after RESET_n, INIT_CKE_CYCLES %0d",
            r,
            t_cke[r] - t_rst,
            env.cfg.init_cke_cycles
            ));
    check(exp_r == nr && n_zq == nr, $sformatf(
          "sequence incomplete: MRS of %0d ranks, ZQCL of %0d ranks", exp_r, n_zq));
    check(bad == "", {"power-up order:", bad});
    // The device model's decoded values.
    for (int r = 0; r < nr; r++)
      for (int n = 0; n < 7; n++) begin
        int v;
        env.get_mr(r, n, v);
        check(v == int'(mrv[r][n]), $sformatf(
              "rank %0d MR%0d: device decoded %05h, programmed %05h", r, n, v, mrv[r][n]));
      end
  endtask

  task traffic(bit [63:0] base);
    env.fill(0, base, 64'h2000);
    for (int i = 0; i < 4; i++)
      env.axi[i%env.cfg.num_ports].push(
          burst(i % env.cfg.num_ports, 0, base + 64'(i) * 64'h800, 512, 8'h1));
    finish();
  endtask

  virtual task run();
    bit [31:0] v;
    env.apply_refresh_check();
    env.cfg.apply_plusargs();
    pick_mr();
    // 1. timing, MR values, map, ports, init settings (firmware order)
    env.fw.program_timing();
    program_mr();
    env.fw.program_map();
    env.fw.program_sched();
    env.fw.program_ports();
    env.fw.program_init();
    // 2.-3. start, wait for the interrupt
    run_init();
    check_sequence(0);
    env.dfi_log_on = 0;
    // 4. ports
    env.fw.enable_ports(8'((1 << env.cfg.num_ports) - 1));
    traffic(64'h0060_0000);
    // A second start with other MR values (init unit specification, "Second start"): ports off,
    // channel quiesced (closed page policy, so that idle banks are precharged), DRAM content lost.
    quiesce_for_init();
    pick_mr();
    program_mr();
    run_init();
    check_sequence(1);
    env.dfi_log_on = 0;
    env.fw.program_sched();
    env.fw.enable_ports(8'((1 << env.cfg.num_ports) - 1));
    traffic(64'h0070_0000);
    env.fw.rd(elb_reg_pkg::ELB_REG_STATUS_OFFSET, v);
    note($sformatf("two init sequences checked, STATUS %08h", v));
  endtask
endclass
