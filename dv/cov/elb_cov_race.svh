// elb_cov_race: cover points of the five races of the requirements, each detected by its
// definition in the test plan ("Races of the requirements") from DUT unit-boundary and DFI
// events that the testbench top and the DFI monitor report. Granules are named by their key
// (elb_tb_env::gkey of rank, bank group, bank, row, granule column).
// - ref_mid_rmw: a REF to a rank while a read-modify-write of a granule of that rank has issued
//   its read column command and not yet the write column command of that granule.
// - alert_b2b: the first low core cycle of dfi_alert_n comes at most ccd_max core cycles after a
//   column command that followed the column command before it by at most ccd_max core cycles.
// - raw_xport_buf: a read granule of a port is inserted into the read pool while a write of
//   another port to the same granule is in the write pool (inserted, write column not issued).
// - sr_r_backpressure: the power unit raises a self-refresh entry (SRE) request while the R
//   channel of some port holds RVALID high with RREADY low.
// - ue_in_rmw: the read of a read-modify-write returns from the ECC decoder uncorrectable.
class elb_cov_race;
  typedef enum int unsigned {
    RACE_REF_MID_RMW = 0,
    RACE_ALERT_B2B = 1,
    RACE_RAW_XPORT_BUF = 2,
    RACE_SR_R_BACKPRESSURE = 3,
    RACE_UE_IN_RMW = 4
  } race_e;

  int unsigned race;

  covergroup cg_race;
    cp_race: coverpoint race {
      bins ref_mid_rmw = {RACE_REF_MID_RMW};
      bins alert_b2b = {RACE_ALERT_B2B};
      bins raw_xport_buf = {RACE_RAW_XPORT_BUF};
      bins sr_r_backpressure = {RACE_SR_R_BACKPRESSURE};
      bins ue_in_rmw = {RACE_UE_IN_RMW};
    }
  endgroup

  // Read-modify-write reads issued whose granule has seen no write column since: key -> rank.
  int unsigned rmw_open[longint];
  // Write granules in the write pool: key -> ports of the queued writes, in insertion order.
  int unsigned wr_pool[longint][$];
  // Core cycles of the last two column commands.
  longint unsigned col_last;
  longint unsigned col_prev;
  int unsigned n_col;
  int unsigned ccd_max;  // tCCD_L in core cycles: the spacing of a back-to-back column stream
  int unsigned hits[5];

  function new();
    cg_race = new;
    n_col   = 0;
    ccd_max = 2;
  endfunction

  function void hit(race_e r);
    race = r;
    hits[r]++;
    cg_race.sample();
  endfunction

  // An issued column command: write, of a port entry (src PORT; internal write-backs are not in
  // the port writes of the pool), a read-modify-write read (src RMW), granule key and rank.
  function void col_issue(longint unsigned cycle, bit write, bit port_src, bit rmw_read,
                          longint key, int unsigned rank);
    col_prev = col_last;
    col_last = cycle;
    n_col++;
    if (write) begin
      if (rmw_open.exists(key)) rmw_open.delete(key);
      if (port_src && wr_pool.exists(key)) begin
        void'(wr_pool[key].pop_front());
        if (wr_pool[key].size() == 0) wr_pool.delete(key);
      end
    end else if (rmw_read) begin
      rmw_open[key] = rank;
    end
  endfunction

  // A REF to rank r on DFI.
  function void ref_cmd(int unsigned r);
    foreach (rmw_open[k]) begin
      if (rmw_open[k] == r) begin
        hit(RACE_REF_MID_RMW);
        return;
      end
    end
  endfunction

  // First low core cycle of dfi_alert_n.
  function void alert_fall(longint unsigned cycle);
    if (n_col >= 2 && col_last - col_prev <= longint'(ccd_max) &&
        cycle - col_last <= longint'(ccd_max))
      hit(RACE_ALERT_B2B);
  endfunction

  // A port's write granule inserted into the write pool by the port arbiter.
  function void ins_wr(int unsigned port, longint key);
    wr_pool[key].push_back(port);
  endfunction

  // A read granule of a port inserted into the read pool.
  function void ins_rd(int unsigned port, longint key);
    if (!wr_pool.exists(key)) return;
    foreach (wr_pool[key][i]) begin
      if (wr_pool[key][i] != port) begin
        hit(RACE_RAW_XPORT_BUF);
        return;
      end
    end
  endfunction

  // First cycle of an SRE request of the power unit, with the R channel stall of every port.
  function void sre_request(bit r_stalled);
    if (r_stalled) hit(RACE_SR_R_BACKPRESSURE);
  endfunction

  // A read granule out of the ECC decoder: the read of a read-modify-write, uncorrectable.
  function void fill(bit rmw_read, bit ue);
    if (rmw_read && ue) hit(RACE_UE_IN_RMW);
  endfunction

  // Reset of the controller: nothing is queued or in flight any more.
  function void clear();
    rmw_open.delete();
    wr_pool.delete();
    n_col = 0;
  endfunction
endclass
