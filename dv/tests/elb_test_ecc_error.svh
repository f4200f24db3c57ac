// elb_test_ecc_error: ECC semantics with bit flips injected into the DRAM copy of a granule
// (memory model flip_bit) once the write has reached DRAM: one flipped data bit is corrected
// (data returned, OKAY, fault class ECC_CE with fault_ce), two flipped bits in one beat are
// uncorrectable (SLVERR on the granule's beats, ECC_UE with fault_ue). A full write afterwards
// makes the granule good again. A section of its own checks the error log: first and last
// record, class, counts and interrupts of those errors and of planted address-mismatch and
// poison patterns.
class elb_test_ecc_error extends elb_test_base;
  function new(elb_tb_env e);
    super.new(e, "ecc_error");
  endfunction

  // Waits until the memory model has seen n more WR commands than at `since`.
  task wait_dram_writes(int unsigned since, int unsigned n);
    int unsigned k;
    k = 0;
    while (env.perf.cnt_now[3] < since + n && k < 20000) begin
      env.wait_core(1);
      k++;
    end
    if (k >= 20000) env.error("write did not reach the DRAM model");
    env.wait_core(20);
  endtask

  task check_fault(int unsigned cls, bit expect_set, string what);
    bit [31:0] st;
    env.fw.rd(elb_reg_pkg::ELB_REG_FAULT_STATUS_OFFSET, st);
    if (st[cls] != expect_set)
      env.error($sformatf(
                "%s: FAULT_STATUS = %08h, class %0d expected %0d", what, st, cls, expect_set));
    if (expect_set) env.fw.wr(elb_reg_pkg::ELB_REG_FAULT_STATUS_OFFSET, 32'(1) << cls);
  endtask

  virtual task run();
    bit [63:0] a_ce, a_ue;
    int unsigned gb, n0;
    elb_axi_txn r;
    gb = env.cfg.gran_bytes;
    bring_up(8'h01);
    a_ce = 64'h0005_0000;
    a_ue = a_ce + 64'(gb) * 5;
    n0   = env.perf.cnt_now[3];
    env.axi[0].push(burst(0, 1, a_ce, gb, 8'h1));
    env.axi[0].push(burst(0, 1, a_ue, gb, 8'h2));
    finish();
    wait_dram_writes(n0, 2);
    // single-bit error: corrected
    env.flip_bit(a_ce, 0, 5);
    env.model.corrupt(env.model.gran_of(a_ce), 1, now_ps());
    r = burst(0, 0, a_ce, gb, 8'h3);
    env.axi[0].push(r);
    finish();
    env.wait_core(20);
    if (!env.vif.fault_ce) env.error("fault_ce low after a corrected read");
    check_fault(elb_pkg::ELB_FLT_ECC_CE, 1, "single-bit error");
    // double-bit error in one beat: uncorrectable
    env.flip_bit(a_ue, 1, 3);
    env.flip_bit(a_ue, 1, 17);
    env.model.corrupt(env.model.gran_of(a_ue), 2, now_ps());
    r = burst(0, 0, a_ue, gb, 8'h4);
    env.axi[0].push(r);
    finish();
    env.wait_core(20);
    if (!env.vif.fault_ue) env.error("fault_ue low after an uncorrectable read");
    check_fault(elb_pkg::ELB_FLT_ECC_UE, 1, "double-bit error");
    // overwrite: good again
    env.axi[0].push(burst(0, 1, a_ue, gb, 8'h5));
    finish();
    env.axi[0].push(burst(0, 0, a_ue, gb, 8'h6));
    finish();
    note("corrected and uncorrectable reads answered as specified");
    error_log(a_ce, a_ue);
  endtask

  // ------------------------------------------------------------------------------------------
  // Error log (doc/units/ecc.rst, "Error log"; doc/registers.rst, "ECC error log"): the records,
  // classes, counts and interrupts of the errors above, then an address-mismatch and a poison
  // pattern planted as the decoder would see them: the check bits of every beat inverted by a
  // fold column (the syndrome of a read at a granule column differing in bit 0) and by the
  // poison pattern. Expected syndromes are the specification's: data columns H_d[3] = 8C,
  // H_d[5] = 83, H_d[17] = 68, fold column of address bit 0 C7, poison pattern FE.
  // ------------------------------------------------------------------------------------------
  localparam bit [7:0] SYN_CE = 8'h83;  // data bit 5
  localparam bit [7:0] SYN_UE = 8'h8C ^ 8'h68;  // data bits 3 and 17
  localparam bit [7:0] SYN_ADDR = 8'hC7;  // fold column of packed address bit 0
  localparam bit [7:0] SYN_POISON = 8'hFE;
  localparam int CLS_CE = 0;
  localparam int CLS_UE = 1;
  localparam int CLS_ADDR = 2;
  localparam int CLS_POISON = 3;

  // Packed DRAM granule address {rank, bg, ba, row, gcol} of system address a, right-aligned.
  function bit [31:0] packed_addr(bit [63:0] a);
    int unsigned rank, bg, ba, row, gcol;
    int unsigned w_gc, w_row, w_ba, w_bg;
    env.cfg.dram_addr(a, rank, bg, ba, row, gcol);
    w_gc  = elb_pkg::gcol_w(env.cfg.hw);
    w_row = env.cfg.hw.row_w;
    w_ba  = elb_pkg::ba_w(env.cfg.hw);
    w_bg  = elb_pkg::bg_w(env.cfg.hw);
    return 32'(gcol) | (32'(row) << w_gc) | (32'(ba) << (w_gc + w_row)) |
        (32'(bg) << (w_gc + w_row + w_ba)) | (32'(rank) << (w_gc + w_row + w_ba + w_bg));
  endfunction

  task expect_reg(bit [11:0] off, bit [31:0] exp, bit [31:0] mask, string what);
    bit [31:0] v;
    env.fw.rd(off, v);
    if ((v & mask) != (exp & mask))
      env.error(
          $sformatf(
          "%s: register %03h reads %08h, expected %08h under mask %08h", what, off, v, exp, mask));
  endtask

  // A record register pair: status {SYNDROME, BEATS, CLASS, OVERFLOW, UE, VALID} and address.
  task expect_record(bit first, bit valid, bit ovf, int cls, bit [7:0] beats, bit [7:0] syn,
                     bit [31:0] a, string what);
    bit [31:0] st;
    bit [31:0] m;
    st = {8'h0, syn, beats, 2'b0, 2'(cls), 1'b0, ovf, 1'(cls != CLS_CE), valid};
    m  = first ? 32'h00FF_FF37 : 32'h00FF_FF31;
    expect_reg(
        first ? elb_reg_pkg::ELB_REG_ECC_LOG_STATUS_OFFSET :
                   elb_reg_pkg::ELB_REG_ECC_LAST_STATUS_OFFSET,
        st, m, {what, first ? ": first record" : ": last record"});
    expect_reg(
        first ? elb_reg_pkg::ELB_REG_ECC_LOG_ADDR_LO_OFFSET :
                   elb_reg_pkg::ELB_REG_ECC_LAST_ADDR_OFFSET,
        a, 32'hFFFF_FFFF, {what, first ? ": first record address" : ": last record address"});
  endtask

  task expect_counts(int unsigned ce, int unsigned ue, int unsigned ad, int unsigned po,
                     string what);
    int unsigned exp[4] = '{ce, ue, ad, po};
    for (int c = 0; c < 4; c++)
      expect_reg(12'(elb_reg_pkg::ELB_REG_ECC_CNT_OFFSET + 4 * c), exp[c], 32'hFFFF_FFFF, $sformatf(
                 "%s: ECC_CNT[%0d]", what, c));
  endtask

  // Inverts the check bits of every beat of the granule at a where pattern p has ones.
  task plant_check(bit [63:0] a, bit [7:0] p);
    for (int b = 0; b < 8; b++)
      for (int i = 0; i < 8; i++) if (p[i]) env.flip_bit(a, b, int'(env.cfg.hw.dq_data_w) + i);
  endtask

  task error_log(bit [63:0] a_ce, bit [63:0] a_ue);
    bit [63:0] a_ad, a_po;
    bit [31:0] ce0, ue0, ce1, ue1;
    int unsigned gb, n0;
    gb = env.cfg.gran_bytes;
    // The CE read was the first error, the UE read the last; the other reads were clean.
    expect_record(1, 1, 1, CLS_CE, 8'h01, SYN_CE, packed_addr(a_ce), "after the CE and UE");
    expect_record(0, 1, 0, CLS_UE, 8'h02, SYN_UE, packed_addr(a_ue), "after the CE and UE");
    expect_counts(1, 1, 0, 0, "after the CE and UE");
    expect_reg(elb_reg_pkg::ELB_REG_ECC_IRQ_STATUS_OFFSET, 32'h3, 32'h1F, "after the CE and UE");
    // Clear: the first record re-arms, the last keeps its fields, counts and status zero.
    env.fw.wr(elb_reg_pkg::ELB_REG_ECC_LOG_STATUS_OFFSET, 32'h1);
    env.fw.wr(elb_reg_pkg::ELB_REG_ECC_LAST_STATUS_OFFSET, 32'h1);
    env.fw.wr(elb_reg_pkg::ELB_REG_ECC_LOG_CTRL_OFFSET, 32'h1);
    env.fw.wr(elb_reg_pkg::ELB_REG_ECC_IRQ_STATUS_OFFSET, 32'h1F);
    expect_reg(elb_reg_pkg::ELB_REG_ECC_LOG_STATUS_OFFSET, 0, 32'h5, "after the clear");
    expect_record(0, 0, 0, CLS_UE, 8'h02, SYN_UE, packed_addr(a_ue), "after the clear");
    expect_counts(0, 0, 0, 0, "after the clear");
    expect_reg(elb_reg_pkg::ELB_REG_ECC_IRQ_STATUS_OFFSET, 0, 32'h1F, "after the clear");
    env.fw.rd(12'(elb_reg_pkg::ELB_REG_FAULT_CNT_OFFSET + 4 * elb_pkg::ELB_FLT_ECC_CE), ce0);
    env.fw.rd(12'(elb_reg_pkg::ELB_REG_FAULT_CNT_OFFSET + 4 * elb_pkg::ELB_FLT_ECC_UE), ue0);
    // Address mismatch and poison patterns on two further granules.
    a_ad = a_ce + 64'(gb) * 9;
    a_po = a_ce + 64'(gb) * 13;
    n0   = env.perf.cnt_now[3];
    env.axi[0].push(burst(0, 1, a_ad, gb, 8'h7));
    env.axi[0].push(burst(0, 1, a_po, gb, 8'h8));
    finish();
    wait_dram_writes(n0, 2);
    plant_check(a_ad, SYN_ADDR);
    env.model.corrupt(env.model.gran_of(a_ad), 2, now_ps());
    plant_check(a_po, SYN_POISON);
    env.model.corrupt(env.model.gran_of(a_po), 2, now_ps());
    if (env.vif.irq) env.error("irq high before the error-log interrupt is enabled");
    env.fw.wr(elb_reg_pkg::ELB_REG_ECC_IRQ_ENABLE_OFFSET, 32'(1) << CLS_ADDR);
    env.axi[0].push(burst(0, 0, a_ad, gb, 8'h9));
    finish();
    env.wait_core(20);
    if (!env.vif.irq) env.error("irq low after an address-mismatch error with its enable set");
    expect_reg(elb_reg_pkg::ELB_REG_ECC_IRQ_STATUS_OFFSET, 32'h4, 32'h1F, "address mismatch");
    expect_record(1, 1, 0, CLS_ADDR, 8'hFF, SYN_ADDR, packed_addr(a_ad), "address mismatch");
    expect_record(0, 1, 0, CLS_ADDR, 8'hFF, SYN_ADDR, packed_addr(a_ad), "address mismatch");
    env.fw.wr(elb_reg_pkg::ELB_REG_ECC_IRQ_STATUS_OFFSET, 32'h4);
    env.wait_core(8);
    if (env.vif.irq) env.error("irq high after ECC_IRQ_STATUS.ADDR was cleared");
    env.axi[0].push(burst(0, 0, a_po, gb, 8'hA));
    finish();
    env.wait_core(20);
    if (env.vif.irq) env.error("irq high for a poison error whose interrupt is not enabled");
    expect_reg(elb_reg_pkg::ELB_REG_ECC_IRQ_STATUS_OFFSET, 32'h8, 32'h1F, "poison");
    expect_record(1, 1, 1, CLS_ADDR, 8'hFF, SYN_ADDR, packed_addr(a_ad), "poison");
    expect_record(0, 1, 0, CLS_POISON, 8'hFF, SYN_POISON, packed_addr(a_po), "poison");
    expect_counts(0, 0, 1, 1, "poison");
    // The class counts and the fault counters count the same events.
    env.fw.rd(12'(elb_reg_pkg::ELB_REG_FAULT_CNT_OFFSET + 4 * elb_pkg::ELB_FLT_ECC_CE), ce1);
    env.fw.rd(12'(elb_reg_pkg::ELB_REG_FAULT_CNT_OFFSET + 4 * elb_pkg::ELB_FLT_ECC_UE), ue1);
    if (ce1 != ce0 || ue1 != ue0 + 2)
      env.error($sformatf(
                "FAULT_CNT ECC_CE %0d -> %0d, ECC_UE %0d -> %0d; the log counted 0 CE and 2 UE",
                ce0,
                ce1,
                ue0,
                ue1
                ));
    env.fw.wr(elb_reg_pkg::ELB_REG_ECC_IRQ_ENABLE_OFFSET, 32'h0);
    env.fw.wr(elb_reg_pkg::ELB_REG_FAULT_STATUS_OFFSET, 32'(1) << elb_pkg::ELB_FLT_ECC_UE);
    // Overwrite: good again.
    env.axi[0].push(burst(0, 1, a_ad, gb, 8'hB));
    env.axi[0].push(burst(0, 1, a_po, gb, 8'hC));
    finish();
    note("error log: records, classes, counts and interrupts as specified");
  endtask
endclass
