// elb_ddr4_crc.svh: the DDR4 write CRC as the DDR4 standard defines it (section on write CRC:
// polynomial, frame format and bit mapping), for the device model and the generator's unit
// testbench. Free of other definitions, so that a unit testbench can include it alone.
// CRC-8 with polynomial x^8 + x^2 + x + 1 over a 72-bit frame D[71:0], initial value 0, the
// first serial bit D[71]: a bit-serial shift register, one frame bit per step, with no
// parallel form taken from anywhere. Frame of one byte lane (x8 device, or either byte of a
// x16 device, each with its own CRC): D[8*n + k] = DQ n of the lane in UI k (n, k = 0..7);
// D[64 + k] = DM_n / DBI_n of the lane in UI k while DM or write DBI is on, otherwise 1. The
// burst is 10 UI: UI 8 carries CRC bit n on DQ n, UI 9 is all ones, and the DM_n / DBI_n lane
// is high in UI 8 and UI 9.

// CRC of a 72-bit frame, shifted in from D[71] down to D[0].
function automatic logic [7:0] elb_ddr4_crc8(logic [71:0] d);
  logic [7:0] crc;
  logic fb;
  crc = 8'h00;
  for (int i = 71; i >= 0; i--) begin
    fb  = crc[7] ^ d[i];
    crc = {crc[6:0], 1'b0};
    if (fb) crc = crc ^ 8'h07;
  end
  return crc;
endfunction

// Frame of byte lane `lane` from the eight data UIs of a burst: beat[k] holds UI k with the
// lane's DQ n at bit 8 * lane + n; dm_n[k] is the lane's DM_n pin in UI k (low = byte masked)
// and is used only while dm_on (DM or write DBI on).
function automatic logic [71:0] elb_ddr4_crc_frame(logic [7:0] lane_ui[8], logic [7:0] dm_n,
                                                   bit dm_on);
  logic [71:0] d;
  for (int k = 0; k < 8; k++) begin
    for (int n = 0; n < 8; n++) d[8*n+k] = lane_ui[k][n];
    d[64+k] = dm_on ? dm_n[k] : 1'b1;
  end
  return d;
endfunction

// One write burst whose received CRC did not match its received data (device model record).
typedef struct {
  int unsigned rank;
  int unsigned bg;
  int unsigned ba;
  int unsigned row;
  int unsigned col;
  longint      t_end;     // device time (nCK) of the end of the 10-UI burst
  logic [15:0] lanes;     // byte lanes whose CRC did not match
  int unsigned inj_bits;  // bits the PHY model inverted in this burst (0: not the PHY's doing)
  longint      alert_lo;  // ALERT_n low from this device time (nCK) ...
  longint      alert_hi;  // ... to this one, exclusive
} elb_ddr4_crc_fail_t;
