// elb_ref_secded: the testbench's own SECDED code of one configuration, written from the code
// definition of the ECC unit's specification (doc/units/ecc.rst, "Code construction"): data
// columns H_d and fold columns H_f as the specification's tables, the poison pattern P = FE,
// the fold vector {packed DRAM address, beat index}. Encodes and decodes single beats and whole
// granules (8 beats of W data bits and 8 check bits, check bits above the data bits), so that
// tests and unit testbenches decide what a stored or produced code word is (clean, CE with its
// bit, UE, poisoned) without the design's encoder or decoder. self_check() verifies the tables
// against the code's stated properties (Hsiao columns outside S, fold columns in S).
class elb_ref_secded;
  typedef enum int {
    DEC_CLEAN,     // syndrome zero
    DEC_CE_DATA,   // syndrome equals a data column: that data bit is inverted
    DEC_CE_CHECK,  // syndrome is a unit vector: a check bit
    DEC_UE         // any other nonzero syndrome
  } dec_e;

  // The specification's tables, row by row: data columns of the (72,64) code, data bit 0 first
  // (the (40,32) code uses the first 32), and fold columns 0 to 30 (the odd-weight elements of
  // S without FE, increasing). Bit 7 of a column is check row 7.
  static const
  string
  HD_ROWS[8] = '{
      "07 38 43 8C 70 83 1C 61",
      "86 58 A1 0E B0 45 1A 62",
      "85 68 91 16 A8 46 19 64",
      "89 32 49 92 A4 4A 15 A2",
      "4C 31 51 8A 25 52 2C 94",
      "0B 54 23 98 26 29 0D 13",
      "2A 34 4F B3 7C 8F 73 BC",
      "57 AB 5D AE 75 BA 5B A7"
  };
  static const
  string
  HF_ROWS[4] = '{
      "C1 C2 C4 C7 C8 CB CD CE",
      "D0 D3 D5 D6 D9 DA DC DF",
      "E0 E3 E5 E6 E9 EA EC EF",
      "F1 F2 F4 F7 F8 FB FD 00"
  };
  localparam bit [7:0] POISON = 8'hFE;
  localparam int unsigned BEATS = 8;

  int unsigned data_w;  // W: 64 or 32
  int unsigned beat_w;  // W + 8
  int unsigned addr_w;  // bits of the packed DRAM address {rank, bg, ba, row, col}
  bit [7:0] hd[64];  // data columns H_d
  bit [7:0] hf[31];  // fold columns H_f

  function new(int unsigned w, int unsigned aw);
    data_w = w;
    beat_w = w + 8;
    addr_w = aw;
    for (int unsigned r = 0; r < 8; r++) begin
      bit [7:0] v[8];
      parse_row(HD_ROWS[r], v);
      for (int unsigned i = 0; i < 8; i++) hd[8*r+i] = v[i];
    end
    for (int unsigned r = 0; r < 4; r++) begin
      bit [7:0] v[8];
      parse_row(HF_ROWS[r], v);
      for (int unsigned i = 0; i < 8; i++) if (8 * r + i < 31) hf[8*r+i] = v[i];
    end
  endfunction

  // The eight hexadecimal columns of one table row.
  static function void parse_row(string row, output bit [7:0] v[8]);
    int unsigned x[8];
    void'($sscanf(row, "%h %h %h %h %h %h %h %h", x[0], x[1], x[2], x[3], x[4], x[5], x[6], x[7]));
    foreach (v[i]) v[i] = 8'(x[i]);
  endfunction

  static function int unsigned weight(bit [7:0] v);
    return $countones(v);
  endfunction

  // The fold space S: v[7] == v[6] == parity of v[5:0].
  static function bit in_s(bit [7:0] v);
    return (v[7] == v[6]) && (v[7] == ^v[5:0]);
  endfunction

  // Fold contribution of beat b of the granule at packed DRAM address a.
  function bit [7:0] fold(bit [63:0] a, int unsigned b);
    bit [7:0] f;
    f = '0;
    for (int unsigned k = 0; k < 3; k++) if (b[k]) f ^= hf[k];
    for (int unsigned n = 0; n < addr_w; n++) if (a[n]) f ^= hf[3+n];
    return f;
  endfunction

  // Check bits of W data bits d with fold contribution fc, poisoned or not.
  function bit [7:0] check(bit [63:0] d, bit [7:0] fc, bit poison);
    bit [7:0] c;
    c = fc;
    for (int unsigned j = 0; j < data_w; j++) if (d[j]) c ^= hd[j];
    if (poison) c ^= POISON;
    return c;
  endfunction

  function bit [7:0] syndrome(bit [63:0] d, bit [7:0] c, bit [7:0] fc);
    return check(d, fc, 1'b0) ^ c;
  endfunction

  // Decodes one beat: class, corrected data, and the bit in error (data bit j, or data_w + i
  // for check bit i; -1 when none).
  function dec_e decode(bit [63:0] d, bit [7:0] c, bit [7:0] fc, output bit [63:0] dout,
                        output int bit_idx, output bit [7:0] s);
    s = syndrome(d, c, fc);
    dout = d;
    bit_idx = -1;
    if (s == 0) return DEC_CLEAN;
    for (int unsigned i = 0; i < 8; i++) begin
      if (s == (8'd1 << i)) begin
        bit_idx = int'(data_w + i);
        return DEC_CE_CHECK;
      end
    end
    for (int unsigned j = 0; j < data_w; j++) begin
      if (s == hd[j]) begin
        dout[j] = ~d[j];
        bit_idx = int'(j);
        return DEC_CE_DATA;
      end
    end
    return DEC_UE;
  endfunction

  // ---- Beats of a stored granule (check bits above the data bits) ----
  function bit [63:0] beat_data(bit [71:0] v);
    bit [63:0] d;
    d = '0;
    for (int unsigned j = 0; j < data_w; j++) d[j] = v[j];
    return d;
  endfunction

  function bit [7:0] beat_check(bit [71:0] v);
    return v[data_w+:8];
  endfunction

  function bit [71:0] make_beat(bit [63:0] d, bit [7:0] c);
    bit [71:0] v;
    v = '0;
    for (int unsigned j = 0; j < data_w; j++) v[j] = d[j];
    v[data_w+:8] = c;
    return v;
  endfunction

  // Coded beat b of granule address a with data d (poisoned or not).
  function bit [71:0] encode_beat(bit [63:0] d, bit [63:0] a, int unsigned b, bit poison);
    return make_beat(d, check(d, fold(a, b), poison));
  endfunction

  // Result of decoding a whole granule as the specification's decoder classifies it: ue = some
  // beat UE, ce = some beat CE and none UE; nz = beats with a nonzero syndrome, syn = the
  // syndrome of the lowest of them; ue_b = beats that are UE; poison_b = beats whose syndrome is
  // exactly P (written with the poison pattern at this address).
  typedef struct packed {
    bit ce;
    bit ue;
    bit [7:0] nz;
    bit [7:0] ue_b;
    bit [7:0] poison_b;
    bit [7:0] syn;
  } gran_dec_t;

  // Decodes the 8 beats v of the granule at packed address a; data = corrected data per beat.
  function gran_dec_t decode_gran(bit [71:0] v[BEATS], bit [63:0] a, output bit [63:0] data[BEATS]);
    gran_dec_t r;
    r = '0;
    for (int unsigned b = 0; b < BEATS; b++) begin
      dec_e k;
      int bi;
      bit [7:0] s;
      k = decode(beat_data(v[b]), beat_check(v[b]), fold(a, b), data[b], bi, s);
      if (s != 0 && r.nz == 0) r.syn = s;
      if (s != 0) r.nz[b] = 1'b1;
      if (s == POISON) r.poison_b[b] = 1'b1;
      if (k == DEC_UE) r.ue_b[b] = 1'b1;
      if (k == DEC_CE_DATA || k == DEC_CE_CHECK) r.ce = 1;
    end
    r.ue = (r.ue_b != 0);
    if (r.ue) r.ce = 0;
    return r;
  endfunction

  function string dec_str(gran_dec_t r);
    string k;
    k = "clean";
    if (r.ce) k = "CE";
    if (r.ue) k = "UE";
    return $sformatf(
        "%s, nonzero syndrome on beats %08b (first %02h), UE beats %08b, poisoned beats %08b",
        k,
        r.nz,
        r.syn,
        r.ue_b,
        r.poison_b
    );
  endfunction

  // Returns the number of failed properties (0: the tables form the specified code).
  function int unsigned self_check();
    int unsigned bad;
    bit [7:0] seen[bit [7:0]];
    bad = 0;
    for (int unsigned j = 0; j < data_w; j++) begin
      if (weight(hd[j]) < 3 || weight(hd[j]) % 2 == 0 || in_s(hd[j]) || seen.exists(hd[j])) bad++;
      seen[hd[j]] = 1;
    end
    seen.delete();
    for (int unsigned k = 0; k < 3 + addr_w; k++) begin
      if (k >= 31 || hf[k] == 0 || !in_s(hf[k]) || seen.exists(hf[k]) || hf[k] == POISON) bad++;
      else seen[hf[k]] = 1;
    end
    if (!in_s(POISON) || weight(POISON) % 2 == 0) bad++;
    return bad;
  endfunction
endclass
