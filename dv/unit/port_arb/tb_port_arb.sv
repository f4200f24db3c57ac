// tb_port_arb: unit test of the port arbiter's QoS (doc/units/arb.rst): elb_port_arb with its
//   minimum-bandwidth regulators and elb_intf_mon, vision_main configuration (six ports),
//   against models written from the specification:
//   - a token bucket per port and direction (accumulator and depth as specified): a regulated
//     transfer (cls ELB_CLS_REG) only from a port the model says holds a token, a port holding
//     a token granted over every port without one, the class of every transfer, the read
//     reserve, the regulated-granule counters;
//   - the guarantee: with every rate at most WINDOW / NP, saturating requests and a pool that
//     always accepts, every regulated port gets at least floor(T * R / W) - B - 1 regulated
//     grants in every block of T cycles;
//   - the write lock: only the locked port is granted;
//   - the interference monitor: a shadow open-row table per port and bank, standalone and
//     shared counts per window (the window phase is taken from the monitor), the gap and the
//     boost, and the interrupt level (IRQ_EN and any boost, registered) with IRQ_EN off and on.
//   Phase 1 random requests, QoS, pool readiness and free entries; phase 2 saturation.
//   Reads +SEED=<n>; prints "port_arb: <n> passed, <m> failed" and ends with $fatal on a failure.
`include "elb_typedefs.svh"

module tb_port_arb;
  localparam elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN;
  `ELB_TYPEDEFS(CFG)
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NB = elb_pkg::num_banks(CFG);
  localparam int unsigned CW = CFG.cnt_w;
  localparam int unsigned WIN = 64;  // regulation window
  localparam int unsigned IWIN = 256;  // interference window
  localparam int unsigned THR = 4;
  localparam int unsigned N_RAND = 20000;
  localparam int unsigned N_SAT = 8192;
  localparam int unsigned BLOCK = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1250 clk = !clk;

  elb_pkg::elb_csr_t csr;
  logic [NP-1:0] rd_valid, rd_ready, wr_valid, wr_ready, wr_lock, boost;
  elb_req_t [NP-1:0] rd_req, wr_req;
  logic [ELB_ENTRY_W:0] rd_free;
  logic ins_rd_valid, ins_rd_ready, ins_wr_valid, ins_wr_ready;
  elb_req_t ins_rd, ins_wr;
  logic [NP-1:0][CW-1:0] rd_cnt, wr_cnt;
  logic col_valid, row_hit;
  logic [ELB_PORT_W-1:0] col_port;
  logic [NP-1:0][15:0] alone, shared, gap;
  logic irq;

  elb_port_arb #(
      .CFG  (CFG),
      .req_t(elb_req_t)
  ) u_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_i         (csr),
      .cnt_clr_i     (1'b0),
      .rd_req_valid_i(rd_valid),
      .rd_req_i      (rd_req),
      .rd_req_ready_o(rd_ready),
      .wr_req_valid_i(wr_valid),
      .wr_req_i      (wr_req),
      .wr_req_ready_o(wr_ready),
      .wr_lock_i     (wr_lock),
      .boost_i       (boost),
      .rd_free_i     (rd_free),
      .ins_rd_valid_o(ins_rd_valid),
      .ins_rd_o      (ins_rd),
      .ins_rd_ready_i(ins_rd_ready),
      .ins_wr_valid_o(ins_wr_valid),
      .ins_wr_o      (ins_wr),
      .ins_wr_ready_i(ins_wr_ready),
      .rd_reg_cnt_o  (rd_cnt),
      .wr_reg_cnt_o  (wr_cnt)
  );

  elb_intf_mon #(
      .CFG  (CFG),
      .req_t(elb_req_t)
  ) u_mon (
      .clk        (clk),
      .rst_n      (rst_n),
      .csr_i      (csr),
      .rd_valid_i (ins_rd_valid && ins_rd_ready),
      .rd_req_i   (ins_rd),
      .wr_valid_i (ins_wr_valid && ins_wr_ready),
      .wr_req_i   (ins_wr),
      .col_valid_i(col_valid),
      .col_port_i (col_port),
      .row_hit_i  (row_hit),
      .boost_o    (boost),
      .alone_o    (alone),
      .shared_o   (shared),
      .gap_o      (gap),
      .irq_o      (irq)
  );

  // ------------------------------------------------------------------------------------------
  // Checks and models
  // ------------------------------------------------------------------------------------------
  int unsigned n_pass = 0;
  int unsigned n_fail = 0;
  bit saturate = 0;
  bit checking = 0;

  function automatic void check(bit ok, string msg);
    if (ok) n_pass++;
    else begin
      n_fail++;
      if (n_fail < 20) $display("port_arb: ERROR %s (t=%0t)", msg, $time);
    end
  endfunction

  // Token bucket of the specification per direction and port.
  int acc[2][NP];
  int tok[2][NP];
  longint unsigned cnt[2][NP];
  int unsigned blk_grants[NP];
  int unsigned blk_cyc;

  function automatic bit active(int d, int p);
    return csr.qos.regulator[d][p].en && csr.qos.regulator[d][p].rate != 0 &&
           csr.qos.reg_window != 0;
  endfunction

  function automatic int depth(int d, int p);
    return (csr.qos.regulator[d][p].burst == 0) ? 1 : int'(csr.qos.regulator[d][p].burst);
  endfunction

  // Class from the QoS map and the boost (the specification's rule).
  function automatic int eff_cls(elb_req_t r, bit b);
    int c;
    c = int'(csr.port.qos_class[r.qos]);
    if (c == 3) c = 2;
    if (b && c < 2) c++;
    return c;
  endfunction

  function automatic bit map_high(elb_req_t r);
    return csr.port.qos_class[r.qos] >= 2;
  endfunction

  // One direction in one cycle: checks of the transfer against the token model.
  function automatic void check_dir(int d, logic [NP-1:0] v, elb_req_t [NP-1:0] rq,
                                    logic [NP-1:0] rdy, bit fire, elb_req_t ins);
    bit any_tok;
    int g;
    any_tok = 0;
    g = -1;
    for (int p = 0; p < NP; p++) begin
      if (v[p] && tok[d][p] > 0 && (d == 0 || wr_lock == '0 || wr_lock[p])) any_tok = 1;
      if (rdy[p]) g = p;
    end
    if (!fire) return;
    check(g >= 0, "transfer without a port ready");
    if (g < 0) return;
    if (any_tok)
      check(tok[d][g] > 0, $sformatf(
            "dir %0d: port %0d without a token granted over a regulated port", d, g));
    if (tok[d][g] > 0)
      check(ins.cls == elb_pkg::ELB_CLS_REG, $sformatf(
            "dir %0d: regulated grant of port %0d with cls %0d", d, g, ins.cls));
    else
      check(int'(ins.cls) == eff_cls(rq[g], boost[g]), $sformatf(
            "dir %0d: port %0d cls %0d, expected %0d", d, g, ins.cls, eff_cls(rq[g], boost[g])));
    if (d == 0 && tok[d][g] == 0 && !map_high(rq[g]))
      check(rd_free > csr.port.rd_hp_reserve, "normal read granted into the reserve");
    if (d == 1 && wr_lock != '0)
      check(wr_lock[g], "write granted to a port other than the locked one");
  endfunction

  // Token model update at the end of a cycle.
  function automatic void update_tok(int d, int p, bit take);
    bit earn;
    earn = 0;
    if (!active(d, p)) begin
      acc[d][p] = 0;
      tok[d][p] = 0;
      return;
    end
    if (acc[d][p] + int'(csr.qos.regulator[d][p].rate) >= int'(csr.qos.reg_window)) begin
      earn = 1;
      acc[d][p] = acc[d][p] + int'(csr.qos.regulator[d][p].rate) - int'(csr.qos.reg_window);
      if (acc[d][p] < 0) acc[d][p] = 0;
    end else begin
      acc[d][p] = acc[d][p] + int'(csr.qos.regulator[d][p].rate);
    end
    if (take) cnt[d][p]++;
    tok[d][p] = tok[d][p] + int'(earn) - int'(take);
    if (tok[d][p] > depth(d, p)) tok[d][p] = depth(d, p);
  endfunction

  // Interference model: shadow rows, window counts (events counted two cycles after their
  // transfer or column command, as the monitor's pipeline does).
  int sh_row[NP][NB];
  int a_pipe[3][NP];
  int s_pipe[3][NP];
  int a_win[NP];
  int s_win[NP];
  int a_last[NP];
  int s_last[NP];
  int lat_stage;

  function automatic int bank_of(elb_req_t r);
    return int'({r.addr.rank, r.addr.bg, r.addr.ba});
  endfunction

  function automatic void shadow_access(elb_req_t r);
    int p, b;
    p = int'(r.port);
    b = bank_of(r);
    if (sh_row[p][b] == int'(r.addr.row)) a_pipe[0][p]++;
    sh_row[p][b] = int'(r.addr.row);
  endfunction

  always @(negedge clk) begin
    if (rst_n && checking) begin
      bit rd_fire, wr_fire;
      rd_fire = ins_rd_valid && ins_rd_ready;
      wr_fire = ins_wr_valid && ins_wr_ready;
      check_dir(0, rd_valid, rd_req, rd_ready, rd_fire, ins_rd);
      check_dir(1, wr_valid, wr_req, wr_ready, wr_fire, ins_wr);
      // guarantee blocks in saturation
      if (saturate) begin
        for (int p = 0; p < NP; p++) if (rd_ready[p] && tok[0][p] > 0) blk_grants[p]++;
        blk_cyc++;
        if (blk_cyc == BLOCK) begin
          for (int p = 0; p < NP; p++) begin
            int unsigned need;
            if (!active(0, p)) continue;
            need = BLOCK * csr.qos.regulator[0][p].rate / WIN;
            need = (need > depth(0, p) + 1) ? need - depth(0, p) - 1 : 0;
            check(blk_grants[p] >= need, $sformatf(
                  "port %0d: %0d regulated reads in %0d cycles, guaranteed %0d",
                  p,
                  blk_grants[p],
                  BLOCK,
                  need
                  ));
            blk_grants[p] = 0;
          end
          blk_cyc = 0;
        end
      end
      for (int p = 0; p < NP; p++) begin
        update_tok(0, p, rd_ready[p] && tok[0][p] > 0);
        update_tok(1, p, wr_ready[p] && tok[1][p] > 0);
      end
      // interference model
      if (rd_fire) shadow_access(ins_rd);
      if (wr_fire) shadow_access(ins_wr);
      if (col_valid && row_hit) s_pipe[0][col_port]++;
      // window end: the monitor latches the counts of the cycles before it
      if (u_mon.win_end) begin
        for (int p = 0; p < NP; p++) begin
          a_last[p] = a_win[p];
          s_last[p] = s_win[p];
          a_win[p]  = 0;
          s_win[p]  = 0;
        end
        lat_stage = 1;
      end else if (lat_stage == 1) begin
        for (int p = 0; p < NP; p++) begin
          check(alone[p] == 16'(a_last[p]), $sformatf(
                "port %0d standalone %0d, model %0d", p, alone[p], a_last[p]));
          check(shared[p] == 16'(s_last[p]), $sformatf(
                "port %0d shared %0d, model %0d", p, shared[p], s_last[p]));
        end
        lat_stage = 2;
      end else if (lat_stage == 2) begin
        for (int p = 0; p < NP; p++) begin
          int g;
          g = (a_last[p] > s_last[p]) ? a_last[p] - s_last[p] : 0;
          check(gap[p] == 16'(g), $sformatf("port %0d gap %0d, model %0d", p, gap[p], g));
        end
        lat_stage = 3;
      end else if (lat_stage == 3) begin
        for (int p = 0; p < NP; p++) begin
          int g;
          g = (a_last[p] > s_last[p]) ? a_last[p] - s_last[p] : 0;
          check(boost[p] == (csr.qos.intf_en && g > int'(csr.qos.intf_thr)), $sformatf(
                "port %0d boost %0d, gap %0d", p, boost[p], g));
        end
        lat_stage = 0;
      end
      // counts of the cycle enter the window two cycles later
      for (int p = 0; p < NP; p++) begin
        a_win[p] += a_pipe[2][p];
        s_win[p] += s_pipe[2][p];
        a_pipe[2][p] = a_pipe[1][p];
        s_pipe[2][p] = s_pipe[1][p];
        a_pipe[1][p] = a_pipe[0][p];
        s_pipe[1][p] = s_pipe[0][p];
        a_pipe[0][p] = 0;
        s_pipe[0][p] = 0;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stimulus: requests held until ready; new ones at the clock edge after a transfer.
  // ------------------------------------------------------------------------------------------
  // Interference interrupt (the specification's "Interrupt"): a registered level, IRQ_EN and any
  // port boosted. IRQ_EN changes 100 ps after a rising edge, so the value read at a falling edge
  // is the one the next rising edge registers; boost is stable at the falling edge.
  // ------------------------------------------------------------------------------------------
  bit irq_exp = 0;
  int unsigned n_irq_on = 0;  // checked cycles with the interrupt expected high
  int unsigned n_irq_masked = 0;  // checked cycles with a boost and IRQ_EN low

  always @(negedge clk) begin
    if (rst_n && checking) begin
      check(irq == irq_exp, $sformatf("irq %0b, expected %0b (IRQ_EN and a boost)", irq, irq_exp));
      if (irq_exp) n_irq_on++;
      if (!csr.qos.intf_irq_en && (boost != '0)) n_irq_masked++;
    end
    irq_exp = rst_n && csr.qos.intf_irq_en && (boost != '0);
  end

  // ------------------------------------------------------------------------------------------
  function automatic elb_req_t new_req(int p);
    elb_req_t r;
    r = '0;
    r.port = ELB_PORT_W'(p);
    r.id = ELB_ID_W'($urandom);
    r.qos = 4'($urandom);
    r.addr.rank = ELB_RANK_W'($urandom);
    r.addr.bg = ELB_BG_W'($urandom);
    r.addr.ba = ELB_BA_W'($urandom);
    r.addr.row = ELB_ROW_W'($urandom_range(3));
    r.addr.col = ELB_GCOL_W'($urandom);
    r.buf_idx = ELB_BUF_W'($urandom);
    r.full = 1'b1;
    return r;
  endfunction

  int lock_left = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NP; p++) begin
        if (rd_ready[p] || !rd_valid[p]) begin
          rd_valid[p] <= saturate || ($urandom_range(99) < 60);
          rd_req[p]   <= new_req(p);
        end
        if (wr_ready[p] || !wr_valid[p]) begin
          wr_valid[p] <= saturate || ($urandom_range(99) < 40);
          wr_req[p]   <= new_req(p);
        end
      end
      ins_rd_ready <= saturate || ($urandom_range(99) < 85);
      ins_wr_ready <= saturate || ($urandom_range(99) < 85);
      rd_free <= saturate ? (ELB_ENTRY_W + 1)'(CFG.rd_pool) : (ELB_ENTRY_W + 1)'($urandom_range(6));
      // a row-hit pulse comes only with a column command (the bank machines' rule)
      begin
        bit cv;
        cv = ($urandom_range(99) < 70);
        col_valid <= cv;
        row_hit   <= cv && ($urandom_range(99) < 40);
      end
      col_port <= ELB_PORT_W'($urandom_range(NP - 1));
      // lock: a port with a write transfer keeps the write side for up to 3 cycles
      if (lock_left > 0) begin
        lock_left <= lock_left - 1;
        if (lock_left == 1) wr_lock <= '0;
      end else if (!saturate && (wr_ready != '0) && ($urandom_range(99) < 5)) begin
        wr_lock   <= wr_ready;
        lock_left <= 3;
      end
    end
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("port_arb: seed %0d", seed);
    csr = '0;
    csr.port.qos_class = 32'hAA55_5500;
    for (int p = 0; p < NP; p++) csr.port.arb_weight[p] = 4'($urandom_range(3));
    csr.port.rd_hp_reserve = 2;
    csr.qos.reg_window = 16'(WIN);
    csr.qos.intf_window = 16'(IWIN);
    csr.qos.intf_thr = 16'(THR);
    csr.qos.intf_en = 1'b1;
    rd_valid = '0;
    wr_valid = '0;
    wr_lock = '0;
    rd_req = '0;
    wr_req = '0;
    ins_rd_ready = 0;
    ins_wr_ready = 0;
    rd_free = '0;
    col_valid = 0;
    row_hit = 0;
    col_port = '0;
    for (int d = 0; d < 2; d++)
    for (int p = 0; p < NP; p++) begin
      acc[d][p] = 0;
      tok[d][p] = 0;
      cnt[d][p] = 0;
    end
    for (int p = 0; p < NP; p++) begin
      blk_grants[p] = 0;
      for (int b = 0; b < NB; b++) sh_row[p][b] = -1;
      for (int k = 0; k < 3; k++) begin
        a_pipe[k][p] = 0;
        s_pipe[k][p] = 0;
      end
      a_win[p] = 0;
      s_win[p] = 0;
    end
    blk_cyc = 0;
    lat_stage = 0;
    // Regulators (rates at most WIN / NP = 10): reads of ports 0, 1, 4; writes of ports 2, 5;
    // port 3 enabled with rate 0 (off). Rates are set before the enables (the regulator takes
    // a changed rate one cycle later).
    csr.qos.regulator[0][0] = '{en: 1'b0, rate: 16'd8, burst: 8'd3};
    csr.qos.regulator[0][1] = '{en: 1'b0, rate: 16'd5, burst: 8'd1};
    csr.qos.regulator[0][4] = '{en: 1'b0, rate: 16'd10, burst: 8'd0};
    csr.qos.regulator[1][2] = '{en: 1'b0, rate: 16'd10, burst: 8'd4};
    csr.qos.regulator[1][5] = '{en: 1'b0, rate: 16'd3, burst: 8'd2};
    csr.qos.regulator[0][3] = '{en: 1'b0, rate: 16'd0, burst: 8'd2};
    repeat (4) @(posedge clk);
    #100 rst_n = 1'b1;
    @(negedge clk);
    checking = 1;
    repeat (4) @(posedge clk);
    @(negedge clk);
    csr.qos.regulator[0][0].en = 1'b1;
    csr.qos.regulator[0][1].en = 1'b1;
    csr.qos.regulator[0][4].en = 1'b1;
    csr.qos.regulator[1][2].en = 1'b1;
    csr.qos.regulator[1][5].en = 1'b1;
    csr.qos.regulator[0][3].en = 1'b1;
    // The random phase in four quarters, IRQ_EN off and on in turn (the start from the seed).
    for (int q = 0; q < 4; q++) begin
      @(posedge clk);
      #100 csr.qos.intf_irq_en = 1'(q) ^ 1'(seed);
      repeat (N_RAND / 4 - 1) @(posedge clk);
    end
    @(negedge clk);
    saturate = 1;
    blk_cyc  = 0;
    for (int p = 0; p < NP; p++) blk_grants[p] = 0;
    repeat (N_SAT) @(posedge clk);
    @(negedge clk);
    checking = 0;
    for (int p = 0; p < NP; p++) begin
      check(longint'(rd_cnt[p]) == cnt[0][p], $sformatf(
            "port %0d read counter %0d, model %0d", p, rd_cnt[p], cnt[0][p]));
      check(longint'(wr_cnt[p]) == cnt[1][p], $sformatf(
            "port %0d write counter %0d, model %0d", p, wr_cnt[p], cnt[1][p]));
    end
    // The interrupt check saw both cases that differ: the interrupt on, and a boost masked.
    check(n_irq_on != 0 && n_irq_masked != 0, $sformatf(
          "interrupt cases: %0d cycles on, %0d boosted with IRQ_EN low", n_irq_on, n_irq_masked));
    for (int p = 0; p < NP; p++)
    $display("port_arb: port %0d regulated reads %0d, writes %0d", p, cnt[0][p], cnt[1][p]);
    $display("port_arb: %0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0 || n_pass == 0) $fatal(1, "port_arb: FAILED");
    $finish;
  end
endmodule : tb_port_arb
