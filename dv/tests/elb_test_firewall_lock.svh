// elb_test_firewall_lock: the lock of the address firewall's region registers, from the port
// specification ("Address firewall") and the register map: a region locked by its lock bit
// ignores every later write of its registers (the lock bit included) until reset, and each
// ignored write is counted; the other regions still take writes; the global lock does the same
// for the whole table; a controller reset clears every lock and the table. After each step the
// registers read back as the reference model's mirror, and checked traffic on every port
// shows that the decisions follow the mirror (the scoreboard checks every beat and B).
class elb_test_firewall_lock extends elb_test_safety_base;
  elb_ref_firewall fwm;
  elb_firewall_fw fwr;
  bit [63:0] base;
  int unsigned n_pages;

  function new(elb_tb_env e);
    super.new(e, "firewall_lock");
    base = 64'h0040_0000;
    n_pages = 8;
  endfunction

  function void check(bit ok, string msg);
    if (ok) env.sb.n_pass++;
    else env.error(msg);
  endfunction

  function bit [63:0] pg(int unsigned i);
    return (base >> 12) + 64'(i);
  endfunction

  // Every region and the ignored-write count against the mirror.
  task check_table(string what);
    int unsigned n;
    for (int unsigned r = 0; r < fwm.n_regions; r++) fwr.check_region(r, what);
    fwr.lock_count(n);
    check(n == fwr.sat_count(fwr.n_lock_writes), $sformatf(
          "%s: ignored-write count %0d, expected %0d", what, n, fwr.n_lock_writes));
  endtask

  // A read and a full write of one granule per page of the window from every port, secure and
  // non-secure: each decided by the model, checked by the scoreboard.
  task probe(string what);
    int unsigned np;
    int unsigned d0;
    np = env.cfg.num_ports;
    d0 = fwm.n_denied_burst;
    for (int unsigned i = 0; i < n_pages; i++) begin
      for (int unsigned p = 0; p < np; p++) begin
        bit [63:0] a;
        elb_axi_txn t;
        a = base + (64'(i) << 12) + 64'(p * env.cfg.gran_bytes);
        t = burst(p, 0, a, env.cfg.gran_bytes, 8'(i));
        t.prot[1] = (i + p) % 2;
        env.axi[p].push(t);
        t = burst(p, 1, a + 64'h800, env.cfg.gran_bytes, 8'(i));
        t.prot[1] = (i + p + 1) % 2;
        env.axi[p].push(t);
      end
    end
    finish();
    note($sformatf(
         "%s: %0d of %0d probe bursts denied", what, fwm.n_denied_burst - d0, 2 * n_pages * np));
  endtask

  task fill_window();
    env.fill(0, base, 64'(n_pages) << 12);
  endtask

  // Region settings used by the steps: region 1 denies port 0's writes in pages 0 and 1,
  // region 2 denies non-secure accesses in pages 2 and 3, region 3 denies the last port's
  // reads in pages 4 to 7.
  task program_regions();
    int unsigned np;
    np = env.cfg.num_ports;
    fwr.set_region(1, 1, pg(0), pg(1), 8'hFF, 8'hFE, 0);
    fwr.set_region(2, 1, pg(2), pg(3), 8'hFF, 8'hFF, 1);
    fwr.set_region(3, 1, pg(4), pg(7), 8'hFF & ~(8'(1) << (np - 1)), 8'hFF, 0);
  endtask

  virtual task run();
    bit [31:0] v;
    fwm = new(elb_firewall_fw::regions_of(env.cfg), env.cfg.num_ports);
    env.sb.fwall = fwm;
    env.sb.fw_cov = new();
    fwr = new(env.cfg, env.fw, fwm);
    bring_up();
    fwr.check_reset_state();
    check_table("reset state");
    fill_window();
    program_regions();
    check_table("regions programmed");
    probe("regions programmed");
    // Region lock: region 1 locked; a rewrite opening it, and one clearing its lock bit, are
    // ignored and counted; region 2 still takes a write.
    fwr.lock_region(1);
    check_table("region 1 locked");
    fwr.set_region(1, 1, pg(0), pg(7), 8'hFF, 8'hFF, 0);
    fwr.wr_region(1, fwr.OFS_CTRL, 32'h0);
    fwr.set_region(2, 1, pg(2), pg(2), 8'hFF, 8'hFF, 1);
    check_table("region 1 rewritten under its lock");
    probe("region 1 locked");
    // Global lock: every region ignores writes (region 3 never had its own lock), and the
    // global lock cannot be cleared.
    fwr.lock_all();
    fw_ctrl_write(32'h0);
    fwr.set_region(3, 0, 0, 0, 8'hFF, 8'hFF, 0);
    fwr.set_region(2, 1, pg(2), pg(3), 8'hFF, 8'hFF, 0);
    fwr.set_region(0, 1, 0, 0, 8'h00, 8'h00, 0);
    check_table("table locked and rewritten");
    env.fw.rd(fwr.REG_CTRL, v);
    check(v[0], $sformatf("global lock reads %08h after a write of 0 under it", v));
    probe("table locked");
    // Controller reset: every lock, region and count back to the reset state; the table takes
    // writes again.
    env.reset_all(16);
    fwm.reset();
    fwr.n_lock_writes = 0;
    bring_up();
    fwr.check_reset_state();
    check_table("after the controller reset");
    fill_window();
    program_regions();
    fwr.lock_region(3);
    fwr.set_region(1, 1, pg(0), pg(1), 8'hFF, 8'hFF, 0);
    check_table("programmed again after the reset");
    probe("after the reset");
  endtask

  // A write of the global control register under the global lock (ignored, counted).
  task fw_ctrl_write(bit [31:0] v);
    env.fw.wr(fwr.REG_CTRL, v);
    fwr.n_lock_writes++;
  endtask
endclass
