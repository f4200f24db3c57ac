// tb_wr_crc_run: unit test of the write CRC in the DFI write path (elb_dfi_wr) for one
// configuration, against the bit-serial CRC-8 of the DDR4 standard's definition
// (dv/models/elb_ddr4_crc.svh) and, for that reference itself, against polynomial division.
// Specification: doc/units/dfi.rst, "Write path" and "Write CRC and the 10-UI burst".
// The bench drives WR commands on col_issue_i with the slips the command scheduler would give
// (5 nCK apart with CRC on, at random gaps), answers each data request with a burst three cycles
// later, and records dfi_wrdata_en and the words on every phase. For every write it expects
// dfi_wrdata_en at E = col_phase + slip + wrlat .. E + B - 1 and no other phase, and the words
// at D = E + wrdata: words 0 to 3 the burst's beats and masks, with CRC word 4 with each byte
// lane's CRC in UI 8 (inverted in the lanes of an armed INJ_CRC), all ones in UI 9, and mask 0.
// Frames: random data and masks, all-zero and all-one bursts, single set bits walking over the
// 72 frame bits of a lane (data and DM_n), and their complements. Lane widths: vision_main has
// nine x8 device lanes, dashcam_lite the two byte lanes of each x16 device and the check lane,
// each byte lane with its own CRC. Phases: data starting on every DFI phase. INJ_CRC: armed
// counts, lanes, INJ_CRC_STATUS, and no injection consumed with CRC off.
// Prints "<cfg>: <n> passed, <m> failed" through n_pass / n_fail.
`include "elb_typedefs.svh"

module tb_wr_crc_run #(
    parameter string CFG_NAME = "vision_main"
) (
    output int unsigned n_pass,
    output int unsigned n_fail,
    output bit          done
);
  localparam elb_pkg::elb_cfg_t CFG = elb_pkg::elb_cfg_by_name(CFG_NAME);
  `ELB_TYPEDEFS(CFG)
  localparam int unsigned R = CFG.dfi_ratio;
  localparam int unsigned CP = CFG.col_phase;
  localparam int unsigned BEAT_W = elb_pkg::beat_w(CFG);
  localparam int unsigned NL = elb_pkg::num_lanes(CFG);
  localparam int unsigned DFI_DW = elb_pkg::dfi_data_w(CFG);
  localparam int unsigned DFI_MW = elb_pkg::dfi_mask_w(CFG);
  localparam int unsigned WRLAT = 20;  // nCK (wrlat + wrdata >= 3R + slack for every slip)
  localparam int unsigned WRDATA = 2;

  `include "elb_ddr4_crc.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1250ps clk = ~clk;

  elb_pkg::elb_csr_t csr;
  elb_col_issue_t col_issue;
  logic wrd_req_valid;
  elb_wrd_req_t wrd_req;
  logic enc_valid;
  elb_wrd_coded_t enc;
  logic [R-1:0] dfi_wrdata_en;
  logic [R-1:0][DFI_DW-1:0] dfi_wrdata;
  logic [R-1:0][DFI_MW-1:0] dfi_wrdata_mask;
  logic [7:0] inj_remain;
  logic [7:0] inj_made;
  logic busy;

  elb_dfi_wr #(
      .CFG        (CFG),
      .col_issue_t(elb_col_issue_t),
      .wrd_req_t  (elb_wrd_req_t),
      .wrd_coded_t(elb_wrd_coded_t)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_i           (csr),
      .col_issue_i     (col_issue),
      .wrd_req_valid_o (wrd_req_valid),
      .wrd_req_o       (wrd_req),
      .enc_valid_i     (enc_valid),
      .enc_i           (enc),
      .dfi_wrdata_en   (dfi_wrdata_en),
      .dfi_wrdata      (dfi_wrdata),
      .dfi_wrdata_mask (dfi_wrdata_mask),
      .crc_inj_remain_o(inj_remain),
      .crc_inj_made_o  (inj_made),
      .busy_o          (busy)
  );

  // ------------------------------------------------------------------------------------------
  // ------------------------------------------------------------------------------------------
  // Writes: the schedule is built before the run (by core cycle, as the command is on
  // col_issue_i), then played by the driver below, so that no stimulus depends on the order of
  // processes at a clock edge. Write k of the schedule carries data wr_data[k]; data requests
  // come in issue order (specification), so request n is answered with write n's burst.
  // ------------------------------------------------------------------------------------------
  typedef logic [ELB_BURST_W-1:0] bdata_t;
  typedef logic [ELB_BURST_W/8-1:0] bmask_t;
  localparam int unsigned NSLOT = 1 << ELB_WSLOT_W;

  bdata_t wr_data[$];
  bmask_t wr_mask[$];
  bit wr_crc[$];  // issued with CRC on ...
  logic [NL-1:0] wr_inv[$];  // ... and these lanes' CRC inverted by the armed injection
  elb_col_issue_t sched_cmd[longint];
  bit sched_crc[longint];  // csr.dfi.wr_crc_en from this cycle on
  int unsigned sched_arm[longint];  // INJ_CRC.ARM in this cycle: {lanes, count}
  longint sched_end;

  // Expected writes, by the DFI position of their first data word
  typedef struct {
    bdata_t data;
    bmask_t mask;
    bit crc;
    logic [NL-1:0] inv;  // lanes whose CRC the armed injection inverts
    longint en_pos;
  } exp_t;
  exp_t exp_at[longint];
  bit en_exp[longint];  // positions where dfi_wrdata_en must be high
  longint cyc = 0;  // the core cycle that ends at the next clock edge
  int unsigned n_writes = 0;
  int unsigned n_issued = 0;
  int unsigned n_req = 0;
  int unsigned n_crc_words = 0;
  int unsigned n_phase[4];
  bit run_done = 0;

  // Data request -> burst three cycles later (ELB_WRD_LAT + ELB_ENC_LAT).
  int unsigned req_idx_q[3];
  bit req_v_q[3];
  always @(posedge clk) begin
    req_v_q[0]   <= rst_n && wrd_req_valid;
    req_idx_q[0] <= n_req;
    if (rst_n && wrd_req_valid) n_req <= n_req + 1;
    for (int i = 1; i < 3; i++) begin
      req_v_q[i]   <= req_v_q[i-1];
      req_idx_q[i] <= req_idx_q[i-1];
    end
  end
  always_comb begin
    enc_valid = req_v_q[2];
    enc.data  = (req_idx_q[2] < wr_data.size()) ? wr_data[req_idx_q[2]] : '0;
    enc.mask  = (req_idx_q[2] < wr_mask.size()) ? wr_mask[req_idx_q[2]] : '0;
  end

  // Failed checks printed (+WR_CRC_PRINT=<n>, default 20; the rest are counted).
  int unsigned print_limit = 20;
  initial if (!$value$plusargs("WR_CRC_PRINT=%d", print_limit)) print_limit = 20;

  function automatic void check(bit ok, string what);
    if (ok) n_pass++;
    else begin
      n_fail++;
      if (n_fail <= print_limit)
        $display("ELB_TB_ERROR: wr_crc %s: %s (cycle %0d)", CFG_NAME, what, cyc);
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Reference self-check: the bit-serial CRC against c(x) = d(x) * x^8 mod (x^8 + x^2 + x + 1)
  // by long division, on random and single-bit frames.
  // ------------------------------------------------------------------------------------------
  function automatic logic [7:0] crc_div(logic [71:0] d);
    logic [79:0] r;
    r = {d, 8'h00};
    for (int i = 79; i >= 8; i--) if (r[i]) r[i-:9] = r[i-:9] ^ 9'h107;
    return r[7:0];
  endfunction

  task automatic ref_selftest();
    logic [71:0] d;
    int unsigned bad;
    bad = 0;
    for (int j = 0; j < 72; j++) begin
      d = 72'(1) << j;
      if (elb_ddr4_crc8(d) != crc_div(d)) bad++;
    end
    for (int k = 0; k < 200; k++) begin
      for (int i = 0; i < 72; i += 8) d[i+:8] = 8'($urandom());
      if (elb_ddr4_crc8(d) != crc_div(d)) bad++;
    end
    check(bad == 0, $sformatf("reference CRC differs from the division in %0d frames", bad));
    check(elb_ddr4_crc8('0) == 8'h00, "reference CRC of the all-zero frame is not 00");
  endtask

  // Expected word 4 (UI 8, UI 9) of a burst.
  function automatic logic [DFI_DW-1:0] crc_word(bdata_t data, bmask_t mask, logic [NL-1:0] inv);
    logic [DFI_DW-1:0] w;
    w = '0;
    for (int unsigned l = 0; l < NL; l++) begin
      logic [7:0] ui[8];
      logic [7:0] dm_n;
      for (int unsigned k = 0; k < 8; k++) begin
        ui[k]   = data[k*BEAT_W+8*l+:8];
        dm_n[k] = !mask[k*NL+l];
      end
      // The controller drives DM_n on the lane (the DFI mask), so its bits are in the frame.
      w[8*l+:8] = elb_ddr4_crc8(elb_ddr4_crc_frame(ui, dm_n, 1'b1)) ^ {8{inv[l]}};
    end
    w[BEAT_W+:BEAT_W] = '1;
    return w;
  endfunction


  // ------------------------------------------------------------------------------------------
  // Driver (schedule -> DUT inputs, for the next cycle) and monitor (this cycle's inputs and
  // outputs against the expectations)
  // ------------------------------------------------------------------------------------------
  exp_t cur_e[longint];  // bursts on the pins, by their data start

  always @(posedge clk) begin
    // Driver
    col_issue <= sched_cmd.exists(cyc + 1) ? sched_cmd[cyc+1] : '0;
    if (sched_crc.exists(cyc + 1)) csr.dfi.wr_crc_en <= sched_crc[cyc+1];
    csr.safety.inj_crc_arm <= sched_arm.exists(cyc + 1);
    if (sched_arm.exists(cyc + 1)) begin
      csr.safety.inj_crc_count <= 8'(sched_arm[cyc+1]);
      csr.safety.inj_crc_lanes <= elb_pkg::ELB_MAX_LANES'(sched_arm[cyc+1] >> 8);
    end
    rst_n <= (cyc >= 3);
    // Monitor: a WR on col_issue_i in this cycle; positions from phase 0 of this cycle.
    if (rst_n && col_issue.valid) begin
      exp_t e;
      int unsigned k;
      k = n_issued;
      n_issued++;
      e.data = wr_data[k];
      e.mask = wr_mask[k];
      e.crc = wr_crc[k];
      e.inv = wr_inv[k];
      e.en_pos = cyc * longint'(R) + longint'(CP) + longint'(col_issue.slip) + longint'(WRLAT);
      for (int unsigned w = 0; w < (e.crc ? 5 : 4); w++) begin
        check(!en_exp.exists(e.en_pos + longint'(w)), $sformatf(
              "bench: two write bursts at nCK %0d", e.en_pos + longint'(w)));
        en_exp[e.en_pos+longint'(w)] = 1'b1;
      end
      exp_at[e.en_pos+longint'(WRDATA)] = e;
    end
    if (rst_n) begin
      for (int unsigned p = 0; p < R; p++) begin
        longint pos;
        pos = cyc * longint'(R) + longint'(p);
        check(dfi_wrdata_en[p] == en_exp.exists(pos), $sformatf(
              "dfi_wrdata_en %b at nCK %0d, expected %0d", dfi_wrdata_en[p], pos, en_exp.exists(pos)
              ));
        if (en_exp.exists(pos)) en_exp.delete(pos);
        if (exp_at.exists(pos)) begin
          cur_e[pos] = exp_at[pos];
          exp_at.delete(pos);
          n_phase[p]++;
        end
        foreach (cur_e[d0]) begin
          longint w;
          exp_t   e;
          e = cur_e[d0];
          w = pos - d0;
          if (w < 4) begin
            check(dfi_wrdata[p] == e.data[w*2*BEAT_W+:2*BEAT_W], $sformatf(
                  "word %0d of the burst at nCK %0d: %h, expected %h",
                  w,
                  d0,
                  dfi_wrdata[p],
                  e.data[w*2*BEAT_W+:2*BEAT_W]
                  ));
            check(dfi_wrdata_mask[p] == e.mask[w*2*NL+:2*NL], $sformatf(
                  "mask word %0d of the burst at nCK %0d: %h, expected %h",
                  w,
                  d0,
                  dfi_wrdata_mask[p],
                  e.mask[w*2*NL+:2*NL]
                  ));
          end else if (w == 4 && e.crc) begin
            // UI 8 per lane (the CRC), UI 9 (all ones) and the mask, each its own check.
            begin
              logic [DFI_DW-1:0] x;
              x = crc_word(e.data, e.mask, e.inv);
              for (int unsigned l = 0; l < NL; l++)
              check(dfi_wrdata[p][8*l+:8] == x[8*l+:8], $sformatf(
                    "CRC of lane %0d of the burst at nCK %0d: %02h, expected %02h (inverted %0d)",
                    l,
                    d0,
                    dfi_wrdata[p][8*l+:8],
                    x[8*l+:8],
                    e.inv[l]
                    ));
              check(dfi_wrdata[p][BEAT_W+:BEAT_W] == x[BEAT_W+:BEAT_W], $sformatf(
                    "UI 9 of the burst at nCK %0d: %h, expected all ones",
                    d0,
                    dfi_wrdata[p][BEAT_W+:BEAT_W]
                    ));
            end
            check(dfi_wrdata_mask[p] == '0, $sformatf(
                  "mask of the CRC word of the burst at nCK %0d: %h, expected 0",
                  d0,
                  dfi_wrdata_mask[p]
                  ));
            n_crc_words++;
          end
        end
        begin
          longint old[$];
          foreach (cur_e[d0]) if (pos - d0 >= (cur_e[d0].crc ? 4 : 3)) old.push_back(d0);
          foreach (old[i]) cur_e.delete(old[i]);
        end
      end
    end
    if (cyc == sched_end) run_done <= 1'b1;
    cyc <= cyc + 1;
  end

  // ------------------------------------------------------------------------------------------
  // Schedule builder
  // ------------------------------------------------------------------------------------------
  longint b_cyc;  // the cycle the builder places next
  longint last_p = -1000;  // DFI position of the last write
  bit b_crc = 1'b0;
  int unsigned inj_left = 0;
  logic [NL-1:0] inj_lanes = '0;

  // Burst content by kind: 0 random, 1 all zero, 2 all one, 3 one set bit of frame bit j of lane
  // l (j 64..71: DM_n low = mask set), 4 the complement of 3.
  function automatic void fill(int unsigned kind, int unsigned l, int unsigned j, output bdata_t d,
                               output bmask_t m);
    case (kind)
      0: begin
        for (int unsigned i = 0; i < ELB_BURST_W; i += 16) d[i+:16] = 16'($urandom());
        for (int unsigned i = 0; i < ELB_BURST_W / 8; i++) m[i] = ($urandom_range(7) == 0);
      end
      1: begin
        d = '0;
        m = '0;
      end
      2: begin
        d = '1;
        m = '0;
      end
      default: begin
        d = '0;
        m = '0;
        if (j < 64) d[(j%8)*BEAT_W+8*l+j/8] = 1'b1;
        else m[(j-64)*NL+l] = 1'b1;
        if (kind == 4) begin
          d = ~d;
          m = ~m;
        end
      end
    endcase
  endfunction

  // One WR in the first cycle from b_cyc on that takes it: the smallest slip that places it at
  // least 5 nCK (CRC on) or 4 nCK after the previous write, below R (as the command scheduler
  // gives it).
  function automatic void put_write(int unsigned kind, int unsigned l, int unsigned j);
    longint p0;
    int s;
    bdata_t d;
    bmask_t m;
    elb_col_issue_t v;
    forever begin
      p0 = b_cyc * longint'(R) + longint'(CP);
      s  = int'(last_p + (b_crc ? 5 : 4) - p0);
      if (s < 0) s = 0;
      if ((b_crc || s == 0) && s <= int'(R) - 1) break;
      b_cyc++;
    end
    fill(kind, l, j, d, m);
    wr_data.push_back(d);
    wr_mask.push_back(m);
    wr_crc.push_back(b_crc);
    wr_inv.push_back((b_crc && inj_left != 0) ? inj_lanes : '0);
    if (b_crc && inj_left != 0) inj_left--;
    v = '0;
    v.valid = 1'b1;
    v.cmd = elb_pkg::ELB_CMD_WR;
    v.slip = elb_pkg::ELB_SLIP_W'(s);
    v.req.write = 1'b1;
    v.req.buf_idx = ELB_BUF_W'(n_writes % NSLOT);
    sched_cmd[b_cyc] = v;
    last_p = p0 + longint'(s);
    n_writes++;
    b_cyc++;
  endfunction

  // n writes of a kind, each after gap idle cycles drawn in [0, max_gap].
  function automatic void put_writes(int unsigned n, int unsigned kind, int unsigned max_gap);
    for (int unsigned k = 0; k < n; k++) begin
      b_cyc += (max_gap == 0) ? 0 : $urandom_range(max_gap);
      put_write(kind, $urandom_range(NL - 1), $urandom_range(71));
    end
  endfunction

  // Idle cycles so that every write placed so far has left the write path.
  function automatic void put_drain();
    b_cyc += 40;
  endfunction

  function automatic void put_crc(bit on);
    put_drain();
    sched_crc[b_cyc] = on;
    b_crc = on;
    b_cyc += 4;
  endfunction

  // INJ_CRC.ARM with COUNT and LANES (after the write path is empty, so that the next write is
  // the first to take an injection).
  function automatic void put_arm(int unsigned count, logic [NL-1:0] lanes);
    put_drain();
    sched_arm[b_cyc] = (32'(lanes) << 8) | 32'(count & 8'hFF);
    inj_left = count;
    inj_lanes = lanes;
    b_cyc += 4;
  endfunction

  // Waits until the schedule has been played up to cycle c.
  task automatic wait_cycle(longint c);
    while (cyc <= c) @(posedge clk);
  endtask

  initial begin
    longint c_arm0, c_off, c_cancel, c_inj3;
    int unsigned made0;
    n_pass = 0;
    n_fail = 0;
    done   = 0;
    foreach (n_phase[i]) n_phase[i] = 0;
    csr = '0;
    csr.dfi.wrlat = 8'(WRLAT);
    csr.dfi.wrdata = 8'(WRDATA);
    col_issue = '0;
    ref_selftest();
    // Schedule, from cycle 10 (reset released from cycle 4).
    b_cyc = 10;
    // CRC off: the BL8 path, back to back and at random gaps; an armed injection is not taken.
    put_arm(2, '1);
    c_arm0 = b_cyc;
    put_writes(40, 0, 0);
    put_writes(40, 0, 3);
    put_drain();
    c_off = b_cyc;
    inj_left = 0;
    put_arm(0, '0);
    c_cancel = b_cyc;
    // CRC on: random frames back to back (5 nCK, every slip) and at random gaps.
    put_crc(1);
    put_writes(200, 0, 0);
    put_writes(100, 0, 4);
    // All-zero, all-one, single bits and their complements over every lane and frame bit.
    put_writes(8, 1, 1);
    put_writes(8, 2, 1);
    for (int unsigned l = 0; l < NL; l++) begin
      for (int unsigned j = 0; j < 72; j++) begin
        put_write(3, l, j);
        put_write(4, l, j);
      end
    end
    // INJ_CRC: three writes with the lanes of a random mask inverted, then none.
    put_arm(3, NL'($urandom()) | NL'(1));
    put_writes(10, 0, 2);
    put_drain();
    c_inj3 = b_cyc;
    // Every lane alone.
    for (int unsigned l = 0; l < NL; l++) begin
      put_arm(1, NL'(1) << l);
      put_writes(2, 0, 1);
    end
    // Back to CRC off: the BL8 path again.
    put_crc(0);
    put_writes(40, 0, 1);
    put_drain();
    sched_end = b_cyc;
    // Play it, checking the injection status at its points.
    wait_cycle(c_arm0);
    made0 = inj_made;
    wait_cycle(c_off);
    check(inj_remain == 2, $sformatf(
          "INJ_CRC_STATUS.REMAIN %0d after writes with CRC off", inj_remain));
    check(inj_made == 8'(made0), "an injection was made with CRC off");
    wait_cycle(c_cancel);
    check(inj_remain == 0, "an arming with COUNT = 0 did not cancel");
    made0 = inj_made;
    wait_cycle(c_inj3);
    check(inj_remain == 0 && 8'(inj_made - made0) == 3, $sformatf(
          "INJ_CRC_STATUS remain %0d made %0d after three injections",
          inj_remain,
          8'(inj_made - made0)
          ));
    wait (run_done);
    @(posedge clk);
    check(exp_at.num() == 0 && en_exp.num() == 0, $sformatf(
          "%0d bursts and %0d enable phases never seen", exp_at.num(), en_exp.num()));
    check(n_issued == n_writes, $sformatf("%0d writes issued of %0d placed", n_issued, n_writes));
    check(n_crc_words > 0, "no CRC word was checked");
    for (int unsigned p = 0; p < R; p++)
    check(n_phase[p] > 0, $sformatf("no write burst started on DFI phase %0d", p));
    $display("wr_crc %s: %0d writes, %0d CRC words, data starts per phase %0d %0d %0d %0d",
             CFG_NAME, n_writes, n_crc_words, n_phase[0], n_phase[1], n_phase[2], n_phase[3]);
    done = 1;
  end
endmodule
