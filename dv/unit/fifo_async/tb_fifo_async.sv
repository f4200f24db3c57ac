// tb_fifo_async: unit test of elb_fifo_async (doc/units/common.rst, "elb_fifo_async").
// Function: random bursty valid/ready traffic in four clock phases (write/read 500/400, 100/400,
//   400/100 and 400/401 MHz), each with rounds of asynchronous resets in traffic (both sides
//   overlapping, write only, read only, both; three times), a drain after every round, a latency
//   probe, a throughput probe, and write-side stops with entries stored (the read side's flags
//   watched). The cell has one reset for both sides (rst_n, here the AND of the bench's two
//   reset drivers). A queue model, emptied when that reset asserts, checks rd_data_o against
//   its head in every read cycle with rd_valid_o high (order, loss, duplication, stale data), and
//   checks that the flags never lie: no rd_valid_o without an entry, rd_valid_o high once the head
//   was written SYNC_STAGES + 1 read edges ago, no wr_ready_o with DEPTH entries stored,
//   wr_ready_o high once the frees of SYNC_STAGES + 1 write edges ago leave room; the arrivals
//   counted by rd_arrived_o, less the reads, are nonzero exactly while rd_valid_o is high. Each
//   side's flags (rd_valid_o and rd_arrived_o; wr_ready_o) change only at a rising edge of its own
//   clock or when the reset asserts, never at a write-side stop raised between two read edges.
// Timing: clock edges fall on even picoseconds, reset edges on odd ones, so a reset never
//   coincides with a sampling edge. Reads +SEED=<n>; prints one PASS or FAIL line.
module tb_fifo_async;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned SS = 2;
  localparam int unsigned NPHASE = 4;

  typedef logic [31:0] data_t;

  typedef struct {
    data_t  d;
    longint t;
    int     edges;
  } ent_t;

  typedef struct {
    longint t;
    int     edges;
  } pop_t;

  typedef logic [$clog2(DEPTH):0] arrived_t;

  // Clocks, resets and the DUT
  // Initialized at declaration so that no clock or reset edge is seen at time 0.
  logic        wr_clk = 1'b0;
  logic        rd_clk = 1'b0;
  logic        wr_rst_n = 1'b1;
  logic        rd_rst_n = 1'b1;
  logic        wr_valid;
  logic        wr_ready;
  data_t       wr_data;
  logic        rd_valid;
  logic        rd_ready;
  data_t       rd_data;
  logic        rd_perr;
  arrived_t    rd_arrived;  // arrival count for the statistics
  longint      visible = 0;  // arrivals counted less reads: the entries on offer

  int unsigned wr_half_ps = 1000;
  int unsigned rd_half_ps = 1250;

  // Model and statistics
  ent_t        q                                                                         [$];
  pop_t        pops                                                                      [$];
  data_t       seq;
  longint      n_xfer;
  longint      n_checks;
  longint      n_flush;
  longint      rel_t;
  bit          started;
  int          wr_pct;
  int          rd_pct;
  bit          wr_bursty;
  bit          rd_bursty;
  bit          wr_stop;
  logic        dut_wr_stop = 1'b0;  // the cell's write-side stop (wr_stop_i)
  longint      wr_stop_t = -1;  // time of its last change: wr_ready_o follows it at once
  bit          probe_lat;
  longint      rd_xfer_win;
  longint      max_lat;
  longint      n_lat;

  elb_fifo_async #(
      .T          (data_t),
      .DEPTH      (DEPTH),
      .SYNC_STAGES(SS),
      .PARITY_W   (2)
  ) u_dut (
      .rst_n       (wr_rst_n && rd_rst_n),
      .test_mode_i (1'b0),
      .wr_clk      (wr_clk),
      .wr_stop_i   (dut_wr_stop),
      .wr_valid_i  (wr_valid),
      .wr_ready_o  (wr_ready),
      .wr_data_i   (wr_data),
      .wr_empty_o  (),
      .rd_clk      (rd_clk),
      .rd_stop_i   (1'b0),
      .rd_valid_o  (rd_valid),
      .rd_ready_i  (rd_ready),
      .rd_data_o   (rd_data),
      .rd_empty_o  (),
      .rd_arrived_o(rd_arrived),
      .rd_perr_o   (rd_perr),
      .wr_par_inv_i(1'b0),
      .rd_par_inv_i(1'b0)
  );

  task automatic fail(input string msg);
    $display("fifo_async: FAIL at %0t ps: %s", $time, msg);
    $fatal(1, "fifo_async: %s", msg);
  endtask

  // Even half periods keep every clock edge on an even picosecond.
  // Each generator records the time of its rising edge before making it, so that the edge-time
  // monitors below see it whatever the order of the processes in that time step.
  longint wr_rise_t = -1;
  longint rd_rise_t = -1;
  longint n_side_chk = 0;

  initial begin
    wr_clk = 1'b0;
    forever begin
      #(wr_half_ps);
      if (!wr_clk) wr_rise_t = $time;
      wr_clk = ~wr_clk;
    end
  end

  initial begin
    rd_clk = 1'b0;
    #(2 * (($urandom() % 500) + 1));
    forever begin
      #(rd_half_ps);
      if (!rd_clk) rd_rise_t = $time;
      rd_clk = ~rd_clk;
    end
  end

  // Each side's flags come from its own clock's flops: they change only at a rising edge of
  // that clock, or when the reset (both sides) asserts, and wr_ready_o also when the write
  // side's own stop changes. A write-side stop, raised between two
  // read edges, reaches the read side only through the pointer synchronizer in its clock
  // (doc/units/common.rst, "elb_fifo_async": a port reset stops the aclk side and must not
  // change the core side at an arbitrary point of its cycle).
  always @(rd_valid or rd_arrived) begin
    if (started && (wr_rst_n && rd_rst_n) === 1'b1 && $time != rd_rise_t)
      fail($sformatf(
           "read side changed between rd_clk edges (rd_valid_o %b, rd_arrived_o %0d)",
           rd_valid,
           rd_arrived
           ));
    n_side_chk++;
  end

  always @(wr_ready) begin
    if (started && (wr_rst_n && rd_rst_n) === 1'b1 && $time != wr_rise_t && $time != wr_stop_t)
      fail($sformatf("write side changed between wr_clk edges (wr_ready_o %b)", wr_ready));
    n_side_chk++;
  end

  // Reset edges land on odd picoseconds only.
  task automatic to_odd();
    if (($time % 2) == 0) #1;
  endtask

  // Either reset empties the FIFO: the model follows at the assertion.
  always @(negedge wr_rst_n or negedge rd_rst_n) begin
    if (q.size() != 0) n_flush++;
    q.delete();
    pops.delete();
    visible = 0;
  end

  // Both resets released: the internal synchronizers of both sides release a few edges later.
  always @(posedge wr_rst_n or posedge rd_rst_n) begin
    rel_t = $time;
  end

  function automatic bit settled();
    return started && wr_rst_n && rd_rst_n &&
        (($time - rel_t) > longint'(2 * (SS + 2) * 2 * (wr_half_ps + rd_half_ps)));
  endfunction

  function automatic int next_pct(input bit bursty, input int pct);
    int r;
    if (!bursty) return pct;
    r = $urandom() % 100;
    if (r < 90) return pct;  // keep the current mode for a while
    case ($urandom() % 5)
      0: return 0;
      1: return 20;
      2: return 50;
      3: return 90;
      default: return 100;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Write side: driver and checks, sampled at each wr_clk edge before the edge's updates
  // ---------------------------------------------------------------------------------------------
  always @(posedge wr_clk) begin
    int   vis_pending;
    ent_t e;
    // Pops become visible to the writer SYNC_STAGES to SYNC_STAGES + 1 edges after the read.
    for (int i = 0; i < pops.size(); i++) begin
      if ($time > pops[i].t) pops[i].edges++;
    end
    while (pops.size() != 0 && pops[0].edges > SS + 1) void'(pops.pop_front());
    vis_pending = 0;
    foreach (pops[i]) if (pops[i].edges <= SS + 1) vis_pending++;
    n_checks++;
    if (started && (!wr_rst_n || !rd_rst_n) && wr_ready)
      fail("wr_ready_o high while a side is in reset");
    if (wr_ready && (q.size() >= DEPTH))
      fail($sformatf("wr_ready_o high with %0d entries", q.size()));
    if (!wr_ready && !dut_wr_stop && settled() && ((q.size() + vis_pending) < DEPTH)) begin
      fail($sformatf("wr_ready_o low with %0d entries and %0d recent reads", q.size(), vis_pending
           ));
    end
    if (wr_valid && wr_ready) begin
      e.d = wr_data;
      e.t = $time;
      e.edges = 0;
      q.push_back(e);
    end
    // Next offer: valid held with its data until the transfer.
    wr_pct <= next_pct(wr_bursty, wr_pct);
    if (!wr_valid || wr_ready) begin
      if (!wr_stop && (($urandom() % 100) < wr_pct)) begin
        wr_valid <= 1'b1;
        wr_data  <= seq;
        seq      <= seq + 1;
      end else begin
        wr_valid <= 1'b0;
        wr_data  <= data_t'($urandom());
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read side: checks against the model head, then the next ready
  // ---------------------------------------------------------------------------------------------
  always @(posedge rd_clk) begin
    for (int i = 0; i < q.size(); i++) begin
      if ($time > q[i].t) q[i].edges++;
    end
    n_checks++;
    // Arrival count: the entries it reports, less those read, are the entries on offer.
    if (wr_rst_n && rd_rst_n) begin
      visible += longint'(rd_arrived);
      if (rd_valid !== (visible > 0)) begin
        fail($sformatf(
             "rd_valid_o %b with %0d entries counted as arrived and not read", rd_valid, visible));
      end
      if (rd_valid && rd_ready) visible--;
    end
    if (started && (!wr_rst_n || !rd_rst_n) && rd_valid)
      fail("rd_valid_o high while a side is in reset");
    if (rd_valid) begin
      if (q.size() == 0) fail($sformatf("rd_valid_o with an empty model, data %0h", rd_data));
      else if (rd_data !== q[0].d) begin
        fail($sformatf("rd_data_o %0h, model head %0h (%0d stored)", rd_data, q[0].d, q.size()));
      end
      // Every entry is written clean: the parity check of the shown entry never fires.
      if (rd_perr !== 1'b0) fail($sformatf("rd_perr_o %b on a clean entry %0h", rd_perr, rd_data));
      if (rd_ready) begin
        pop_t p;
        if (probe_lat) begin
          n_lat++;
          if (q[0].edges > max_lat) max_lat = q[0].edges;
          if (q[0].edges > SS + 1) begin
            fail($sformatf("write to read handshake took %0d read edges", q[0].edges));
          end
        end
        void'(q.pop_front());
        p.t = $time;
        p.edges = 0;
        pops.push_back(p);
        n_xfer++;
        rd_xfer_win++;
      end
    end else if ((q.size() != 0) && (q[0].edges >= SS + 1) && settled()) begin
      fail($sformatf("rd_valid_o low, head %0h written %0d read edges ago", q[0].d, q[0].edges));
    end
    rd_pct   <= next_pct(rd_bursty, rd_pct);
    rd_ready <= (($urandom() % 100) < rd_pct);
  end

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------
  task automatic wait_wr(input int n);
    repeat (n) @(posedge wr_clk);
  endtask

  task automatic wait_rd(input int n);
    repeat (n) @(posedge rd_clk);
  endtask

  // Stop new offers, read everything, then check that nothing is left over.
  task automatic drain(input string where);
    int guard;
    wr_stop = 1'b1;
    wr_bursty = 1'b0;
    rd_bursty = 1'b0;
    rd_pct = 100;
    guard = 0;
    while ((q.size() != 0) || wr_valid) begin
      @(posedge rd_clk);
      guard++;
      if (guard > 2000)
        fail($sformatf("drain %s: %0d entries never became readable", where, q.size()));
    end
    wait_rd(4 * SS + 8);
    if (rd_valid || (q.size() != 0)) fail($sformatf("drain %s: data left over", where));
    n_checks++;
  endtask

  task automatic traffic(input int rd_cycles);
    wr_stop   = 1'b0;
    wr_bursty = 1'b1;
    rd_bursty = 1'b1;
    wr_pct    = 50;
    rd_pct    = 50;
    wait_rd(rd_cycles);
  endtask

  // kind: 0 both (overlapping, random order), 1 write only, 2 read only
  task automatic reset_round(input int kind);
    int unsigned slow_ps;
    int unsigned d;
    slow_ps = 2 * ((wr_half_ps > rd_half_ps) ? wr_half_ps : rd_half_ps);
    traffic(100 + ($urandom() % 400));
    #($urandom() % slow_ps);
    to_odd();
    case (kind)
      1: begin
        wr_rst_n = 1'b0;
        #(1 + ($urandom() % (8 * slow_ps)));
        to_odd();
        wr_rst_n = 1'b1;
      end
      2: begin
        rd_rst_n = 1'b0;
        #(1 + ($urandom() % (8 * slow_ps)));
        to_odd();
        rd_rst_n = 1'b1;
      end
      default: begin
        d = $urandom() % (4 * slow_ps);
        if ($urandom() % 2) wr_rst_n = 1'b0;
        else rd_rst_n = 1'b0;
        #(d);
        to_odd();
        wr_rst_n = 1'b0;
        rd_rst_n = 1'b0;
        #(1 + ($urandom() % (4 * slow_ps)));
        to_odd();
        if ($urandom() % 2) wr_rst_n = 1'b1;
        else rd_rst_n = 1'b1;
        #($urandom() % (4 * slow_ps));
        to_odd();
        wr_rst_n = 1'b1;
        rd_rst_n = 1'b1;
      end
    endcase
    traffic(200 + ($urandom() % 600));
    drain($sformatf("after reset round %0d", kind));
  endtask

  // A write-side stop with entries stored: the reader stalled, so rd_valid_o is high, when the
  // cell's wr_stop_i rises just after a write edge (a synchronous input of the write side) at a
  // point inside a read cycle; it holds wr_ready_o low and touches no pointer, so the read side
  // neither changes between its edges nor loses an entry, and the stored entries drain in order
  // after the stop falls at a write edge.
  task automatic write_stop_round();
    int unsigned rd_ps;
    drain("before write-side stop");
    rd_pct  = 0;
    wr_stop = 1'b0;
    wr_pct  = 100;
    wait_wr(3);
    wr_stop = 1'b1;
    wait_rd(4 * SS + 8);
    if (!rd_valid || !wr_ready)
      fail($sformatf(
           "write-side stop: rd_valid_o %b, wr_ready_o %b with %0d entries stored",
           rd_valid,
           wr_ready,
           q.size()
           ));
    n_checks++;
    // A write edge at a random point of the read cycle, then the stop 1 ps after it.
    rd_ps = 2 * rd_half_ps;
    @(posedge rd_clk);
    #(1 + 2 * ($urandom() % (rd_ps / 2 - 1)));
    @(posedge wr_clk);
    #1;
    wr_stop_t   = $time;
    dut_wr_stop = 1'b1;
    wait_wr(2 + ($urandom() % 8));
    #1;
    if (wr_ready) fail("write-side stop: wr_ready_o high while wr_stop_i is high");
    n_checks++;
    wr_stop_t   = $time;
    dut_wr_stop = 1'b0;
    traffic(200);
    drain("after write-side stop");
  endtask

  // Single entries into an empty FIFO with the reader always ready.
  task automatic latency_probe();
    drain("before latency probe");
    probe_lat = 1'b1;
    rd_pct = 100;
    n_lat = 0;
    repeat (20) begin
      @(posedge wr_clk);
      wr_stop = 1'b0;
      wr_pct  = 100;
      @(posedge wr_clk);
      wr_stop = 1'b1;
      wait_rd(2 * SS + 4 + ($urandom() % 5));
      wait_wr(1 + ($urandom() % 3));
    end
    drain("after latency probe");
    probe_lat = 1'b0;
    if (n_lat < 20) fail($sformatf("latency probe: %0d of 20 entries measured", n_lat));
  endtask

  // Neither side stalls: at least 0.95 entries per cycle of the slower clock.
  task automatic throughput_probe();
    longint t0;
    longint span;
    int unsigned slow_ps;
    drain("before throughput probe");
    slow_ps   = 2 * ((wr_half_ps > rd_half_ps) ? wr_half_ps : rd_half_ps);
    wr_stop   = 1'b0;
    wr_bursty = 1'b0;
    rd_bursty = 1'b0;
    wr_pct    = 100;
    rd_pct    = 100;
    wait_rd(50);
    @(posedge rd_clk);
    rd_xfer_win = 0;
    t0 = $time;
    #(2000 * slow_ps);
    span = ($time - t0) / slow_ps;
    n_checks++;
    if ((rd_xfer_win * 100) < (span * 95)) begin
      fail($sformatf("throughput %0d transfers in %0d slow cycles", rd_xfer_win, span));
    end
    $display("fifo_async: throughput %0d transfers in %0d slow-clock cycles", rd_xfer_win, span);
    drain("after throughput probe");
  endtask

  initial begin
    int unsigned seed;
    int unsigned wr_mhz[NPHASE];
    int unsigned rd_mhz[NPHASE];
    int unsigned wr_h  [NPHASE];
    int unsigned rd_h  [NPHASE];
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("fifo_async: seed %0d", seed);
    wr_mhz = '{500, 100, 400, 400};
    rd_mhz = '{400, 400, 100, 401};
    wr_h = '{1000, 5000, 1250, 1250};
    rd_h = '{1250, 1250, 5000, 1246};
    wr_half_ps = wr_h[0];
    rd_half_ps = rd_h[0];
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    wr_valid = 1'b0;
    wr_data = '0;
    rd_ready = 1'b0;
    seq = 1;
    wr_stop = 1'b1;
    wr_bursty = 1'b0;
    rd_bursty = 1'b0;
    wr_pct = 0;
    rd_pct = 0;
    probe_lat = 1'b0;
    started = 1'b0;
    // Both resets get a real falling edge after the clocks have settled low.
    #1;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    #20000;
    // The flops see the first reset at their first clock edge (no reset edge from power-up).
    started  = 1'b1;
    wr_rst_n = 1'b1;
    #(2 * ($urandom() % 3000) + 1);
    rd_rst_n = 1'b1;
    for (int ph = 0; ph < NPHASE; ph++) begin
      drain("before clock change");
      wr_half_ps = wr_h[ph];
      rd_half_ps = rd_h[ph];
      $display("fifo_async: phase %0d write %0d MHz read %0d MHz", ph, wr_mhz[ph], rd_mhz[ph]);
      traffic(20000);
      drain("after random traffic");
      latency_probe();
      throughput_probe();
      for (int r = 0; r < 4; r++) write_stop_round();
      for (int r = 0; r < 3; r++) begin
        reset_round(0);
        reset_round(1);
        reset_round(2);
        reset_round(0);
      end
      traffic(2000);
      drain("end of phase");
    end
    if (n_xfer == 0 || n_checks == 0) fail("no transfers checked");
    if (n_flush == 0) fail("no reset ever hit a non-empty FIFO");
    if (n_side_chk == 0) fail("no flag change of either side was checked against its clock");
    $display("fifo_async: %0d checks, %0d flushes with data, latency at most %0d read edges",
             n_checks, n_flush, max_lat);
    $display("fifo_async: PASS %0d transfers", n_xfer);
    $finish;
  end

  // Watchdog on simulated time (the drain guards catch entries that never become readable).
  initial begin
    #(64'd3_000_000_000);
    fail("time limit reached");
  end
endmodule : tb_fifo_async
