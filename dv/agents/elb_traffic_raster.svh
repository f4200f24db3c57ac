// elb_traffic_raster: raster stream over a frame: line after line of burst_bytes INCR bursts
// (ISP writes, display reads, vision DSP reads), wrapping to the frame start after the last line.
// With keep_made set every burst made is also kept in made_q (in order) for a profile that
// follows this stream (elb_traffic_same_bank); that profile removes the answered ones.
class elb_traffic_raster extends elb_traffic;
  bit write;
  bit [63:0] base;
  int unsigned line_bytes;
  int unsigned lines;
  int unsigned pitch;
  int unsigned burst_bytes = 256;
  int unsigned x = 0;
  int unsigned y = 0;
  bit keep_made = 0;
  elb_axi_txn made_q[$];

  function new(elb_dv_cfg c, int unsigned p, string t, bit w, bit [63:0] b, int unsigned lb,
               int unsigned nl, int unsigned pt);
    super.new(c, p, t);
    write = w;
    base = b;
    line_bytes = lb;
    lines = nl;
    pitch = pt;
  endfunction

  // Address of the next burst to be made.
  function bit [63:0] next_addr();
    return base + 64'(y) * 64'(pitch) + 64'(x);
  endfunction

  virtual function elb_axi_txn gen();
    elb_axi_txn  t;
    int unsigned n;
    n = burst_bytes;
    if (x + n > line_bytes) n = line_bytes - x;
    t = make_incr(write, next_addr(), n);
    if (keep_made) made_q.push_back(t);
    x += n;
    if (x >= line_bytes) begin
      x = 0;
      y = (y + 1) % lines;
    end
    return t;
  endfunction
endclass
