// elb_test_firewall_lock: the locks of the address firewall's registers, from the register map
// ("Address firewall") and the register block's specification: FW_ATTR[r].LOCK locks the three
// registers of region r, FW_CTRL.LOCK every region register and FW_CTRL; the write that sets a
// lock takes effect with all its fields; every later write to a locked register is ignored,
// answered without PSLVERR and counted in FW_LOCK_CNT (not cleared by CNT_CTRL.CLEAR); only
// the core reset clears the locks, the table and FW_LOCK_CNT (an APB reset alone keeps them).
// Also: region 0's base and limit, and the registers of regions beyond the configuration's
// count, read 0 and ignore writes; the log clear works under the global lock. After each step every region, FW_CTRL and
// FW_LOCK_CNT read back as the reference model's mirror, and checked traffic on every port
// (a read and a write per page, secure and non-secure) shows that the decisions follow it.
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

  // Every region, FW_CTRL and the ignored-write count against the mirror.
  task check_table(string what);
    int unsigned n;
    for (int unsigned r = 0; r < fwm.n_regions; r++) fwr.check_region(r, what);
    fwr.check_ctrl(what);
    fwr.lock_count(n);
    check(n == fwr.n_lock_writes, $sformatf(
          "%s: FW_LOCK_CNT %0d, expected %0d", what, n, fwr.n_lock_writes));
  endtask

  // A read and a full write of one granule per page of the window from every port, secure and
  // non-secure in turn, and the log's count against the model.
  task probe(string what);
    int unsigned np, d0, cnt;
    elb_firewall_rec first, last;
    np = env.cfg.num_ports;
    fwr.clear_log();
    d0 = fwm.n_denied_burst;
    for (int unsigned i = 0; i < n_pages; i++) begin
      for (int unsigned p = 0; p < np; p++) begin
        bit [63:0] a;
        elb_axi_txn t;
        a = base + (64'(i) << 12) + 64'(p * env.cfg.gran_bytes);
        t = burst(p, 0, a, env.cfg.gran_bytes, 8'(i));
        t.prot[1] = 1'((i + p) % 2);
        env.axi[p].push(t);
        t = burst(p, 1, a + 64'h800, env.cfg.gran_bytes, 8'(i));
        t.prot[1] = 1'((i + p + 1) % 2);
        env.axi[p].push(t);
      end
    end
    finish();
    fwr.read_log(first, last, cnt);
    check(cnt == fwm.n_denied_gran, $sformatf(
          "%s: FW_CNT %0d, expected %0d", what, cnt, fwm.n_denied_gran));
    note($sformatf(
         "%s: %0d of %0d probe bursts denied", what, fwm.n_denied_burst - d0, 2 * n_pages * np));
    clear_faults(32'(1) << fwr.FLT_FIREWALL);
  endtask

  // Region 1 denies port 0's writes in pages 0 and 1, region 2 non-secure accesses in pages 2
  // and 3, region 3 the last port's reads in pages 4 to 7.
  task program_regions();
    int unsigned np;
    np = env.cfg.num_ports;
    fwr.set_region(1, 1, pg(0), pg(1), 8'hFF, 8'hFE, 0);
    fwr.set_region(2, 1, pg(2), pg(3), 8'hFF, 8'hFF, 1);
    fwr.set_region(3, 1, pg(4), pg(7), 8'hFF & ~(8'(1) << (np - 1)), 8'hFF, 0);
  endtask

  // Registers that hold nothing: region 0's base and limit, and every register of the regions
  // beyond the configuration's count (read 0, writes ignored without an error).
  task absent_registers();
    bit [31:0] v;
    env.fw.wr(fwr.reg_of(0, fwr.OFS_BASE), 32'h0123_4567);
    env.fw.wr(fwr.reg_of(0, fwr.OFS_LIMIT), 32'h0765_4321);
    for (int unsigned r = fwm.n_regions; r < fwm.MAX_REGIONS; r++) begin
      env.fw.wr(fwr.reg_of(r, fwr.OFS_BASE), 32'h1);
      env.fw.wr(fwr.reg_of(r, fwr.OFS_LIMIT), 32'h2);
      env.fw.wr(fwr.reg_of(r, fwr.OFS_ATTR), 32'hFFFF_FFFF);
    end
    fwr.check_region(0, "region 0 base and limit written");
    for (int unsigned r = fwm.n_regions; r < fwm.MAX_REGIONS; r++) begin
      for (int unsigned k = 0; k < 3; k++) begin
        env.fw.rd(fwr.reg_of(r, 4 * k), v);
        check(v == 0, $sformatf(
              "region %0d (beyond the %0d of this configuration), register +%0d reads %08h",
              r,
              fwm.n_regions,
              4 * k,
              v
              ));
      end
    end
  endtask

  virtual task run();
    bit [31:0] v;
    int unsigned n;
    elb_firewall_rec first, last;
    fwm = env.fwall;
    fwr = new(env.cfg, env.fw, fwm);
    bring_up();
    fwr.check_reset_state();
    check_table("reset state");
    absent_registers();
    check_table("absent registers written");
    env.fill(0, base, 64'(n_pages) << 12);
    program_regions();
    check_table("regions programmed");
    probe("regions programmed");
    // Region lock: the write setting region 1's lock also changes its fields; a rewrite
    // opening it and one clearing its lock bit are ignored and counted; region 2 still takes
    // writes.
    fwr.wr_region(1, fwr.OFS_ATTR, fwr.attr(1, 8'hFF, 8'hFC, 0, 1));
    check_table("region 1 locked with new permissions");
    fwr.set_region(1, 1, pg(0), pg(7), 8'hFF, 8'hFF, 0);
    fwr.wr_region(1, fwr.OFS_ATTR, 32'h0);
    fwr.set_region(2, 1, pg(2), pg(2), 8'hFF, 8'hFF, 1);
    check_table("region 1 rewritten under its lock");
    probe("region 1 locked");
    // Global lock, set together with the uncorrectable kind: every region ignores writes
    // (region 3 has no lock of its own), FW_CTRL too (the lock and the kind stay); the counter
    // survives CNT_CTRL.CLEAR; the log clear still works.
    fwr.wr_ctrl(1, 1);
    check_table("table locked");
    fwr.wr_ctrl(0, 0);
    fwr.set_region(3, 0, 0, 0, 8'hFF, 8'hFF, 0);
    fwr.set_region(2, 1, pg(2), pg(3), 8'hFF, 8'hFF, 0);
    fwr.set_region(0, 1, 0, 0, 8'h00, 8'h00, 0);
    env.fw.wr(elb_reg_pkg::ELB_REG_CNT_CTRL_OFFSET,
              32'(1) << elb_reg_pkg::ELB_REG_CNT_CTRL_CLEAR_LSB);
    check_table("table locked and rewritten, counters cleared");
    probe("table locked");
    // An APB reset alone (presetn) keeps the locks: they last until the core reset.
    env.reset_apb(4);
    check_table("after an APB reset");
    fwr.clear_log();
    fwr.read_log(first, last, n);
    check(!first.valid && n == 0, $sformatf(
          "log clear under the global lock: FW_LOG_STATUS.VALID %0d, FW_CNT %0d", first.valid, n));
    // Core reset: locks, table, fault kind and FW_LOCK_CNT back to the reset state; the table
    // takes writes again and can be locked again.
    env.reset_all(16);
    fwr.n_lock_writes = 0;
    fwr.fault_ue = 0;
    bring_up();
    fwr.check_reset_state();
    check_table("after the core reset");
    env.fill(0, base, 64'(n_pages) << 12);
    program_regions();
    fwr.lock_region(3);
    fwr.set_region(3, 1, pg(4), pg(7), 8'hFF, 8'hFF, 0);
    fwr.set_region(1, 1, pg(0), pg(1), 8'hFF, 8'hFF, 0);
    check_table("programmed and region 3 locked after the reset");
    probe("after the reset");
    env.fw.rd(fwr.REG_CTRL, v);
    check(!v[fwr.CTRL_LOCK], $sformatf("FW_CTRL %08h after the reset: still locked", v));
  endtask
endclass
