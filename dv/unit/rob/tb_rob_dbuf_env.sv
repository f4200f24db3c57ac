// tb_rob_dbuf_env: the return buffers of every port inside elb_dbuf (doc/units/dbuf.rst, "Read
//   return buffers", "Forwarding"), one tb_rob_model per port.
// Function: random reservations on every port with IDs shared between ports, fills from the ECC
//   side (one per cycle over all ports) and forwarded data from the write data SRAM (slots
//   granted, written and freed by their ports, DFI write-path reads competing for the read
//   port), random rob_out backpressure per port, the shared read timeout, parity errors injected
//   into stored words, resets in traffic. Checks every cycle and port: rob_alloc_ready_o and the
//   lowest free index, flt_rd_timeout_o, evt_rd_gran_o for the port the data went to (fills
//   first, forwarded data in the first later cycle without a fill for its port), fwd_ready_o,
//   and at every rob_out transfer the per-port, per-ID order, data arrival or expiry, idx, err
//   and data; flt_perr_o pulses against injected errors; wrd_o two cycles after each read.
// Timing: inputs change 1 ps after the rising edge, the model samples at the rising edge, parity
//   errors are injected 2 ps after it; reset edges fall between clock edges.
`include "elb_typedefs.svh"
module tb_rob_dbuf_env
  import tb_rob_pkg::*;
#(
    parameter elb_pkg::elb_cfg_t CFG         = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter string             NAME        = "vision_main",
    parameter int unsigned       HALF_PERIOD = 1250,
    parameter int unsigned       CYCLES      = 24000
) (
    output logic        done_o,
    output int unsigned n_check_o,
    output int unsigned n_fail_o
);
  `ELB_TYPEDEFS(CFG)

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned N = CFG.rob_depth;
  localparam int unsigned NS = CFG.wr_pool;
  localparam int unsigned IDX_W = elb_pkg::rob_idx_w(CFG);
  localparam int unsigned IW = CFG.axi_id_w;
  localparam int unsigned GBITS = elb_pkg::gran_bits(CFG);
  localparam int unsigned GBYTES = elb_pkg::gran_bytes(CFG);
  localparam int unsigned SLOT_W = elb_pkg::wslot_w(CFG);
  localparam int unsigned BUF_W = elb_pkg::buf_idx_w(CFG);
  localparam int unsigned PORT_W = elb_pkg::port_w(CFG);
  localparam int unsigned WORD_W = GBITS + 1;
  localparam int unsigned QUOTA = 3;  // write-data slots per port
  localparam int unsigned PHASES = 12;

  // Write-data slot states in the model
  localparam int unsigned S_FREE = 0;
  localparam int unsigned S_GRANTED = 1;
  localparam int unsigned S_WRITTEN = 2;

  typedef logic [GBITS-1:0] gran_t;
  typedef tb_rob_model#(N, IW, GBITS) model_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  elb_pkg::elb_csr_t csr;
  logic [NP-1:0] wslot_req;
  logic [NP-1:0] wslot_gnt;
  logic [NP-1:0][SLOT_W-1:0] wslot_idx;
  logic [NP-1:0] wslot_free_valid;
  logic [NP-1:0][SLOT_W-1:0] wslot_free_idx;
  logic [NP-1:0] wd_valid;
  elb_wd_t [NP-1:0] wd;
  logic [NP-1:0] wd_ready;
  logic wrd_req_valid;
  elb_wrd_req_t wrd_req;
  logic wrd_valid;
  elb_wrd_t wrd;
  logic fwd_valid;
  elb_fwd_req_t fwd;
  logic fwd_ready;
  logic fill_valid;
  elb_rd_fill_t fill;
  logic [NP-1:0] alloc_valid;
  logic [NP-1:0][IW-1:0] alloc_id;
  logic [NP-1:0] alloc_ready;
  logic [NP-1:0][IDX_W-1:0] alloc_idx;
  logic [NP-1:0] out_valid;
  elb_rob_out_t [NP-1:0] out;
  logic [NP-1:0] out_ready;
  logic [NP-1:0] gran;
  logic [NP-1:0] tmo;
  logic perr;

  // Return-buffer models and reservation driver state
  model_t m[NP];
  bit alloc_xfer[NP];
  bit prev_hold[NP];
  elb_rob_out_t prev_out[NP];

  // Write-data slots
  int unsigned s_state[NS];
  int unsigned s_owner[NS];
  bit s_offered[NS];  // shown on wd
  longint s_wcyc[NS];  // cycle of its wd transfer
  gran_t s_data[NS];
  logic [GBYTES-1:0] s_strb[NS];
  bit s_poison[NS];
  int unsigned held[NP];
  bit wd_xfer[NP];

  // Forwarding: the request shown, and the granule read for the last transfer
  bit fq_valid;
  int unsigned fq_slot;  // the slot of the request shown
  bit fwd_xfer;
  bit fwd_xfer_prev;
  bit fp_valid;
  int unsigned fp_port;
  int unsigned fp_e;
  gran_t fp_data;
  bit fp_err;
  longint fp_t;

  // DFI write-path reads: expected results
  typedef struct {
    longint      due;
    int unsigned slot;
  } wrd_exp_t;
  wrd_exp_t wrd_q[$];

  // Parity injection (one word at a time over all ports, so that pulses never coincide)
  bit inj_req[NP];
  int unsigned inj_e[NP];
  int unsigned inj_b[NP];
  bit inj_pending;
  int unsigned inj_port;
  int unsigned inj_entry;
  int unsigned ep_perr_inj;
  int unsigned ep_perr_pulse;

  // Stimulus controls and statistics
  bit started;
  longint cyc;
  int p_alloc;
  int p_fill;
  int p_fwd;
  int p_wrd;
  int p_ready;
  int p_slow;
  int p_perr;
  int unsigned timeout;
  bit stop_alloc;
  bit draining;
  logic [IW-1:0] id_pool[4];
  int unsigned n_fwd;
  int unsigned n_fwd_late;
  int unsigned n_fwd_wait;  // forwarded granules that waited for a fill to their port
  int unsigned n_wrd;
  int unsigned n_fwd_shared;  // forwarded in a cycle with a write-path read of its slot
  int unsigned n_same_id;  // reservations of an ID that another port also has waiting
  int unsigned n_perr_inj;
  int unsigned n_reset;

  elb_dbuf #(
      .CFG      (CFG),
      .wd_t     (elb_wd_t),
      .wrd_req_t(elb_wrd_req_t),
      .wrd_t    (elb_wrd_t),
      .rd_fill_t(elb_rd_fill_t),
      .rob_out_t(elb_rob_out_t),
      .fwd_req_t(elb_fwd_req_t)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_i             (csr),
      .wslot_req_i       (wslot_req),
      .wslot_gnt_o       (wslot_gnt),
      .wslot_idx_o       (wslot_idx),
      .wslot_free_valid_i(wslot_free_valid),
      .wslot_free_idx_i  (wslot_free_idx),
      // Every fill is released with its data (no CA parity alert window in this bench); the
      // write path never frees a slot here (its reads do not free).
      .wslot_rel_valid_i (1'b0),
      .wslot_rel_idx_i   ('0),
      .rd_rel_valid_i    (fill_valid),
      .rd_rel_port_i     (fill.port),
      .rd_rel_idx_i      (fill.buf_idx[elb_pkg::rob_idx_w(CFG)-1:0]),
      .rd_rel_err_i      (1'b0),
      .wd_valid_i        (wd_valid),
      .wd_i              (wd),
      .wd_ready_o        (wd_ready),
      .wrd_req_valid_i   (wrd_req_valid),
      .wrd_req_i         (wrd_req),
      .wrd_valid_o       (wrd_valid),
      .wrd_o             (wrd),
      .fwd_valid_i       (fwd_valid),
      .fwd_i             (fwd),
      .fwd_ready_o       (fwd_ready),
      .fill_valid_i      (fill_valid),
      .fill_i            (fill),
      .rob_alloc_valid_i (alloc_valid),
      .rob_alloc_id_i    (alloc_id),
      .rob_alloc_ready_o (alloc_ready),
      .rob_alloc_idx_o   (alloc_idx),
      .rob_out_valid_o   (out_valid),
      .rob_out_o         (out),
      .rob_out_ready_i   (out_ready),
      .evt_rd_gran_o     (gran),
      .flt_rd_timeout_o  (tmo),
      .flt_perr_o        (perr),
      .perr_src_o        (),
      .par_inv_arm_i     (2'b00),
      .par_inv_done_o    (),
      // No read-modify-write merge in this bench
      .mrd_valid_i       (1'b0),
      .mrd_slot_i        ('0),
      .mrd_ready_o       (),
      .mrd_data_valid_o  (),
      .mrd_poison_o      (),
      .mrd_strb_o        (),
      .mrd_data_o        (),
      .mrd_perr_o        (),
      .mwr_valid_i       (1'b0),
      .mwr_slot_i        ('0),
      .mwr_poison_i      (1'b0),
      .mwr_strb_i        ('0),
      .mwr_data_i        ('0),
      // No write-back requester in this bench
      .wb_slot_req_i     (1'b0),
      .wb_slot_gnt_o     (),
      .wb_slot_idx_o     (),
      .wb_wd_valid_i     (1'b0),
      .wb_wd_i           ('0),
      .wb_wd_ready_o     (),
      .wb_free_valid_i   (1'b0),
      .wb_free_idx_i     ('0)
  );

  initial begin
    forever begin
      #(HALF_PERIOD);
      clk = ~clk;
    end
  end

  function automatic void fail(input string msg);
    n_fail_o++;
    $display("rob %s (data buffers): FAIL at %0t ps: %s", NAME, $time, msg);
    if (n_fail_o > 10) $fatal(1, "rob %s (data buffers): too many failures", NAME);
  endfunction

  function automatic gran_t rand_gran();
    gran_t g;
    for (int i = 0; i < GBITS / 32; i++) g[i*32+:32] = $urandom();
    return g;
  endfunction

  function automatic void model_clear();
    for (int p = 0; p < NP; p++) begin
      m[p].clear();
      prev_hold[p] = 1'b0;
      held[p] = 0;
      inj_req[p] = 1'b0;
    end
    for (int s = 0; s < NS; s++) begin
      s_state[s]   = S_FREE;
      s_offered[s] = 1'b0;
    end
    fq_valid = 1'b0;
    fp_valid = 1'b0;
    fwd_xfer_prev = 1'b0;
    wrd_q.delete();
    inj_pending = 1'b0;
  endfunction

  // Injection into a port's return-buffer RAM word, after the driver has chosen it.
  for (genvar p = 0; p < NP; p++) begin : g_inj
    always @(posedge clk) begin
      #2;
      if (inj_req[p]) begin
        u_dut.g_rob[p].u_rob.u_ram.g_flops.mem_q[inj_e[p]][inj_b[p]] =
            ~u_dut.g_rob[p].u_rob.u_ram.g_flops.mem_q[inj_e[p]][inj_b[p]];
        inj_req[p] = 1'b0;
      end
    end
  end

  always @(negedge rst_n) begin
    if (started && (ep_perr_pulse > ep_perr_inj)) begin
      fail($sformatf(
           "%0d flt_perr_o pulses for %0d injected parity errors before a reset",
           ep_perr_pulse,
           ep_perr_inj
           ));
    end
    ep_perr_inj   = 0;
    ep_perr_pulse = 0;
    if (started) model_clear();
  end

  // ---------------------------------------------------------------------------------------------
  // Checks and model update, sampled at the rising edge
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    bit          arr_valid[NP];
    int unsigned arr_e    [NP];
    gran_t       arr_data [NP];
    bit          arr_err  [NP];
    bit          expiring [NP] [N];
    int          lf       [NP];
    bit          fp_done;
    int          lfs;
    cyc++;
    fwd_xfer = 1'b0;
    for (int p = 0; p < NP; p++) begin
      alloc_xfer[p] = alloc_valid[p] && alloc_ready[p];
      wd_xfer[p] = wd_valid[p] && wd_ready[p];
    end
    if (rst_n && started) begin
      // Data of this cycle: the fill, then forwarded data for a port without a fill
      for (int p = 0; p < NP; p++) arr_valid[p] = 1'b0;
      if (fill_valid) begin
        int p;
        p = int'(fill.port);
        arr_valid[p] = 1'b1;
        arr_e[p] = int'(fill.buf_idx);
        arr_data[p] = fill.data;
        arr_err[p] = fill.ue;
      end
      fp_done = 1'b0;
      if (fp_valid && (cyc >= fp_t + 2)) begin
        if (arr_valid[fp_port]) begin
          if (cyc == fp_t + 2) n_fwd_wait++;
        end else begin
          arr_valid[fp_port] = 1'b1;
          arr_e[fp_port] = fp_e;
          arr_data[fp_port] = fp_data;
          arr_err[fp_port] = fp_err;
          fp_done = 1'b1;
        end
      end
      // Forwarding ready: the read port is free for it and the stage can take it
      if (fwd_valid) begin
        bit rd_free;
        bit hold_full;
        bit exp_rdy;
        rd_free   = !wrd_req_valid || (wrd_req.slot == fwd.slot);
        hold_full = fp_valid && (cyc >= fp_t + 2);
        exp_rdy   = rd_free && !fwd_xfer_prev && (!hold_full || fp_done);
        n_check_o++;
        if (fwd_ready !== exp_rdy) begin
          fail($sformatf(
               "fwd_ready_o %b, expected %b (write-path read %b, stage busy %b/%b)",
               fwd_ready,
               exp_rdy,
               wrd_req_valid,
               fwd_xfer_prev,
               hold_full && !fp_done
               ));
        end
        fwd_xfer = fwd_ready && fwd_valid;
        if (fwd_xfer && wrd_req_valid) n_fwd_shared++;
      end
      for (int p = 0; p < NP; p++) begin
        bit exp_tmo;
        lf[p] = m[p].lowest_free();
        n_check_o++;
        if (alloc_ready[p] !== (lf[p] >= 0)) begin
          fail($sformatf(
               "port %0d rob_alloc_ready_o %b, model free entry %0d", p, alloc_ready[p], lf[p]));
        end else if (alloc_ready[p] && (int'(alloc_idx[p]) != lf[p])) begin
          fail($sformatf(
               "port %0d rob_alloc_idx_o %0d, lowest free entry %0d", p, alloc_idx[p], lf[p]));
        end
        exp_tmo = 1'b0;
        for (int e = 0; e < N; e++) begin
          expiring[p][e] = m[p].expiring(e, cyc, arr_valid[p] && (arr_e[p] == e));
          if (expiring[p][e]) exp_tmo = 1'b1;
        end
        n_check_o++;
        if (tmo[p] !== exp_tmo)
          fail($sformatf("port %0d flt_rd_timeout_o %b, model %b", p, tmo[p], exp_tmo));
        n_check_o++;
        if (arr_valid[p]) begin
          int e;
          e = arr_e[p];
          if (!m[p].res[e] || m[p].arrived[e])
            fail($sformatf("stimulus: data for port %0d entry %0d", p, e));
          if (gran[p] !== !m[p].expired[e]) begin
            fail($sformatf(
                 "port %0d evt_rd_gran_o %b for data into entry %0d (expired %b)",
                 p,
                 gran[p],
                 e,
                 m[p].expired[e]
                 ));
          end
          // The data counts for a transfer in the same cycle (fall-through bypass).
          if (!m[p].arrive(e, arr_data[p], arr_err[p]) && fp_done && (p == fp_port)) n_fwd_late++;
        end else if (gran[p] !== 1'b0) begin
          fail($sformatf("port %0d evt_rd_gran_o without data for the port", p));
        end
        if (out_valid[p]) begin
          n_check_o++;
          if (prev_hold[p] && (out[p] !== prev_out[p])) begin
            fail($sformatf("port %0d rob_out payload changed before the transfer", p));
          end
          m[p].check_out(int'(out[p].idx), out[p].err, out[p].data, out_ready[p]);
          if (m[p].msg != "") fail($sformatf("port %0d: %s", p, m[p].msg));
        end
        prev_hold[p] = out_valid[p] && !out_ready[p];
        prev_out[p]  = out[p];
      end
      if (perr === 1'b1) begin
        ep_perr_pulse++;
        if (ep_perr_pulse > ep_perr_inj) fail("flt_perr_o pulse without an injected parity error");
      end
      // DFI write-path read results
      n_check_o++;
      if ((wrd_q.size() != 0) && (wrd_q[0].due == cyc)) begin
        wrd_exp_t x;
        x = wrd_q.pop_front();
        if (wrd_valid !== 1'b1) begin
          fail($sformatf("no wrd_valid_o two cycles after the read of slot %0d", x.slot));
        end else if ((wrd.data !== s_data[x.slot]) || (wrd.strb !== s_strb[x.slot]) ||
                     (wrd.poison !== s_poison[x.slot]) || (wrd.perr !== 1'b0)) begin
          fail($sformatf("wrd_o of slot %0d differs from the data written", x.slot));
        end
      end else if (wrd_valid !== 1'b0) begin
        fail("wrd_valid_o without a read two cycles before");
      end

      // Model update: data, transfers, expiries, reservations, then the write-data slots.
      for (int p = 0; p < NP; p++) begin
        if (out_valid[p] && out_ready[p] && m[p].res[int'(out[p].idx)]) begin
          int e;
          e = int'(out[p].idx);
          if (inj_pending && (p == inj_port) && (e == inj_entry)) inj_pending = 1'b0;
          m[p].leave(e);
          if (m[p].msg != "") fail($sformatf("port %0d: %s", p, m[p].msg));
        end
        if (out_ready[p]) begin
          m[p].ready_cycle();
          if (m[p].msg != "") fail($sformatf("port %0d: %s", p, m[p].msg));
        end
        for (int e = 0; e < N; e++) if (expiring[p][e]) m[p].expire(e);
        if (alloc_xfer[p] && (lf[p] >= 0)) begin
          longint first_fill;
          for (int q = 0; q < NP; q++) begin
            if (q != p) begin
              for (int e = 0; e < N; e++) begin
                if (m[q].res[e] && !m[q].left[e] && (m[q].id[e] == alloc_id[p])) begin
                  n_same_id++;
                  q = NP;
                  break;
                end
              end
            end
          end
          first_fill = cyc;
          if (($urandom() % 100) < p_slow) first_fill = cyc + ($urandom() % (2 * timeout + 8));
          m[p].alloc(lf[p], alloc_id[p], cyc, timeout, first_fill);
        end
      end
      if (fp_done) fp_valid = 1'b0;
      if (fwd_xfer) begin
        fp_valid = 1'b1;
        fp_port = int'(fwd.port);
        fp_e = int'(fwd.buf_idx);
        fp_data = s_data[fwd.slot];
        fp_err = s_poison[fwd.slot];
        fp_t = cyc;
        fq_valid = 1'b0;
        n_fwd++;
      end
      fwd_xfer_prev = fwd_xfer;
      n_check_o++;
      if (!$onehot0(wd_ready) || ((wd_ready & ~wd_valid) != '0)) begin
        fail($sformatf("wd_ready_o %b for wd_valid_i %b", wd_ready, wd_valid));
      end
      n_check_o++;
      if (!$onehot0(wslot_gnt)) fail($sformatf("wslot_gnt_o %b: more than one grant", wslot_gnt));
      lfs = -1;
      for (int s = NS - 1; s >= 0; s--) if (s_state[s] == S_FREE) lfs = s;
      for (int p = 0; p < NP; p++) begin
        if (wslot_gnt[p]) begin
          int unsigned s;
          s = wslot_idx[p];
          if (!wslot_req[p] || (s_state[s] != S_FREE) || (held[p] >= QUOTA) ||
              (int'(s) != lfs)) begin
            fail($sformatf(
                 "port %0d granted slot %0d (request %b, state %0d, held %0d, lowest %0d)",
                 p,
                 s,
                 wslot_req[p],
                 s_state[s],
                 held[p],
                 lfs
                 ));
          end
          s_state[s]   = S_GRANTED;
          s_owner[s]   = p;
          s_offered[s] = 1'b0;
          held[p]++;
        end
        if (wd_xfer[p]) begin
          int unsigned s;
          s = wd[p].slot;
          s_state[s] = S_WRITTEN;
          s_wcyc[s] = cyc;
          s_data[s] = wd[p].data;
          s_strb[s] = wd[p].strb;
          s_poison[s] = wd[p].poison;
        end
        if (wslot_free_valid[p]) begin
          s_state[wslot_free_idx[p]] = S_FREE;
          held[p]--;
        end
      end
      if (wrd_req_valid) begin
        wrd_exp_t x;
        x.due  = cyc + 2;
        x.slot = wrd_req.slot;
        wrd_q.push_back(x);
        n_wrd++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus for the next cycle, after the model update
  // ---------------------------------------------------------------------------------------------
  function automatic bit slot_in_use(input int unsigned s);
    if (fq_valid && (fq_slot == s)) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    int          cand    [$];
    int          cport   [$];
    int          slots   [$];
    int          rd_slot;
    logic [95:0] junk;
    #1;
    rd_slot = -1;
    if (!rst_n || !started) begin
      alloc_valid <= '0;
      fill_valid <= 1'b0;
      fwd_valid <= 1'b0;
      wrd_req_valid <= 1'b0;
      wd_valid <= '0;
      wslot_req <= '0;
      wslot_free_valid <= '0;
      out_ready <= '0;
    end else begin
      // Reservations: valid and ID held until the transfer.
      for (int p = 0; p < NP; p++) begin
        if (!alloc_valid[p] || alloc_xfer[p]) begin
          if (!stop_alloc && (($urandom() % 100) < p_alloc)) begin
            alloc_valid[p] <= 1'b1;
            alloc_id[p] <= id_pool[$urandom()%4];
          end else begin
            alloc_valid[p] <= 1'b0;
            alloc_id[p] <= IW'($urandom());
          end
        end
        out_ready[p] <= draining || (($urandom() % 100) < p_ready);
      end
      // Forwarding request: a slot written two cycles before, to an entry waiting for data.
      if (!fq_valid) begin
        fwd_valid <= 1'b0;
        slots.delete();
        for (int s = 0; s < NS; s++) begin
          if ((s_state[s] == S_WRITTEN) && (s_wcyc[s] + 2 <= cyc + 1)) slots.push_back(s);
        end
        cand.delete();
        cport.delete();
        for (int p = 0; p < NP; p++) begin
          int q[$];
          m[p].fill_candidates(cyc + 1, draining, q);
          foreach (q[i]) begin
            cand.push_back(q[i]);
            cport.push_back(p);
          end
        end
        if ((slots.size() != 0) && (cand.size() != 0) && (($urandom() % 100) < p_fwd)) begin
          int k;
          k = $urandom() % cand.size();
          fq_valid = 1'b1;
          fq_slot = slots[$urandom()%slots.size()];
          fwd_valid <= 1'b1;
          fwd.slot <= SLOT_W'(fq_slot);
          fwd.port <= PORT_W'(cport[k]);
          fwd.buf_idx <= IDX_W'(cand[k]);
          m[cport[k]].fwd_wait[cand[k]] = 1'b1;
        end
      end
      // Fill: one per cycle over all ports, any entry waiting for data.
      cand.delete();
      cport.delete();
      for (int p = 0; p < NP; p++) begin
        int q[$];
        m[p].fill_candidates(cyc + 1, draining, q);
        foreach (q[i]) begin
          cand.push_back(q[i]);
          cport.push_back(p);
        end
      end
      if ((cand.size() != 0) && (draining || (($urandom() % 100) < p_fill))) begin
        int k;
        k = $urandom() % cand.size();
        fill_valid <= 1'b1;
        fill.src <= elb_pkg::ELB_SRC_PORT;
        fill.port <= PORT_W'(cport[k]);
        fill.buf_idx <= BUF_W'(cand[k]);
        fill.ue <= (($urandom() % 100) < 4);
        fill.ce <= (($urandom() % 100) < 4);
        fill.data <= rand_gran();
      end else begin
        fill_valid <= 1'b0;
        junk = {$urandom(), $urandom(), $urandom()};
        fill.port <= PORT_W'(junk[7:0]);
      end
      // DFI write-path read of a written slot (no free), competing for the read port.
      slots.delete();
      for (int s = 0; s < NS; s++) begin
        if ((s_state[s] == S_WRITTEN) && (s_wcyc[s] + 2 <= cyc + 1)) slots.push_back(s);
      end
      if ((slots.size() != 0) && (($urandom() % 100) < p_wrd)) begin
        rd_slot = slots[$urandom()%slots.size()];
        wrd_req_valid <= 1'b1;
        wrd_req.slot  <= SLOT_W'(rd_slot);
        wrd_req.free  <= 1'b0;
        wrd_req.addr  <= elb_dram_addr_t'({$urandom(), $urandom()});
      end else begin
        wrd_req_valid <= 1'b0;
      end
      // Write-data slots: request, write, free (not a slot a forwarding request or a read in
      // this cycle uses).
      for (int p = 0; p < NP; p++) begin
        int fs;
        wslot_req[p] <= !stop_alloc && (held[p] < QUOTA) && (($urandom() % 100) < 50);
        if (!wd_valid[p] || wd_xfer[p]) begin
          int ws;
          ws = -1;
          for (int s = 0; s < NS; s++) begin
            if ((s_state[s] == S_GRANTED) && (s_owner[s] == p) && !s_offered[s]) ws = s;
          end
          if ((ws >= 0) && (($urandom() % 100) < 60)) begin
            wd_valid[p]  <= 1'b1;
            wd[p].slot   <= SLOT_W'(ws);
            wd[p].poison <= (($urandom() % 100) < 10);
            wd[p].strb   <= {GBYTES / 8{8'(($urandom() % 2) ? 8'hff : 8'($urandom()))}};
            wd[p].data   <= rand_gran();
            s_offered[ws] = 1'b1;
          end else begin
            wd_valid[p] <= 1'b0;
          end
        end
        fs = -1;
        for (int s = 0; s < NS; s++) begin
          if ((s_state[s] == S_WRITTEN) && (s_owner[s] == p) && !slot_in_use(
                  s
              ) && (s != rd_slot)) begin
            fs = s;
          end
        end
        if ((fs >= 0) && (draining || (($urandom() % 100) < 8))) begin
          wslot_free_valid[p] <= 1'b1;
          wslot_free_idx[p]   <= SLOT_W'(fs);
        end else begin
          wslot_free_valid[p] <= 1'b0;
        end
      end
      // Parity error into a stored word that cannot have been read yet, one at a time.
      if (!inj_pending && (($urandom() % 1000) < p_perr)) begin
        int p;
        int q [$];
        p = $urandom() % NP;
        m[p].perr_candidates(q);
        if (q.size() != 0) begin
          int e;
          e = q[$urandom()%q.size()];
          inj_req[p] = 1'b1;
          inj_e[p] = e;
          inj_b[p] = $urandom() % WORD_W;
          m[p].perr[e] = 1'b1;
          inj_pending = 1'b1;
          inj_port = p;
          inj_entry = e;
          ep_perr_inj++;
          n_perr_inj++;
        end
      end
    end
  end

  task automatic set_phase(input int ph);
    #2;
    p_alloc = 20 + ($urandom() % 81);
    p_fill  = 20 + ($urandom() % 61);
    p_fwd   = 10 + ($urandom() % 60);
    p_wrd   = $urandom() % 60;
    p_ready = (ph % 3 == 0) ? 100 : 10 + ($urandom() % 91);
    p_perr  = 20;
    for (int i = 0; i < 4; i++) id_pool[i] = IW'($urandom());
    case ((ph % 4 == 3) ? ($urandom() % 3) : (ph % 4))
      0: timeout = 0;
      1: timeout = 8 + ($urandom() % 40);
      default: timeout = 50 + ($urandom() % 400);
    endcase
    csr.port.rd_timeout = 16'(timeout);
    p_slow = (timeout == 0) ? 3 : 5 + ($urandom() % 20);
  endtask

  function automatic bit all_idle();
    if ((alloc_valid != '0) || (wd_valid != '0) || fq_valid || fp_valid) return 1'b0;
    for (int p = 0; p < NP; p++) if (m[p].busy() || (held[p] != 0)) return 1'b0;
    return 1'b1;
  endfunction

  // Everything reserved leaves and every slot is freed.
  task automatic drain();
    int guard;
    stop_alloc = 1'b1;
    draining = 1'b1;
    guard = 0;
    do begin
      @(posedge clk);
      #2;
      guard++;
      if (guard > 40 * N + 400) begin
        fail("drain: entries never left or slots were never freed");
        break;
      end
    end while (!all_idle());
    repeat (5) @(posedge clk);
    #2;
    n_check_o++;
    if ((alloc_ready != '1) || (out_valid != '0)) fail("drain: state left after the drain");
    for (int p = 0; p < NP; p++) if (alloc_idx[p] != '0) fail("drain: lowest free entry not 0");
    n_check_o++;
    if (ep_perr_pulse != ep_perr_inj) begin
      fail($sformatf("%0d parity errors injected, %0d flt_perr_o pulses", ep_perr_inj, ep_perr_pulse
           ));
    end
    ep_perr_inj = 0;
    ep_perr_pulse = 0;
    stop_alloc = 1'b0;
    draining = 1'b0;
  endtask

  initial begin
    int unsigned sum_alloc;
    int unsigned sum_out;
    int unsigned sum_exp;
    int unsigned sum_late;
    int unsigned sum_pass;
    int unsigned sum_err;
    done_o = 1'b0;
    n_check_o = 0;
    n_fail_o = 0;
    started = 1'b0;
    stop_alloc = 1'b0;
    draining = 1'b0;
    cyc = 0;
    csr = '0;
    for (int p = 0; p < NP; p++) begin
      csr.port.wr_quota[p] = 6'(QUOTA);
      m[p] = new();
    end
    timeout = 0;
    alloc_valid = '0;
    alloc_id = '0;
    fill_valid = 1'b0;
    fill = '0;
    fwd_valid = 1'b0;
    fwd = '0;
    wrd_req_valid = 1'b0;
    wrd_req = '0;
    wd_valid = '0;
    wd = '0;
    wslot_req = '0;
    wslot_free_valid = '0;
    wslot_free_idx = '0;
    out_ready = '0;
    model_clear();
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #(HALF_PERIOD / 2 + 1);
    rst_n   = 1'b1;
    started = 1'b1;
    for (int ph = 0; ph < PHASES; ph++) begin
      set_phase(ph);
      repeat (CYCLES / PHASES) @(posedge clk);
      if (ph % 4 == 2) begin
        // Reset in traffic, between clock edges
        #(1 + 2 * ($urandom() % (HALF_PERIOD - 1)));
        rst_n = 1'b0;
        n_reset++;
        repeat (1 + ($urandom() % 3)) @(posedge clk);
        #(1 + 2 * ($urandom() % (HALF_PERIOD - 1)));
        rst_n = 1'b1;
      end else begin
        drain();
      end
    end
    drain();
    sum_alloc = 0;
    sum_out   = 0;
    sum_exp   = 0;
    sum_late  = 0;
    sum_pass  = 0;
    sum_err   = 0;
    for (int p = 0; p < NP; p++) begin
      if (m[p].n_out == 0) fail($sformatf("port %0d: nothing left its return buffer", p));
      sum_alloc += m[p].n_alloc;
      sum_out += m[p].n_out;
      sum_exp += m[p].n_expire;
      sum_late += m[p].n_late;
      sum_pass += m[p].n_pass;
      sum_err += m[p].n_err_out;
    end
    if (sum_exp == 0) fail("no entry ever expired");
    if (sum_late == 0) fail("no late data after an expiry");
    if (sum_pass == 0) fail("no entry ever passed an older entry of another ID");
    if (n_fwd == 0) fail("no forwarded granule");
    if (n_fwd_wait == 0) fail("no forwarded granule waited for a fill to its port");
    if (n_same_id == 0) fail("no ID waiting on two ports at once");
    if (n_perr_inj == 0) fail("no parity error injected");
    if (n_wrd == 0) fail("no write-path read");
    if (n_fwd_shared == 0) fail("no forwarding sharing the read of a write-path read");
    $display(
        "rob %s (data buffers, %0d ports): %0d checks, %0d reservations, %0d out, %0d with err",
        NAME, NP, n_check_o, sum_alloc, sum_out, sum_err);
    $display("rob %s (data buffers): %0d expired, %0d late, %0d passes, %0d forwarded (%0d late)",
             NAME, sum_exp, sum_late, sum_pass, n_fwd, n_fwd_late);
    $display("rob %s (data buffers): %0d shared IDs, %0d parity errors, %0d resets, %0d reads",
             NAME, n_same_id, n_perr_inj, n_reset, n_wrd);
    $display("rob %s (data buffers): %0d forwarded with a write-path read of the same slot", NAME,
             n_fwd_shared);
    done_o = 1'b1;
  end
endmodule : tb_rob_dbuf_env
