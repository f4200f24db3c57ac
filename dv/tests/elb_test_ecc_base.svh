// elb_test_ecc_base: base of the ECC read-modify-write, write-back and scrubber tests. What DRAM
// holds is checked directly: the stored code words of a granule (memory model) are decoded with
// the testbench's own SECDED (elb_ref_secded, from the ECC unit's code definition) and compared
// with the reference model's content; bit errors are planted in one clock and the model is told
// of them; the ECC log registers are read and cleared.
class elb_test_ecc_base extends elb_test_base;
  function new(elb_tb_env e, string n);
    super.new(e, n);
  endfunction

  function void check(bit ok, string msg);
    if (ok) env.sb.n_pass++;
    else env.error(msg);
  endfunction

  // Waits for every port to finish, then until DRAM has seen no WR for `quiet` core cycles, so
  // that internal writes (write-backs, merged writes) have landed; fails after max_cycles.
  task settle(int unsigned quiet = 300, int unsigned max_cycles = 100000);
    int unsigned n, q, wr;
    finish(max_cycles);
    n  = 0;
    q  = 0;
    wr = env.perf.cnt_now[3];
    while (q < quiet && n < max_cycles) begin
      env.wait_core(1);
      n++;
      q++;
      if (env.perf.cnt_now[3] != wr) begin
        q  = 0;
        wr = env.perf.cnt_now[3];
      end
    end
    if (q < quiet) env.error($sformatf("DRAM writes did not stop within %0d core cycles", n));
  endtask

  // Compares the stored (decoded) bytes with the model's: each byte must be one of the values
  // the model allows for a read starting now (overlapping writes of different ports may have
  // landed in either order); returns a mismatch text or "".
  function string data_diff(bit [63:0] ga, bit [7:0] got[]);
    for (int unsigned i = 0; i < env.cfg.gran_bytes; i++) begin
      bit [7:0] vals[$];
      bit unknown, match;
      env.model.byte_values(ga + 64'(i), now_ps(), now_ps(), vals, unknown);
      if (unknown) return $sformatf("byte %0d is unknown to the model", i);
      match = 0;
      foreach (vals[k]) if (vals[k] == got[i]) match = 1;
      if (!match)
        return $sformatf(
            "byte %0d stored %02h, expected %s", i, got[i], elb_scoreboard::vals_str(vals)
        );
    end
    return "";
  endfunction

  // The stored granule at ga is clean on every beat (syndrome zero) and holds the model's data.
  task check_stored_clean(bit [63:0] ga, string what);
    elb_ref_secded::gran_dec_t r;
    bit [7:0] bytes[];
    bit [7:0] wr;
    string d;
    env.stored_class(ga, r, bytes, wr);
    check(wr == 8'hFF, $sformatf("%s: granule %0h: beats %08b never written", what, ga, wr));
    check(r.nz == 0, $sformatf("%s: granule %0h stored %s", what, ga, env.secded().dec_str(r)));
    d = data_diff(ga, bytes);
    check(d == "", $sformatf("%s: granule %0h: %s", what, ga, d));
  endtask

  // The stored granule at ga is uncorrectable on every beat (never clean ECC) and, as the
  // specification writes a merged line whose read was uncorrectable, carries the poison
  // pattern on every beat.
  task check_stored_poison(bit [63:0] ga, string what);
    elb_ref_secded::gran_dec_t r;
    bit [7:0] bytes[];
    bit [7:0] wr;
    env.stored_class(ga, r, bytes, wr);
    check(r.ue_b == 8'hFF, $sformatf(
          "%s: granule %0h: not uncorrectable on every beat: %s", what, ga, env.secded().dec_str(r)
          ));
    check(r.poison_b == 8'hFF, $sformatf(
          "%s: granule %0h: not the poison pattern on every beat: %s",
          what,
          ga,
          env.secded().dec_str(
              r
          )
          ));
  endtask

  // A random bit of a coded beat: data bit (0 .. W-1) or check bit (W .. W+7).
  function int unsigned rand_bit(bit check_bit);
    int unsigned w;
    w = env.cfg.hw.dq_data_w;
    return check_bit ? w + $urandom_range(7) : $urandom_range(w - 1);
  endfunction

  // Plants bit errors at the given bits of beat `beat` of granule ga in one clock and tells the
  // reference model (one bit: correctable, two or more: uncorrectable).
  task plant(bit [63:0] ga, int unsigned beat, int unsigned bits[$]);
    bit [71:0] m[8];
    foreach (m[i]) m[i] = '0;
    foreach (bits[i]) m[beat][bits[i]] = ~m[beat][bits[i]];
    env.xor_gran(ga, m);
    env.model.corrupt(env.model.gran_of(ga), bits.size(), now_ps());
  endtask

  // Syndrome that a single error at bit b of a beat gives (data column or check unit vector).
  function bit [7:0] single_syndrome(int unsigned b);
    elb_ref_secded c;
    c = env.secded();
    if (b >= env.cfg.hw.dq_data_w) return 8'd1 << (b - env.cfg.hw.dq_data_w);
    return c.hd[b];
  endfunction

  // ---- ECC log registers (first record: ECC_LOG_STATUS, ECC_LOG_ADDR_LO / HI) ----
  task read_log(output bit valid, output bit ue, output bit ovf, output bit [7:0] beats,
                output bit [7:0] syn, output bit [39:0] addr, output bit [1:0] cls);
    bit [31:0] st, lo, hi;
    env.fw.rd(elb_reg_pkg::ELB_REG_ECC_LOG_STATUS_OFFSET, st);
    env.fw.rd(elb_reg_pkg::ELB_REG_ECC_LOG_ADDR_LO_OFFSET, lo);
    env.fw.rd(elb_reg_pkg::ELB_REG_ECC_LOG_ADDR_HI_OFFSET, hi);
    valid = st[elb_reg_pkg::ELB_REG_ECC_LOG_STATUS_VALID_LSB];
    ue = st[elb_reg_pkg::ELB_REG_ECC_LOG_STATUS_UE_LSB];
    ovf = st[elb_reg_pkg::ELB_REG_ECC_LOG_STATUS_OVERFLOW_LSB];
    beats = st[elb_reg_pkg::ELB_REG_ECC_LOG_STATUS_BEATS_LSB+:8];
    syn = st[elb_reg_pkg::ELB_REG_ECC_LOG_STATUS_SYNDROME_LSB+:8];
    cls = st[elb_reg_pkg::ELB_REG_ECC_LOG_STATUS_CLASS_LSB+:2];
    addr = {hi[7:0], lo};
  endtask

  task clear_log();
    env.fw.wr(elb_reg_pkg::ELB_REG_ECC_LOG_STATUS_OFFSET,
              32'(1) << elb_reg_pkg::ELB_REG_ECC_LOG_STATUS_VALID_LSB);
  endtask

  // The log's first record holds the error of granule ga (UE flag, beat mask, syndrome, and the
  // class: corrected, or uncorrectable for a double-bit error); then it is cleared.
  task check_log(bit [63:0] ga, bit exp_ue, bit [7:0] exp_beats, bit [7:0] exp_syn, string what);
    bit valid, ue, ovf;
    bit [7:0] beats, syn;
    bit [39:0] addr;
    bit [ 1:0] cls;
    read_log(valid, ue, ovf, beats, syn, addr, cls);
    check(valid, $sformatf("%s: ECC log not valid", what));
    check(valid && 64'(addr) == env.pack_addr(ga), $sformatf(
          "%s: ECC log address %0h, expected %0h (granule %0h)", what, addr, env.pack_addr(ga), ga
          ));
    check(valid && ue == exp_ue, $sformatf("%s: ECC log UE %0b, expected %0b", what, ue, exp_ue));
    check(valid && beats == exp_beats, $sformatf(
          "%s: ECC log beats %08b, expected %08b", what, beats, exp_beats));
    check(valid && syn == exp_syn, $sformatf(
          "%s: ECC log syndrome %02h, expected %02h", what, syn, exp_syn));
    check(valid && cls == (exp_ue ? 2'd1 : 2'd0), $sformatf(
          "%s: ECC log class %0d, expected %0d (%s)", what, cls, exp_ue, exp_ue ? "UE" : "CE"));
    clear_log();
  endtask

  task check_fault(int unsigned cls, bit expect_set, string what);
    bit [31:0] st;
    env.fw.rd(elb_reg_pkg::ELB_REG_FAULT_STATUS_OFFSET, st);
    check(st[cls] == expect_set, $sformatf(
          "%s: FAULT_STATUS = %08h, class %0d expected %0d", what, st, cls, expect_set));
    if (st[cls]) env.fw.wr(elb_reg_pkg::ELB_REG_FAULT_STATUS_OFFSET, 32'(1) << cls);
  endtask

  // A write of port p that covers granule ga only in part: full-bus beats from a random beat of
  // the granule to its end or before, random strobes, at least one byte written and at least
  // one byte of the granule not written (a read-modify-write).
  function elb_axi_txn partial_write(int unsigned p, bit [63:0] ga, bit [7:0] id);
    elb_axi_txn t;
    int unsigned bus, bpg, s, n, nset, nall;
    bus = env.cfg.bus_bytes;
    bpg = env.cfg.gran_bytes / bus;
    s = $urandom_range(bpg - 1);
    n = $urandom_range(bpg - s, 1);
    t = burst(p, 1, ga + 64'(s * bus), n * bus, id);
    nset = 0;
    for (int unsigned k = 0; k < n; k++) begin
      case ($urandom_range(
          3
      ))
        0: t.strb[k] = '0;
        1: t.strb[k] = dv_strb_t'((64'(1) << bus) - 1);
        default: t.strb[k] = dv_strb_t'({$urandom(), $urandom()}) & dv_strb_t'((64'(1) << bus) - 1);
      endcase
      nset += $countones(t.strb[k]);
    end
    nall = env.cfg.gran_bytes;
    if (nset == 0) t.strb[0][$urandom_range(bus-1)] = 1'b1;
    if (nset == nall) t.strb[$urandom_range(n-1)][$urandom_range(bus-1)] = 1'b0;
    return t;
  endfunction

  // Read-modify-write and write-back counters: RMW_CNT, RMW_UE_CNT, WB_CNT, WB_DROP_CNT.
  task rmw_counts(output bit [31:0] rmw, output bit [31:0] rmw_ue, output bit [31:0] wb,
                  output bit [31:0] wb_drop);
    env.fw.rd(elb_reg_pkg::ELB_REG_RMW_CNT_OFFSET, rmw);
    env.fw.rd(elb_reg_pkg::ELB_REG_RMW_UE_CNT_OFFSET, rmw_ue);
    env.fw.rd(elb_reg_pkg::ELB_REG_WB_CNT_OFFSET, wb);
    env.fw.rd(elb_reg_pkg::ELB_REG_WB_DROP_CNT_OFFSET, wb_drop);
  endtask

  // Granule addresses [base, base + n granules) of a filled window.
  function bit [63:0] gaddr(bit [63:0] base, int unsigned i);
    return base + 64'(i) * 64'(env.cfg.gran_bytes);
  endfunction
endclass
