// elb_test_fault_inject_data: the safety monitor's data-path injections (safety monitor
// specification, "Error injection", "RAM parity"), each with the status bit of its class, the
// counter, the class output, the interrupt, the detector's status register and the cycles from
// the cause to the output against the bound: a one-bit and a two-bit ECC injection into a
// written granule (read corrected with ECC_CE, read SLVERR with ECC_UE), a parity injection into
// the write data SRAM (the write's data poisoned, RAM_PARITY; its read-back ECC_UE) and into a
// return buffer (that read of written data SLVERR, RAM_PARITY, the injection no longer pending).
// An injection inverts the stored parity bit 0 whatever its value, so each parity case runs on
// N_PAR granules of random data (stored bit 0 both 0 and 1 among them, with high probability).
// The ECC cases also check the cycle of fault_ce / fault_ue against the detection bound of
// "Fault reporting" from the burst's last dfi_rddata_valid word; +DV_CA_PARITY=1 runs the ECC
// cases alone with CA parity on (the bound then includes the alert window; the RAM parity cases'
// bounds are those of CA parity off).
// The bounds from a read's AR allow one refresh unit operation (REF or ZQCS, "Replay duration"'s
// foreign_wait) between the AR and the read's data.
class elb_test_fault_inject_data extends elb_test_safety_base;
  localparam int unsigned N_PAR = 8;  // granules per parity case
  // ECC detection bound ("Fault reporting", ECC_CE): DFI read path 1 and decoder 2 cycles to the
  // fill, in which the read leaves the replay buffer at the earliest; then the leave registered
  // in the safety monitor, the release and the registered report (ECC datapath specification,
  // "Reporting once").
  localparam int unsigned ECC_FILL_LAT = 3;
  localparam int unsigned ECC_REL_LAT = 3;

  // Cycle of the single RD or RDA of the DFI log; 0 and an error when there is not exactly one.
  function longint unsigned logged_rd(string what);
    int unsigned n;
    longint unsigned c;
    n = 0;
    c = 0;
    foreach (env.dfi_ev[i]) begin
      if (env.dfi_ev[i].kind inside {elb_dfi_ev::EV_RD, elb_dfi_ev::EV_RDA}) begin
        n++;
        c = env.dfi_ev[i].cycle;
      end
    end
    if (n != 1) env.error($sformatf("%s: %0d read commands on the DFI, expected 1", what, n));
    return c;
  endfunction

  // fault_ce / fault_ue (rise at index n0) against the bound from the read's burst: its last
  // dfi_rddata_valid word t (index nv of the testbench's queue) and its RD cycle c; the read
  // leaves the replay buffer at f = t + 3, with CA parity on at max(f, c + ALERT_WINDOW), and
  // the source bit follows 3 cycles later, the class output 3 after that.
  task ecc_latency(ref longint unsigned rise_q[$], input int unsigned n0, input int unsigned nv,
                   input longint unsigned c, input string what);
    bit [31:0] v;
    bit par;
    int unsigned w;
    longint unsigned t, leave, exp_out;
    bit ok;
    wait_grow(rise_q, n0, 200, ok);
    rd_reg(elb_reg_pkg::ELB_REG_DFI_CTRL_OFFSET, v);
    par = v[elb_reg_pkg::ELB_REG_DFI_CTRL_PARITY_EN_LSB];
    rd_reg(elb_reg_pkg::ELB_REG_ALERT_WINDOW_OFFSET, v);
    w = v[elb_reg_pkg::ELB_REG_ALERT_WINDOW_VALUE_LSB+:elb_reg_pkg::ELB_REG_ALERT_WINDOW_VALUE_W];
    if (env.rdv_last_q.size() != nv + 1 || rise_q.size() <= n0) begin
      env.error($sformatf(
                "%s: %0d read bursts on the DFI (expected 1), %0d class output rises",
                what,
                env.rdv_last_q.size() - nv,
                rise_q.size() - n0
                ));
      return;
    end
    t = env.rdv_last_q[nv];
    leave = t + ECC_FILL_LAT;
    if (par && c + w > leave) leave = c + w;
    exp_out = leave + ECC_REL_LAT + FAULT_OUT_LAT;
    if (rise_q[n0] != exp_out)
      env.error($sformatf(
                "%s: class output %0d cycles after the last dfi_rddata_valid word, specified %0d",
                what,
                longint'(rise_q[n0]) - longint'(t),
                exp_out - t
                ));
    else env.sb.n_pass++;
    note($sformatf(
         "%s: class output %0d cycles after the last dfi_rddata_valid word, specified %0d %s",
         what,
         rise_q[n0] - t,
         exp_out - t,
         $sformatf(
             "(CA parity %s, RD %0d cycles before that word, ALERT_WINDOW %0d)",
             str_if(
                 par, "on", "off"
             ),
             t - c,
             w
         )
         ));
  endtask

  function new(elb_tb_env e);
    super.new(e, "fault_inject_data");
  endfunction

  // ECC injection into the next coded write burst; nbits 1 (corrected) or 2 (uncorrectable).
  task ecc_case(bit [63:0] a, int unsigned nbits);
    int unsigned cls;
    int unsigned cnt0;
    int unsigned n0;
    int unsigned nv;
    longint unsigned c;
    string what;
    bit [31:0] st;
    elb_axi_txn w;
    elb_axi_txn r;
    cls  = (nbits == 1) ? elb_pkg::ELB_FLT_ECC_CE : elb_pkg::ELB_FLT_ECC_UE;
    what = (nbits == 1) ? "ECC injection, one bit" : "ECC injection, two bits";
    fault_count(cls, cnt0);
    wr_reg(REG_INJ_CTRL, 32'(2) << 4);  // one-shot, any address, beat 2
    wr_reg(REG_INJ_DATA_MASK, (nbits == 1) ? 32'h0000_0010 : 32'h0001_0010);
    wr_reg(REG_INJ_CHECK_MASK, 0);
    wr_reg(elb_reg_pkg::ELB_REG_FAULT_INJECT_OFFSET, 32'(1) << cls);
    rd_reg(REG_INJ_STATUS, st);
    if (!st[0]) env.error($sformatf("INJ_STATUS %08h: ECC injection not pending when armed", st));
    w = burst(0, 1, a, env.cfg.gran_bytes, 8'h2);
    env.axi[0].push(w);
    finish();
    env.wait_core(200);  // the write reaches DRAM
    rd_reg(REG_INJ_STATUS, st);
    if (st[0]) env.error($sformatf("INJ_STATUS %08h: ECC injection still pending", st));
    wr_reg(elb_reg_pkg::ELB_REG_FAULT_INJECT_OFFSET, 0);
    if (nbits >= 2) env.model.corrupt(env.model.gran_of(a), 2, now_ps());
    n0 = (nbits == 1) ? env.fault_ce_rise_q.size() : env.fault_ue_rise_q.size();
    nv = env.rdv_last_q.size();
    env.dfi_ev.delete();
    env.dfi_log_on = 1;
    r = burst(0, 0, a, env.cfg.gran_bytes, 8'h3);
    env.axi[0].push(r);
    finish();
    env.dfi_log_on = 0;
    c = logged_rd(what);
    if (nbits == 1) ecc_latency(env.fault_ce_rise_q, n0, nv, c, what);
    else ecc_latency(env.fault_ue_rise_q, n0, nv, c, what);
    if (nbits == 1)
      expect_fault(cls, cnt0, cyc_of_ps(r.t_addr), cyc(
                   env.cfg.tm.rp + env.cfg.tm.rcd + env.cfg.tm.al + env.cfg.tm.cl + env.cfg.tm.pl
                   ) + 16 + FAULT_BOUND + foreign_wait(), env.fault_ce_rise_q, n0, what);
    else
      expect_fault(cls, cnt0, cyc_of_ps(r.t_addr), cyc(
                   env.cfg.tm.rp + env.cfg.tm.rcd + env.cfg.tm.al + env.cfg.tm.cl + env.cfg.tm.pl
                   ) + 16 + FAULT_BOUND + foreign_wait(), env.fault_ue_rise_q, n0, what);
    // overwrite: good again
    env.axi[0].push(burst(0, 1, a, env.cfg.gran_bytes, 8'h4));
    finish();
    env.axi[0].push(burst(0, 0, a, env.cfg.gran_bytes, 8'h5));
    finish();
  endtask

  // Parity injection into the write data SRAM: the write's data is read with a parity error
  // and written as poison (reads of it answer SLVERR).
  task wsram_parity_case(bit [63:0] a);
    int unsigned cnt0;
    int unsigned n0;
    bit [31:0] st;
    elb_axi_txn w;
    elb_axi_txn r;
    fault_count(elb_pkg::ELB_FLT_RAM_PARITY, cnt0);
    wr_reg(REG_INJ_CTRL, 32'(0) << 8);  // RAM_SEL 0: write data SRAM
    wr_reg(elb_reg_pkg::ELB_REG_FAULT_INJECT_OFFSET, 32'(1) << elb_pkg::ELB_FLT_RAM_PARITY);
    n0 = env.fault_ue_rise_q.size();
    w  = burst(0, 1, a, env.cfg.gran_bytes, 8'h1);
    env.axi[0].push(w);
    finish();
    // the poisoned write: every later read of the granule answers SLVERR
    env.model.corrupt(env.model.gran_of(a), 2, now_ps());
    expect_fault(elb_pkg::ELB_FLT_RAM_PARITY, cnt0, cyc_of_ps(w.t_addr), cyc(
                 env.cfg.tm.al + env.cfg.tm.cwl + env.cfg.tm.pl) + 400, env.fault_ue_rise_q, n0,
                 "write data SRAM parity");
    wr_reg(elb_reg_pkg::ELB_REG_FAULT_INJECT_OFFSET, 0);
    rd_reg(REG_PARITY_STATUS, st);
    if (!st[0]) env.error($sformatf("PARITY_STATUS %08h: WSRAM not set", st));
    wr_reg(REG_PARITY_STATUS, 32'h7);
    r = burst(0, 0, a, env.cfg.gran_bytes, 8'h2);
    env.axi[0].push(r);
    finish();
    // The poisoned granule reads as ECC_UE ("Fault reporting": poison pattern); the class output
    // is a level, so the status is cleared before the next case expects fault_ue to rise.
    env.wait_core(8);
    fault_status(st);
    if (!st[elb_pkg::ELB_FLT_ECC_UE])
      env.error($sformatf("poisoned granule read: FAULT_STATUS %08h without ECC_UE", st));
    else env.sb.n_pass++;
    clear_faults(32'(1) << elb_pkg::ELB_FLT_ECC_UE);
    env.axi[0].push(burst(0, 1, a, env.cfg.gran_bytes, 8'h3));
    finish();
  endtask

  // Parity injection into a return buffer: the next read fill is read back with a parity error
  // and that read answers SLVERR. The granule holds written data with clean check bits, so the
  // parity error is the read's only error (an unwritten granule would decode as ECC_UE as well);
  // the reference model expects SLVERR for it until it is written again.
  task rob_parity_case(bit [63:0] a);
    int unsigned cnt0;
    int unsigned n0;
    bit [31:0] st;
    elb_axi_txn r;
    fault_count(elb_pkg::ELB_FLT_RAM_PARITY, cnt0);
    wr_reg(REG_INJ_CTRL, 32'(1) << 8);  // RAM_SEL 1: return buffers
    wr_reg(elb_reg_pkg::ELB_REG_FAULT_INJECT_OFFSET, 32'(1) << elb_pkg::ELB_FLT_RAM_PARITY);
    n0 = env.fault_ue_rise_q.size();
    env.model.corrupt(env.model.gran_of(a), 2, now_ps());
    r = burst(0, 0, a, env.cfg.gran_bytes, 8'h1);
    env.axi[0].push(r);
    finish();
    rd_reg(REG_INJ_STATUS, st);
    if (st[2]) env.error($sformatf("INJ_STATUS %08h: RAM parity injection still pending", st));
    wr_reg(elb_reg_pkg::ELB_REG_FAULT_INJECT_OFFSET, 0);
    if (r.rresp[0] != RESP_SLVERR)
      env.error($sformatf("return-buffer parity: read answered %0d, expected SLVERR", r.rresp[0]));
    else env.sb.n_pass++;
    expect_fault(elb_pkg::ELB_FLT_RAM_PARITY, cnt0, cyc_of_ps(r.t_addr), cyc(
                 env.cfg.tm.rp + env.cfg.tm.rcd + env.cfg.tm.al + env.cfg.tm.cl + env.cfg.tm.pl
                 ) + 24 + FAULT_BOUND + foreign_wait(), env.fault_ue_rise_q, n0,
                 "return buffer parity");
    rd_reg(REG_PARITY_STATUS, st);
    if (!st[1]) env.error($sformatf("PARITY_STATUS %08h: ROB not set", st));
    wr_reg(REG_PARITY_STATUS, 32'h7);
    // written again: good data for every later read
    env.axi[0].push(burst(0, 1, a, env.cfg.gran_bytes, 8'h2));
    finish();
    env.axi[0].push(burst(0, 0, a, env.cfg.gran_bytes, 8'h3));
    finish();
  endtask

  virtual task run();
    bit [63:0] base;
    int unsigned gb;
    int unsigned par;
    gb = env.cfg.gran_bytes;
    if (!$value$plusargs("DV_CA_PARITY=%d", par)) par = 0;
    if (par != 0) parity_on();
    bring_up();
    enable_fault_irq(16'hFFFF & ~16'(1 << elb_pkg::ELB_FLT_DECERR));
    base = 64'h0040_0000;
    env.fill(0, base, 64'h2000);
    ecc_case(base + 64'(4 * gb), 1);
    ecc_case(base + 64'(8 * gb), 2);
    if (par == 0) begin
      for (int unsigned k = 0; k < N_PAR; k++) wsram_parity_case(base + 64'((12 + 3 * k) * gb));
      for (int unsigned k = 0; k < N_PAR; k++) rob_parity_case(base + 64'((40 + 3 * k) * gb));
    end
    note($sformatf("%0d fault cases", n_case));
  endtask
endclass
