// tb_ecc_rmw_pkg: the reference side of the read-modify-write merge testbench: the testbench's
// own SECDED code (elb_ref_secded, from the ECC unit's code definition) and the expected merge
// of one slot (doc/units/ecc.rst, "Read-modify-write merge", "Per byte", "Poison"): per byte the
// write's new byte where its strobe is set, else the old byte as the testbench decodes the stored
// code word (corrected when CE, as read in a UE beat); every strobe set; poisoned when the slot
// word was poisoned, its merge read had a parity error, or the old line is UE.
package tb_ecc_rmw_pkg;
  `include "elb_ref_secded.svh"

  // One armed read-modify-write: the slot's word before the merge, the stored old line with its
  // planted errors, and what the merge must produce.
  class tb_rmw_case;
    int unsigned slot;
    bit [63:0] addr;  // packed DRAM address (fold)
    bit [7:0] new_data[];  // slot bytes
    bit new_strb[];
    bit new_poison;
    bit [71:0] raw[8];  // stored code words of the old line, errors planted
    int unsigned n_err[8];  // bits flipped per beat
    bit old_poison;  // the old line was written poisoned
    bit perr;  // the merge read of the slot reports a parity error
    // Expected (from the testbench's decode of raw)
    bit [7:0] exp_data[];
    bit exp_poison;
    bit exp_ue;  // done_ue: the merged slot is poisoned
    bit line_ue;
    bit line_ce;
    longint t_fill;  // cycle of the fill that armed the merge (-1 before)

    // Builds the expected merge from the testbench's decode of the raw old line.
    function void expect_merge(elb_ref_secded c);
      bit [63:0] d[8];
      elb_ref_secded::gran_dec_t r;
      int unsigned nb;
      r = c.decode_gran(raw, addr, d);
      nb = c.data_w / 8;
      line_ue = r.ue;
      line_ce = r.ce;
      exp_data = new[8 * nb];
      for (int unsigned b = 0; b < 8; b++) begin
        for (int unsigned i = 0; i < nb; i++) begin
          int unsigned k;
          k = b * nb + i;
          exp_data[k] = new_strb[k] ? new_data[k] : d[b][8*i+:8];
        end
      end
      exp_poison = new_poison | perr | line_ue;
      // The specification defines done_ue as "the slot is poisoned" (merge port table and the
      // transaction scheduler's rmw_done_ue_i); its list of causes names the UE read and the
      // parity error, and the slot's own poison flag poisons the merged word as well.
      exp_ue = exp_poison;
    endfunction
  endclass
endpackage : tb_ecc_rmw_pkg
