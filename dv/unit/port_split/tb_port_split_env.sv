// tb_port_split_env: one elb_port_split with its own clock, stimulus and reference model
//   (doc/units/port.rst, "Burst split"; tb_port_split_pkg).
// Function: directed sweeps at full rate (INCR of every length 1..256 in every size that fits
//   a 4 KB page, FIXED of every length, WRAP of every legal length, size and start beat), then
//   random phases: INCR, WRAP, FIXED, unaligned starts, exclusive bursts, the specified master
//   errors (size above the bus width, WRAP of another length, the reserved code, INCR across
//   4 KB), random input gaps and output backpressure, flushes and resets in traffic. Checks
//   every cycle: in_ready_o and idle_o are "no burst in progress", out_valid_o is "burst in
//   progress or a request shown" (one granule per cycle whenever out_ready_i is high), the
//   offered record equals the model's next record (so it is also held stable); at each transfer
//   the beat map, expanded by the specification's rule, gives the AXI beat addresses. The
//   combinational elb_port_beat_step is checked exhaustively against the AXI next-beat rule.
// Timing: inputs change 1 ps after the rising edge; the model samples at the rising edge; reset
//   edges fall between clock edges.
module tb_port_split_env
  import tb_port_split_pkg::*;
#(
    parameter elb_pkg::elb_cfg_t CFG         = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter string             NAME        = "vision_main",
    parameter int unsigned       HALF_PERIOD = 1250,
    parameter int unsigned       N_RANDOM    = 4000
) (
    output logic        done_o,
    output int unsigned n_pass_o,
    output int unsigned n_fail_o
);

  localparam int unsigned AW = CFG.axi_addr_w;
  localparam int unsigned IW = CFG.axi_id_w;
  localparam int unsigned GB = elb_pkg::gran_bytes(CFG);
  localparam int unsigned GOW = elb_pkg::gran_off_w(CFG);
  localparam int unsigned NBW = GOW + 1;
  localparam int unsigned LANE_LOG = $clog2(CFG.axi_data_w / 8);
  localparam int unsigned PHASE_BURSTS = 250;
  localparam int unsigned MAX_PRINT = 12;

  // AXI request as the channel FIFO shows it (the port's record layout).
  typedef struct packed {
    logic [IW-1:0] id;
    logic [AW-1:0] addr;
    logic [7:0]    len;
    logic [2:0]    size;
    logic [1:0]    burst;
    logic          lock;
    logic [3:0]    qos;
  } ax_t;

  typedef struct packed {
    logic [GOW-1:0] offs;
    logic [2:0]     size;
    logic [GOW-1:0] wmask;
    logic [NBW-1:0] nbeats;
  } bmap_t;

  typedef struct packed {
    logic [IW-1:0] id;
    logic [3:0]    qos;
    bmap_t         bmap;
    logic          first;
    logic          last;
    logic          excl;
    logic          excl_bad;
    logic [3:0]    len4;
    logic          perr;      // request FIFO entry with a parity error (driven 0 here)
  } gpl_t;

  typedef struct packed {
    logic [AW-1:0] addr;
    gpl_t          pl;
  } gran_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic excl_en;
  logic flush;
  logic in_valid;
  logic in_ready;
  ax_t in_ax;
  logic out_valid;
  logic out_ready;
  gran_t out_g;
  logic idle;

  // Beat step cell under its own exhaustive check
  logic [GOW-1:0] st_a;
  logic [2:0] st_size;
  logic [GOW-1:0] st_wmask;
  logic [GOW-1:0] st_next;

  tb_port_split_ref m;
  rec_t exp_q[$];  // records of the burst in progress, next first
  longint unsigned beat_q[$];  // its AXI beat addresses
  bit cur_bad;  // a record of the burst in progress mismatched
  bit cur_flushed;
  burst_t cur_b;
  burst_t drv_b;  // the request shown on in_ax
  burst_t todo[$];
  bit started;
  bit in_xfer;
  bit flush_active;
  bit flush_done;
  int p_valid;
  int p_ready;
  int p_flush;
  int p_reset;
  int unsigned n_print;

  // Statistics
  int unsigned n_bursts;
  int unsigned n_recs;
  int unsigned n_abort;
  int unsigned n_flush;
  int unsigned n_reset;
  int unsigned n_excl;
  int unsigned n_excl_bad;
  int unsigned n_cross;
  int unsigned n_oversize;
  int unsigned n_wrap_walk2;  // WRAP walks that visit their start granule twice
  int unsigned n_step;
  int unsigned n_work_cyc;  // cycles with a burst in progress or a request shown
  int unsigned n_xfer;  // records taken
  int unsigned len_seen[4][256];  // per AxBURST code and length

  elb_port_split #(
      .CFG   (CFG),
      .ax_t  (ax_t),
      .gran_t(gran_t)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .excl_en_i  (excl_en),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_i       (in_ax),
      .in_perr_i  (1'b0),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_o      (out_g),
      .idle_o     (idle)
  );

  elb_port_beat_step #(
      .CFG(CFG)
  ) u_step (
      .a_i    (st_a),
      .size_i (st_size),
      .wmask_i(st_wmask),
      .next_o (st_next)
  );

  initial begin
    forever begin
      #(HALF_PERIOD);
      clk = ~clk;
    end
  end

  function automatic void fail(input string msg);
    n_fail_o++;
    if (n_print < MAX_PRINT) $display("port_split %s: FAIL at %0t ps: %s", NAME, $time, msg);
    n_print++;
  endfunction

  function automatic string burst_str(input burst_t b);
    return $sformatf(
        "addr %h len %0d size %0d burst %0d lock %0d id %0h",
        b.addr,
        b.len,
        b.size,
        b.burst,
        b.lock,
        b.id
    );
  endfunction

  function automatic gran_t pack_rec(input rec_t r);
    gran_t g;
    g.addr = AW'(r.addr);
    g.pl.id = IW'(r.id);
    g.pl.qos = 4'(r.qos);
    g.pl.bmap.offs = GOW'(r.offs);
    g.pl.bmap.size = 3'(r.size);
    g.pl.bmap.wmask = GOW'(r.wmask);
    g.pl.bmap.nbeats = NBW'(r.nbeats);
    g.pl.first = r.first;
    g.pl.last = r.last;
    g.pl.excl = r.excl;
    g.pl.excl_bad = r.excl_bad;
    g.pl.len4 = 4'(r.len4);
    g.pl.perr = 1'b0;
    return g;
  endfunction

  function automatic string gran_str(input gran_t g);
    return {
      $sformatf(
          "addr %h offs %0d size %0d wmask %h nbeats %0d",
          g.addr,
          g.pl.bmap.offs,
          g.pl.bmap.size,
          g.pl.bmap.wmask,
          g.pl.bmap.nbeats
      ),
      $sformatf(
          " first %0d last %0d excl %0d/%0d id %0h qos %0d len4 %0d",
          g.pl.first,
          g.pl.last,
          g.pl.excl,
          g.pl.excl_bad,
          g.pl.id,
          g.pl.qos,
          g.pl.len4
      )
    };
  endfunction

  // The end of the burst in progress: completed, flushed or lost in a reset.
  function automatic void burst_end(input bit aborted);
    if (aborted) n_abort++;
    else if (cur_bad) n_fail_o++;
    else n_pass_o++;
    exp_q.delete();
    beat_q.delete();
    cur_bad = 1'b0;
    cur_flushed = 1'b0;
  endfunction

  // An INCR walk (not FIXED, not a legal WRAP) that runs past the end of its 4 KB page.
  function automatic bit crosses_page(input burst_t b);
    int unsigned nb;
    int unsigned start;
    if ((b.burst == BURST_FIXED) || m.wrap_legal(b)) return 1'b0;
    nb = 1 << m.eff_size(b);
    start = int'(b.addr % PAGE_BYTES);
    start = start - (start % nb);
    return (start + (b.len + 1) * nb) > PAGE_BYTES;
  endfunction

  // The record taken: its beat map, expanded by the specification's rule, places the AXI beats.
  function automatic void check_beats(input gran_t g, input rec_t r);
    int unsigned o;
    o = int'(g.pl.bmap.offs);
    if ((int'(g.pl.bmap.nbeats) == 0) || (r.beat0 + int'(g.pl.bmap.nbeats) > beat_q.size())) begin
      cur_bad = 1'b1;
      return;
    end
    for (int unsigned k = 0; k < int'(g.pl.bmap.nbeats); k++) begin
      longint unsigned a;
      a = longint'(g.addr) | longint'(o);
      if (a != beat_q[r.beat0+k]) begin
        cur_bad = 1'b1;
        fail($sformatf(
             "beat %0d of %s: beat map gives %h, AXI address %h",
             r.beat0 + k,
             burst_str(
                 cur_b
             ),
             a,
             beat_q[r.beat0+k]
             ));
        return;
      end
      o = m.map_next(o, int'(g.pl.bmap.size), int'(g.pl.bmap.wmask));
    end
  endfunction

  always @(negedge rst_n) begin
    if (started && (exp_q.size() != 0)) burst_end(1'b1);
    exp_q.delete();
    beat_q.delete();
  end

  // ---------------------------------------------------------------------------------------------
  // Checks and model update, sampled at the rising edge
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    bit busy;
    in_xfer = 1'b0;
    if (rst_n && started) begin
      busy = (exp_q.size() != 0);
      if (in_ready !== !busy)
        fail($sformatf("in_ready_o %b with a burst in progress %b", in_ready, busy));
      if (idle !== !busy) fail($sformatf("idle_o %b with a burst in progress %b", idle, busy));
      if (out_valid !== (busy || in_valid)) begin
        fail($sformatf(
             "out_valid_o %b, burst in progress %b, request shown %b", out_valid, busy, in_valid));
      end
      if (busy || (in_valid === 1'b1)) n_work_cyc++;
      if ((out_valid === 1'b1) && (out_ready === 1'b1)) n_xfer++;
      in_xfer = in_valid && in_ready;
      if (in_xfer) begin
        if (busy) begin
          cur_bad = 1'b1;
          burst_end(1'b0);
        end
        cur_b = drv_b;
        m.records(cur_b, excl_en, exp_q, beat_q);
        cur_bad = 1'b0;
        cur_flushed = 1'b0;
        n_bursts++;
        n_recs += exp_q.size();
        if (exp_q[0].excl) n_excl++;
        if (exp_q[0].excl_bad) n_excl_bad++;
        if (crosses_page(cur_b)) n_cross++;
        if (cur_b.size > LANE_LOG) n_oversize++;
        if (m.wrap_legal(cur_b) && (exp_q.size() > 1) && (exp_q[0].addr == exp_q[$].addr)) begin
          n_wrap_walk2++;
        end
        len_seen[cur_b.burst][cur_b.len]++;
      end
      if (out_valid === 1'b1) begin
        if (exp_q.size() == 0) begin
          fail($sformatf("record offered without a burst: %s", gran_str(out_g)));
        end else begin
          gran_t e;
          e = pack_rec(exp_q[0]);
          if (out_g !== e) begin
            if (!cur_bad) begin
              fail($sformatf(
                   "record %0d of %s\n    got      %s\n    expected %s",
                   exp_q[0].beat0,
                   burst_str(
                       cur_b
                   ),
                   gran_str(
                       out_g
                   ),
                   gran_str(
                       e
                   )
                   ));
            end
            cur_bad = 1'b1;
          end
          if (out_ready === 1'b1) begin
            check_beats(out_g, exp_q[0]);
            void'(exp_q.pop_front());
            if (flush === 1'b1) begin
              // The flush ends the burst with the granule it offers.
              if (exp_q.size() != 0) cur_flushed = 1'b1;
              flush_done = 1'b1;
              exp_q.delete();
            end
            if (exp_q.size() == 0) burst_end(1'b0);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus for the next cycle, after the model update
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    logic [95:0] junk;
    #1;
    if (!rst_n || !started) begin
      in_valid <= 1'b0;
      out_ready <= 1'b0;
      flush <= 1'b0;
      flush_active = 1'b0;
    end else begin
      // The channel FIFO keeps its head until the split pops it.
      if (!in_valid || in_xfer) begin
        if (!flush_active && (todo.size() != 0) && (($urandom() % 100) < p_valid)) begin
          drv_b = todo.pop_front();
          in_valid <= 1'b1;
          in_ax.id <= IW'(drv_b.id);
          in_ax.addr <= AW'(drv_b.addr);
          in_ax.len <= 8'(drv_b.len);
          in_ax.size <= 3'(drv_b.size);
          in_ax.burst <= 2'(drv_b.burst);
          in_ax.lock <= drv_b.lock;
          in_ax.qos <= 4'(drv_b.qos);
        end else begin
          in_valid <= 1'b0;
          junk = {$urandom(), $urandom(), $urandom()};
          in_ax <= junk[$bits(ax_t)-1:0];
        end
      end
      out_ready <= (($urandom() % 100) < p_ready);
      // Flush: only while a burst with records left is walking and no request is shown (in the
      // port the channel FIFOs are in reset then); held until the flush has taken a record.
      if (flush_active) begin
        if (flush_done && (($urandom() % 4) == 0)) begin
          flush <= 1'b0;
          flush_active = 1'b0;
          n_flush++;
        end
      end else if ((exp_q.size() >= 2) && !in_valid && ((($urandom() % 1000) < p_flush))) begin
        flush <= 1'b1;
        flush_active = 1'b1;
        flush_done   = 1'b0;
      end
    end
  end

  // Reset in traffic, between clock edges.
  initial begin
    forever begin
      @(posedge clk);
      if (started && rst_n && (($urandom() % 10000) < p_reset)) begin
        #(1 + 2 * ($urandom() % (HALF_PERIOD - 1)));
        rst_n = 1'b0;
        n_reset++;
        repeat (1 + ($urandom() % 3)) @(posedge clk);
        #(1 + 2 * ($urandom() % (HALF_PERIOD - 1)));
        rst_n = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Burst generation
  // ---------------------------------------------------------------------------------------------
  function automatic longint unsigned rand_page();
    longint unsigned a;
    a = {$urandom(), $urandom()};
    return a & ((64'd1 << AW) - 1) & ~64'(PAGE_BYTES - 1);
  endfunction

  // A start address for an INCR burst that stays in its 4 KB page, unaligned to the beat when
  // asked, often close to a granule boundary.
  function automatic longint unsigned incr_addr(input int unsigned len, input int unsigned size,
                                                input bit unaligned);
    int unsigned nb;
    int unsigned span;
    int unsigned slots;
    int unsigned o;
    nb = 1 << ((size > LANE_LOG) ? LANE_LOG : size);
    span = (len + 1) * nb;
    slots = (PAGE_BYTES - span) / nb + 1;
    o = ($urandom() % slots) * nb;
    if ((($urandom() % 3) == 0) && (PAGE_BYTES - span >= GB)) begin
      // The beat just below or at a granule boundary
      o = (($urandom() % ((PAGE_BYTES - span) / GB + 1)) * GB + GB - nb * ($urandom() % 2));
      if (o + span > PAGE_BYTES) o = PAGE_BYTES - span;
      o = o - (o % nb);
    end
    if (unaligned) o = o + ($urandom() % nb);
    return rand_page() | longint'(o);
  endfunction

  function automatic burst_t new_burst(input int unsigned burst, input int unsigned len,
                                       input int unsigned size);
    burst_t b;
    b.burst = burst;
    b.len = len;
    b.size = size;
    b.lock = (($urandom() % 4) == 0);
    b.id = $urandom() % (1 << IW);
    b.qos = $urandom() % 16;
    b.addr = 0;
    return b;
  endfunction

  // A burst the exclusive monitor supports, or close to it.
  function automatic burst_t excl_burst();
    burst_t      b;
    int unsigned nbeat;
    int unsigned s;
    int unsigned total;
    nbeat = 1 << ($urandom() % 5);
    s = $urandom() % (LANE_LOG + 1);
    while ((nbeat << s) > EXCL_MAX_BYTES) begin
      if (s > 0) s--;
      else nbeat = nbeat / 2;
    end
    total = nbeat << s;
    case ($urandom() % 3)
      0: b = new_burst(BURST_INCR, nbeat - 1, s);
      1: b = new_burst((nbeat == 1) ? BURST_INCR : BURST_WRAP, nbeat - 1, s);
      default: b = new_burst((nbeat == 1) ? BURST_FIXED : BURST_INCR, nbeat - 1, s);
    endcase
    b.lock = 1'b1;
    b.addr = rand_page() | longint'(($urandom() % (PAGE_BYTES / total)) * total);
    // Now and then one step away from supported: misaligned by a beat
    if ((($urandom() % 5) == 0) && (nbeat > 1)) b.addr = b.addr + (1 << s);
    return b;
  endfunction

  function automatic burst_t rand_burst();
    burst_t      b;
    int unsigned k;
    int unsigned len;
    int unsigned s;
    k   = $urandom() % 100;
    len = (($urandom() % 2) == 0) ? ($urandom() % 256) : ($urandom() % 16);
    s   = $urandom() % (LANE_LOG + 1);
    if (k < 35) begin
      // INCR inside its page
      while (((len + 1) << s) > PAGE_BYTES) s--;
      b = new_burst(BURST_INCR, len, s);
      b.addr = incr_addr(len, s, ($urandom() % 2) == 1);
    end else if (k < 60) begin
      // WRAP of a legal length, aligned to the size
      len = (2 << ($urandom() % 4)) - 1;
      b = new_burst(BURST_WRAP, len, s);
      b.addr = rand_page() | longint'(($urandom() % (PAGE_BYTES >> s)) << s);
    end else if (k < 78) begin
      b = new_burst(BURST_FIXED, len, s);
      b.addr = rand_page() | longint'($urandom() % PAGE_BYTES);
    end else if (k < 86) begin
      b = excl_burst();
    end else if (k < 89) begin
      // WRAP of another length: executed as INCR
      if ((len == 1) || (len == 3) || (len == 7) || (len == 15)) len++;
      while (((len + 1) << s) > PAGE_BYTES) s--;
      b = new_burst(BURST_WRAP, len, s);
      b.addr = incr_addr(len, s, 1'b0);
    end else if (k < 92) begin
      // Reserved burst code: executed as INCR
      while (((len + 1) << s) > PAGE_BYTES) s--;
      b = new_burst(BURST_RSVD, len, s);
      b.addr = incr_addr(len, s, ($urandom() % 2) == 1);
    end else if (k < 96) begin
      // INCR across 4 KB (master error): wraps inside its page. j beats fit before the page
      // end, at least one beat does not.
      int unsigned nb;
      int unsigned jmax;
      int unsigned j;
      if (len < 2) len = 2 + ($urandom() % 254);
      s = LANE_LOG - ($urandom() % 2);
      nb = 1 << s;
      jmax = (len < (PAGE_BYTES / nb)) ? len : (PAGE_BYTES / nb);
      j = 1 + ($urandom() % jmax);
      b = new_burst(BURST_INCR, len, s);
      b.lock = 1'b0;
      b.addr = rand_page() | longint'(PAGE_BYTES - j * nb) | longint'($urandom() % nb);
    end else begin
      // Size above the bus width (master error): executed with the bus width
      s = LANE_LOG + 1 + ($urandom() % (7 - LANE_LOG));
      case ($urandom() % 3)
        0: begin
          while (((len + 1) << LANE_LOG) > PAGE_BYTES) len = len / 2;
          b = new_burst(BURST_INCR, len, s);
          b.addr = incr_addr(len, s, 1'b0);
        end
        1: begin
          len = (2 << ($urandom() % 4)) - 1;
          b = new_burst(BURST_WRAP, len, s);
          b.addr = rand_page() | longint'(($urandom() % (PAGE_BYTES >> s)) << s);
        end
        default: begin
          b = new_burst(BURST_FIXED, len, s);
          b.addr = rand_page() | longint'(($urandom() % (PAGE_BYTES >> s)) << s);
        end
      endcase
      // The exclusive rules are stated for sizes the bus carries.
      b.lock = 1'b0;
    end
    return b;
  endfunction

  task automatic sweeps();
    burst_t b;
    // INCR: every length in every size that fits a page, unaligned starts
    for (int unsigned len = 0; len < 256; len++) begin
      for (int unsigned s = 0; s <= LANE_LOG; s++) begin
        if (((len + 1) << s) <= PAGE_BYTES) begin
          b = new_burst(BURST_INCR, len, s);
          b.addr = incr_addr(len, s, ($urandom() % 2) == 1);
          todo.push_back(b);
        end
      end
    end
    // FIXED: every length, sizes in turn, any start
    for (int unsigned len = 0; len < 256; len++) begin
      b = new_burst(BURST_FIXED, len, len % (LANE_LOG + 1));
      b.addr = rand_page() | longint'($urandom() % PAGE_BYTES);
      todo.push_back(b);
    end
    // WRAP: every legal length and size, every start beat inside the wrap window
    for (int unsigned l = 2; l <= 16; l = l * 2) begin
      for (int unsigned s = 0; s <= LANE_LOG; s++) begin
        for (int unsigned k = 0; k < l; k++) begin
          longint unsigned wsize;
          b = new_burst(BURST_WRAP, l - 1, s);
          wsize = longint'(l << s);
          b.addr = rand_page() | (longint'($urandom() % (PAGE_BYTES / (l << s))) * wsize) |
              longint'(k << s);
          todo.push_back(b);
        end
      end
    end
  endtask

  // Run the bursts in todo and wait until the last one has left.
  task automatic run_todo(input string what, input bit rate_check);
    int unsigned c0;
    int unsigned w0;
    int unsigned x0;
    int unsigned guard;
    c0 = 0;
    w0 = n_work_cyc;
    x0 = n_xfer;
    guard = 0;
    @(posedge clk);
    #2;
    while ((todo.size() != 0) || in_valid || (exp_q.size() != 0)) begin
      @(posedge clk);
      #2;
      c0++;
      guard++;
      if (guard > 4000000) begin
        fail($sformatf("%s: the split stopped", what));
        break;
      end
    end
    if (rate_check) begin
      // Without backpressure and with requests shown back to back: one record in every cycle
      // that has a burst in progress or a request shown, and no cycle without either.
      $display("port_split %s: %s: %0d granules in %0d cycles (%0d elapsed)", NAME, what,
               n_xfer - x0, n_work_cyc - w0, c0);
      if ((n_xfer - x0) != (n_work_cyc - w0) || (n_work_cyc - w0) + 2 < c0) begin
        fail($sformatf(
             "%s: %0d granules in %0d cycles with work, %0d elapsed",
             what,
             n_xfer - x0,
             n_work_cyc - w0,
             c0
             ));
      end
    end
  endtask

  // elb_port_beat_step against the AXI next-beat rule, every offset, size and beat map kind.
  task automatic check_step();
    for (int unsigned s = 0; s <= LANE_LOG; s++) begin
      for (int unsigned kind = 0; kind < 6; kind++) begin
        int unsigned wsize;
        int unsigned wm;
        // Kinds: 0 INCR, 1 FIXED, 2..5 WRAP of 2, 4, 8, 16 beats
        wsize = (kind >= 2) ? ((2 << (kind - 2)) << s) : 0;
        if ((kind >= 2) && (wsize > GB)) continue;
        wm = (kind == 0) ? GB - 1 : ((kind == 1) ? 0 : wsize - 1);
        for (int unsigned a = 0; a < GB; a++) begin
          int unsigned e;
          if ((kind >= 2) && ((a % (1 << s)) != 0)) continue;
          st_a = GOW'(a);
          st_size = 3'(s);
          st_wmask = GOW'(wm);
          #1;
          e = m.axi_next(a, s, (kind >= 2) ? 2 : kind, wsize);
          n_step++;
          if (int'(st_next) != e) begin
            fail($sformatf(
                 "beat step: offset %0d size %0d wmask %h: next %0d, AXI %0d", a, s, wm, st_next, e
                 ));
          end
        end
      end
    end
  endtask

  initial begin
    done_o = 1'b0;
    n_pass_o = 0;
    n_fail_o = 0;
    n_print = 0;
    started = 1'b0;
    excl_en = 1'b1;
    flush = 1'b0;
    flush_active = 1'b0;
    flush_done = 1'b0;
    in_valid = 1'b0;
    in_ax = '0;
    out_ready = 1'b0;
    p_valid = 100;
    p_ready = 100;
    p_flush = 0;
    p_reset = 0;
    cur_bad = 1'b0;
    m = new(GB, LANE_LOG, AW);
    check_step();
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #(HALF_PERIOD / 2 + 1);
    rst_n   = 1'b1;
    started = 1'b1;
    // Directed sweeps at full rate, exclusive access enabled
    sweeps();
    run_todo("sweeps at full rate", 1'b1);
    // Random phases
    for (int ph = 0; ph * PHASE_BURSTS < N_RANDOM; ph++) begin
      p_valid = (ph % 4 == 0) ? 100 : 20 + ($urandom() % 81);
      p_ready = (ph % 4 == 0) ? 100 : 10 + ($urandom() % 91);
      p_flush = (ph % 4 == 0) ? 0 : 5 + ($urandom() % 20);
      p_reset = (ph % 4 == 0) ? 0 : 2 + ($urandom() % 8);
      excl_en = ($urandom() % 4) != 0;
      for (int unsigned i = 0; i < PHASE_BURSTS; i++) todo.push_back(rand_burst());
      run_todo($sformatf("random phase %0d", ph), (ph % 4) == 0);
      repeat (4) @(posedge clk);
    end
    // Coverage of the stimulus: a test that did not reach a case has not checked it
    for (int unsigned len = 0; len < 256; len++) begin
      if (len_seen[BURST_INCR][len] == 0) fail($sformatf("no INCR burst of length %0d", len + 1));
      if (len_seen[BURST_FIXED][len] == 0) fail($sformatf("no FIXED burst of length %0d", len + 1));
    end
    if (n_excl == 0) fail("no supported exclusive burst");
    if (n_excl_bad == 0) fail("no unsupported exclusive burst");
    if (n_cross == 0) fail("no INCR burst across 4 KB");
    if (n_oversize == 0) fail("no burst with a size above the bus width");
    if (n_wrap_walk2 == 0) fail("no WRAP walk visiting its start granule twice");
    if (n_flush == 0) fail("no flush");
    if (n_reset == 0) fail("no reset in traffic");
    if (n_step == 0) fail("beat step not checked");
    $display("port_split %s: %0d bursts (%0d passed, %0d lost in resets), %0d granules", NAME,
             n_bursts, n_pass_o, n_abort, n_recs);
    $display("port_split %s: %0d exclusive, %0d unsupported exclusive, %0d across 4 KB", NAME,
             n_excl, n_excl_bad, n_cross);
    $display("port_split %s: %0d oversize, %0d WRAP with a second visit, %0d flushes", NAME,
             n_oversize, n_wrap_walk2, n_flush);
    $display("port_split %s: %0d resets, %0d beat steps", NAME, n_reset, n_step);
    done_o = 1'b1;
  end
endmodule : tb_port_split_env
