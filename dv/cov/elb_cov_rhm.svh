// elb_cov_rhm: cover points of activation counting against row hammer (doc/units/rhm.rst),
// sampled by the testbench top from the unit's interface and its verification signals:
// - cp_trig_mode: a trigger (trig_valid) with RHM_CTRL.MODE 0 (victim refresh) or 1 (extra REF):
//   the threshold reached in each mode;
// - cp_update: the Misra-Gries case of each ACT event (counted in its entry, took an entry that was
//   free or at the spillover count, raised the spillover count), classified by the testbench's own
//   update (elb_ref_mg) of the events; a replacement of a valid entry is its own bin;
// - cp_blast: a victim row shown with blast radius 1 or 2 (RHM_CTRL.BLAST, 0 as 1 and 3 as 2);
// - cp_vic_end: a trigger of row 0 or of the last row (victims clipped at the array's ends) and
//   of an interior row (trig_row);
// - cp_vic_row: a victim row shown that is row 0, the last row or an interior row (the victim
//   rows at the array's ends);
// - cp_race: a victim request rising while a refresh of its rank is due; a victim ACT between the
//   read and the merged write of a read-modify-write of its bank; ALERT_n falling while a victim
//   request is up (counted by the race test and sampled here).
class elb_cov_rhm;
  typedef enum int unsigned {
    UPD_COUNTED = 0,
    UPD_FREE = 1,
    UPD_REPLACE = 2,
    UPD_SPILL = 3
  } upd_e;
  typedef enum int unsigned {
    RACE_REF_DUE = 0,
    RACE_RMW = 1,
    RACE_ALERT = 2
  } race_e;

  int unsigned mode;
  int unsigned upd;
  int unsigned blast;
  int unsigned vend;
  int unsigned vrow;
  int unsigned race;
  elb_ref_mg   mg;

  covergroup cg_rhm_trig;
    cp_trig_mode: coverpoint mode {bins victim = {0}; bins extra_ref = {1};}
  endgroup
  covergroup cg_rhm_upd;
    cp_update: coverpoint upd {
      bins counted = {UPD_COUNTED};
      bins free_entry = {UPD_FREE};
      bins replace = {UPD_REPLACE};
      bins spill = {UPD_SPILL};
    }
  endgroup
  covergroup cg_rhm_vic;
    cp_blast: coverpoint blast {bins radius_1 = {1}; bins radius_2 = {2};}
  endgroup
  covergroup cg_rhm_end;
    cp_vic_end: coverpoint vend {bins row_0 = {0}; bins interior = {1}; bins row_last = {2};}
  endgroup
  covergroup cg_rhm_vrow;
    cp_vic_row: coverpoint vrow {bins row_0 = {0}; bins interior = {1}; bins row_last = {2};}
  endgroup
  covergroup cg_rhm_race;
    cp_race: coverpoint race {
      bins ref_due = {RACE_REF_DUE}; bins rmw_lock = {RACE_RMW}; bins alert = {RACE_ALERT};
    }
  endgroup

  function new(int unsigned banks, int unsigned k);
    cg_rhm_trig = new;
    cg_rhm_upd = new;
    cg_rhm_vic = new;
    cg_rhm_end = new;
    cg_rhm_vrow = new;
    cg_rhm_race = new;
    mg = new(banks, k, 1);
  endfunction

  // A trigger in mode m of row r (of an array of nrows rows).
  function void trigger(bit m, int unsigned r, int unsigned nrows);
    mode = m;
    cg_rhm_trig.sample();
    vend = (r == 0) ? 0 : (r == nrows - 1) ? 2 : 1;
    cg_rhm_end.sample();
  endfunction

  // An ACT event of flat bank b, row r, with the programmed threshold.
  function void event_act(int unsigned b, int unsigned r, int unsigned thr);
    bit was_valid;
    int i;
    mg.thr = (thr == 0) ? 1 : thr;
    i = mg.find(b, r);
    was_valid = 0;
    if (i < 0) begin
      i = mg.victim_entry(b);
      if (i >= 0) was_valid = mg.ent_v[b][i];
    end
    void'(mg.act(b, r));
    case (mg.last_case)
      1: upd = UPD_COUNTED;
      2: upd = was_valid ? UPD_REPLACE : UPD_FREE;
      default: upd = UPD_SPILL;
    endcase
    cg_rhm_upd.sample();
  endfunction

  function void window(int unsigned first_bank, int unsigned nbanks);
    for (int unsigned b = first_bank; b < first_bank + nbanks; b++) begin
      mg.spill[b] = 0;
      foreach (mg.ent_v[b][i]) begin
        mg.ent_v[b][i]   = 0;
        mg.ent_cnt[b][i] = 0;
      end
    end
  endfunction

  // A victim row r (of an array of nrows rows) shown to a bank with RHM_CTRL.BLAST bl.
  function void victim_row(int unsigned bl, int unsigned r, int unsigned nrows);
    blast = (bl >= 2) ? 2 : 1;
    cg_rhm_vic.sample();
    vrow = (r == 0) ? 0 : (r == nrows - 1) ? 2 : 1;
    cg_rhm_vrow.sample();
  endfunction

  function void race_hit(race_e r);
    race = r;
    cg_rhm_race.sample();
  endfunction
endclass
