// elb_test_apb_regs: every register of the register map (doc/registers.rst, field tables typed in
// here from that document): reset values (read before any write), access types (RW read as
// written within the field widths, RO writes ignored, W1C cleared by a 1 only, WO actions read
// 0), byte strobes, PSLVERR and no effect for undefined offsets and for writes to registers
// with only RO fields, and the shadowed timing set: a shadow write reads back at once but the
// active value (seen as the row-miss read latency, which grows by the converted tRCD) changes
// only at a commit; TIMING_APPLY.REQ waits while the channel is busy and commits once it is
// quiesced (APPLIED, APPLY_DONE). Status, interrupt and fault registers are exercised with the
// init sequence, a decode error and the statistics counters.
class elb_test_apb_regs extends elb_test_base;
  typedef struct {
    string name;
    bit [11:0] off;
    bit [31:0] rw;  // RW bits
    bit [31:0] w1c;  // W1C bits
    bit [31:0] wo;  // WO bits (read 0)
    bit [31:0] rst;  // reset value of RW and W1C bits, and the value of RO bits known at reset
  } reg_t;
  reg_t regs[$];

  function new(elb_tb_env e);
    super.new(e, "apb_regs");
  endfunction

  function void check(bit ok, string msg);
    if (ok) env.sb.n_pass++;
    else env.error(msg);
  endfunction

  function void add(string n, bit [11:0] off, bit [31:0] rw, bit [31:0] w1c, bit [31:0] wo,
                    bit [31:0] rst);
    reg_t r;
    r.name = n;
    r.off  = off;
    r.rw   = rw;
    r.w1c  = w1c;
    r.wo   = wo;
    r.rst  = rst;
    regs.push_back(r);
  endfunction

  // The register map of doc/registers.rst ("Register fields"), with the values of the RO fields
  // right after reset (before init: no fault, no count, channel quiesced, reset timing applied).
  function void build_map();
    int unsigned t_rst[31] = '{
        22,
        22,
        52,
        74,
        4,
        8,
        34,
        4,
        8,
        4,
        12,
        24,
        12,
        2,
        2,
        8,
        24,
        10,
        8,
        128,
        560,
        6240,
        576,
        576,
        1024,
        1024,
        512,
        22,
        16,
        0,
        0
    };
    int unsigned row0[6] = '{17, 20, 23, 26, 29, 32};
    int unsigned row1[6] = '{18, 21, 24, 27, 30, 0};
    int unsigned row2[6] = '{19, 22, 25, 28, 31, 0};
    bit [31:0] hw;
    hw = 32'(env.cfg.num_ports) | (32'(env.cfg.hw.num_ranks) << 4) |
        (32'(env.cfg.hw.num_bg) << 8) | (32'(env.cfg.hw.dfi_ratio) << 12) |
        (32'(env.cfg.gran_bytes) << 16) | (32'(env.cfg.hw.dq_check_w != 0) << 24);
    add("ID", 12'h000, 0, 0, 0, 32'hEDDC_0100);
    add("HW_CFG", 12'h004, 0, 0, 0, hw);
    add("INIT_CTRL", 12'h010, 0, 0, 32'h1, 0);
    add("TIMING_APPLY", 12'h014, 0, 0, 32'h1, 32'h200);
    add("STATUS", 12'h018, 0, 0, 0, 32'h8);
    add("CNT_CTRL", 12'h01C, 0, 0, 32'h1, 0);
    add("IRQ_STATUS", 12'h020, 0, 32'h7, 0, 0);
    add("IRQ_ENABLE", 12'h024, 32'hFFFF_0007, 0, 0, 0);
    add("FAULT_STATUS", 12'h028, 0, 32'hFFFF, 0, 0);
    add("FAULT_INJECT", 12'h02C, 32'hFFFF, 0, 0, 0);
    add("FAULT_CLASS", 12'h030, 0, 0, 0, 32'h2BD6);
    add("ECC_LOG_STATUS", 12'h034, 0, 32'h1, 0, 0);
    add("ECC_LOG_ADDR_LO", 12'h038, 0, 0, 0, 0);
    add("ECC_LOG_ADDR_HI", 12'h03C, 0, 0, 0, 0);
    for (int i = 0; i < 16; i++)
    add($sformatf("FAULT_CNT[%0d]", i), 12'(12'h040 + 4 * i), 0, 0, 0, 0);
    for (int i = 0; i < 8; i++) begin
      add($sformatf("PORT_RD_CNT[%0d]", i), 12'(12'h080 + 8 * i), 0, 0, 0, 0);
      add($sformatf("PORT_WR_CNT[%0d]", i), 12'(12'h084 + 8 * i), 0, 0, 0, 0);
    end
    add("ROW_HIT_CNT", 12'h0C0, 0, 0, 0, 0);
    add("ROW_MISS_CNT", 12'h0C4, 0, 0, 0, 0);
    // T_RCD (T_0) to T_PL (T_30) in offset order; T_RFC to T_ZQOPER (T_20 to T_26) are 16 bits
    for (int i = 0; i < 31; i++)
    add($sformatf("T_%0d", i), 12'(12'h100 + 4 * i), (i >= 20 && i <= 26) ? 32'hFFFF : 32'hFF, 0, 0,
        t_rst[i]);
    add("DFI_WRLAT", 12'h180, 32'hFF, 0, 0, 14);
    add("DFI_WRDATA", 12'h184, 32'hFF, 0, 0, 2);
    add("DFI_RDDATA_EN", 12'h188, 32'hFF, 0, 0, 20);
    add("DFI_RDLAT_MAX", 12'h18C, 32'hFF, 0, 0, 16);
    add("DFI_CTRL", 12'h190, 32'hFFFF_FF03, 0, 0, 32'h6660_0900);
    for (int r = 0; r < 2; r++)
    for (int n = 0; n < 7; n++)
    add($sformatf("MR[%0d][%0d]", r, n), 12'(12'h200 + 32 * r + 4 * n), 32'h3FFFF, 0, 0, 0);
    add("INIT_RESET_CYCLES", 12'h280, 32'hFF_FFFF, 0, 0, 80000);
    add("INIT_CKE_CYCLES", 12'h284, 32'hFF_FFFF, 0, 0, 200000);
    add("INIT_CFG", 12'h288, 32'h1_0103, 0, 0, 32'h1_0001);
    add("TRAIN_CTRL", 12'h2C0, 32'h7, 0, 0, 32'h7);
    add("TRAIN_STATUS", 12'h2C4, 0, 0, 0, 0);
    for (int i = 0; i < 9; i++)
    add($sformatf("TRAIN_TAP[%0d]", i), 12'(12'h2D0 + 4 * i), 32'h7F_7F7F, 0, 0, 0);
    add("MAP_RANK", 12'h300, 32'h3F, 0, 0, 33);
    add("MAP_BANK", 12'h304, 32'h3F3F_3F3F, 0, 0, 32'h100F_0706);
    add("MAP_XOR", 12'h308, 32'h9F9F_9F9F, 0, 0, 32'h8483_8180);
    add("MAP_CAPACITY", 12'h30C, 32'hFFFF, 0, 0, 16384);
    for (int i = 0; i < 6; i++)
    add($sformatf("MAP_ROW[%0d]", i), 12'(12'h310 + 4 * i), 32'h3F_3F3F, 0, 0,
        32'(row0[i]) | (32'(row1[i]) << 8) | (32'(row2[i]) << 16));
    add("MAP_COL[0]", 12'h330, 32'h3F3F_3F3F, 0, 0, 32'h0B0A_0908);
    add("MAP_COL[1]", 12'h334, 32'h3F3F_3F3F, 0, 0, 32'h000E_0D0C);
    for (int i = 0; i < 8; i++)
    add($sformatf("PORT_CFG[%0d]", i), 12'(12'h400 + 4 * i), 32'h0000_0F3F, 0, 0, 32'h108);
    add("PORT_EN", 12'h420, 32'hFF, 0, 0, 0);
    add("QOS_CLASS", 12'h424, 32'hFFFF_FFFF, 0, 0, 32'hAA55_5500);
    add("RD_HP_RESERVE", 12'h428, 32'h7F, 0, 0, 2);
    add("RD_TIMEOUT", 12'h42C, 32'hFFFF, 0, 0, 0);
    add("WR_TIMEOUT", 12'h430, 32'hFFFF, 0, 0, 0);
    add("EXCL_CTRL", 12'h434, 32'h1, 0, 0, 1);
    add("QOS_REG_WINDOW", 12'h440, 32'hFFFF, 0, 0, 1024);
    add("QOS_INTF_CTRL", 12'h444, 32'h3, 0, 0, 0);
    add("QOS_INTF_WINDOW", 12'h448, 32'hFFFF, 0, 0, 4096);
    add("QOS_INTF_THRESHOLD", 12'h44C, 32'hFFFF, 0, 0, 64);
    for (int i = 0; i < 8; i++) begin
      add($sformatf("QOS_REG_RD[%0d]", i), 12'(12'h460 + 4 * i), 32'h80FF_FFFF, 0, 0, 32'h4_0000);
      add($sformatf("QOS_REG_WR[%0d]", i), 12'(12'h480 + 4 * i), 32'h80FF_FFFF, 0, 0, 32'h4_0000);
      add($sformatf("QOS_REG_RD_CNT[%0d]", i), 12'(12'h4A0 + 4 * i), 0, 0, 0, 0);
      add($sformatf("QOS_REG_WR_CNT[%0d]", i), 12'(12'h4C0 + 4 * i), 0, 0, 0, 0);
      add($sformatf("QOS_INTF_CNT[%0d]", i), 12'(12'h720 + 4 * i), 0, 0, 0, 0);
      add($sformatf("QOS_INTF_GAP[%0d]", i), 12'(12'h740 + 4 * i), 0, 0, 0, 0);
    end
    add("QOS_INTF_STATUS", 12'h700, 0, 0, 0, 0);
    add("SCHED_CTRL", 12'h500, 32'h131, 0, 0, 32'h100);
    add("SCHED_GROUP", 12'h504, 32'hFF, 0, 0, 8);
    add("SCHED_WM", 12'h508, 32'h3F3F, 0, 0, 32'h0206);
    add("SCHED_PROMOTE", 12'h50C, 32'hFFF, 0, 0, 0);
    add("REF_CTRL", 12'h600, 32'hFF1, 0, 0, 32'h881);
    add("ZQCS_INTERVAL", 12'h604, 32'hFF_FFFF, 0, 0, 0);
    add("CTRLUPD_INTERVAL", 12'h608, 32'hFF_FFFF, 0, 0, 0);
    add("PD_IDLE", 12'h60C, 32'hFFFF, 0, 0, 0);
    add("SR_IDLE", 12'h610, 32'hFF_FFFF, 0, 0, 0);
    add("QUIESCE_CTRL", 12'h614, 32'h1, 0, 0, 0);
    // ECC scrubber and error log (doc/registers.rst, "ECC error log" and "Patrol scrubber")
    add("SCRUB_INTERVAL", 12'hC40, 32'hFF_FFFF, 0, 0, 0);
    add("SCRUB_START", 12'hC44, 32'hFFFF_FFFF, 0, 0, 0);
    add("SCRUB_END", 12'hC48, 32'hFFFF_FFFF, 0, 0, 0);
    add("SCRUB_CTRL", 12'hC4C, 0, 0, 32'h1, 0);
    add("SCRUB_STATUS", 12'hC50, 0, 0, 0, 0);
    add("SCRUB_ADDR", 12'hC54, 0, 0, 0, 0);
    add("SCRUB_PASSES", 12'hC58, 0, 0, 0, 0);
    add("SCRUB_GRANULES", 12'hC5C, 0, 0, 0, 0);
    add("SCRUB_CE", 12'hC60, 0, 0, 0, 0);
    add("SCRUB_UE", 12'hC64, 0, 0, 0, 0);
    add("ECC_IRQ_STATUS", 12'hC80, 0, 32'h1F, 0, 0);
    add("ECC_IRQ_ENABLE", 12'hC84, 32'h1F, 0, 0, 0);
    add("ECC_LOG_CTRL", 12'hC88, 0, 0, 32'h1, 0);
    for (int i = 0; i < 4; i++) add($sformatf("ECC_CNT[%0d]", i), 12'(12'hC90 + 4 * i), 0, 0, 0, 0);
    add("ECC_LAST_STATUS", 12'hCA0, 0, 32'h1, 0, 0);
    add("ECC_LAST_ADDR", 12'hCA4, 0, 0, 0, 0);
  endfunction

  task wr(bit [11:0] a, bit [31:0] d, output bit err, input bit [3:0] strb = 4'hF);
    elb_apb_req r = new(1, a, d);
    r.strb = strb;
    env.apb.access(r);
    err = r.slverr || r.aborted;
  endtask

  task rd(bit [11:0] a, output bit [31:0] d, output bit err);
    env.apb.read(a, d, err);
  endtask

  // Reads register r and compares the bits named in mask with exp.
  task expect_reg(reg_t r, bit [31:0] exp, bit [31:0] mask, string when);
    bit [31:0] d;
    bit err;
    rd(r.off, d, err);
    check(!err && (d & mask) == (exp & mask), $sformatf(
          "%s: %s (%03h) reads %08h%s, expected %08h under mask %08h",
          when,
          r.name,
          r.off,
          d,
          str_if(
              err, " with PSLVERR", ""
          ),
          exp,
          mask
          ));
  endtask

  function bit writable(reg_t r);
    return (r.rw | r.w1c | r.wo) != 0;
  endfunction

  task reset_values();
    foreach (regs[i]) expect_reg(regs[i], regs[i].rst, 32'hFFFF_FFFF, "reset value");
  endtask

  task undefined_offsets();
    bit [11:0] holes[] = '{
        12'h008,
        12'h00C,
        12'h0C8,
        12'h0FC,
        12'h17C,
        12'h194,
        12'h1FC,
        12'h21C,
        12'h23C,
        12'h240,
        12'h27C,
        12'h28C,
        12'h2BC,
        12'h2C8,
        12'h2CC,
        12'h2F4,
        12'h2FC,
        12'h328,
        12'h32C,
        12'h338,
        12'h3FC,
        12'h438,
        12'h4FC,
        12'h518,
        12'h5FC,
        12'h67C,
        12'h800,
        12'hFFC
    };
    bit [31:0] d;
    bit err;
    foreach (holes[i]) begin
      rd(holes[i], d, err);
      check(err && d == 0, $sformatf(
            "read of undefined offset %03h: data %08h, PSLVERR %0d", holes[i], d, err));
      wr(holes[i], 32'hFFFF_FFFF, err);
      check(err, $sformatf("write to undefined offset %03h without PSLVERR", holes[i]));
    end
    // Writes to registers with only RO fields: PSLVERR and no effect.
    foreach (regs[i]) begin
      if (writable(regs[i])) continue;
      wr(regs[i].off, 32'hFFFF_FFFF, err);
      check(err, $sformatf("write to RO register %s without PSLVERR", regs[i].name));
    end
    // paddr[1:0] is ignored.
    rd(12'h426, d, err);
    check(!err && d == 32'hAA55_5500, $sformatf("read of 426h: %08h (QOS_CLASS expected)", d));
    // Nothing above changed any register.
    reset_values();
  endtask

  task access_types();
    bit err;
    bit [31:0] v;
    foreach (regs[i]) begin
      reg_t r;
      r = regs[i];
      if (r.rw == 0) continue;
      wr(r.off, 32'hFFFF_FFFF, err);
      check(!err, $sformatf("write to %s answered PSLVERR", r.name));
      expect_reg(r, r.rw | r.rst, r.rw | ~(r.rw | r.w1c | r.wo), "all ones written");
      wr(r.off, 32'h0, err);
      expect_reg(r, r.rst & ~r.rw, 32'hFFFF_FFFF, "zero written");
      v = $urandom();
      wr(r.off, v, err);
      expect_reg(r, v & r.rw, r.rw, "random value written");
      wr(r.off, r.rst, err);
    end
    // Byte strobes: only the strobed lanes change.
    wr(12'h424, 32'h1234_5678, err, 4'b0100);
    begin
      bit [31:0] d;
      rd(12'h424, d, err);
      check(d == 32'hAA34_5500, $sformatf("QOS_CLASS after a write with PSTRB 0100: %08h", d));
      wr(12'h424, 32'hAA55_5500, err);
    end
    // WO fields read 0 and an unstrobed lane takes no action: INIT_CTRL.START with PSTRB 1110.
    wr(12'h010, 32'h1, err, 4'b1110);
    env.wait_core(100);
    begin
      bit [31:0] d;
      rd(12'h018, d, err);
      check(d[0] == 0 && d[1] == 0, $sformatf("STATUS %08h after INIT_CTRL.START unstrobed", d));
    end
    // A shadow write clears TIMING_APPLY.APPLIED; a requested apply on the idle channel commits
    // (APPLIED, APPLY_DONE, which is W1C).
    expect_reg(find("TIMING_APPLY"), 0, 32'h300, "after shadow writes");
    wr(12'h014, 32'h1, err);
    env.wait_core(400);
    expect_reg(find("TIMING_APPLY"), 32'h200, 32'h301, "after the apply");
    expect_reg(find("IRQ_STATUS"), 32'h4, 32'hFFFF_FFFF, "after the apply");
    wr(12'h020, 32'h3, err);
    expect_reg(find("IRQ_STATUS"), 32'h4, 32'hFFFF_FFFF, "after writing 1 to the other W1C bits");
    wr(12'h020, 32'h4, err, 4'b1110);
    expect_reg(find("IRQ_STATUS"), 32'h4, 32'hFFFF_FFFF, "after an unstrobed clear");
    wr(12'h020, 32'hFFFF_0004, err);
    expect_reg(find("IRQ_STATUS"), 0, 32'hFFFF_FFFF, "after the clear of APPLY_DONE");
  endtask

  function reg_t find(string n);
    foreach (regs[i]) if (regs[i].name == n) return regs[i];
    env.error({"no register ", n});
    return regs[0];
  endfunction

  // Row-miss read latency, smallest of six reads alternating between two rows of one bank.
  task miss_latency(bit [63:0] a, output int unsigned l);
    l = 1000000;
    for (int i = 0; i < 6; i++) begin
      elb_axi_txn t;
      int unsigned k;
      bit [63:0] x;
      x = ((i % 2) == 0) ? a : a ^ (64'(1) << env.cfg.map_row[0]);
      t = burst(0, 0, x, env.cfg.gran_bytes, 8'h1);
      env.axi[0].push(t);
      while (t.t_done == 0) env.wait_core(1);
      k = int'((t.t_first - t.t_addr + env.cfg.core_ps - 1) / env.cfg.core_ps);
      if (k < l) l = k;
    end
  endtask

  // csr.tm.rcd of doc/registers.rst for tRCD = n nCK: ceil((n - AL - (PC - PR)) / R), at least 1.
  function int conv_rcd(int n);
    int d;
    int r;
    int v;
    d = int'(env.cfg.hw.col_phase) - int'(env.cfg.hw.row_phase);
    r = int'(env.cfg.hw.dfi_ratio);
    v = (n - env.cfg.tm.al - d + r - 1) / r;
    return (v < 1) ? 1 : v;
  endfunction

  task after_init();
    bit err;
    bit [31:0] d;
    bit [31:0] st;
    reg_t r;
    bit [63:0] base;
    bit [63:0] cap;
    int unsigned gb;
    int unsigned n_rd;
    int unsigned n_wr;
    int unsigned l0;
    int unsigned l1;
    int unsigned l2;
    int unsigned exp_d;
    int unsigned k;
    gb = env.cfg.gran_bytes;
    // STATUS and IRQ_STATUS after the bring-up (the firmware cleared TRAIN_DONE only).
    expect_reg(find("STATUS"), 32'h6, 32'h7, "after init");
    // (APPLY_DONE after the apply of the init start is not checked: "a requested commit")
    expect_reg(find("IRQ_STATUS"), 32'h1, 32'h3, "after init");
    wr(12'h020, 32'h0, err);
    expect_reg(find("IRQ_STATUS"), 32'h1, 32'h3, "after writing 0");
    wr(12'h020, 32'h1, err);
    expect_reg(find("IRQ_STATUS"), 32'h0, 32'h3, "after clearing INIT_DONE");
    wr(12'h020, 32'h4, err);
    // Counters: known traffic on port 0.
    base = 64'h0050_0000;
    wr(12'h01C, 32'h1, err);
    env.fill(0, base, 64'h2000);
    env.fill(0, base ^ (64'(1) << env.cfg.map_row[0]), 64'(gb));
    k = 0;
    while (env.perf.cnt_now[3] < 64'h2000 / gb + 1 && k < 20000) begin
      env.wait_core(1);
      k++;
    end
    env.wait_core(100);
    for (int i = 0; i < 4; i++) env.axi[0].push(burst(0, 0, base + 64'(i) * 64'h800, 512, 8'h2));
    finish();
    n_rd = 4 * 512 / gb;
    n_wr = 64'h2000 / gb + 1;
    expect_reg(find("PORT_RD_CNT[0]"), n_rd, 32'hFFFF_FFFF, "read granules of port 0");
    expect_reg(find("PORT_WR_CNT[0]"), n_wr, 32'hFFFF_FFFF, "write granules of port 0");
    for (int p = 1; p < 8; p++) begin
      expect_reg(find($sformatf("PORT_RD_CNT[%0d]", p)), 0, 32'hFFFF_FFFF, "idle port");
      expect_reg(find($sformatf("PORT_WR_CNT[%0d]", p)), 0, 32'hFFFF_FFFF, "idle port");
    end
    rd(12'h0C4, d, err);
    note($sformatf(
         "ROW_MISS_CNT %0d, ROW_HIT_CNT follows; device model ACT %0d RD %0d WR %0d",
         d,
         env.perf.cnt_now[0],
         env.perf.cnt_now[2],
         env.perf.cnt_now[3]
         ));
    rd(12'h0C0, d, err);
    note($sformatf("ROW_HIT_CNT %0d", d));
    // A decode error: FAULT_STATUS, its RO copy in IRQ_STATUS, FAULT_CNT, irq with its enable.
    cap = env.cfg.capacity_bytes();
    env.cfg.capacity_mb = env.cfg.capacity_mb / 2;
    wr(12'h30C, env.cfg.capacity_mb, err);
    wr(12'h024, 32'(1) << (16 + elb_pkg::ELB_FLT_DECERR), err);
    env.axi[0].push(burst(0, 0, cap / 2, gb, 8'h3));
    finish();
    env.wait_core(10);
    expect_reg(find("FAULT_STATUS"), 32'(1) << elb_pkg::ELB_FLT_DECERR, 32'hFFFF_FFFF, "DECERR");
    expect_reg(find("IRQ_STATUS"), 32'(1) << (16 + elb_pkg::ELB_FLT_DECERR), 32'hFFFF_0007,
               "DECERR");
    expect_reg(find($sformatf("FAULT_CNT[%0d]", elb_pkg::ELB_FLT_DECERR)), 1, 32'hFFFF_FFFF,
               "DECERR");
    check(env.vif.irq && env.vif.fault_ce && !env.vif.fault_ue, $sformatf(
          "irq %0d fault_ce %0d fault_ue %0d with DECERR set and enabled",
          env.vif.irq,
          env.vif.fault_ce,
          env.vif.fault_ue
          ));
    wr(12'h020, 32'hFFFF_0000, err);
    expect_reg(find("FAULT_STATUS"), 32'(1) << elb_pkg::ELB_FLT_DECERR, 32'hFFFF_FFFF,
               "after writing the RO copy in IRQ_STATUS");
    wr(12'h024, 32'h0, err);
    env.wait_core(8);
    check(!env.vif.irq && env.vif.fault_ce, "irq must follow its enable, fault_ce the status");
    wr(12'h028, 32'(1) << elb_pkg::ELB_FLT_DECERR, err);
    env.wait_core(8);
    check(!env.vif.fault_ce, "fault_ce high after the DECERR clear");
    env.cfg.capacity_mb = env.cfg.capacity_mb * 2;
    wr(12'h30C, env.cfg.capacity_mb, err);
    // CNT_CTRL.CLEAR: an unstrobed lane does nothing; a strobed one clears every counter.
    wr(12'h01C, 32'h1, err, 4'b1110);
    expect_reg(find("PORT_RD_CNT[0]"), n_rd, 32'hFFFF_FFFF, "after an unstrobed CNT_CTRL.CLEAR");
    wr(12'h01C, 32'h1, err);
    expect_reg(find("PORT_RD_CNT[0]"), 0, 32'hFFFF_FFFF, "after CNT_CTRL.CLEAR");
    expect_reg(find("PORT_WR_CNT[0]"), 0, 32'hFFFF_FFFF, "after CNT_CTRL.CLEAR");
    expect_reg(find($sformatf("FAULT_CNT[%0d]", elb_pkg::ELB_FLT_DECERR)), 0, 32'hFFFF_FFFF,
               "after CNT_CTRL.CLEAR");
    // Shadowed timing. Under the open page policy nothing precharges an idle open bank, so the
    // channel does not quiesce after traffic (printed, not checked); the closed policy closes
    // every bank once its queue is empty.
    env.wait_core(2000);
    rd(12'h018, st, err);
    note($sformatf(
         "open page policy, 2000 core cycles after the traffic: STATUS.QUIESCED %0d", st[3]));
    wr(12'h500, 32'h110, err);
    miss_latency(base, l0);
    exp_d = conv_rcd(env.cfg.tm.rcd + 40) - conv_rcd(env.cfg.tm.rcd);
    wr(12'h100, env.cfg.tm.rcd + 40, err);
    expect_reg(find("T_0"), env.cfg.tm.rcd + 40, 32'hFF, "shadow write");
    expect_reg(find("TIMING_APPLY"), 32'h0, 32'h300, "after a shadow write");
    miss_latency(base, l1);
    check(l1 <= l0 + 1 && l1 + 1 >= l0, $sformatf(
          "row-miss read latency %0d -> %0d after a shadow tRCD write without an apply", l0, l1));
    // Apply requested under traffic: pending until the channel is quiesced.
    for (int p = 0; p < env.cfg.num_ports; p++)
      for (int i = 0; i < 16; i++)
        env.axi[p].push(burst(p, 0, base + 64'(i % 8) * 64'h400, 1024, 8'h4));
    env.wait_core(200);
    wr(12'h014, 32'h1, err);
    rd(12'h014, d, err);
    rd(12'h018, st, err);
    check(d[8] == 1 && st[3] == 0 && st[4] == 1, $sformatf(
          "apply under traffic: TIMING_APPLY %08h STATUS %08h, expected PENDING with the %s",
          d,
          st,
          "channel busy"
          ));
    finish();
    k = 0;
    do begin
      env.wait_core(50);
      rd(12'h014, d, err);
      k++;
    end while (d[8] && k < 40);
    rd(12'h018, st, err);
    check(d[9:8] == 2'b10 && st[3] == 1, $sformatf(
          "after the traffic: TIMING_APPLY %08h STATUS %08h, expected the commit (APPLIED) %s",
          d,
          st,
          "on the quiesced channel"
          ));
    expect_reg(find("IRQ_STATUS"), 32'h4, 32'h4, "after the requested apply");
    wr(12'h020, 32'h4, err);
    miss_latency(base, l2);
    check(l2 + 1 >= l0 + exp_d && l2 <= l0 + exp_d + 1, $sformatf(
          "row-miss read latency %0d -> %0d after tRCD %0d -> %0d nCK applied: expected +%0d",
          l0,
          l2,
          env.cfg.tm.rcd,
          env.cfg.tm.rcd + 40,
          exp_d
          ));
    wr(12'h100, env.cfg.tm.rcd, err);
    wr(12'h014, 32'h1, err);
    env.wait_core(400);
    miss_latency(base, l2);
    check(l2 <= l0 + 1 && l2 + 1 >= l0, $sformatf(
          "row-miss read latency %0d after tRCD restored, %0d before", l2, l0));
    wr(12'h500, 32'h100, err);
    note($sformatf("row-miss read latency %0d, +%0d with tRCD + 40 nCK", l0, exp_d));
  endtask

  virtual task run();
    build_map();
    // The apply of the reset values runs for 171 core cycles after reset.
    env.wait_core(400);
    reset_values();
    undefined_offsets();
    access_types();
    bring_up();
    after_init();
    note($sformatf("%0d registers checked", regs.size()));
  endtask
endclass
