// tb_cmd_sched_pkg: stimulus knobs and timing helpers of the command scheduler unit test.
// The knobs steer the bank-machine and maintenance-source models of one test phase; the helpers
// draw random csr.tm values and give the distance a timing field stands for (0 means 1).
package tb_cmd_sched_pkg;

  // Stimulus of one phase. Percentages are per bank (or per source) and cycle.
  typedef struct packed {
    logic [31:0] bank_mask;     // banks that receive requests
    logic [7:0]  arr_pct;       // a new request arrives at a bank
    logic [7:0]  wr_pct;        // a new request is a write
    logic [7:0]  hp_pct;        // a new read is high priority
    logic [7:0]  top_pct;       // a new high-priority read is top (class HIGH or REG)
    logic [7:0]  ap_pct;        // a new request uses auto-precharge (RDA / WRA)
    logic [7:0]  drop_pct;      // a bank withholds its command in a cycle
    logic [7:0]  swap_pct;      // a bank presents another of its queued requests
    logic [7:0]  idle_pre_pct;  // an open bank with no request precharges (closed-page style)
    logic [7:0]  nrows;         // distinct rows per bank (row hits)
    logic [15:0] maint_gap;     // maximum idle cycles of a source between two scenarios
    logic        maint_en;      // maintenance sources active
    logic        wild_ts;       // time stamps drawn over the whole range (no age maximum)
    logic [7:0]  act_block_pm;  // act_block_i of a rank toggles (per mille per cycle)
  } knobs_t;

  // Distance of a timing field: a value of 0 or 1 both mean "the next cycle".
  function automatic int tdist(input int unsigned v);
    return (v < 1) ? 1 : int'(v);
  endfunction

  function automatic int unsigned urange(input int unsigned lo, input int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  // Random timing set in core cycles, small enough that a phase sees many expiries.
  function automatic elb_pkg::elb_timing_t rand_timing();
    elb_pkg::elb_timing_t tm;
    tm = '0;
    tm.rcd = 8'(urange(0, 8));
    tm.rp = 8'(urange(0, 8));
    tm.ras = 8'(urange(0, 14));
    tm.rc = 8'(urange(0, 20));
    tm.rtp = 8'(urange(0, 6));
    tm.wtp = 8'(urange(0, 14));
    tm.rda_act = 8'(urange(0, 12));
    tm.wra_act = 8'(urange(0, 18));
    tm.rrd_s = 8'(urange(0, 4));
    tm.rrd_l = 8'(urange(0, 6));
    tm.faw = 8'(urange(0, 24));
    tm.ccd_s = 8'(urange(0, 3));
    tm.ccd_l = 8'(urange(0, 5));
    tm.wtr_s = 8'(urange(0, 9));
    tm.wtr_l = 8'(urange(0, 12));
    tm.rtw = 8'(urange(0, 8));
    tm.rd_rd_rank = 8'(urange(0, 5));
    tm.wr_wr_rank = 8'(urange(0, 5));
    tm.rd_wr_rank = 8'(urange(0, 8));
    tm.wr_rd_rank = 8'(urange(0, 5));
    tm.mrd = 8'(urange(0, 6));
    tm.mod = 8'(urange(0, 14));
    tm.xp = 8'(urange(0, 8));
    tm.cke = 8'(urange(0, 6));
    tm.zqcs = 8'(urange(0, 40));
    tm.rfc = 16'(urange(0, 80));
    tm.refi = 16'(urange(100, 2000));
    tm.xpr = 16'(urange(0, 100));
    tm.xs = 16'(urange(0, 60));
    tm.xsdll = 16'(urange(0, 90));
    tm.zqinit = 16'(urange(0, 120));
    tm.zqoper = 16'(urange(0, 70));
    // DDR4 defines tRC as tRAS + tRP; the converted values keep rc <= ras + rp.
    if (tdist(tm.rc) > tdist(tm.ras) + tdist(tm.rp)) tm.rc = 8'(tdist(tm.ras) + tdist(tm.rp));
    return tm;
  endfunction

  // Printable timing set.
  function automatic string tm_str(input elb_pkg::elb_timing_t tm);
    string s;
    s = $sformatf(
        "rcd %0d rp %0d ras %0d rc %0d rtp %0d wtp %0d rda_act %0d wra_act %0d",
        tm.rcd,
        tm.rp,
        tm.ras,
        tm.rc,
        tm.rtp,
        tm.wtp,
        tm.rda_act,
        tm.wra_act
    );
    s = {
      s,
      $sformatf(
          " rrd_s %0d rrd_l %0d faw %0d ccd_s %0d ccd_l %0d wtr_s %0d wtr_l %0d",
          tm.rrd_s,
          tm.rrd_l,
          tm.faw,
          tm.ccd_s,
          tm.ccd_l,
          tm.wtr_s,
          tm.wtr_l
      )
    };
    s = {
      s,
      $sformatf(
          " rtw %0d rd_rd_rank %0d wr_wr_rank %0d rd_wr_rank %0d wr_rd_rank %0d",
          tm.rtw,
          tm.rd_rd_rank,
          tm.wr_wr_rank,
          tm.rd_wr_rank,
          tm.wr_rd_rank
      )
    };
    s = {
      s,
      $sformatf(
          " mrd %0d mod %0d xp %0d cke %0d zqcs %0d rfc %0d refi %0d xpr %0d",
          tm.mrd,
          tm.mod,
          tm.xp,
          tm.cke,
          tm.zqcs,
          tm.rfc,
          tm.refi,
          tm.xpr
      )
    };
    s = {
      s, $sformatf(" xs %0d xsdll %0d zqinit %0d zqoper %0d", tm.xs, tm.xsdll, tm.zqinit, tm.zqoper)
    };
    return s;
  endfunction

  // Register reset values converted for a configuration (doc/registers.rst, columns VM and DL).
  function automatic elb_pkg::elb_timing_t reset_timing(input bit dashcam);
    elb_pkg::elb_timing_t tm;
    tm = '0;
    tm.rcd = dashcam ? 8'd11 : 8'd5;
    tm.rp = dashcam ? 8'd11 : 8'd6;
    tm.ras = dashcam ? 8'd26 : 8'd13;
    tm.rc = dashcam ? 8'd37 : 8'd19;
    tm.rtp = dashcam ? 8'd7 : 8'd4;
    tm.wtp = dashcam ? 8'd23 : 8'd12;
    tm.rda_act = dashcam ? 8'd18 : 8'd9;
    tm.wra_act = dashcam ? 8'd34 : 8'd17;
    tm.rrd_s = dashcam ? 8'd2 : 8'd1;
    tm.rrd_l = dashcam ? 8'd4 : 8'd2;
    tm.faw = dashcam ? 8'd17 : 8'd9;
    tm.ccd_s = dashcam ? 8'd2 : 8'd1;
    tm.ccd_l = dashcam ? 8'd4 : 8'd2;
    tm.wtr_s = dashcam ? 8'd12 : 8'd6;
    tm.wtr_l = dashcam ? 8'd16 : 8'd8;
    tm.rtw = dashcam ? 8'd6 : 8'd3;
    tm.rd_rd_rank = dashcam ? 8'd3 : 8'd2;
    tm.wr_wr_rank = dashcam ? 8'd3 : 8'd2;
    tm.rd_wr_rank = dashcam ? 8'd6 : 8'd3;
    tm.wr_rd_rank = 8'd1;
    tm.mrd = dashcam ? 8'd4 : 8'd2;
    tm.mod = dashcam ? 8'd12 : 8'd6;
    tm.xp = dashcam ? 8'd5 : 8'd3;
    tm.cke = dashcam ? 8'd4 : 8'd2;
    tm.zqcs = dashcam ? 8'd64 : 8'd32;
    tm.rfc = dashcam ? 16'd280 : 16'd140;
    tm.refi = dashcam ? 16'd3120 : 16'd1560;
    tm.xpr = dashcam ? 16'd288 : 16'd144;
    tm.xs = dashcam ? 16'd288 : 16'd144;
    tm.xsdll = dashcam ? 16'd512 : 16'd256;
    tm.zqinit = dashcam ? 16'd512 : 16'd256;
    tm.zqoper = dashcam ? 16'd256 : 16'd128;
    return tm;
  endfunction

  `include "tb_cmd_sched_ref.svh"

endpackage : tb_cmd_sched_pkg
