// elb_traffic: base class of the traffic profiles. A profile makes the next burst of its port
// on request (next() returns null when it has nothing more); the test's feeder keeps the
// port's queue filled from it. Helpers build full-bus INCR bursts with random data and pick IDs.
class elb_traffic;
  elb_dv_cfg cfg;
  int unsigned port;
  string tag;
  int unsigned id_lo = 0;
  int unsigned id_hi = 0;
  bit [3:0] qos = 4'd0;
  int unsigned limit = 0;  // bursts to make (0 = unlimited)
  int unsigned nonsec_pct = 0;  // percent of bursts sent non-secure (AxPROT[1] = 1)
  bit prot_any = 0;  // AxPROT[0] and AxPROT[2] random too
  int unsigned made = 0;

  function new(elb_dv_cfg c, int unsigned p, string t);
    cfg   = c;
    port  = p;
    tag   = t;
    id_hi = (1 << c.id_w) - 1;
  endfunction

  // Returns the next burst, or null when the profile is exhausted.
  virtual function elb_axi_txn gen();
    return null;
  endfunction

  function elb_axi_txn next();
    elb_axi_txn t;
    if (limit != 0 && made >= limit) return null;
    t = gen();
    if (t != null) begin
      made++;
      t.port = port;
      if (nonsec_pct != 0) t.prot[1] = ($urandom_range(99) < nonsec_pct);
      if (prot_any) begin
        t.prot[0] = 1'($urandom_range(1));
        t.prot[2] = 1'($urandom_range(1));
      end
      if (t.tag == "") t.tag = tag;
    end
    return t;
  endfunction

  function bit [7:0] pick_id();
    return 8'($urandom_range(id_hi, id_lo));
  endfunction

  static function int unsigned log2(int unsigned v);
    int unsigned r;
    r = 0;
    while ((1 << (r + 1)) <= v) r++;
    return r;
  endfunction

  // Random data on every beat, strobes on every active lane.
  function void fill_full(elb_axi_txn t);
    t.alloc();
    for (int unsigned n = 0; n < t.beats(); n++) begin
      int unsigned lo, hi;
      for (int w = 0; w < DV_DW_MAX / 32; w++) t.data[n][32*w+:32] = $urandom();
      elb_axi_burst::beat_lanes(t, n, cfg.bus_bytes, lo, hi);
      for (int unsigned b = lo; b <= hi; b++) t.strb[n][b] = 1'b1;
    end
  endfunction

  // INCR burst of full-bus beats over [addr, addr + bytes); addr aligned to the bus width,
  // the range inside one 4 KB block and at most 256 beats (AXI4 burst length). A request
  // outside these limits is a test fault: the burst would silently lose beats.
  function elb_axi_txn make_incr(bit write, bit [63:0] addr, int unsigned bytes);
    elb_axi_txn t = new();
    if (bytes == 0 || bytes % cfg.bus_bytes != 0 || bytes / cfg.bus_bytes > 256)
      $fatal(
          1,
          "ELB_TB_ERROR: make_incr: %0d bytes is not 1 to 256 beats of %0d bytes",
          bytes,
          cfg.bus_bytes
      );
    t.write = write;
    t.id = pick_id();
    t.addr = addr;
    t.size = 3'(log2(cfg.bus_bytes));
    t.len = 8'(bytes / cfg.bus_bytes - 1);
    t.burst = 2'd1;
    t.qos = qos;
    if (write) fill_full(t);
    return t;
  endfunction
endclass
