// elb_ddr4_bus: the data bus shared by all ranks. Every executed column command occupies DQ for
// 4 nCK from its latency (RL or WL), a write with write CRC for 5 nCK (10 UI). Between bursts of different ranks the bus checks that they
// do not overlap (dq_conflict) and that they leave the rank-to-rank gap tRTRS (rank_rd_rd,
// rank_rd_wr, rank_wr_rd, rank_wr_wr: named by the burst first on DQ and the one after it).
// Bursts of one rank are not compared here: their gaps follow from tCCD, tWTR and rd_to_wr in
// the rank's timing checker, so that one fault is reported by one rule.
class elb_ddr4_bus;
  elb_ddr4_report rep;
  int rtrs;
  // Recent bursts (start and end at the pins, rank, direction), newest last.
  longint b_start[$];
  longint b_end[$];
  int unsigned b_rank[$];
  bit b_write[$];

  function new(elb_ddr4_report r);
    rep  = r;
    rtrs = 0;
  endfunction

  function void clear();
    b_start.delete();
    b_end.delete();
    b_rank.delete();
    b_write.delete();
  endfunction

  // A column command of rank r at time t with latency lat (nCK) puts a burst of len nCK on DQ.
  function void column(int unsigned r, bit write, longint t, int lat, int len = 4);
    longint s;
    longint e;
    longint gap;
    bit     new_first;
    string  rule;
    s = t + longint'(lat);
    e = s + longint'(len);
    foreach (b_start[i]) begin
      if (b_rank[i] == r) continue;
      if (s < b_end[i] && b_start[i] < e) begin
        rep.flag("dq_conflict", $sformatf(
                 "%s burst of rank %0d at nCK %0d..%0d overlaps %s burst of rank %0d (%0d..%0d)",
                 write ? "write" : "read",
                 r,
                 s,
                 e - 1,
                 b_write[i] ? "write" : "read",
                 b_rank[i],
                 b_start[i],
                 b_end[i] - 1
                 ));
      end else begin
        new_first = (s < b_start[i]);
        gap = new_first ? b_start[i] - e : s - b_end[i];
        if (gap < longint'(rtrs)) begin
          if (new_first) rule = {"rank_", write ? "wr" : "rd", "_", b_write[i] ? "wr" : "rd"};
          else rule = {"rank_", b_write[i] ? "wr" : "rd", "_", write ? "wr" : "rd"};
          rep.flag(rule, $sformatf(
                   "%s of rank %0d: data at nCK %0d, %0d nCK from the data of rank %0d (tRTRS %0d)",
                   write ? "WR" : "RD",
                   r,
                   s,
                   gap,
                   b_rank[i],
                   rtrs
                   ));
        end
      end
    end
    b_start.push_back(s);
    b_end.push_back(e);
    b_rank.push_back(r);
    b_write.push_back(write);
    while (b_start.size() > 8) begin
      void'(b_start.pop_front());
      void'(b_end.pop_front());
      void'(b_rank.pop_front());
      void'(b_write.pop_front());
    end
  endfunction
endclass
