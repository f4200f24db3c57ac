// elb_cov_crc: functional coverage of the DDR4 write CRC as the PHY model sees it (the testbench
// top samples the model's records once per core cycle): every write burst with CRC on and off,
// the DFI phase of its first dfi_wrdata_en, and its distance from the previous write burst (4
// nCK: BL8 back to back, 5 nCK: 10-UI bursts back to back, more); and every ALERT_n low run on
// DFI by its cause and width: a CRC pulse alone (short, 6 to 10 nCK), a CA parity pulse alone
// (long), a CRC and a parity pulse low in the same nCK (overlapped), a glitch of the PHY below
// the CRC minimum. Plain crosses only; the phase bins are those of DFI 1:4 (phases 2 and 3 are
// hit by vision_main only). The retry, from the device model's retry tracker (writes re-sent
// after a CRC mismatch, reads of a failed granule before and after its repair) and from the
// tests (the retry limit reached): a retry of one write, of several, of the window's maximum
// (win_max, set by the test that knows the CRC window; 0 leaves that bin unreachable); a held
// read and its re-issue; the retry limit.
class elb_cov_crc;
  bit crc;
  int unsigned phase;
  int unsigned gap;
  int unsigned kind;
  int unsigned width;

  int unsigned retry_kind;
  int unsigned hold_kind;
  int unsigned win_max;  // writes of a full CRC window (0: unknown)

  localparam int unsigned RETRY_ONE = 0;
  localparam int unsigned RETRY_SEVERAL = 1;
  localparam int unsigned RETRY_WINDOW = 2;
  localparam int unsigned RETRY_LIMIT = 3;
  localparam int unsigned HOLD_HELD = 1;
  localparam int unsigned HOLD_REISSUED = 2;

  localparam int unsigned ALERT_CRC = 0;
  localparam int unsigned ALERT_PARITY = 1;
  localparam int unsigned ALERT_OVERLAP = 2;
  localparam int unsigned ALERT_GLITCH = 3;

  covergroup cg_crc_wr;
    cp_crc: coverpoint crc {bins off = {0}; bins on = {1};}
    cp_phase: coverpoint phase {bins ph[] = {[0 : 3]};}
    cp_gap: coverpoint gap {bins b2b_4 = {4}; bins b2b_5 = {5}; bins apart = {[6 : $]};}
    x_crc_phase: cross cp_crc, cp_phase;
    x_crc_gap: cross cp_crc, cp_gap;
  endgroup

  covergroup cg_crc_alert;
    cp_kind: coverpoint kind {
      bins crc_short = {ALERT_CRC};
      bins parity_long = {ALERT_PARITY};
      bins overlapped = {ALERT_OVERLAP};
      bins glitch = {ALERT_GLITCH};
    }
    cp_width: coverpoint width {
      bins below_6 = {[1 : 5]};
      bins w6_10 = {[6 : 10]};
      bins w11_47 = {[11 : 47]};
      bins w48_up = {[48 : $]};
    }
    x_kind_width: cross cp_kind, cp_width;
  endgroup

  covergroup cg_crc_retry;
    cp_retry: coverpoint retry_kind {
      bins one = {RETRY_ONE};
      bins several = {RETRY_SEVERAL};
      bins window_max = {RETRY_WINDOW};
      bins limit_reached = {RETRY_LIMIT};
    }
  endgroup

  covergroup cg_crc_hold;
    cp_hold: coverpoint hold_kind {bins held = {HOLD_HELD}; bins reissued = {HOLD_REISSUED};}
  endgroup

  function new();
    cg_crc_wr = new;
    cg_crc_alert = new;
    cg_crc_retry = new;
    cg_crc_hold = new;
    win_max = 0;
  endfunction

  // A retry that re-sent n writes (the device model's retry tracker).
  function void sample_retry(int unsigned n);
    if (n == 0) return;
    if (n == 1) retry_kind = RETRY_ONE;
    else if (win_max != 0 && n >= win_max) retry_kind = RETRY_WINDOW;
    else retry_kind = RETRY_SEVERAL;
    cg_crc_retry.sample();
  endfunction

  // The retry limit reached (WRITE_CRC uncorrectable after the last permitted retry).
  function void sample_limit();
    retry_kind = RETRY_LIMIT;
    cg_crc_retry.sample();
  endfunction

  // A read of a failed granule before its repair (1) or the first after it (2).
  function void sample_hold(int unsigned k);
    hold_kind = k;
    cg_crc_hold.sample();
  endfunction

  // A write burst: CRC on, phase of its first dfi_wrdata_en, nCK from the previous burst's
  // start (0: the first burst, counted as apart).
  function void sample_wr(bit c, int unsigned ph, int unsigned g);
    crc   = c;
    phase = ph;
    gap   = (g == 0) ? 1000 : g;
    cg_crc_wr.sample();
  endfunction

  // An ALERT_n low run of w nCK; why: bit 0 CRC, 1 CA parity, 2 glitch, 3 CRC and parity in
  // one nCK.
  function void sample_alert(int unsigned w, int unsigned why);
    width = w;
    if (why[3]) kind = ALERT_OVERLAP;
    else if (why[1]) kind = ALERT_PARITY;
    else if (why[0]) kind = ALERT_CRC;
    else kind = ALERT_GLITCH;
    cg_crc_alert.sample();
  endfunction
endclass
