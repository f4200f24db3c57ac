// elb_test_stat_bytes: STAT_RD_BYTES and STAT_WR_BYTES for granules of many bytes
// (doc/units/regs.rst, "Statistics counters": the bytes of a granule are the beats of the burst
// in it times 2^AxSIZE; doc/units/port.rst: the beats of a FIXED burst are grouped into granule
// accesses of up to GB beats each). Single bursts within the AXI4 rules (FIXED of at most 16
// beats), one at a time on the first and the last port, each followed by a snapshot with
// CLEAR_ON_SNAP: FIXED bursts of 16 beats at the full bus width and at half of it, of 9 beats
// (a granule of 256 bytes or more with vision_main's 256-bit ports, of 128 and 64 bytes with
// dashcam_lite's 64-bit ports), of 16 four-byte beats (64 bytes), and an INCR burst of 256
// bytes; each as a read and as a write. Expected granules from the port specification's walk
// and bytes from the burst (beats x 2^AxSIZE), against STAT_RD_GRAN, STAT_RD_BYTES,
// STAT_WR_GRAN and STAT_WR_BYTES of every port (the other counters stay 0).
class elb_test_stat_bytes extends elb_test_base;
  localparam int unsigned NSTAT = elb_pkg::ELB_PORT_STATS;

  function new(elb_tb_env e);
    super.new(e, "stat_bytes");
  endfunction

  function void check(bit ok, string msg);
    if (ok) env.sb.n_pass++;
    else env.error(msg);
  endfunction

  // The counter s of port p in the last snapshot.
  task read_stat(int unsigned p, int unsigned s, output bit [31:0] v);
    env.fw.rd(12'(elb_reg_pkg::ELB_REG_STAT_RD_GRAN_OFFSET + 4 * s + p * 'h40), v);
  endtask

  // One burst on port p; then a snapshot (a new interval) and its check.
  task one(int unsigned p, bit write, bit [1:0] burst_t, int unsigned size, int unsigned beats,
           bit [63:0] a);
    elb_traffic g = new(env.cfg, p, name);
    elb_axi_txn t = new();
    int unsigned gb;
    longint unsigned exp_gran;
    longint unsigned exp_bytes;
    string what;
    bit [31:0] v;
    gb = env.cfg.gran_bytes;
    t.write = write;
    t.id = 8'h1;
    t.burst = burst_t;
    t.size = 3'(size);
    t.len = 8'(beats - 1);
    t.addr = a;
    t.tag = name;
    if (write) g.fill_full(t);
    exp_bytes = longint'(beats) << size;
    if (burst_t == 2'd0) exp_gran = (beats + gb - 1) / gb;  // up to GB beats per granule
    else exp_gran = ((a % gb) + exp_bytes + gb - 1) / gb;  // aligned to the size: whole walk
    what = $sformatf(
        "port %0d %s %s of %0d beats of %0d bytes",
        p,
        write ? "write" : "read",
        (burst_t == 2'd0) ? "FIXED" : "INCR",
        beats,
        1 << size
    );
    env.axi[p].push(t);
    finish();
    env.wait_core(20);
    env.fw.wr(elb_reg_pkg::ELB_REG_STAT_CTRL_OFFSET, 32'h101);  // SNAP, CLEAR_ON_SNAP
    for (int unsigned q = 0; q < env.cfg.num_ports; q++) begin
      for (int unsigned s = 0; s < 4; s++) begin
        longint unsigned e;
        e = 0;
        if (q == p && s == (write ? elb_pkg::ELB_STAT_WR_GRAN : elb_pkg::ELB_STAT_RD_GRAN))
          e = exp_gran;
        if (q == p && s == (write ? elb_pkg::ELB_STAT_WR_BYTES : elb_pkg::ELB_STAT_RD_BYTES))
          e = exp_bytes;
        read_stat(q, s, v);
        check(longint'(v) == e, $sformatf(
              "%s: %s of port %0d reads %0d, expected %0d",
              what,
              (s == 0) ? "STAT_RD_GRAN" :
              (s == 1) ? "STAT_RD_BYTES" : (s == 2) ? "STAT_WR_GRAN" : "STAT_WR_BYTES",
              q,
              v,
              e
              ));
      end
    end
    note($sformatf("%s: %0d granules, %0d bytes", what, exp_gran, exp_bytes));
  endtask

  virtual task run();
    bit [63:0] base;
    int unsigned bl;
    int unsigned ports[2];
    bring_up();
    base = 64'h0008_0000;
    bl = elb_traffic::log2(env.cfg.bus_bytes);
    ports[0] = 0;
    ports[1] = env.cfg.num_ports - 1;
    env.fill(0, base, 8192);
    // The interval before the first burst is discarded.
    env.fw.wr(elb_reg_pkg::ELB_REG_STAT_CTRL_OFFSET, 32'h101);
    foreach (ports[i]) begin
      bit [63:0] a;
      if (i == 1 && ports[1] == ports[0]) break;
      a = base + 64'(i * 4096);
      for (int w = 0; w < 2; w++) begin
        one(ports[i], w[0], 2'd0, bl, 16, a);
        one(ports[i], w[0], 2'd0, bl - 1, 16, a + 64'(env.cfg.gran_bytes));
        one(ports[i], w[0], 2'd0, bl, 9, a + 64'(2 * env.cfg.gran_bytes));
        one(ports[i], w[0], 2'd0, 2, 16, a + 64'(3 * env.cfg.gran_bytes));
        one(ports[i], w[0], 2'd1, bl, 256 / env.cfg.bus_bytes, a + 64'(4 * env.cfg.gran_bytes));
      end
    end
  endtask
endclass
