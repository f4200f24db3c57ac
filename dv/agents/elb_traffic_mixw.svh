// elb_traffic_mixw: random reads and writes inside a window with a set share of partial and of
// narrow writes. Reads are the random bursts of elb_traffic_random (every type, size and
// alignment). Of the writes, partial_pct percent cover whole granules at the full bus width
// with one byte strobe of one beat cleared (a read-modify-write of that granule), narrow_pct
// percent are INCR bursts of 1 to 16 beats of a size below the bus width (every strobe set; a
// granule they do not fill is partial), and the rest cover whole granules with every strobe set.
class elb_traffic_mixw extends elb_traffic_random;
  int unsigned partial_pct = 10;
  int unsigned narrow_pct  = 20;

  function new(elb_dv_cfg c, int unsigned p, string t, bit [63:0] b, longint unsigned s);
    super.new(c, p, t, b, s);
  endfunction

  function elb_axi_txn gen_partial();
    elb_axi_txn t;
    int unsigned n, lo, hi;
    t = gen_full_write();
    n = $urandom_range(t.beats() - 1);
    elb_axi_burst::beat_lanes(t, n, cfg.bus_bytes, lo, hi);
    t.strb[n][$urandom_range(hi, lo)] = 1'b0;
    return t;
  endfunction

  function elb_axi_txn gen_narrow();
    elb_axi_txn t = new();
    int unsigned smax, beats, room;
    bit [63:0] nb;
    t.write = 1;
    t.id = pick_id();
    t.qos = qos;
    t.burst = 2'd1;
    smax = log2(cfg.bus_bytes);
    t.size = 3'($urandom_range(smax - 1));
    nb = 64'(1) << t.size;
    t.addr = (pick_addr() / nb) * nb;
    room = int'((4096 - (t.addr % 4096)) / nb);  // beats to the 4 KB boundary
    beats = $urandom_range((room < 16) ? room : 16, 1);
    t.len = 8'(beats - 1);
    fill_full(t);
    return t;
  endfunction

  virtual function elb_axi_txn gen();
    int unsigned r;
    if ($urandom_range(99) < rd_pct) return gen_free(0);
    r = $urandom_range(99);
    if (r < partial_pct) return gen_partial();
    if (r < partial_pct + narrow_pct) return gen_narrow();
    return gen_full_write();
  endfunction
endclass
