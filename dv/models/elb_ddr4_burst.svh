// elb_ddr4_burst: one column access of a rank as the data path sees it. A read carries its eight
// beats from the device (stored data, MPR pattern, or arbitrary data for a command the device
// did not execute); a write collects its words from DQ and is committed to the rank's storage
// when its last word has arrived. DFI positions: the command at pos, DQ from pos + lat for 4 nCK
// (one word of two beats per nCK), or 5 nCK with write CRC on (UI 8 the CRC, UI 9 all ones).
class elb_ddr4_burst;
  int unsigned rank;
  bit write;
  bit dq;  // the burst uses DQ (not an MPR write or a write in a special mode)
  bit execute;  // the device executes it (0: ignored, data discarded or arbitrary)
  bit mpr;  // an MPR access (MR3 A2): the data is the MPR pattern, not stored data
  longint pos;  // DFI position of the command
  int lat;  // RL or WL (nCK)
  int unsigned bg;
  int unsigned ba;
  int unsigned row;
  int unsigned col;  // starting column (A9..A0)
  bit bt;  // burst type (MR0 A3)
  int unsigned words;  // write: words collected so far
  bit word_missing;  // write: a word position carried no write data
  elb_ddr4_beat_t data[ELB_DDR4_BURST_BEATS];
  logic [elb_pkg::ELB_MAX_LANES-1:0] mask[ELB_DDR4_BURST_BEATS];  // 1 = byte masked (DM)
  // Write CRC (MR2 A12 when the WR was taken): a 10-UI burst of 5 words; UI 8 and UI 9 as
  // received with their DM_n bits (mask 1 = DM_n low), and the PHY's injected bit errors.
  bit crc;
  elb_ddr4_beat_t crc_ui[2];
  logic [elb_pkg::ELB_MAX_LANES-1:0] crc_mask[2];
  int unsigned inj_bits;  // bits the PHY model inverted on the wire (UI 0 to 8)

  function new();
    words = 0;
    word_missing = 1'b0;
    dq = 1'b1;
    execute = 1'b1;
    mpr = 1'b0;
    crc = 1'b0;
    inj_bits = 0;
    crc_ui = '{'0, '0};
    crc_mask = '{'0, '0};
    foreach (data[i]) begin
      data[i] = '0;
      mask[i] = '0;
    end
  endfunction

  // Words on DQ: 4 (BL8), 5 with write CRC.
  function int unsigned n_words();
    return (write && crc) ? 5 : 4;
  endfunction

  function string sprint();
    return $sformatf("%s rank %0d bg %0d ba %0d row %0h col %0h", write ? "WR" : "RD", rank, bg, ba,
                     row, col);
  endfunction
endclass
