// elb_mem_cmd: a request from a test to the memory model elb_tb_mem (set a checker rule, flip a
// stored bit, inject a CA parity error, set the PHY read latency, read a decoded mode register,
// give the timing checker a new timing set after a timing apply or a PL change; for the safety
// tests: inject a CA parity error on a command kind, set the PHY's init-complete delay; for the
// fault-detector tests: withhold or hold the update and low-power acknowledges, drop a read, or
// every read of a window).
// The testbench top executes it on the next core clock edge by calling the model's function and
// sets done; MEM_GET_MR returns the value in args[2] (-1 for a rank the model does not have);
// MEM_GET_ODT returns in args[r] the ODT-high phases of rank r the model has checked; for the ECC
// tests MEM_PEEK_GRAN reads a granule's stored code words and MEM_XOR_GRAN plants bit errors;
// MEM_GET_TRAIN returns the write-leveling strobes, those in write-leveling mode, MPR read
// words, gate-mode and eye-mode read words, and write bursts and read words corrupted by lane
// taps, in args[0] to args[6]; MEM_GET_TRAIN_RANK the write-leveling strobes in write-leveling
// mode of rank r in args[r] and the MPR read words of rank r in args[2 + r]. Write CRC tests: PHY
// bit errors in write bursts, the CRC alert timing, ALERT_n glitches, the model's CRC counts and
// ALERT_n low runs, announced violations. MEM_HAMMER_* set up and read the device model's
// ACT counts per row (row hammer tests).
class elb_mem_cmd;
  typedef enum int {
    MEM_SET_CHECK,
    MEM_FLIP_BIT,
    MEM_INJECT_PARITY,
    MEM_SET_RDLAT,
    MEM_GET_MR,
    // Safety tests
    // name = command kind, args[0] = n-th command of that kind; args[1] = 1 + rank whose
    // commands alone count (0: any rank); args[2] = 1: only commands the device checks count
    MEM_INJECT_PARITY_CMD,
    MEM_INJECT_PARITY_RD,  // args[0..4] rank, bg, ba, row (any), column: on its next RD or RDA
    MEM_SET_TIMING,  // reload the model's timing set from the configuration (after a PL change)
    // args[0] = cycles from dfi_init_start to dfi_init_complete; args[1] = 1: past the
    // controller's init timeout on purpose (fault-detector tests)
    MEM_SET_INIT_DELAY,
    MEM_GET_ODT,
    // ECC read-modify-write and scrubber tests: args[0..4] = rank, bg, ba, row, DRAM column
    MEM_PEEK_GRAN,  // beats[] = the 8 stored beats, written[b] = beat b was ever written
    MEM_XOR_GRAN,  // XORs beats[] into the 8 stored beats in one clock (planted bit errors)
    // Training
    MEM_GET_TRAIN,  // args[0..6] = the PHY model's training and lane-tap counts (below)
    MEM_GET_TRAIN_RANK,  // args[r], args[2 + r]: strobes and MPR read words of rank r
    // Fault detectors
    // args[0] acknowledge on, args[1] delay, args[2] hold (core cycles), args[3] the hold breaks
    // tctrlupd_max on purpose
    MEM_SET_CTRLUPD,
    MEM_SET_LP,  // args[0] accept, args[1] acknowledge delay, args[2] hold after the requests
    MEM_DROP_RD,  // args[0] = n-th read burst from now returns no dfi_rddata_valid
    // args[0..4] rank, bg, ba, row, column: its next read burst is dropped, and every read burst
    // of the args[5] core cycles after it
    MEM_DROP_RD_GRAN,
    MEM_DROP_RD_WINDOW,  // args[0] = every read burst of the next args[0] core cycles is dropped
    // Write CRC
    // args[0] bursts to pass, args[1] bursts to corrupt, args[2] bits per burst, args[3] UI
    // choice (0 UI 0 to 8, 1 data UIs, 2 the CRC UI), args[4] rate per 10,000 bursts
    MEM_WR_ERR,
    MEM_WR_ERR_ADDR,  // args[0..4] rank, bg, ba, row, column; args[5] on (every write to it)
    MEM_SET_CRC_ALERT,  // args[0..3] delay min, max, width min, max (nCK; -1 the standard's)
    MEM_ALERT_GLITCH,  // args[0] delay from the next cycle's phase 0, args[1] width (nCK)
    // args[0] bursts checked, [1] mismatches, [2] mismatches not PHY-caused, [3] bursts the PHY
    // corrupted, [4] of those with CRC off, [5] with CRC on but undetected, [6] ALERT_n low runs
    // so far; res_q = the runs' widths (nCK) and res2_q their causes (bit 0 CRC, 1 CA parity,
    // 2 glitch, 3 CRC and parity low in one nCK)
    MEM_CRC_STATS,
    MEM_EXPECT,  // name = rule, args[0] = its next n violations are planted (not errors)
    MEM_PLANTED,  // name = rule: args[0] planted violations seen, args[1] announced, not seen
    MEM_CRC_FAILS,  // res_q = per failed burst: rank, bg, ba, row, col, PHY bits (6 words each)
    // Write CRC retry as the devices see it: args[0..6] the retry tracker's counts (failed
    // bursts, repaired, superseded, open, held-read candidates, re-issued reads, groups), res_q
    // the re-sent writes of each group; a group under way is closed first (ask with the ports
    // drained)
    MEM_CRC_RETRY,
    MEM_CRC_STORED,  // args[0..2]: open failures, of those stored as received, data UIs corrupted
    // Row hammer: the device model's ACT counts per row (elb_ddr4_hammer of every rank)
    // args[0] on, args[1] REF mode, args[2] blast radius, args[3] threshold, args[4] entries K,
    // args[5] ACTs allowed beyond the guarantee
    MEM_HAMMER_SETUP,
    // args[0] = rank in; out: args[0] checks, args[1] counts above the bound, args[2] largest
    // count since a victim's activation, args[3] largest row count in a window, args[4] ACTs,
    // args[5] windows, args[6] REFs; keys / key_t / key_len: the activations without a column
    // command (bank << 32 | row), their ACT times and ACT-to-PRE distances (nCK); vals: the
    // counted ACTs of each bank of the rank in its last completed window; hx: request
    // activations closed without a column command by a PRE before another ACT (or undecided),
    // victim activations used by a column command, request activations closed by a PRE before
    // a victim ACT, and by PREA or an alert
    MEM_HAMMER_GET,
    MEM_INJECT_PARITY_CLEAR,  // drops the armed MEM_INJECT_PARITY_CMD errors not yet applied
    // args[0..1] CA parity ALERT_n width drawn per error, min and max (nCK; -1 the fixed one)
    MEM_SET_PAR_ALERT_PW
  } kind_e;
  kind_e kind;
  string name;
  bit on;
  int args[7];
  elb_tb_timing_pkg::elb_tb_timing_t tm;  // MEM_SET_TIMING: the checker's new timing set
  bit [71:0] beats[8];  // MEM_PEEK_GRAN result, MEM_XOR_GRAN masks (check bits above data)
  bit [7:0] written;  // MEM_PEEK_GRAN: beats stored since RESET_n
  int unsigned res_q[$];  // MEM_CRC_STATS, MEM_CRC_FAILS results
  int unsigned res2_q[$];
  longint unsigned keys[$];  // MEM_HAMMER_GET results
  longint key_t[$];
  longint key_len[$];
  int vals[$];  // MEM_HAMMER_GET: counted ACTs of each bank of the rank in its last window
  int hx[4];  // MEM_HAMMER_GET: closed activations (above)
  bit done;

  function new(kind_e k);
    kind = k;
    name = "";
    on   = 0;
    foreach (args[i]) args[i] = 0;
    foreach (hx[i]) hx[i] = 0;
    foreach (beats[i]) beats[i] = '0;
    written = '0;
    done = 0;
  endfunction
endclass
