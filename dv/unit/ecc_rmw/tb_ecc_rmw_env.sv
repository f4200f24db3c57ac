// tb_ecc_rmw_env: the read-modify-write merge and re-encode pipeline of one configuration
// (doc/units/ecc.rst, "Read-modify-write merge") against the testbench's own SECDED. The path
// under test is the design's: eight beat decoders (elb_ecc_dec) on the stored old line, the
// merge pipeline (elb_ecc_rmw), eight beat encoders (elb_ecc_enc) on the merged word, with the
// fold contribution of each beat from the testbench's code.
// Stimulus: random slots armed (at most ELB_RMW_MAX merges outstanding, as the transaction
// scheduler guarantees), slot words with random data, strobes (none, some, all) and poison,
// old lines encoded by the testbench with no error, a single-bit or a double-bit error in
// random beats, or written poisoned; fills in random order among the armed slots; fills that
// must be dropped (a slot not armed, a second delivery, port and scrub fills); merge-port
// ready random; parity errors on the merge read. Checks, for every armed and filled slot:
// exactly one merged write for that slot with every strobe set, per byte the new byte or the
// old byte as the testbench decodes it, poison as the specification gives it, check bits of
// every beat equal to the testbench's encoding (poison pattern when poisoned), done one cycle
// after the merged write with done_ue; the fill-to-done latency of 4 cycles with an idle merge
// port, and one merge per two cycles back to back; nothing for a dropped fill.
// Lost reads ("Arming"): a loss pulse for a slot still armed, without its fill in that cycle,
// gives exactly one retry pulse naming the slot one cycle later, and the slot merges only after
// it is armed again and filled; a loss of a slot whose fill was taken (in the cycle of the loss,
// before it, or merged already) or of a slot never armed gives no retry and leaves the merge as
// it was; no retry pulse without a loss.
`include "elb_typedefs.svh"
module tb_ecc_rmw_env
  import tb_ecc_rmw_pkg::*;
#(
    parameter elb_pkg::elb_cfg_t CFG         = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter string             NAME        = "vision_main",
    parameter int unsigned       HALF_PERIOD = 1250,
    parameter int unsigned       CASES       = 3000
) (
    output logic        done_o,
    output int unsigned n_check_o,
    output int unsigned n_fail_o
);
  `ELB_TYPEDEFS(CFG)

  localparam int unsigned W = CFG.dq_data_w;
  localparam int unsigned NB = W / 8;  // bytes per beat
  localparam int unsigned GB = ELB_GRAN_BYTES;
  localparam int unsigned NS = CFG.wr_pool;  // write data slots
  localparam int unsigned SW = ELB_WSLOT_W;
  localparam int unsigned AW = ELB_RANK_W + ELB_BG_W + ELB_BA_W + ELB_ROW_W + ELB_GCOL_W;
  localparam int unsigned RMW_MAX = 4;

  logic                                     clk = 1'b0;
  logic                                     rst_n = 1'b0;
  longint                                   cyc = 0;

  // Old line: raw coded beats -> design decoders -> fill
  logic              [          7:0][W-1:0] raw_data;
  logic              [          7:0][  7:0] raw_check;
  logic              [          7:0][  7:0] fold;
  logic              [          7:0][W-1:0] dec_data;
  logic              [          7:0][  7:0] dec_syn;
  logic              [          7:0]        dec_ce;
  logic              [          7:0]        dec_ue;

  logic                                     arm_valid;
  logic              [       SW-1:0]        arm_slot;
  logic                                     fill_valid;
  logic                                     lost_valid;
  logic              [       SW-1:0]        lost_slot;
  logic                                     retry_valid;
  logic              [       SW-1:0]        retry_slot;
  elb_pkg::elb_src_e                        fill_src;
  logic              [ELB_BUF_W-1:0]        fill_buf;
  elb_rd_fill_t                             fill;
  logic                                     mrd_valid;
  logic              [       SW-1:0]        mrd_slot;
  logic                                     mrd_ready;
  logic                                     mrd_data_valid;
  elb_wd_t                                  mrd_word;
  logic                                     mrd_perr;
  logic                                     mwr_valid;
  logic              [       SW-1:0]        mwr_slot;
  elb_wd_t                                  mwr;
  logic                                     done_valid;
  logic              [       SW-1:0]        done_slot;
  logic                                     done_ue;
  logic              [          7:0][  7:0] enc_check;
  logic              [          7:0][  7:0] mwr_fold;

  always #(HALF_PERIOD * 1ps) clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  for (genvar b = 0; b < 8; b++) begin : g_beat
    elb_ecc_dec #(
        .DATA_W(W)
    ) u_dec (
        .data_i    (raw_data[b]),
        .check_i   (raw_check[b]),
        .fold_i    (fold[b]),
        .data_o    (dec_data[b]),
        .syndrome_o(dec_syn[b]),
        .ce_o      (dec_ce[b]),
        .ue_o      (dec_ue[b])
    );
    elb_ecc_enc #(
        .DATA_W(W)
    ) u_enc (
        .data_i  (mwr.data[b*W+:W]),
        .fold_i  (mwr_fold[b]),
        .poison_i(mwr.poison),
        .check_o (enc_check[b])
    );
  end

  assign mwr.slot = '0;

  elb_ecc_rmw #(
      .CFG      (CFG),
      .rd_fill_t(elb_rd_fill_t)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .arm_valid_i     (arm_valid),
      .arm_slot_i      (arm_slot),
      .lost_valid_i    (lost_valid),
      .lost_slot_i     (lost_slot),
      .retry_valid_o   (retry_valid),
      .retry_slot_o    (retry_slot),
      .fill_valid_i    (fill_valid),
      .fill_i          (fill),
      .mrd_valid_o     (mrd_valid),
      .mrd_slot_o      (mrd_slot),
      .mrd_ready_i     (mrd_ready),
      .mrd_data_valid_i(mrd_data_valid),
      .mrd_poison_i    (mrd_word.poison),
      .mrd_strb_i      (mrd_word.strb),
      .mrd_data_i      (mrd_word.data),
      .mrd_perr_i      (mrd_perr),
      .mwr_valid_o     (mwr_valid),
      .mwr_slot_o      (mwr_slot),
      .mwr_poison_o    (mwr.poison),
      .mwr_strb_o      (mwr.strb),
      .mwr_data_o      (mwr.data),
      .done_valid_o    (done_valid),
      .done_slot_o     (done_slot),
      .done_ue_o       (done_ue)
  );

  // The fill: the design decoders' granule with the driven source and slot.
  always_comb begin
    fill = '0;
    fill.src = fill_src;
    fill.buf_idx = fill_buf;
    fill.ue = |dec_ue;
    fill.ce = (|dec_ce) && !(|dec_ue);
    for (int b = 0; b < 8; b++) fill.data[b*W+:W] = dec_data[b];
  end

  // ---------------------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------------------
  elb_ref_secded code;
  tb_rmw_case slot_case[NS];  // case of each busy slot (armed, filled or merging)
  bit armed[NS];  // armed and not yet filled (the testbench's view)
  tb_rmw_case merge_q[$];  // filled cases in fill order (the FIFO order)
  int unsigned n_check;
  int unsigned n_fail;
  int unsigned n_merge;
  int unsigned n_ue;
  int unsigned n_drop_sent;
  int unsigned n_lost;  // loss pulses sent
  int unsigned n_retry;  // retry pulses seen (each one expected)
  int exp_retry;  // slot of the retry expected in the next cycle, or -1
  int unsigned ready_pct;
  bit perr_inj;
  int lat_min;
  int lat_max;
  longint last_done;
  int gap_min;

  function void fail(string msg);
    n_fail++;
    if (n_fail <= 20) $display("ELB_TB_ERROR: %s: %s (cycle %0d)", NAME, msg, cyc);
  endfunction

  function void chk(bit ok, string msg);
    n_check++;
    if (!ok) fail(msg);
  endfunction

  function int unsigned busy_count();
    int unsigned n;
    n = 0;
    foreach (slot_case[s]) if (slot_case[s] != null) n++;
    return n;
  endfunction

  // A new case for slot s: the write's slot word and the stored old line with its errors.
  function tb_rmw_case new_case(int unsigned s);
    tb_rmw_case c;
    int unsigned kind;
    bit [63:0] d[8];
    c = new();
    c.slot = s;
    c.addr = 64'({$urandom(), $urandom()}) & ((64'd1 << AW) - 1);
    c.new_data = new[GB];
    c.new_strb = new[GB];
    kind = $urandom_range(9);
    foreach (c.new_data[k]) begin
      c.new_data[k] = 8'($urandom());
      c.new_strb[k] = (kind == 0) ? 1'b0 : ((kind == 1) ? 1'b1 : 1'($urandom_range(1)));
    end
    c.new_poison = ($urandom_range(19) == 0);
    c.perr = perr_inj && ($urandom_range(19) == 0);
    c.old_poison = ($urandom_range(9) == 0);
    for (int unsigned b = 0; b < 8; b++) begin
      d[b] = {$urandom(), $urandom()};
      c.raw[b] = code.encode_beat(d[b], c.addr, b, c.old_poison);
      c.n_err[b] = 0;
    end
    // Errors: none, one single-bit error, several single-bit errors in different beats, or a
    // double-bit error in one beat.
    case ($urandom_range(
        5
    ))
      1, 2: begin
        int unsigned b, x;
        // The bit index is drawn once: an index with a side effect in a compound assignment is
        // evaluated twice by the simulator (its SIDEEFFECT warning), a read and a write index.
        b = $urandom_range(7);
        x = $urandom_range(W + 7);
        c.raw[b][x] ^= 1'b1;
        c.n_err[b] = 1;
      end
      3: begin
        for (int unsigned b = 0; b < 8; b++) begin
          if ($urandom_range(1) == 0) begin
            int unsigned x;
            x = $urandom_range(W + 7);
            c.raw[b][x] ^= 1'b1;
            c.n_err[b] = 1;
          end
        end
      end
      4: begin
        int unsigned b, x, y;
        b = $urandom_range(7);
        x = $urandom_range(W + 7);
        do y = $urandom_range(W + 7); while (y == x);
        c.raw[b][x] ^= 1'b1;
        c.raw[b][y] ^= 1'b1;
        c.n_err[b] = 2;
      end
      default: ;
    endcase
    c.expect_merge(code);
    c.t_fill = -1;
    return c;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Drivers (inputs change after the rising edge)
  // ---------------------------------------------------------------------------------------
  task automatic tick();
    @(posedge clk);
    #1ps;
  endtask

  task automatic idle_inputs();
    arm_valid  = 1'b0;
    arm_slot   = '0;
    fill_valid = 1'b0;
    lost_valid = 1'b0;
    lost_slot  = '0;
    fill_src   = elb_pkg::ELB_SRC_PORT;
    fill_buf   = '0;
    raw_data   = '0;
    raw_check  = '0;
    fold       = '0;
  endtask

  // Drives the fill of case c (or of a case to be dropped) for one cycle: the raw old line
  // through the design's decoders into fill_i.
  task automatic drive_fill(tb_rmw_case c, elb_pkg::elb_src_e src, int unsigned buf_idx);
    for (int unsigned b = 0; b < 8; b++) begin
      raw_data[b]  = W'(code.beat_data(c.raw[b]));
      raw_check[b] = code.beat_check(c.raw[b]);
      fold[b]      = code.fold(c.addr, b);
    end
    fill_valid = 1'b1;
    fill_src   = src;
    fill_buf   = ELB_BUF_W'(buf_idx);
  endtask

  // Fold inputs of the merged word's encoders: the address of the oldest filled case, whose
  // merge comes out next (FIFO order).
  function void update_fold();
    mwr_fold = '0;
    if (merge_q.size() != 0) begin
      for (int unsigned b = 0; b < 8; b++) mwr_fold[b] = code.fold(merge_q[0].addr, b);
    end
  endfunction

  // Slot RAM of the merge port: read in the transfer cycle, the word one cycle later.
  always @(posedge clk) begin
    mrd_data_valid <= 1'b0;
    if (rst_n && mrd_valid && mrd_ready) begin
      tb_rmw_case c;
      c = slot_case[mrd_slot];
      mrd_data_valid <= 1'b1;
      mrd_perr <= 1'b0;
      mrd_word <= '0;
      if (c == null) begin
        fail($sformatf("merge read of slot %0d, which no armed case holds", mrd_slot));
      end else begin
        elb_wd_t w;
        w = '0;
        w.slot = SW'(c.slot);
        w.poison = c.new_poison;
        foreach (c.new_data[k]) begin
          w.data[8*k+:8] = c.new_data[k];
          w.strb[k] = c.new_strb[k];
        end
        mrd_word <= w;
        mrd_perr <= c.perr;
      end
    end
  end

  always @(posedge clk) begin
    #1ps;
    mrd_ready = ($urandom_range(99) < ready_pct);
  end

  // ---------------------------------------------------------------------------------------
  // Checks at the outputs
  // ---------------------------------------------------------------------------------------
  longint mwr_cyc;
  int unsigned mwr_slot_q;
  bit mwr_ue_q;

  // Done first (it belongs to the merged write of the previous cycle), then the merged write.
  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      chk(mwr_cyc == cyc - 1, "done_valid_o not one cycle after the merged write");
      chk(done_slot == SW'(mwr_slot_q), $sformatf(
          "done for slot %0d, the merged write was for slot %0d", done_slot, mwr_slot_q));
      chk(done_ue == mwr_ue_q, $sformatf(
          "slot %0d: done_ue %0b, expected %0b", done_slot, done_ue, mwr_ue_q));
      if (last_done >= 0 && int'(cyc - last_done) < gap_min) gap_min = int'(cyc - last_done);
      last_done = cyc;
    end
    if (rst_n && mwr_valid) check_merge();
  end

  // Retry pulses (doc/units/ecc.rst, "Arming"): the loss of a slot still armed (the
  // testbench's armed[] already holds the fill driven in this cycle) names it in the next cycle.
  always @(posedge clk) begin
    if (rst_n) begin
      if (exp_retry >= 0) begin
        chk(retry_valid === 1'b1 && retry_slot == SW'(exp_retry), $sformatf(
            "loss of armed slot %0d: retry %0b slot %0d in the next cycle",
            exp_retry,
            retry_valid,
            retry_slot
            ));
        if (retry_valid === 1'b1) n_retry++;
      end else begin
        chk(retry_valid === 1'b0, $sformatf(
            "retry for slot %0d without the loss of an armed slot in the cycle before", retry_slot
            ));
      end
      exp_retry = -1;
      if (lost_valid) begin
        n_lost++;
        if (armed[lost_slot]) begin
          exp_retry = int'(lost_slot);
          armed[lost_slot] = 0;
        end
      end
    end
  end

  function void check_merge();
    tb_rmw_case c;
    string k;
    if (merge_q.size() == 0) begin
      fail($sformatf("merged write for slot %0d with no filled case", mwr_slot));
      return;
    end
    c = merge_q.pop_front();
    k = "clean";
    if (c.line_ce) k = "CE";
    if (c.line_ue) k = "UE";
    chk(mwr_slot == SW'(c.slot), $sformatf(
        "merged write for slot %0d, expected slot %0d (fill order)", mwr_slot, c.slot));
    chk(&mwr.strb, "merged write with a strobe clear");
    chk(mwr.poison == c.exp_poison, $sformatf(
        "slot %0d: poison %0b, expected %0b (line %s, slot poison %0b, parity error %0b)",
        c.slot,
        mwr.poison,
        c.exp_poison,
        k,
        c.new_poison,
        c.perr
        ));
    n_check++;
    for (int unsigned i = 0; i < GB; i++) begin
      if (mwr.data[8*i+:8] != c.exp_data[i]) begin
        fail($sformatf(
             "slot %0d byte %0d: %02h, expected %02h (strobe %0b, line %s)",
             c.slot,
             i,
             mwr.data[8*i+:8],
             c.exp_data[i],
             c.new_strb[i],
             k
             ));
        break;
      end
    end
    n_check++;
    for (int unsigned b = 0; b < 8; b++) begin
      bit [63:0] d;
      bit [ 7:0] e;
      d = '0;
      for (int unsigned i = 0; i < NB; i++) d[8*i+:8] = c.exp_data[b*NB+i];
      e = code.check(d, code.fold(c.addr, b), c.exp_poison);
      if (enc_check[b] != e) begin
        fail($sformatf(
             "slot %0d beat %0d: check bits %02h, the testbench's code %02h",
             c.slot,
             b,
             enc_check[b],
             e
             ));
        break;
      end
    end
    mwr_cyc = cyc;
    mwr_slot_q = c.slot;
    mwr_ue_q = c.exp_ue;
    slot_case[c.slot] = null;
    n_merge++;
    if (c.exp_poison) n_ue++;
    update_fold();
  endfunction

  // ---------------------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------------------
  task automatic arm(int unsigned s);
    arm_valid = 1'b1;
    arm_slot  = SW'(s);
    tick();
    arm_valid = 1'b0;
    armed[s]  = 1;
  endtask

  task automatic fill_case(int unsigned s);
    tb_rmw_case c;
    c = slot_case[s];
    drive_fill(c, elb_pkg::ELB_SRC_RMW, s);
    c.t_fill = cyc;
    armed[s] = 0;
    merge_q.push_back(c);
    update_fold();
    tick();
    fill_valid = 1'b0;
  endtask

  // A fill the pipeline must drop: a slot not armed, or an internal read of another source.
  task automatic drop_fill();
    tb_rmw_case c;
    int unsigned s;
    elb_pkg::elb_src_e src;
    do s = $urandom_range(NS - 1); while (armed[s]);
    c = new_case(s);
    case ($urandom_range(
        2
    ))
      0: src = elb_pkg::ELB_SRC_RMW;
      1: src = elb_pkg::ELB_SRC_PORT;
      default: src = elb_pkg::ELB_SRC_SCRUB;
    endcase
    // A port or scrub fill may name an armed slot in buf_idx: it is still not an RMW fill.
    if (src != elb_pkg::ELB_SRC_RMW && $urandom_range(1) == 0) begin
      foreach (armed[k]) if (armed[k]) s = k;
    end
    drive_fill(c, src, s);
    n_drop_sent++;
    tick();
    fill_valid = 1'b0;
  endtask

  // Waits until every filled case has merged (bounded).
  task automatic drain_all();
    int unsigned k;
    k = 0;
    while ((merge_q.size() != 0 || busy_count() != 0) && k < 2000) begin
      tick();
      k++;
    end
    chk(merge_q.size() == 0, $sformatf("%0d filled slots never merged", merge_q.size()));
  endtask

  // A slot drawn at random among those without a case.
  function automatic int unsigned free_slot();
    int unsigned x;
    do x = $urandom_range(NS - 1); while (slot_case[x] != null);
    return x;
  endfunction

  // Latency: one case at a time, merge port always ready: done exactly 4 cycles after the fill.
  task automatic latency_phase(int unsigned n);
    ready_pct = 100;
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned s;
      longint t0;
      s = $urandom_range(NS - 1);
      slot_case[s] = new_case(s);
      arm(s);
      repeat ($urandom_range(3)) tick();
      t0 = cyc;
      fill_case(s);
      while (!(done_valid && rst_n) && cyc < t0 + 20) tick();
      if (int'(cyc - t0) < lat_min) lat_min = int'(cyc - t0);
      if (int'(cyc - t0) > lat_max) lat_max = int'(cyc - t0);
      chk(cyc == t0 + 4, $sformatf(
          "fill to done %0d cycles with an idle merge port, expected 4", cyc - t0));
      tick();
    end
  endtask

  // Rate: RMW_MAX cases filled back to back, merge port always ready: dones two cycles apart.
  task automatic rate_phase(int unsigned n);
    ready_pct = 100;
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned s[$];
      while (s.size() < RMW_MAX) begin
        int unsigned x;
        x = free_slot();
        slot_case[x] = new_case(x);
        s.push_back(x);
      end
      foreach (s[k]) arm(s[k]);
      last_done = -1;
      gap_min   = 1000;
      foreach (s[k]) fill_case(s[k]);
      drain_all();
      chk(gap_min == 2, $sformatf("back-to-back merges %0d cycles apart, expected 2", gap_min));
    end
  endtask

  // Random: up to RMW_MAX outstanding, arms, fills in random order, drops, random ready.
  task automatic random_phase(int unsigned n);
    int unsigned made;
    made = 0;
    perr_inj = 1;
    while (made < n || busy_count() != 0) begin
      int unsigned r;
      ready_pct = 30 + $urandom_range(70);
      r = $urandom_range(9);
      if (r < 4 && made < n && busy_count() < RMW_MAX) begin
        int unsigned s;
        s = free_slot();
        slot_case[s] = new_case(s);
        arm(s);
        made++;
      end else if (r < 8) begin
        int unsigned cand[$];
        foreach (armed[s]) if (armed[s]) cand.push_back(s);
        if (cand.size() != 0) fill_case(cand[$urandom_range(cand.size()-1)]);
        else tick();
      end else if (r == 8) begin
        drop_fill();
      end else begin
        tick();
      end
      if (made >= n && busy_count() != 0) begin
        int unsigned cand[$];
        foreach (armed[s]) if (armed[s]) cand.push_back(s);
        if (cand.size() != 0) fill_case(cand[0]);
        else tick();
      end
    end
    drain_all();
    perr_inj = 0;
  endtask

  // One loss pulse for slot s in the current cycle (with whatever fill is driven in it).
  task automatic lose(int unsigned s);
    lost_valid = 1'b1;
    lost_slot  = SW'(s);
    tick();
    lost_valid = 1'b0;
  endtask

  // Lost reads: per round up to RMW_MAX slots armed; each one lost before its fill (then armed
  // again and filled, possibly lost a second time while no longer armed), filled in the cycle of
  // its loss, filled some cycles before its loss, or lost after its merge is done; and a loss
  // of a slot never armed. Every slot merges exactly once, after its last arming.
  task automatic lost_phase(int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned s[$];
      int unsigned fate[$];
      int unsigned k;
      ready_pct = 30 + $urandom_range(70);
      k = 1 + $urandom_range(RMW_MAX - 1);
      while (s.size() < k) begin
        int unsigned x;
        x = free_slot();
        slot_case[x] = new_case(x);
        s.push_back(x);
        fate.push_back($urandom_range(3));
      end
      foreach (s[j]) arm(s[j]);
      repeat ($urandom_range(2)) tick();
      foreach (s[j]) begin
        case (fate[j])
          0: begin
            // Lost before its fill: retry; the write arms a new read, which is filled.
            lose(s[j]);
            repeat ($urandom_range(3)) tick();
            if ($urandom_range(1) == 0) begin
              lose(s[j]);  // not armed any more: no second retry
              tick();
            end
            arm(s[j]);
            repeat ($urandom_range(2)) tick();
            fill_case(s[j]);
          end
          1: begin
            // Filled in the cycle of the loss: the fill is taken, no retry.
            lost_valid = 1'b1;
            lost_slot  = SW'(s[j]);
            fill_case(s[j]);
            lost_valid = 1'b0;
          end
          2: begin
            // Filled before the loss (the merge in the FIFO or under way): no retry.
            fill_case(s[j]);
            repeat ($urandom_range(3)) tick();
            lose(s[j]);
          end
          default: begin
            // Lost after the merge is done: no retry.
            fill_case(s[j]);
            for (int unsigned w = 0; w < 200 && slot_case[s[j]] != null; w++) tick();
            chk(slot_case[s[j]] == null, $sformatf("slot %0d not merged", s[j]));
            lose(s[j]);
          end
        endcase
      end
      // A slot never armed (free now) lost: no retry.
      lose(free_slot());
      drain_all();
      repeat (3) tick();
    end
  endtask

  initial begin
    code = new(W, AW);
    n_check = 0;
    n_fail = 0;
    n_merge = 0;
    n_ue = 0;
    n_drop_sent = 0;
    n_lost = 0;
    n_retry = 0;
    exp_retry = -1;
    ready_pct = 100;
    perr_inj = 0;
    lat_min = 1000;
    lat_max = 0;
    last_done = -1;
    gap_min = 1000;
    mwr_cyc = -10;
    done_o = 1'b0;
    foreach (armed[s]) armed[s] = 0;
    chk(code.self_check() == 0, "the testbench's code tables break the code's properties");
    idle_inputs();
    mrd_data_valid = 1'b0;
    repeat (4) @(posedge clk);
    #(HALF_PERIOD * 1ps / 3);
    rst_n = 1'b1;
    tick();
    latency_phase(50);
    rate_phase(20);
    random_phase(CASES);
    lost_phase(200);
    // A second delivery of an RMW read after its fill was taken: dropped.
    for (int unsigned i = 0; i < 20; i++) begin
      int unsigned s;
      tb_rmw_case  c;
      s = $urandom_range(NS - 1);
      slot_case[s] = new_case(s);
      c = slot_case[s];
      arm(s);
      fill_case(s);
      drain_all();
      drive_fill(c, elb_pkg::ELB_SRC_RMW, s);
      n_drop_sent++;
      tick();
      fill_valid = 1'b0;
      repeat (8) tick();
    end
    chk(n_merge > CASES / 2, $sformatf("only %0d merges", n_merge));
    chk(n_retry > 20, $sformatf("only %0d retries of lost reads", n_retry));
    $display("%s: %0d merges (%0d poisoned), %0d fills to drop sent, fill to done %0d..%0d \
cycles, %0d losses sent, %0d retries", NAME,
             n_merge, n_ue, n_drop_sent, lat_min, lat_max, n_lost, n_retry);
    n_check_o = n_check;
    n_fail_o  = n_fail;
    done_o    = 1'b1;
  end
endmodule : tb_ecc_rmw_env
