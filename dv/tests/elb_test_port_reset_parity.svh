// elb_test_port_reset_parity: a port reset raises no fault (doc/units/safety.rst, "RAM
// parity"; doc/units/common.rst, the pulse synchronizer). For the B and the R async FIFO of
// every port: a parity error is injected into the FIFO of that port (INJ_CTRL.RAM_SEL 3,
// AFIFO_CH, AFIFO_PORT, FAULT_INJECT.RAM_PARITY) and one write (B) or one-beat read (R) on the
// port answers SLVERR with PARITY_STATUS.AFIFO, FAULT_STATUS.RAM_PARITY and FAULT_CNT[RAM_PARITY]
// one up, as specified; software clears PARITY_STATUS and FAULT_STATUS and fault_ue falls. Then
// the idle port's aresetn is held low for 1 to 40 core cycles and released: no parity error
// happened, so fault_ue stays low, FAULT_STATUS and PARITY_STATUS stay clear and FAULT_CNT does
// not move for 200 core cycles after the release; the port then works again.
class elb_test_port_reset_parity extends elb_test_base;
  localparam int unsigned CLS_PAR = elb_pkg::ELB_FLT_RAM_PARITY;
  localparam bit [11:0] REG_INJ_CTRL = elb_reg_pkg::ELB_REG_INJ_CTRL_OFFSET;
  localparam bit [11:0] REG_PARITY_STATUS = elb_reg_pkg::ELB_REG_PARITY_STATUS_OFFSET;
  localparam int unsigned AFIFO_B = 3;  // INJ_CTRL.AFIFO_CH
  localparam int unsigned AFIFO_R = 4;

  bit [63:0] base;

  function new(elb_tb_env e);
    super.new(e, "port_reset_parity");
  endfunction

  function void check(bit ok, string msg);
    if (ok) env.sb.n_pass++;
    else env.error(msg);
  endfunction

  task rd_reg(bit [11:0] a, output bit [31:0] v);
    env.fw.rd(a, v);
  endtask

  task wr_reg(bit [11:0] a, bit [31:0] v);
    env.fw.wr(a, v);
  endtask

  task fault_status(output bit [31:0] st);
    env.fw.rd(elb_reg_pkg::ELB_REG_FAULT_STATUS_OFFSET, st);
  endtask

  task clear_faults(bit [31:0] mask);
    env.fw.wr(elb_reg_pkg::ELB_REG_FAULT_STATUS_OFFSET, mask);
  endtask

  task fault_count(int unsigned cls, output int unsigned n);
    bit [31:0] v;
    env.fw.rd(12'(elb_reg_pkg::ELB_REG_FAULT_CNT_OFFSET + 4 * cls), v);
    n = v;
  endtask

  task clear_all();
    clear_faults(32'hFFFF);
    wr_reg(REG_PARITY_STATUS, 32'hF);
    env.wait_core(8);
  endtask

  // One injected parity error in FIFO ch of port p, reported as specified, then cleared.
  task inject(int unsigned p, int unsigned ch, bit [63:0] a, string what);
    int unsigned cnt0, cnt1;
    bit [31:0] st;
    elb_axi_txn t;
    fault_count(CLS_PAR, cnt0);
    wr_reg(REG_INJ_CTRL,
           (32'(3) << elb_reg_pkg::ELB_REG_INJ_CTRL_RAM_SEL_LSB) |
           (32'(ch) << elb_reg_pkg::ELB_REG_INJ_CTRL_AFIFO_CH_LSB) |
           (32'(p) << elb_reg_pkg::ELB_REG_INJ_CTRL_AFIFO_PORT_LSB));
    wr_reg(elb_reg_pkg::ELB_REG_FAULT_INJECT_OFFSET, 32'(1) << CLS_PAR);
    if (ch == AFIFO_R) begin
      // The read answers SLVERR: the reference model is told so until the granule is rewritten.
      env.model.corrupt(env.model.gran_of(a), 2, now_ps());
      t = burst(p, 0, a, env.cfg.bus_bytes, 8'h1);
    end else begin
      t = burst(p, 1, a, env.cfg.gran_bytes, 8'h1);
      t.exp_slverr = 1;
    end
    env.axi[p].push(t);
    finish();
    env.wait_core(16);
    if (ch == AFIFO_R)
      check(t.rresp.size() != 0 && t.rresp[0] == RESP_SLVERR, $sformatf(
            "%s: the marked read did not answer SLVERR", what));
    else
      check(t.bresp == RESP_SLVERR, $sformatf("%s: the marked write did not answer SLVERR", what));
    check(env.vif.fault_ue === 1'b1, $sformatf("%s: fault_ue low after the injected error", what));
    rd_reg(REG_PARITY_STATUS, st);
    check(st[elb_pkg::ELB_PAR_AFIFO], $sformatf(
          "%s: PARITY_STATUS %08h without the async FIFO bit", what, st));
    fault_status(st);
    check(st[CLS_PAR], $sformatf("%s: FAULT_STATUS %08h without RAM_PARITY", what, st));
    fault_count(CLS_PAR, cnt1);
    check(cnt1 == cnt0 + 1, $sformatf("%s: FAULT_CNT[RAM_PARITY] %0d, was %0d", what, cnt1, cnt0));
    wr_reg(elb_reg_pkg::ELB_REG_FAULT_INJECT_OFFSET, 0);
    clear_all();
    check(env.vif.fault_ue === 1'b0, $sformatf("%s: fault_ue high after the clears", what));
    // The granule written again: good data for every later read.
    env.axi[p].push(burst(p, 1, a, env.cfg.gran_bytes, 8'h3));
    finish();
  endtask

  // aresetn[p] low for hold core cycles on the idle port: no fault may follow.
  task reset_no_fault(int unsigned p, int unsigned hold, string what);
    int unsigned cnt0, cnt1, n0;
    longint unsigned c0;
    bit [31:0] st;
    fault_count(CLS_PAR, cnt0);
    n0 = env.fault_ue_rise_q.size();
    // aresetn falls in the core cycle after c0 (env.reset_port: 333 ps after the next edge).
    c0 = env.vif.core_cycle;
    env.reset_port(p, hold);
    env.wait_core(200);
    if (env.fault_ue_rise_q.size() > n0)
      env.error($sformatf(
                "%s: fault_ue rose %0d core cycles after aresetn fell, with no parity error",
                what,
                env.fault_ue_rise_q[n0] - c0 - 1
                ));
    else env.sb.n_pass++;
    check(env.vif.fault_ue === 1'b0, $sformatf("%s: fault_ue high after the port reset", what));
    fault_status(st);
    check(st == 0, $sformatf("%s: FAULT_STATUS %08h after the port reset", what, st));
    rd_reg(REG_PARITY_STATUS, st);
    check(st == 0, $sformatf("%s: PARITY_STATUS %08h after the port reset", what, st));
    fault_count(CLS_PAR, cnt1);
    check(cnt1 == cnt0, $sformatf(
          "%s: FAULT_CNT[RAM_PARITY] %0d after the port reset, was %0d", what, cnt1, cnt0));
    clear_all();
  endtask

  virtual task run();
    int unsigned np;
    np = env.cfg.num_ports;
    bring_up();
    base = 64'h0006_0000;
    for (int unsigned p = 0; p < np; p++) env.fill(p, base + 64'(p * 4096), 4096);
    clear_all();
    for (int unsigned p = 0; p < np; p++) begin
      for (int unsigned ch = AFIFO_B; ch <= AFIFO_R; ch++) begin
        int unsigned hold;
        string what;
        hold = (ch == AFIFO_B) ? ((p % 2 == 0) ? 1 : 40) : $urandom_range(40, 2);
        what = $sformatf("port %0d %s FIFO, aresetn low %0d cycles", p, (ch == AFIFO_B) ? "B" : "R",
                         hold);
        inject(p, ch, base + 64'(p * 4096) + 64'(ch * env.cfg.gran_bytes), what);
        reset_no_fault(p, hold, what);
        // The port works after its reset.
        env.axi[p].push(burst(p, 1, base + 64'(p * 4096), env.cfg.gran_bytes, 8'h2));
        env.axi[p].push(burst(p, 0, base + 64'(p * 4096), env.cfg.gran_bytes, 8'h2));
        finish();
        note($sformatf("%s: done", what));
      end
    end
  endtask
endclass
