// elb_mem_cmd: a request from a test to the memory model elb_tb_mem (set a checker rule, flip a
// stored bit, inject a CA parity error, set the PHY read latency, read a decoded mode register,
// give the timing checker a new timing set after a timing apply or a PL change; for the safety
// tests: inject a CA parity error on a command kind, set the PHY's init-complete delay; for the
// fault-detector tests: withhold or hold the update and low-power acknowledges, drop a read).
// The testbench top executes it on the next core clock edge by calling the model's function and
// sets done; MEM_GET_MR returns the value in args[2] (-1 for a rank the model does not have);
// MEM_GET_ODT returns in args[r] the ODT-high phases of rank r the model has checked; for the ECC
// tests MEM_PEEK_GRAN reads a granule's stored code words and MEM_XOR_GRAN plants bit errors;
// MEM_GET_TRAIN returns the write-leveling strobes, those in write-leveling mode, MPR read
// words, gate-mode and eye-mode read words, and write bursts and read words corrupted by lane
// taps, in args[0] to args[6]; MEM_HAMMER_* set up and read the device model's ACT counts per
// row (row hammer tests).
class elb_mem_cmd;
  typedef enum int {
    MEM_SET_CHECK,
    MEM_FLIP_BIT,
    MEM_INJECT_PARITY,
    MEM_SET_RDLAT,
    MEM_GET_MR,
    // Safety tests
    MEM_INJECT_PARITY_CMD,  // name = command kind, args[0] = n-th command of that kind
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
    // Fault detectors
    // args[0] acknowledge on, args[1] delay, args[2] hold (core cycles), args[3] the hold breaks
    // tctrlupd_max on purpose
    MEM_SET_CTRLUPD,
    MEM_SET_LP,  // args[0] accept, args[1] acknowledge delay, args[2] hold after the requests
    MEM_DROP_RD,  // args[0] = n-th read burst from now returns no dfi_rddata_valid
    // Row hammer: the device model's ACT counts per row (elb_ddr4_hammer of every rank)
    // args[0] on, args[1] REF mode, args[2] blast radius, args[3] threshold, args[4] entries K,
    // args[5] ACTs allowed beyond the guarantee
    MEM_HAMMER_SETUP,
    // args[0] = rank in; out: args[0] checks, args[1] counts above the bound, args[2] largest
    // count since a victim's activation, args[3] largest row count in a window, args[4] ACTs,
    // args[5] windows, args[6] REFs; keys / key_t / key_len: the activations without a column
    // command (bank << 32 | row), their ACT times and ACT-to-PRE distances (nCK); vals: the
    // counted ACTs of each bank of the rank in its last completed window
    MEM_HAMMER_GET
  } kind_e;
  kind_e kind;
  string name;
  bit on;
  int args[7];
  elb_tb_timing_pkg::elb_tb_timing_t tm;  // MEM_SET_TIMING: the checker's new timing set
  bit [71:0] beats[8];  // MEM_PEEK_GRAN result, MEM_XOR_GRAN masks (check bits above data)
  bit [7:0] written;  // MEM_PEEK_GRAN: beats stored since RESET_n
  longint unsigned keys[$];  // MEM_HAMMER_GET results
  longint key_t[$];
  longint key_len[$];
  int vals[$];  // MEM_HAMMER_GET: counted ACTs of each bank of the rank in its last window
  bit done;

  function new(kind_e k);
    kind = k;
    name = "";
    on   = 0;
    foreach (args[i]) args[i] = 0;
    foreach (beats[i]) beats[i] = '0;
    written = '0;
    done = 0;
  endfunction
endclass
