// elb_ecc_pkg: the SECDED code of Elbe-DDRC with address folding (doc/units/ecc.rst).
// Check bit i of a beat = XOR of the data bits whose column has bit i set, XOR the fold
// contribution of the granule address and beat index, XOR the poison pattern when poisoned.
// The columns are computed here by constant functions from the construction rule; nothing is
// generated outside the RTL. Fold space S = {v : v[7] == v[6] == ^v[5:0]} (6-dimensional):
// fold columns lie in S, data and check columns outside it, so an address difference alone
// never gives the syndrome of a correctable error.
package elb_ecc_pkg;

  localparam int unsigned ELB_ECC_CHK_W = 8;  // check bits per beat
  localparam int unsigned ELB_ECC_MAX_DATA_W = 64;  // data bits per beat, at most
  localparam int unsigned ELB_ECC_MAX_FOLD_W = 62;  // fold bits (address and beat), at most
  localparam int unsigned ELB_ECC_BEAT_IDX_W = 3;  // beat index bits in the fold vector
  localparam int unsigned ELB_ECC_NUM_VEC = 256;  // 8-bit column values

  typedef logic [ELB_ECC_CHK_W-1:0] elb_ecc_chk_t;
  typedef logic [ELB_ECC_MAX_DATA_W-1:0][ELB_ECC_CHK_W-1:0] elb_ecc_dcols_t;
  typedef logic [ELB_ECC_MAX_FOLD_W-1:0] elb_ecc_fold_t;

  // Check-bit pattern XORed into every beat of a poisoned granule: odd weight, inside S, not a
  // fold column, so it decodes as uncorrectable at every address.
  localparam elb_ecc_chk_t ELB_ECC_POISON = 8'hFE;

  function automatic int unsigned weight(elb_ecc_chk_t v);
    int unsigned n;
    n = 0;
    for (int unsigned i = 0; i < ELB_ECC_CHK_W; i++) begin
      n += 32'(v[i]);
    end
    return n;
  endfunction

  // Membership of the fold space S.
  function automatic bit in_fold_space(elb_ecc_chk_t v);
    return (v[7] == v[6]) && (v[7] == (^v[5:0]));
  endfunction

  // Data columns, data bit 0 first: odd-weight vectors of weight >= 3 outside S; at each step
  // the lowest weight still available, then the smallest sum of the current loads of the rows
  // it covers, then the lowest value. The 32-bit code uses the first 32 columns.
  function automatic elb_ecc_dcols_t data_cols();
    elb_ecc_dcols_t cols;
    bit [ELB_ECC_NUM_VEC-1:0] used;
    int unsigned load[ELB_ECC_CHK_W];
    cols = '0;
    used = '0;
    for (int unsigned i = 0; i < ELB_ECC_CHK_W; i++) begin
      load[i] = 0;
    end
    for (int unsigned j = 0; j < ELB_ECC_MAX_DATA_W; j++) begin
      elb_ecc_chk_t best;
      int unsigned  best_w;
      int unsigned  best_load;
      best = 0;
      best_w = ELB_ECC_CHK_W + 1;
      best_load = 0;
      for (int unsigned c = 0; c < ELB_ECC_NUM_VEC; c++) begin
        elb_ecc_chk_t v;
        int unsigned  vw;
        int unsigned  vload;
        v = elb_ecc_chk_t'(c);
        vw = weight(v);
        vload = 0;
        for (int unsigned i = 0; i < ELB_ECC_CHK_W; i++) begin
          if (v[i]) vload += load[i];
        end
        if (!used[c] && (vw % 2 == 1) && (vw >= 3) && !in_fold_space(v)) begin
          if ((vw < best_w) || ((vw == best_w) && (vload < best_load))) begin
            best = v;
            best_w = vw;
            best_load = vload;
          end
        end
      end
      used[best] = 1'b1;
      cols[j] = best;
      for (int unsigned i = 0; i < ELB_ECC_CHK_W; i++) begin
        if (cols[j][i]) load[i] += 1;
      end
    end
    return cols;
  endfunction

  // Fold columns, fold bit 0 first: the odd-weight elements of S in increasing order, skipping
  // the poison pattern (31 of them); then the nonzero even-weight elements of S in increasing
  // order (31 more, for configurations with more than 31 fold bits).
  typedef logic [ELB_ECC_MAX_FOLD_W-1:0][ELB_ECC_CHK_W-1:0] elb_ecc_fcols_t;

  function automatic elb_ecc_fcols_t fold_cols();
    elb_ecc_fcols_t cols;
    int unsigned k;
    cols = '0;
    k = 0;
    for (int unsigned c = 0; c < ELB_ECC_NUM_VEC; c++) begin
      elb_ecc_chk_t v;
      v = elb_ecc_chk_t'(c);
      if (in_fold_space(v) && (weight(v) % 2 == 1) && (v != ELB_ECC_POISON)) begin
        cols[k] = v;
        k++;
      end
    end
    for (int unsigned c = 1; c < ELB_ECC_NUM_VEC; c++) begin
      elb_ecc_chk_t v;
      v = elb_ecc_chk_t'(c);
      if (in_fold_space(v) && (weight(v) % 2 == 0)) begin
        cols[k] = v;
        k++;
      end
    end
    return cols;
  endfunction

  // Row masks of the data columns: bit j of row i is set when data bit j enters check bit i.
  typedef logic [ELB_ECC_CHK_W-1:0][ELB_ECC_MAX_DATA_W-1:0] elb_ecc_rows_t;

  function automatic elb_ecc_rows_t data_rows();
    elb_ecc_dcols_t cols;
    elb_ecc_rows_t  rows;
    cols = data_cols();
    rows = '0;
    for (int unsigned j = 0; j < ELB_ECC_MAX_DATA_W; j++) begin
      for (int unsigned i = 0; i < ELB_ECC_CHK_W; i++) begin
        rows[i][j] = cols[j][i];
      end
    end
    return rows;
  endfunction

  // Row masks of the fold columns.
  typedef logic [ELB_ECC_CHK_W-1:0][ELB_ECC_MAX_FOLD_W-1:0] elb_ecc_frows_t;

  function automatic elb_ecc_frows_t fold_rows();
    elb_ecc_fcols_t cols;
    elb_ecc_frows_t rows;
    rows = '0;
    cols = fold_cols();
    for (int unsigned k = 0; k < ELB_ECC_MAX_FOLD_W; k++) begin
      for (int unsigned i = 0; i < ELB_ECC_CHK_W; i++) begin
        rows[i][k] = cols[k][i];
      end
    end
    return rows;
  endfunction

  // Fold contribution of a fold vector (zero-extended to ELB_ECC_MAX_FOLD_W). Used with a
  // constant row table it is one XOR tree per check bit.
  function automatic elb_ecc_chk_t fold_check(elb_ecc_frows_t rows, elb_ecc_fold_t f);
    elb_ecc_chk_t chk;
    for (int unsigned i = 0; i < ELB_ECC_CHK_W; i++) begin
      chk[i] = ^(rows[i] & f);
    end
    return chk;
  endfunction

  // Elaboration check of the code for data_w data bits and fold_w fold bits.
  function automatic bit code_ok(int unsigned data_w, int unsigned fold_w);
    elb_ecc_dcols_t cols;
    elb_ecc_fcols_t fcols;
    bit ok;
    cols = data_cols();
    fcols = fold_cols();
    ok = (data_w >= 1) && (data_w <= ELB_ECC_MAX_DATA_W) && (fold_w <= ELB_ECC_MAX_FOLD_W);
    ok &= in_fold_space(ELB_ECC_POISON) && (weight(ELB_ECC_POISON) % 2 == 1);
    for (int unsigned j = 0; j < data_w; j++) begin
      ok &= (weight(cols[j]) % 2 == 1) && (weight(cols[j]) >= 3) && !in_fold_space(cols[j]);
      for (int unsigned m = 0; m < j; m++) begin
        ok &= (cols[m] != cols[j]);
      end
    end
    for (int unsigned k = 0; k < fold_w; k++) begin
      ok &= (fcols[k] != '0) && in_fold_space(fcols[k]) && (fcols[k] != ELB_ECC_POISON);
      for (int unsigned m = 0; m < k; m++) begin
        ok &= (fcols[m] != fcols[k]);
      end
    end
    return ok;
  endfunction

endpackage : elb_ecc_pkg
