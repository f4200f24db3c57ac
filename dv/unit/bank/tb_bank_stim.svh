// tb_bank_stim: stimulus of the bank machine unit test, in the roles around the unit. As the
// transaction scheduler it keeps a small queue of requests per bank (each with its pool entry
// index and row) and forms each cycle's index-form candidate: the row-hit bit, more_hits and
// bank_hit follow the bank's row state with the lag the specification allows (the state after
// every row command granted lag or more cycles before, lag between 1 and HIT_LAG per phase),
// more_hits and bank_hit with random disagreement. As the command scheduler it runs maintenance
// scenarios (PREA, PRE, ACT, REF, SRE/SRX, PDE/PDX, MRS, ZQ) that are legal for the banks by the
// reference model's state, and says which ranks take no grant (stop, power states, the two
// cycles after a maintenance grant). Request fields are kept as integers; the test bench packs
// them into the configuration's structs.
class tb_bank_stim;
  localparam int QD = 4;  // requests queued per bank
  localparam int NROWS_MAX = 8;
  localparam int MAX_STEPS = 12;
  localparam int GIVE_UP = 1500;  // cycles a scenario step without stop may wait

  int nr;
  int nbg;
  int bpg;
  int bpr;
  int nb;
  int row_w;
  int entry_w;
  tb_bank_ref m;
  knobs_t k;

  // Request queues, [b * QD + i], i = 0 the oldest
  int qn[];
  int q_row[];
  int q_col[];
  int q_port[];
  int q_buf[];
  int q_entry[];
  int q_ts[];
  bit q_wr[];
  bit q_hp[];
  int rows[];  // [b * NROWS_MAX + i] rows a bank's requests use
  int retired_entry[];  // entry whose column command was granted in this cycle, -1 for none
  int ts_ctr;
  int lag;  // row-hit lag of the candidate bits in this phase

  // Row state of each bank by grant cycle, as the candidate bits follow it: the last EV events,
  // [b * EV + i], i = 0 the latest.
  localparam int EV = 8;
  int ev_g[];
  bit ev_open[];
  int ev_row[];
  int last_bank_grant[];  // per rank: the latest grant cycle of a bank-machine command

  // Candidate chosen for the next cycle
  int cand_idx[];  // queue index, -1 for none
  bit cand_hit[];
  bit cand_more[];
  // Next candidate (another queued request, a row hit first), and whether the candidate of a
  // grant-seen cycle still shows the granted entry
  int next_idx[];
  bit next_hit[];
  bit next_more[];
  bit stale_show[];
  bit hit_n[];

  // Maintenance sequencer
  elb_pkg::elb_cmd_e s_cmd[MAX_STEPS];
  bit [7:0] s_cs[MAX_STEPS];
  int s_bank[MAX_STEPS];  // bank index within the rank (bg * bpg + ba), -1 for none
  int s_wait[MAX_STEPS];  // > 0: a pause of that many cycles instead of a command
  int plen;
  int pc;
  int waited;
  bit use_stop;
  bit [7:0] stop;
  bit [7:0] pd;
  bit [7:0] sr;
  int last_maint;
  bit [7:0] last_maint_cs;
  int n_gave_up;

  // Maintenance command granted in this cycle (valid after maint_try returns 1)
  elb_pkg::elb_cmd_e m_cmd;
  bit [7:0] m_cs;
  int m_bg;
  int m_ba;
  int m_row;

  function new(input int nr_i, input int nbg_i, input int bpg_i, input int row_w_i,
               input int entry_w_i, input tb_bank_ref m_i);
    nr = nr_i;
    nbg = nbg_i;
    bpg = bpg_i;
    bpr = nbg * bpg;
    nb = nr * bpr;
    row_w = row_w_i;
    entry_w = entry_w_i;
    m = m_i;
    qn = new[nb];
    q_row = new[nb * QD];
    q_col = new[nb * QD];
    q_port = new[nb * QD];
    q_buf = new[nb * QD];
    q_entry = new[nb * QD];
    q_ts = new[nb * QD];
    q_wr = new[nb * QD];
    q_hp = new[nb * QD];
    rows = new[nb * NROWS_MAX];
    retired_entry = new[nb];
    ev_g = new[nb * EV];
    ev_open = new[nb * EV];
    ev_row = new[nb * EV];
    last_bank_grant = new[nr];
    lag = 1;
    cand_idx = new[nb];
    cand_hit = new[nb];
    cand_more = new[nb];
    next_idx = new[nb];
    next_hit = new[nb];
    next_more = new[nb];
    stale_show = new[nb];
    hit_n = new[nb];
    k = '0;
    n_gave_up = 0;
    reset();
  endfunction

  // Reset of everything the unit's reset clears around it: queues, scenario, power states.
  function void reset();
    for (int b = 0; b < nb; b++) begin
      qn[b] = 0;
      retired_entry[b] = -1;
      cand_idx[b] = -1;
      cand_hit[b] = 1'b0;
      cand_more[b] = 1'b0;
      next_idx[b] = -1;
      next_hit[b] = 1'b0;
      next_more[b] = 1'b0;
      stale_show[b] = 1'b0;
      hit_n[b] = 1'b0;
    end
    ts_ctr = $urandom;
    for (int i = 0; i < nb * EV; i++) begin
      ev_g[i] = -1000000;
      ev_open[i] = 1'b0;
      ev_row[i] = 0;
    end
    for (int r = 0; r < nr; r++) last_bank_grant[r] = -10;
    plen = 0;
    pc = 0;
    waited = 0;
    use_stop = 1'b0;
    stop = '0;
    pd = '0;
    sr = '0;
    last_maint = -10;
    last_maint_cs = '0;
  endfunction

  // New row set per bank: random rows over the whole row width.
  function void new_rows();
    for (int i = 0; i < nb * NROWS_MAX; i++) begin
      rows[i] = int'($urandom & ((1 << row_w) - 1));
    end
  endfunction

  // A row command of bank b granted in g: open with row, or closed.
  function void row_event(input int b, input int g, input bit open, input int row);
    for (int i = EV - 1; i > 0; i--) begin
      ev_g[b*EV+i] = ev_g[b*EV+i-1];
      ev_open[b*EV+i] = ev_open[b*EV+i-1];
      ev_row[b*EV+i] = ev_row[b*EV+i-1];
    end
    ev_g[b*EV] = g;
    ev_open[b*EV] = open;
    ev_row[b*EV] = row;
  endfunction

  // Bank b's row as the candidate bits of cycle c show it: the state after the row commands
  // granted in c - lag or before. -1 when closed.
  function int seen_row(input int b, input int c);
    for (int i = 0; i < EV; i++) begin
      if (ev_g[b*EV+i] <= c - lag) return ev_open[b*EV+i] ? ev_row[b*EV+i] : -1;
    end
    return -1;
  endfunction

  // Row of the queued entry e of bank b (the pool read); -1 when not queued.
  function int entry_row(input int b, input int e);
    for (int j = 0; j < qn[b]; j++) if (q_entry[b*QD+j] == e) return q_row[b*QD+j];
    return -1;
  endfunction

  function int entry_idx(input int b, input int e);
    for (int j = 0; j < qn[b]; j++) if (q_entry[b*QD+j] == e) return j;
    return -1;
  endfunction

  static function bit is_col(input elb_pkg::elb_cmd_e c);
    return (c == elb_pkg::ELB_CMD_RD) || (c == elb_pkg::ELB_CMD_RDA) ||
        (c == elb_pkg::ELB_CMD_WR) || (c == elb_pkg::ELB_CMD_WRA);
  endfunction

  static function bit pct(input int unsigned p);
    return ($urandom % 100) < p;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Transaction-scheduler side
  // ------------------------------------------------------------------------------------------
  // Removes entry i of bank b (its column command was granted).
  function void retire(input int b, input int i);
    retired_entry[b] = q_entry[b*QD+i];
    for (int j = i; j + 1 < qn[b]; j++) begin
      q_row[b*QD+j] = q_row[b*QD+j+1];
      q_col[b*QD+j] = q_col[b*QD+j+1];
      q_port[b*QD+j] = q_port[b*QD+j+1];
      q_buf[b*QD+j] = q_buf[b*QD+j+1];
      q_entry[b*QD+j] = q_entry[b*QD+j+1];
      q_ts[b*QD+j] = q_ts[b*QD+j+1];
      q_wr[b*QD+j] = q_wr[b*QD+j+1];
      q_hp[b*QD+j] = q_hp[b*QD+j+1];
    end
    qn[b]--;
  endfunction

  // A pool entry index for a new request of bank b: unique among the bank's queued requests
  // and not the one retired in this cycle (the pool frees an entry only after its issue).
  function int free_entry(input int b);
    int e;
    bit used;
    do begin
      e = int'($urandom % (1 << entry_w));
      used = (e == retired_entry[b]);
      for (int j = 0; j < qn[b]; j++) if (q_entry[b*QD+j] == e) used = 1'b1;
    end while (used);
    return e;
  endfunction

  // Arrivals, then the candidate, more_hits and bank_hit of every bank for cycle c (the next
  // cycle), from the row state the candidate bits may show in c.
  function void next_inputs(input int c);
    for (int b = 0; b < nb; b++) begin
      int i;
      int ri;
      int sr;
      if ((qn[b] < QD) && pct(int'(k.arr_pct))) begin
        i = b * QD + qn[b];
        ri = int'($urandom % (32'(k.nrows) + 32'd1));
        q_row[i] = rows[b*NROWS_MAX+ri];
        q_col[i] = $urandom;
        q_port[i] = $urandom;
        q_buf[i] = $urandom;
        q_entry[i] = free_entry(b);
        q_ts[i] = ts_ctr;
        q_wr[i] = pct(int'(k.wr_pct));
        q_hp[i] = pct(int'(k.hp_pct));
        ts_ctr++;
        qn[b]++;
      end
      sr = seen_row(b, c);
      cand_idx[b] = -1;
      if ((qn[b] > 0) && !pct(int'(k.cand_off_pct))) begin
        cand_idx[b] = 0;
        // First ready: the oldest request to the open row.
        for (int j = qn[b] - 1; j >= 0; j--) if (q_row[b*QD+j] == sr) cand_idx[b] = j;
        if (pct(int'(k.swap_pct))) cand_idx[b] = $urandom % qn[b];
      end
      cand_hit[b]  = (cand_idx[b] >= 0) && (q_row[b*QD+cand_idx[b]] == sr);
      cand_more[b] = 1'b0;
      if (cand_idx[b] >= 0) begin
        for (int j = 0; j < qn[b]; j++) begin
          if ((j != cand_idx[b]) && (q_row[b*QD+j] == sr)) cand_more[b] = 1'b1;
        end
        if (pct(int'(k.hit_flip_pct))) cand_more[b] = !cand_more[b];
      end
      next_idx[b] = -1;
      if (cand_idx[b] >= 0) begin
        for (int j = qn[b] - 1; j >= 0; j--)
        if ((j != cand_idx[b]) && (q_row[b*QD+j] == sr)) next_idx[b] = j;
        if (next_idx[b] < 0)
          for (int j = qn[b] - 1; j >= 0; j--) if (j != cand_idx[b]) next_idx[b] = j;
      end
      next_hit[b]  = (next_idx[b] >= 0) && (q_row[b*QD+next_idx[b]] == sr);
      next_more[b] = 1'b0;
      if (next_idx[b] >= 0) begin
        for (int j = 0; j < qn[b]; j++) begin
          if ((j != next_idx[b]) && (q_row[b*QD+j] == sr)) next_more[b] = 1'b1;
        end
      end
      stale_show[b] = pct(50);
      hit_n[b] = 1'b0;
      for (int j = 0; j < qn[b]; j++) if (q_row[b*QD+j] == sr) hit_n[b] = 1'b1;
      if (pct(int'(k.hit_flip_pct))) hit_n[b] = !hit_n[b];
      retired_entry[b] = -1;
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Command-scheduler side
  // ------------------------------------------------------------------------------------------
  // Rank r takes no bank-machine grant in cycle t (power state, the two cycles after a
  // maintenance grant to it); stopped ranks take PRE only.
  function bit rank_blocked(input int r, input int t);
    return pd[r] || sr[r] || ((last_maint >= t - 2) && last_maint_cs[r]);
  endfunction

  function bit rank_stopped(input int r);
    return stop[r];
  endfunction

  function bit [7:0] rand_cs(input bit one);
    bit [7:0] cs;
    cs = 8'(1) << ($urandom % nr);
    if (!one && (nr > 1) && (($urandom % 2) == 0)) cs = 8'((1 << nr) - 1);
    return cs;
  endfunction

  function void add(input elb_pkg::elb_cmd_e c, input bit [7:0] cs, input int bk, input int w);
    s_cmd[plen]  = c;
    s_cs[plen]   = cs;
    s_bank[plen] = bk;
    s_wait[plen] = w;
    plen++;
  endfunction

  function void new_scenario();
    bit [7:0] cs;
    int bk;
    int kind;
    plen = 0;
    pc = 0;
    waited = 0;
    kind = k.maint_act_only ? 7 : ($urandom % 9);
    use_stop = 1'b1;
    bk = $urandom % bpr;
    case (kind)
      0: begin  // refresh
        cs = rand_cs(1'b0);
        add(elb_pkg::ELB_CMD_PREA, cs, -1, 0);
        add(elb_pkg::ELB_CMD_REF, cs, -1, 0);
        if (($urandom % 2) == 0) add(elb_pkg::ELB_CMD_REF, cs, -1, 0);
      end
      1: begin  // self-refresh
        cs = rand_cs(1'b0);
        add(elb_pkg::ELB_CMD_PREA, cs, -1, 0);
        add(elb_pkg::ELB_CMD_SRE, cs, -1, 0);
        add(elb_pkg::ELB_CMD_NOP, cs, -1, 1 + $urandom % 30);
        add(elb_pkg::ELB_CMD_SRX, cs, -1, 0);
      end
      2: begin  // precharge power-down
        cs = rand_cs(1'b0);
        add(elb_pkg::ELB_CMD_PREA, cs, -1, 0);
        add(elb_pkg::ELB_CMD_PDE, cs, -1, 0);
        add(elb_pkg::ELB_CMD_NOP, cs, -1, 1 + $urandom % 30);
        add(elb_pkg::ELB_CMD_PDX, cs, -1, 0);
      end
      3: begin  // mode registers and ZQ
        cs = rand_cs(1'b0);
        add(elb_pkg::ELB_CMD_PREA, cs, -1, 0);
        add(elb_pkg::ELB_CMD_MRS, cs, -1, 0);
        add(elb_pkg::ELB_CMD_MRS, cs, -1, 0);
        add((($urandom % 2) == 0) ? elb_pkg::ELB_CMD_ZQCS : elb_pkg::ELB_CMD_ZQCL, cs, -1, 0);
      end
      4: begin  // replay: ACT of one bank after PREA, then its PRE
        cs = rand_cs(1'b1);
        add(elb_pkg::ELB_CMD_PREA, cs, -1, 0);
        add(elb_pkg::ELB_CMD_ACT, cs, bk, 0);
        add(elb_pkg::ELB_CMD_NOP, cs, -1, 1 + $urandom % 40);
        if (($urandom % 2) == 0) add(elb_pkg::ELB_CMD_PRE, cs, bk, 0);
      end
      5: begin  // a bare PREA in traffic
        add(elb_pkg::ELB_CMD_PREA, rand_cs(1'b0), -1, 0);
        use_stop = 1'b0;
      end
      6: begin  // a bare PRE of one bank in traffic (open or closed)
        add(elb_pkg::ELB_CMD_PRE, rand_cs(1'b1), bk, 0);
        use_stop = 1'b0;
      end
      7: begin  // a maintenance ACT in traffic, left open for the bank machine
        add(elb_pkg::ELB_CMD_ACT, rand_cs(1'b1), bk, 0);
        use_stop = 1'b0;
      end
      default: begin  // a maintenance ACT in traffic, then its PRE
        cs = rand_cs(1'b1);
        add(elb_pkg::ELB_CMD_ACT, cs, bk, 0);
        add(elb_pkg::ELB_CMD_NOP, cs, -1, 1 + $urandom % 20);
        add(elb_pkg::ELB_CMD_PRE, cs, bk, 0);
        use_stop = 1'b0;
      end
    endcase
    stop = '0;
    if (use_stop) for (int i = 0; i < plen; i++) stop |= s_cs[i];
  endfunction

  // The maintenance command of the current step is legal for the banks in cycle t: the unit's
  // preconditions (a PREA or PRE of an open bank only where its PRE is allowed, a maintenance
  // ACT to an idle bank, REF/SRE/PDE/MRS/ZQ to idle ranks) and the command scheduler's
  // spacing (no maintenance grant in the cycle after another).
  function bit legal(input int t);
    elb_pkg::elb_cmd_e c;
    c = s_cmd[pc];
    if (last_maint == t - 1) return 1'b0;
    for (int r = 0; r < nr; r++) begin
      if (s_cs[pc][r]) begin
        // As the command scheduler: no maintenance command beside a bank command of the cycle
        // before to its rank.
        if (last_bank_grant[r] >= t - 1) return 1'b0;
        if ((c == elb_pkg::ELB_CMD_SRX) != sr[r]) return 1'b0;
        if ((c == elb_pkg::ELB_CMD_PDX) != pd[r]) return 1'b0;
        case (c)
          elb_pkg::ELB_CMD_PREA: begin
            for (int i = 0; i < bpr; i++) begin
              if (m.open_b[r*bpr+i] && !m.pre_ok(r * bpr + i, t)) return 1'b0;
            end
          end
          elb_pkg::ELB_CMD_PRE: begin
            if (m.open_b[r*bpr+s_bank[pc]] && !m.pre_ok(r * bpr + s_bank[pc], t)) return 1'b0;
          end
          elb_pkg::ELB_CMD_ACT: begin
            if (m.open_b[r*bpr+s_bank[pc]] || !m.act_ok(r * bpr + s_bank[pc], t)) return 1'b0;
          end
          elb_pkg::ELB_CMD_SRX, elb_pkg::ELB_CMD_PDX: ;
          default: begin
            for (int i = 0; i < bpr; i++) begin
              if (m.open_b[r*bpr+i] || !m.act_ok(r * bpr + i, t)) return 1'b0;
            end
          end
        endcase
      end
    end
    return 1'b1;
  endfunction

  // One cycle of the sequencer; returns 1 when a maintenance command is granted in cycle t
  // (m_cmd, m_cs, m_bg, m_ba, m_row). A legal step is granted at random, so grants land on
  // every cycle of the legal window.
  function bit maint_try(input int t);
    if (pc >= plen) begin
      stop = '0;
      if ((k.maint_pct != 0) && (($urandom % 1000) < 32'(k.maint_pct))) new_scenario();
      return 1'b0;
    end
    if (s_wait[pc] > 0) begin
      s_wait[pc]--;
      if (s_wait[pc] == 0) pc++;
      return 1'b0;
    end
    if (legal(t) && (($urandom % 4) != 0)) begin
      m_cmd = s_cmd[pc];
      m_cs  = s_cs[pc];
      m_bg  = (s_bank[pc] >= 0) ? s_bank[pc] / bpg : int'($urandom % nbg);
      m_ba  = (s_bank[pc] >= 0) ? s_bank[pc] % bpg : int'($urandom % bpg);
      // A maintenance ACT opens one of the bank's request rows (row hits follow) or another.
      m_row = int'($urandom & ((1 << row_w) - 1));
      if ((m_cmd == elb_pkg::ELB_CMD_ACT) && (($urandom % 2) == 0)) begin
        int r0;
        int ri;
        r0 = 0;
        for (int r = nr - 1; r >= 0; r--) if (m_cs[r]) r0 = r;
        ri = int'($urandom % (32'(k.nrows) + 32'd1));
        m_row = rows[(r0*bpr+s_bank[pc])*NROWS_MAX+ri];
      end
      for (int r = 0; r < nr; r++) begin
        if (m_cs[r]) begin
          case (m_cmd)
            elb_pkg::ELB_CMD_PREA: for (int i = 0; i < bpr; i++) row_event(r * bpr + i, t, 0, 0);
            elb_pkg::ELB_CMD_PRE: row_event(r * bpr + m_bg * bpg + m_ba, t, 0, 0);
            elb_pkg::ELB_CMD_ACT: row_event(r * bpr + m_bg * bpg + m_ba, t, 1, m_row);
            default: ;
          endcase
          if (m_cmd == elb_pkg::ELB_CMD_SRE) sr[r] = 1'b1;
          if (m_cmd == elb_pkg::ELB_CMD_SRX) sr[r] = 1'b0;
          if (m_cmd == elb_pkg::ELB_CMD_PDE) pd[r] = 1'b1;
          if (m_cmd == elb_pkg::ELB_CMD_PDX) pd[r] = 1'b0;
        end
      end
      last_maint = t;
      last_maint_cs = m_cs;
      pc++;
      waited = 0;
      return 1'b1;
    end
    waited++;
    if (!use_stop && (waited > GIVE_UP)) begin
      // Traffic kept the bank busy; the bare command is dropped (no stop was raised for it).
      n_gave_up++;
      pc = plen;
    end
    return 1'b0;
  endfunction

endclass : tb_bank_stim
