// ============================================================================
// bdl_ref_pallas_pkg.sv : Pallas blinding, walks and self-check
// ============================================================================

// The curve constants, field arithmetic, group law and encoding of Pallas
// sit in bdl_ref_pkg, whose job model needs them. Every function and task is
// kept out of line in Verilator, as there.
package bdl_ref_pallas_pkg;

  import bdl_pkg::*;
  import bdl_ref_pkg::*;

  // --------------------------------------------------------------------------
  // Geometry
  // --------------------------------------------------------------------------
  localparam int unsigned PALLAS_Q_BITS        = 255;
  localparam int unsigned PALLAS_BLIND_W       = 160;
  localparam int unsigned PALLAS_BLINDED_BITS  = PALLAS_Q_BITS + PALLAS_BLIND_W;
  localparam int unsigned PALLAS_COMB_COLS     = 18;
  localparam int unsigned PALLAS_SCALAR_W      = COMB_TEETH * COMB_TABLES * PALLAS_COMB_COLS;
  localparam int unsigned PALLAS_VAR_DIGIT_W   = 4;
  localparam int unsigned PALLAS_VAR_WINDOWS   = 104;
  localparam int unsigned PALLAS_VAR_BITS      = PALLAS_VAR_DIGIT_W * PALLAS_VAR_WINDOWS;
  localparam int unsigned PALLAS_VAR_ENTRIES   = 8;
  localparam int unsigned PALLAS_VAR_MASK_W    = 3;
  localparam int unsigned PALLAS_BATCH_ENTRIES = 8;
  localparam int unsigned PALLAS_BOOTH_WINDOWS = 64;

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------
  typedef logic [PALLAS_SCALAR_W-1:0] pallas_scalar_t;
  typedef logic [PALLAS_BLIND_W-1:0] pallas_rho_t;
  typedef logic signed [PALLAS_SCALAR_W+1:0] pallas_sum_t;

  // Odd digit of one VARMUL window
  typedef struct packed {
    logic signed [PALLAS_VAR_DIGIT_W:0] digit;
    logic                               neg;
    logic [PALLAS_VAR_MASK_W-1:0]       index;
    logic [PALLAS_VAR_MASK_W-1:0]       pos;
  } pallas_var_digit_t;

  typedef pallas_pt_t [COMB_TABLES-1:0][TABLE_ENTRIES-1:0] pallas_comb_table_t;
  typedef pallas_pt_t [PALLAS_VAR_ENTRIES-1:0] pallas_var_table_t;
  typedef pallas_pt_t pallas_points_t[BATCH_MAX];

  typedef struct packed {
    status_e code;
    logic    has_result;
    fe_t     result;
  } pallas_expect_t;

  typedef struct packed {
    status_e    code;
    logic       has_result;
    fe_t        result;
    logic [7:0] index;
  } pallas_batch_expect_t;

  // --------------------------------------------------------------------------
  // Jobs
  // --------------------------------------------------------------------------
  function automatic pallas_pt_t pallas_commitn(input int unsigned n, input fe_t [7:0] k,
                                                input pallas_pt_t [7:0] base);
    /*verilator no_inline_task*/
    pallas_pt_t acc = pallas_identity();
    for (int unsigned i = 0; i < n && i < MAX_BASES; i++) begin
      acc = pallas_add(acc, pallas_mul_mod(k[i], base[i]));
    end
    return acc;
  endfunction

  function automatic fe_t pallas_commitn_enc(input int unsigned n, input fe_t [7:0] k,
                                             input pallas_pt_t [7:0] base);
    /*verilator no_inline_task*/
    return pallas_encode(pallas_commitn(n, k, base));
  endfunction

  // v G + r H
  function automatic fe_t pallas_commit2_enc(input fe_t v, input fe_t r, input pallas_pt_t g,
                                             input pallas_pt_t h);
    /*verilator no_inline_task*/
    fe_t [7:0] k = '0;
    pallas_pt_t [7:0] base = '0;
    k[0] = v;
    k[1] = r;
    base[0] = g;
    base[1] = h;
    return pallas_commitn_enc(2, k, base);
  endfunction

  // INVALID for x >= p, a non-square and the identity encoding
  function automatic pallas_expect_t pallas_varmul(input fe_t enc, input fe_t k);
    /*verilator no_inline_task*/
    pallas_decoded_t dec = pallas_decode(enc);
    pallas_expect_t res = '{code: ST_OK, has_result: 1'b0, result: '0};
    if (dec.verdict != PALLAS_DEC_OK) begin
      res.code = ST_INVALID;
      return res;
    end
    res.has_result = 1'b1;
    res.result = pallas_encode(pallas_mul_mod(k, dec.pt));
    return res;
  endfunction

  // S = sum (c_i mod q) P_i over the bases, first rejected base by index
  function automatic pallas_batch_expect_t pallas_batch(input int unsigned n,
                                                        input batch_scalars_t c,
                                                        input batch_scalars_t enc);
    /*verilator no_inline_task*/
    pallas_batch_expect_t res = '{code: ST_OK, has_result: 1'b0, result: '0, index: '0};
    pallas_decoded_t dec;
    pallas_pt_t sum = pallas_identity();

    for (int unsigned i = 0; i < n && i < BATCH_MAX; i++) begin
      dec = pallas_decode(enc[i]);
      if (dec.verdict != PALLAS_DEC_OK) begin
        res.code  = ST_INVALID;
        res.index = 8'(i);
        return res;
      end
    end
    for (int unsigned i = 0; i < n && i < BATCH_MAX; i++) begin
      sum = pallas_add(sum, pallas_mul_mod(c[i], pallas_decode(enc[i]).pt));
    end
    res.has_result = 1'b1;
    res.result = pallas_encode(sum);
    res.code = sum.identity ? ST_OK : ST_MISMATCH;
    return res;
  endfunction

  // Booth walk of a batch over tables of 1 P_i to 8 P_i, a zero digit
  // adding nothing
  function automatic pallas_pt_t pallas_batch_walk(input int unsigned n, input batch_scalars_t c,
                                                   input pallas_points_t base);
    /*verilator no_inline_task*/
    pallas_pt_t table_entries[BATCH_MAX][PALLAS_BATCH_ENTRIES];
    pallas_pt_t acc = pallas_identity();
    fe_t k[BATCH_MAX];
    int digit;

    for (int unsigned i = 0; i < n; i++) begin
      k[i] = pallas_s_reduce(c[i]);
      table_entries[i][0] = base[i];
      for (int unsigned e = 1; e < PALLAS_BATCH_ENTRIES; e++) begin
        table_entries[i][e] = pallas_add(table_entries[i][e-1], base[i]);
      end
    end
    for (int w = PALLAS_BOOTH_WINDOWS - 1; w >= 0; w--) begin
      for (int d = 0; d < 4; d++) acc = pallas_dbl(acc);
      for (int unsigned i = 0; i < n; i++) begin
        digit = booth_digit(k[i], w);
        if (digit > 0) acc = pallas_add(acc, table_entries[i][digit-1]);
        if (digit < 0) acc = pallas_sub(acc, table_entries[i][-digit-1]);
      end
    end
    return acc;
  endfunction

  // --------------------------------------------------------------------------
  // Blinding
  // --------------------------------------------------------------------------
  // Columns of the signed comb for a factor of width bits
  function automatic int unsigned pallas_comb_cols(input int unsigned width);
    /*verilator no_inline_task*/
    return (PALLAS_Q_BITS + width + 4 * COMB_TEETH - 1) / (4 * COMB_TEETH);
  endfunction

  // Low width bits of rho, bit 0 the complement of bit 0 of k mod q
  function automatic pallas_rho_t pallas_blind_factor(input fe_t k, input pallas_rho_t rho,
                                                      input int unsigned width);
    /*verilator no_inline_task*/
    fe_t kr = pallas_s_reduce(k);
    pallas_rho_t factor = rho;
    for (int unsigned i = width; i < PALLAS_BLIND_W; i++) factor[i] = 1'b0;
    factor[0] = !kr[0];
    return factor;
  endfunction

  // k' = (k mod q) + factor q, odd and below 2^(255 + width)
  function automatic pallas_scalar_t pallas_blind(input fe_t k, input pallas_rho_t rho,
                                                  input int unsigned width = PALLAS_BLIND_W);
    /*verilator no_inline_task*/
    pallas_scalar_t kr = pallas_scalar_t'(pallas_s_reduce(k));
    return kr + pallas_scalar_t'(pallas_blind_factor(k, rho, width)) * pallas_scalar_t'(PALLAS_Q);
  endfunction

  // --------------------------------------------------------------------------
  // Signed comb
  // --------------------------------------------------------------------------
  // Digits b of an odd s below 2^n, n = 24 C: s = sum (2 b_i - 1) 2^i
  function automatic pallas_scalar_t pallas_comb_recode(input pallas_scalar_t s,
                                                        input int unsigned cols);
    /*verilator no_inline_task*/
    int unsigned n = COMB_TEETH * COMB_TABLES * cols;
    pallas_scalar_t b = s >> 1;
    if (!s[0] || (s >> n) != '0 || n > PALLAS_SCALAR_W) begin
      $error("MODEL Pallas comb recoding needs an odd scalar below 2^%0d", n);
    end
    b[n-1] = 1'b1;
    return b;
  endfunction

  // Tooth i of table t at column j is digit 4Ci + Ct + j; tooth 5 picks the sign
  function automatic comb_lookup_t pallas_comb_lookup_digits(
      input pallas_scalar_t b, input int unsigned t, input int unsigned j, input int unsigned cols,
      input logic [MASK_W-1:0] mask);
    /*verilator no_inline_task*/
    logic [COMB_TEETH-1:0] teeth;
    comb_lookup_t res;
    for (int unsigned i = 0; i < COMB_TEETH; i++) teeth[i] = b[COMB_TABLES*cols*i+cols*t+j];
    res.neg   = !teeth[COMB_TEETH-1];
    res.index = res.neg ? ~teeth[MASK_W-1:0] : teeth[MASK_W-1:0];
    res.pos   = res.index ^ mask;
    return res;
  endfunction

  function automatic comb_lookup_t pallas_comb_lookup(input pallas_scalar_t s, input int unsigned t,
                                                      input int unsigned j,
                                                      input logic [MASK_W-1:0] mask);
    /*verilator no_inline_task*/
    return pallas_comb_lookup_digits(pallas_comb_recode(s, PALLAS_COMB_COLS), t, j,
                                     PALLAS_COMB_COLS, mask);
  endfunction

  // Multiplier of entry e of table t, sum over i of sigma_i 2^(4Ci + Ct)
  // with sigma_5 = +1, reduced mod q
  function automatic fe_t pallas_comb_multiplier(input int unsigned t, input int unsigned e,
                                                 input int unsigned cols);
    /*verilator no_inline_task*/
    wide_t positive = wide_t'(1) << (COMB_TABLES * cols * (COMB_TEETH - 1) + cols * t);
    wide_t negative = '0;
    for (int unsigned i = 0; i < COMB_TEETH - 1; i++) begin
      if (e[i]) positive += wide_t'(1) << (COMB_TABLES * cols * i + cols * t);
      else negative += wide_t'(1) << (COMB_TABLES * cols * i + cols * t);
    end
    return mod_sub(mod_reduce(positive, PALLAS_Q), mod_reduce(negative, PALLAS_Q), PALLAS_Q);
  endfunction

  // Entry e of table t: sum_i (2 e_i - 1) B_(4i+t) + B_(20+t), B_m = 2^(Cm) P
  function automatic pallas_comb_table_t pallas_comb_table(input pallas_pt_t base);
    /*verilator no_inline_task*/
    pallas_pt_t [COMB_TEETH*COMB_TABLES-1:0] bases;
    pallas_pt_t [(COMB_TEETH-1)*COMB_TABLES-1:0] steps;
    pallas_pt_t acc = base;
    pallas_comb_table_t entries;
    int unsigned low;
    for (int unsigned m = 0; m < COMB_TEETH * COMB_TABLES; m++) begin
      bases[m] = acc;
      if (m < (COMB_TEETH - 1) * COMB_TABLES) steps[m] = pallas_dbl(acc);
      for (int unsigned j = 0; j < PALLAS_COMB_COLS; j++) acc = pallas_dbl(acc);
    end
    for (int unsigned t = 0; t < COMB_TABLES; t++) begin
      entries[t][0] = bases[COMB_TABLES*(COMB_TEETH-1)+t];
      for (int unsigned i = 0; i < COMB_TEETH - 1; i++) begin
        entries[t][0] = pallas_sub(entries[t][0], bases[COMB_TABLES*i+t]);
      end
      for (int unsigned e = 1; e < TABLE_ENTRIES; e++) begin
        low = 0;
        while (!e[low]) low++;
        entries[t][e] = pallas_add(entries[t][e&~(1<<low)], steps[COMB_TABLES*low+t]);
      end
    end
    return entries;
  endfunction

  // Comb walk through unmasked entries, a negative digit negating y
  function automatic pallas_pt_t pallas_comb_mul(input pallas_comb_table_t entries,
                                                 input pallas_scalar_t s);
    /*verilator no_inline_task*/
    pallas_scalar_t b = pallas_comb_recode(s, PALLAS_COMB_COLS);
    pallas_pt_t acc = pallas_identity();
    comb_lookup_t lookup;
    for (int j = PALLAS_COMB_COLS - 1; j >= 0; j--) begin
      if (j != PALLAS_COMB_COLS - 1) acc = pallas_dbl(acc);
      for (int unsigned t = 0; t < COMB_TABLES; t++) begin
        lookup = pallas_comb_lookup_digits(b, t, j, PALLAS_COMB_COLS, '0);
        acc = lookup.neg ? pallas_sub(acc, entries[t][lookup.index]) :
            pallas_add(acc, entries[t][lookup.index]);
      end
    end
    return acc;
  endfunction

  // --------------------------------------------------------------------------
  // VARMUL odd digits
  // --------------------------------------------------------------------------
  // Digits b with n = 4W: s = sum (2 b_i - 1) 2^i, window j = 2 b[4j+:4] - 15
  function automatic pallas_scalar_t pallas_var_recode(input pallas_scalar_t s);
    /*verilator no_inline_task*/
    pallas_scalar_t b = s >> 1;
    if (!s[0] || (s >> PALLAS_VAR_BITS) != '0) begin
      $error("MODEL Pallas window recoding needs an odd scalar below 2^%0d", PALLAS_VAR_BITS);
    end
    b[PALLAS_VAR_BITS-1] = 1'b1;
    return b;
  endfunction

  function automatic pallas_var_digit_t pallas_var_digit_of(
      input pallas_scalar_t b, input int unsigned j, input logic [PALLAS_VAR_MASK_W-1:0] mask);
    /*verilator no_inline_task*/
    logic [PALLAS_VAR_DIGIT_W-1:0] nib = b[PALLAS_VAR_DIGIT_W*j+:PALLAS_VAR_DIGIT_W];
    pallas_var_digit_t res;
    res.digit = (PALLAS_VAR_DIGIT_W + 1)'(2 * int'(nib) - int'(2 * PALLAS_VAR_ENTRIES - 1));
    res.neg   = !nib[PALLAS_VAR_DIGIT_W-1];
    res.index = res.neg ? ~nib[PALLAS_VAR_MASK_W-1:0] : nib[PALLAS_VAR_MASK_W-1:0];
    res.pos   = res.index ^ mask;
    return res;
  endfunction

  function automatic pallas_var_digit_t pallas_var_digit(
      input pallas_scalar_t s, input int unsigned j, input logic [PALLAS_VAR_MASK_W-1:0] mask);
    /*verilator no_inline_task*/
    return pallas_var_digit_of(pallas_var_recode(s), j, mask);
  endfunction

  // Entry e = (2e + 1) P at position e ^ m
  function automatic pallas_var_table_t pallas_var_table(input pallas_pt_t base,
                                                         input logic [PALLAS_VAR_MASK_W-1:0] mask);
    /*verilator no_inline_task*/
    pallas_var_table_t entries;
    pallas_pt_t odd = base;
    pallas_pt_t twice = pallas_dbl(base);
    for (int unsigned e = 0; e < PALLAS_VAR_ENTRIES; e++) begin
      entries[PALLAS_VAR_MASK_W'(e)^mask] = odd;
      odd = pallas_add(odd, twice);
    end
    return entries;
  endfunction

  // Windows from the top, four doublings and one addition each
  function automatic pallas_pt_t pallas_var_mul(input pallas_var_table_t entries,
                                                input logic [PALLAS_VAR_MASK_W-1:0] mask,
                                                input pallas_scalar_t s);
    /*verilator no_inline_task*/
    pallas_scalar_t b = pallas_var_recode(s);
    pallas_pt_t acc = pallas_identity();
    pallas_var_digit_t digit;
    for (int j = PALLAS_VAR_WINDOWS - 1; j >= 0; j--) begin
      for (int d = 0; d < PALLAS_VAR_DIGIT_W; d++) acc = pallas_dbl(acc);
      digit = pallas_var_digit_of(b, j, mask);
      acc = digit.neg ? pallas_sub(acc, entries[digit.pos]) : pallas_add(acc, entries[digit.pos]);
    end
    return acc;
  endfunction

  // --------------------------------------------------------------------------
  // Constant check
  // --------------------------------------------------------------------------
  // Decimal text as a number; a bad digit gives ok 0
  function automatic fe_t pallas_decimal(input string text, output logic ok);
    /*verilator no_inline_task*/
    fe_t value = '0;
    ok = text.len() > 0;
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] < "0" || text[i] > "9") ok = 1'b0;
      else value = value * fe_t'(10) + fe_t'(hex_digit(text[i]));
    end
    return value;
  endfunction

  function automatic logic pallas_fermat(input fe_t m);
    /*verilator no_inline_task*/
    int unsigned bases[5] = '{2, 3, 5, 7, 11};
    foreach (bases[i]) if (mod_pow(fe_t'(bases[i]), m - fe_t'(1), m) != fe_t'(1)) return 1'b0;
    return 1'b1;
  endfunction

  // The typed-in constants against their definition, before anything trusts them
  function automatic int unsigned pallas_check_constants();
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    fe_t top = fe_t'(1) << 254;
    fe_t low;
    fe_t power;
    logic ok;
    pallas_pt_t g = pallas_generator();
    pallas_mod_t mont;

    low = pallas_decimal(PALLAS_P_LOW, ok);
    if (!ok || PALLAS_P != top + low) begin
      $display("MODEL Pallas: p differs from its decimal form");
      errors++;
    end
    low = pallas_decimal(PALLAS_Q_LOW, ok);
    if (!ok || PALLAS_Q != top + low) begin
      $display("MODEL Pallas: q differs from its decimal form");
      errors++;
    end
    if (!pallas_fermat(PALLAS_P) || !pallas_fermat(PALLAS_Q)) begin
      $display("MODEL Pallas: p or q fails the Fermat test");
      errors++;
    end
    power = pallas_odd_part();
    if ((PALLAS_P - fe_t'(1)) % (fe_t'(1) << PALLAS_TWO_ADICITY) != '0 || !power[0]) begin
      $display("MODEL Pallas: the 2-adicity of p - 1 is not %0d", PALLAS_TWO_ADICITY);
      errors++;
    end
    if (pallas_is_square(PALLAS_B)) begin
      $display("MODEL Pallas: 5 is a square");
      errors++;
    end
    power = pallas_root_of_unity();
    for (int i = 1; i < PALLAS_TWO_ADICITY; i++) power = pallas_f_mul(power, power);
    if (power != PALLAS_P - fe_t'(1)) begin
      $display("MODEL Pallas: 5^t is not a primitive 2^32-th root of unity");
      errors++;
    end
    if (PALLAS_GX != PALLAS_P - fe_t'(1) || PALLAS_GY != fe_t'(2) || PALLAS_B != fe_t'(5)) begin
      $display("MODEL Pallas: G is not (-1, 2) or b is not 5");
      errors++;
    end
    if (!pallas_on_curve(g) || g.identity) begin
      $display("MODEL Pallas: G is not on the curve");
      errors++;
    end
    if (!pallas_mul(PALLAS_Q, g).identity) begin
      $display("MODEL Pallas: q G is not the identity");
      errors++;
    end
    if (!pallas_equal(pallas_mul(PALLAS_Q - fe_t'(1), g), pallas_neg(g)) ||
        !pallas_equal(pallas_mul(PALLAS_Q + fe_t'(1), g), g)) begin
      $display("MODEL Pallas: (q - 1) G is not -G or (q + 1) G is not G");
      errors++;
    end
    if (PALLAS_Q <= PALLAS_P || PALLAS_Q - PALLAS_P - fe_t'(1) >= (fe_t'(1) << 128)) begin
      $display("MODEL Pallas: q is outside the Hasse interval of p");
      errors++;
    end
    if (int'(CFG.curve[CURVE_PALLAS].blind_w) != PALLAS_BLIND_W) begin
      $display("MODEL Pallas: the configuration blinds with %0d bits, not %0d",
               CFG.curve[CURVE_PALLAS].blind_w, PALLAS_BLIND_W);
      errors++;
    end
    for (int m = 0; m < 2; m++) begin
      mont = pallas_mont_constants((m == 0) ? PALLAS_P : PALLAS_Q);
      if (64'(mont.modulus[63:0] * mont.ninv) != '1 || mont.r1 == '0 ||
          mod_mul(mont.r1, mod_inv(mont.r1, mont.modulus), mont.modulus) != fe_t'(1)) begin
        $display("MODEL Pallas: Montgomery constants of %s are wrong", (m == 0) ? "p" : "q");
        errors++;
      end
    end
    return errors;
  endfunction

  // No comb, VARMUL or BATCH entry of a valid base can be the identity: its
  // multiplier is nonzero mod q, and every entry of G and of a random base
  // lies on the curve
  function automatic int unsigned pallas_check_entries();
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    pallas_pt_t base[2];
    pallas_comb_table_t entries;
    pallas_var_table_t odd;
    pallas_pt_t multiple;

    if (pallas_comb_cols(PALLAS_BLIND_W) != PALLAS_COMB_COLS ||
        PALLAS_SCALAR_W < PALLAS_BLINDED_BITS || PALLAS_VAR_BITS < PALLAS_BLINDED_BITS ||
        PALLAS_VAR_BITS >= PALLAS_BLINDED_BITS + PALLAS_VAR_DIGIT_W ||
        PALLAS_VAR_ENTRIES != 1 << PALLAS_VAR_MASK_W ||
        2 * PALLAS_VAR_ENTRIES != 1 << PALLAS_VAR_DIGIT_W) begin
      $display("MODEL Pallas: comb columns or window counts do not fit k' < 2^%0d",
               PALLAS_BLINDED_BITS);
      errors++;
    end

    // Multipliers
    for (int unsigned t = 0; t < COMB_TABLES; t++) begin
      for (int unsigned e = 0; e < TABLE_ENTRIES; e++) begin
        if (pallas_comb_multiplier(t, e, PALLAS_COMB_COLS) == '0) begin
          $display("MODEL Pallas: comb entry %0d of table %0d is a multiple of q", e, t);
          errors++;
        end
      end
    end
    for (int unsigned m = 1; m < 2 * PALLAS_VAR_ENTRIES; m += 2) begin
      if (mod_reduce(wide_t'(m), PALLAS_Q) == '0) begin
        $display("MODEL Pallas: VARMUL multiple %0d is a multiple of q", m);
        errors++;
      end
    end
    for (int unsigned m = 1; m <= PALLAS_BATCH_ENTRIES; m++) begin
      if (mod_reduce(wide_t'(m), PALLAS_Q) == '0) begin
        $display("MODEL Pallas: BATCH multiple %0d is a multiple of q", m);
        errors++;
      end
    end
    if (errors != 0) return errors;

    // Entries of two bases
    base[0] = pallas_generator();
    base[1] = pallas_rand_point();
    foreach (base[b]) begin
      entries = pallas_comb_table(base[b]);
      for (int unsigned t = 0; t < COMB_TABLES; t++) begin
        for (int unsigned e = 0; e < TABLE_ENTRIES; e++) begin
          if (entries[t][e].identity || !pallas_on_curve(entries[t][e]) ||
              entries[t][e].x == '0 || entries[t][e].y == '0) begin
            $display("MODEL Pallas: comb entry %0d of table %0d of base %0d is %s", e, t, b,
                     "the identity, off the curve or has a zero coordinate");
            errors++;
          end
        end
      end
      if (!pallas_equal(entries[2][21], pallas_mul(pallas_comb_multiplier(2, 21, PALLAS_COMB_COLS),
                                                   base[b]))) begin
        $display("MODEL Pallas: comb entry 21 of table 2 of base %0d misses its multiplier", b);
        errors++;
      end
      odd = pallas_var_table(base[b], '0);
      for (int unsigned e = 0; e < PALLAS_VAR_ENTRIES; e++) begin
        if (odd[e].identity || !pallas_on_curve(odd[e]) ||
            !pallas_equal(odd[e], pallas_mul(fe_t'(2 * e + 1), base[b]))) begin
          $display("MODEL Pallas: VARMUL entry %0d of base %0d is wrong", e, b);
          errors++;
        end
      end
      multiple = base[b];
      for (int unsigned m = 1; m <= PALLAS_BATCH_ENTRIES; m++) begin
        if (multiple.identity || !pallas_on_curve(multiple)) begin
          $display("MODEL Pallas: BATCH entry %0d of base %0d is the identity or off the curve", m,
                   b);
          errors++;
        end
        multiple = pallas_add(multiple, base[b]);
      end
    end
    return errors;
  endfunction

  // --------------------------------------------------------------------------
  // Recoding check
  // --------------------------------------------------------------------------
  function automatic pallas_sum_t pallas_comb_value(input comb_lookup_t lookup,
                                                    input int unsigned t, input int unsigned j);
    /*verilator no_inline_task*/
    int unsigned cols = PALLAS_COMB_COLS;
    pallas_sum_t value = pallas_sum_t'(1) <<< (COMB_TABLES * cols * (COMB_TEETH - 1) + cols * t);
    for (int unsigned i = 0; i < COMB_TEETH - 1; i++) begin
      if (lookup.index[i]) value += pallas_sum_t'(1) <<< (COMB_TABLES * cols * i + cols * t);
      else value -= pallas_sum_t'(1) <<< (COMB_TABLES * cols * i + cols * t);
    end
    value = value <<< j;
    return lookup.neg ? -value : value;
  endfunction

  // k', the comb digits and the odd window digits summed as integers
  function automatic int unsigned pallas_check_sums(input fe_t k, input pallas_rho_t rho);
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    pallas_scalar_t s = pallas_blind(k, rho);
    wide_t expected;
    pallas_sum_t sum = '0;
    logic [MASK_W-1:0] mask;
    logic [PALLAS_VAR_MASK_W-1:0] var_mask = PALLAS_VAR_MASK_W'($urandom());
    comb_lookup_t lookup;
    pallas_var_digit_t digit;
    int value;

    expected = wide_t'(pallas_blind_factor(k, rho, PALLAS_BLIND_W)) * wide_t'(PALLAS_Q) +
        wide_t'(pallas_s_reduce(k));
    if (wide_t'(s) != expected || !s[0] || (s >> PALLAS_BLINDED_BITS) != '0) begin
      $display("MODEL Pallas blinding of k %h by rho %h is wrong", k, rho);
      errors++;
    end
    for (int j = PALLAS_COMB_COLS - 1; j >= 0; j--) begin
      for (int unsigned t = 0; t < COMB_TABLES; t++) begin
        mask = MASK_W'($urandom());
        lookup = pallas_comb_lookup(s, t, j, mask);
        if ((lookup.pos ^ mask) != lookup.index) begin
          $display("MODEL Pallas comb position of %h is not its index under the mask", s);
          errors++;
        end
        sum += pallas_comb_value(lookup, t, j);
      end
    end
    if (sum != pallas_sum_t'(s)) begin
      $display("MODEL Pallas signed comb digits of %h do not sum to it", s);
      errors++;
    end
    sum = '0;
    for (int j = PALLAS_VAR_WINDOWS - 1; j >= 0; j--) begin
      digit = pallas_var_digit(s, j, var_mask);
      value = int'($signed(digit.digit));
      if (digit.neg != (value < 0) || (digit.pos ^ var_mask) != digit.index ||
          value != (digit.neg ? -1 : 1) * (2 * int'(digit.index) + 1)) begin
        $display("MODEL Pallas odd digit %0d of %h is wrong", j, s);
        errors++;
      end
      sum += pallas_sum_t'(value) <<< (PALLAS_VAR_DIGIT_W * j);
    end
    if (sum != pallas_sum_t'(s)) begin
      $display("MODEL Pallas odd window digits of %h do not sum to it", s);
      errors++;
    end
    return errors;
  endfunction

  // Comb and window walks on points against (k mod q) P
  function automatic int unsigned pallas_check_walks(input pallas_comb_table_t entries,
                                                     input pallas_pt_t base, input fe_t k,
                                                     input pallas_rho_t rho);
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    pallas_scalar_t s = pallas_blind(k, rho);
    pallas_pt_t expected = pallas_mul_mod(k, base);
    logic [PALLAS_VAR_MASK_W-1:0] mask = PALLAS_VAR_MASK_W'($urandom());

    if (!pallas_equal(pallas_mul_wide(wide_t'(s), base), expected)) begin
      $display("MODEL Pallas k' P differs from k P for k %h", k);
      errors++;
    end
    if (!pallas_equal(pallas_comb_mul(entries, s), expected)) begin
      $display("MODEL Pallas signed comb of k %h, rho %h misses k P", k, rho);
      errors++;
    end
    if (!pallas_equal(pallas_var_mul(pallas_var_table(base, mask), mask, s), expected)) begin
      $display("MODEL Pallas odd window digits of k %h, rho %h miss k P", k, rho);
      errors++;
    end
    return errors;
  endfunction

  function automatic int unsigned pallas_check_recoding();
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    pallas_rho_t rho_max = '1;
    pallas_pt_t base = pallas_rand_point();
    pallas_comb_table_t entries = pallas_comb_table(base);
    fe_t k;
    fe_t booth;
    logic signed [FE_W+1:0] sum;

    for (int i = 0; i < 32; i++) begin
      errors += pallas_check_sums(pallas_rand_scalar(), pallas_rho_t'(rand_wide()));
    end
    errors += pallas_check_sums('0, '0);
    errors += pallas_check_sums('0, rho_max);
    errors += pallas_check_sums(fe_t'(1), '0);
    errors += pallas_check_sums(PALLAS_Q - fe_t'(1), rho_max);
    errors += pallas_check_sums(PALLAS_Q - fe_t'(1), '0);
    errors += pallas_check_sums('1, rho_max);

    errors += pallas_check_walks(entries, base, pallas_rand_scalar(), pallas_rho_t'(rand_wide()));
    errors += pallas_check_walks(entries, base, '0, '0);
    errors += pallas_check_walks(entries, base, PALLAS_Q - fe_t'(1), rho_max);

    // Booth digits of BATCH scalars below q
    for (int i = 0; i < 4; i++) begin
      booth = (i == 0) ? PALLAS_Q - fe_t'(1) : pallas_rand_scalar();
      sum = '0;
      for (int w = PALLAS_BOOTH_WINDOWS - 1; w >= 0; w--) begin
        sum = (sum <<< 4) + (FE_W + 2)'(booth_digit(booth, w));
      end
      if (sum != (FE_W + 2)'(booth)) begin
        $display("MODEL Pallas Booth digits of %h do not sum to it", booth);
        errors++;
      end
    end
    return errors;
  endfunction

  // --------------------------------------------------------------------------
  // Encoding and job check
  // --------------------------------------------------------------------------
  function automatic int unsigned pallas_check_encoding();
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    fe_t high = fe_t'(1) << 255;
    fe_t x_max = high - fe_t'(1);
    pallas_pt_t pt;
    pallas_decoded_t dec;
    root_t root;
    fe_t a;

    if (pallas_encode(pallas_identity()) != '0 ||
        pallas_decode('0).verdict != PALLAS_DEC_IDENTITY || !pallas_decode('0).pt.identity) begin
      $display("MODEL Pallas: the identity does not encode as zero bytes and back");
      errors++;
    end
    if (pallas_decode(PALLAS_P).verdict != PALLAS_DEC_X_RANGE ||
        pallas_decode(PALLAS_P | high).verdict != PALLAS_DEC_X_RANGE ||
        pallas_decode(x_max).verdict != PALLAS_DEC_X_RANGE ||
        pallas_decode(PALLAS_P + fe_t'(7)).verdict != PALLAS_DEC_X_RANGE) begin
      $display("MODEL Pallas: an x at or above p decodes");
      errors++;
    end
    if (pallas_decode(high).verdict != PALLAS_DEC_NON_SQUARE ||
        pallas_decode(pallas_non_square_enc()).verdict != PALLAS_DEC_NON_SQUARE) begin
      $display("MODEL Pallas: x = 0 with the sign set, or a non-square, decodes");
      errors++;
    end
    if (pallas_encode(pallas_generator()) != PALLAS_P - fe_t'(1) ||
        pallas_encode(pallas_neg(pallas_generator())) != (high | (PALLAS_P - fe_t'(1)))) begin
      $display("MODEL Pallas: G or -G encodes wrong");
      errors++;
    end
    for (int i = 0; i < 4; i++) begin
      pt = (i == 0) ? pallas_generator() : pallas_rand_point();
      dec = pallas_decode(pallas_encode(pt));
      if (dec.verdict != PALLAS_DEC_OK || !pallas_equal(dec.pt, pt) ||
          !pallas_equal(pallas_decode(pallas_encode(pallas_neg(pt))).pt, pallas_neg(pt)) ||
          (pallas_encode(pt) ^ pallas_encode(pallas_neg(pt))) != high) begin
        $display("MODEL Pallas: point %0d does not decode back, or its negation does", i);
        errors++;
      end
    end
    for (int i = 0; i < 8; i++) begin
      a = rand_fe() % PALLAS_P;
      root = pallas_sqrt(a);
      if (root.ok != pallas_is_square(a) || (root.ok && pallas_f_mul(root.value, root.value) != a))
      begin
        $display("MODEL Pallas: square root of %h is wrong", a);
        errors++;
      end
    end
    if (pallas_reduce_wide('1) != pallas_mont_constants(PALLAS_Q).r2 - fe_t'(1)) begin
      $display("MODEL Pallas: 2^512 - 1 mod q is wrong");
      errors++;
    end
    return errors;
  endfunction

  function automatic int unsigned pallas_check_jobs();
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    pallas_pt_t g = pallas_generator();
    pallas_pt_t h = pallas_rand_point();
    pallas_comb_table_t g_entries = pallas_comb_table(g);
    pallas_comb_table_t h_entries = pallas_comb_table(h);
    fe_t v = rand_fe();
    fe_t r = rand_fe();
    pallas_pt_t want;
    pallas_expect_t res;
    pallas_batch_expect_t batch;
    batch_scalars_t c;
    batch_scalars_t enc;
    pallas_points_t base;
    logic [PALLAS_VAR_MASK_W-1:0] mask = PALLAS_VAR_MASK_W'($urandom());

    // COMMIT2 through both signed combs of blinded scalars
    want = pallas_add(pallas_comb_mul(g_entries, pallas_blind(v, pallas_rho_t'(rand_wide()))),
                      pallas_comb_mul(h_entries, pallas_blind(r, pallas_rho_t'(rand_wide()))));
    if (pallas_commit2_enc(v, r, g, h) != pallas_encode(want) ||
        pallas_commit2_enc(PALLAS_Q, PALLAS_Q + PALLAS_Q, g, h) != '0) begin
      $display("MODEL Pallas: COMMIT2 misses the comb walk, or v = q, r = 2q is not the identity");
      errors++;
    end

    // VARMUL through the window walk, and its rejections
    res = pallas_varmul(pallas_encode(h), v);
    want = pallas_var_mul(pallas_var_table(h, mask), mask,
                          pallas_blind(v, pallas_rho_t'(rand_wide())));
    if (res.code != ST_OK || !res.has_result || res.result != pallas_encode(want)) begin
      $display("MODEL Pallas: VARMUL gives %s, the window walk %s", pallas_enc_text(res.result),
               pallas_enc_text(pallas_encode(want)));
      errors++;
    end
    res = pallas_varmul(pallas_encode(h), PALLAS_Q);
    if (res.code != ST_OK || !res.has_result || res.result != '0) begin
      $display("MODEL Pallas: VARMUL by q is not the identity");
      errors++;
    end
    if (pallas_varmul('0, v).code != ST_INVALID || pallas_varmul(PALLAS_P, v).code != ST_INVALID ||
        pallas_varmul(pallas_non_square_enc(), v).code != ST_INVALID ||
        pallas_varmul('0, v).has_result) begin
      $display("MODEL Pallas: VARMUL takes the identity, x = p or a non-square");
      errors++;
    end
    if (pallas_validate(pallas_encode(h)) != ST_OK || pallas_validate('0) != ST_INVALID) begin
      $display("MODEL Pallas: VALIDATE verdicts are wrong");
      errors++;
    end

    // BATCH: the Booth walk, a sum that cancels and a rejected base
    for (int i = 0; i < 3; i++) begin
      base[i] = (i == 0) ? g : pallas_rand_point();
      enc[i] = pallas_encode(base[i]);
      c[i] = (i == 2) ? '1 : rand_fe();
    end
    batch = pallas_batch(3, c, enc);
    if (batch.code != ST_MISMATCH || !batch.has_result ||
        batch.result != pallas_encode(pallas_batch_walk(3, c, base))) begin
      $display("MODEL Pallas: BATCH of 3 gives code %h and %h", batch.code, batch.result);
      errors++;
    end
    c[1] = pallas_s_reduce(PALLAS_Q - pallas_s_reduce(c[0])) + PALLAS_Q;
    enc[1] = enc[0];
    c[2] = PALLAS_Q;
    batch = pallas_batch(3, c, enc);
    if (batch.code != ST_OK || !batch.has_result || batch.result != '0) begin
      $display("MODEL Pallas: a BATCH that cancels gives code %h and %h", batch.code, batch.result);
      errors++;
    end
    enc[2] = '0;
    batch = pallas_batch(3, c, enc);
    enc[1] = pallas_non_square_enc();
    if (batch.code != ST_INVALID || batch.index != 8'd2 || batch.has_result ||
        pallas_batch(3, c, enc).index != 8'd1) begin
      $display("MODEL Pallas: BATCH rejects base %0d with code %h", batch.index, batch.code);
      errors++;
    end
    return errors;
  endfunction

  // Slot base as the slot model holds it
  function automatic slot_model_t pallas_slot(input pallas_pt_t pt);
    /*verilator no_inline_task*/
    return '{ready: 1'b1, curve: CURVE_PALLAS, base: '{x: pt.x, y: pt.y}};
  endfunction

  // BUILD, COMMIT2, COMMITN and PEDHASH on Pallas slots, against the group
  // law and the comb walk, and slots of another curve
  function automatic int unsigned pallas_check_slot_jobs();
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    mode_e taken[4] = '{MODE_COMMIT2, MODE_COMMITN, MODE_BUILD, MODE_PEDHASH};
    pallas_pt_t g = pallas_generator();
    pallas_pt_t h = pallas_rand_point();
    pallas_pt_t want;
    bdl_desc_t desc = '0;
    opnd_t opnd = '0;
    key_t [7:0] keys = '0;
    slot_model_t [7:0] slots = '0;
    job_expect_t res;
    fe_t v = rand_fe();
    fe_t r = rand_fe();
    fe_t a = pallas_rand_scalar();
    ped_msg_t msg;
    int unsigned bit_len;
    fe_t [7:0] k = '0;
    fe_t [7:0] seg = '0;
    pallas_pt_t [7:0] pts = '0;

    foreach (taken[i]) begin
      if (curve_refused(8'(CURVE_PALLAS), taken[i]) || !curve_refused(8'd3, taken[i])) begin
        $display("MODEL Pallas: the curve rule of mode %0d is wrong", taken[i]);
        errors++;
      end
    end

    // Slots 0 to 3 on Pallas, 4 on Ed25519 and 5 on Jubjub
    slots[0] = pallas_slot(g);
    slots[1] = pallas_slot(h);
    slots[2] = pallas_slot(pallas_rand_point());
    slots[3] = pallas_slot(pallas_neg(h));
    slots[4] = '{ready: 1'b1, curve: CURVE_ED25519, base: generator(CURVE_ED25519)};
    slots[5] = '{ready: 1'b1, curve: CURVE_JUBJUB, base: generator(CURVE_JUBJUB)};

    // COMMIT2 through the comb walks of blinded scalars
    desc.mode = MODE_COMMIT2;
    desc.curve = CURVE_PALLAS;
    desc.num_bases = base_idx_t'(2);
    desc.slots[0] = 3'd0;
    desc.slots[1] = 3'd1;
    opnd[255:0] = v;
    opnd[511:256] = r;
    res = expect_job(desc, opnd, keys, '0, slots, MAX_SLOTS);
    want = pallas_add(pallas_comb_mul(pallas_comb_table(g), pallas_blind(v, pallas_rho_t'(rand_wide()))),
                      pallas_comb_mul(pallas_comb_table(h), pallas_blind(r, pallas_rho_t'(rand_wide()))));
    if (res.code != ST_OK || !res.has_result || res.result != pallas_encode(want) ||
        res.result != pallas_commit2_enc(v, r, g, h)) begin
      $display("MODEL Pallas: COMMIT2 gives code %h and %h, the comb walk %h", res.code,
               res.result, pallas_encode(want));
      errors++;
    end

    // v = r = 0 and a, q - a on one slot: the identity, 32 zero bytes
    opnd[511:0] = '0;
    res = expect_job(desc, opnd, keys, '0, slots, MAX_SLOTS);
    if (res.code != ST_OK || !res.has_result || res.result != '0) begin
      $display("MODEL Pallas: COMMIT2 with v = r = 0 gives %h", res.result);
      errors++;
    end
    desc.slots[1] = 3'd0;
    opnd[255:0] = a;
    opnd[511:256] = PALLAS_Q - a;
    res = expect_job(desc, opnd, keys, '0, slots, MAX_SLOTS);
    if (res.result != '0) begin
      $display("MODEL Pallas: a G + (q - a) G gives %h", res.result);
      errors++;
    end

    // COMMITN of 8 bases, a key-slot scalar among them, and one base
    desc.mode = MODE_COMMITN;
    desc.num_bases = base_idx_t'(8);
    keys[3] = '1;
    desc.key_sel[0] = '{en: 1'b1, slot: 3'd3, scalar: 3'd5};
    for (int i = 0; i < 8; i++) begin
      desc.slots[i] = 3'(i % 4);
      k[i] = (i == 5) ? pallas_reduce_wide('1) : rand_fe();
      if (i != 5) opnd[256*i+:256] = k[i];
      pts[i] = pallas_slot_point(slots[i%4].base);
    end
    res = expect_job(desc, opnd, keys, 8'h08, slots, MAX_SLOTS);
    if (res.code != ST_OK || res.result != pallas_commitn_enc(8, k, pts)) begin
      $display("MODEL Pallas: COMMITN of 8 gives code %h and %h", res.code, res.result);
      errors++;
    end
    res = expect_job(desc, opnd, keys, 8'h00, slots, MAX_SLOTS);
    if (res.code != ST_KEY) begin
      $display("MODEL Pallas: COMMITN with a key slot not valid gives code %h", res.code);
      errors++;
    end
    desc.key_sel[0] = '0;
    desc.num_bases = base_idx_t'(1);
    desc.slots[0] = 3'd1;
    opnd[255:0] = PALLAS_Q + fe_t'(1);
    res = expect_job(desc, opnd, keys, '0, slots, MAX_SLOTS);
    if (res.result != pallas_encode(h)) begin
      $display("MODEL Pallas: COMMITN by q + 1 gives %h", res.result);
      errors++;
    end

    // Slots of another curve, and a Pallas slot named by an Edwards job
    for (int s = 4; s < 7; s++) begin
      desc.slots[0] = 3'(s);
      res = expect_job(desc, opnd, keys, '0, slots, MAX_SLOTS);
      if (res.code != ST_SLOT) begin
        $display("MODEL Pallas: COMMITN on slot %0d gives code %h", s, res.code);
        errors++;
      end
    end
    desc.curve = CURVE_ED25519;
    desc.slots[0] = 3'd0;
    res = expect_job(desc, opnd, keys, '0, slots, MAX_SLOTS);
    if (res.code != ST_SLOT) begin
      $display("MODEL Pallas: an Ed25519 COMMITN on a Pallas slot gives code %h", res.code);
      errors++;
    end

    // BUILD verdicts
    desc = '0;
    desc.mode = MODE_BUILD;
    desc.curve = CURVE_PALLAS;
    opnd = '0;
    opnd[255:0] = pallas_encode(h);
    if (expect_job(desc, opnd, keys, '0, slots, MAX_SLOTS).code != ST_OK ||
        !pallas_equal(pallas_slot_point(build_base(CURVE_PALLAS, pallas_encode(h))), h)) begin
      $display("MODEL Pallas: BUILD of a valid point fails");
      errors++;
    end
    opnd[255:0] = '0;
    if (expect_job(desc, opnd, keys, '0, slots, MAX_SLOTS).code != ST_INVALID) begin
      $display("MODEL Pallas: BUILD of the identity encoding is not INVALID");
      errors++;
    end

    // PEDHASH: segment scalars mod q, both outputs, the identity's u of 0
    for (int s = 1; s <= 3; s++) begin
      for (int c = 0; c < 2; c++) begin
        bit_len = PED_SEG_BITS * (s - 1) + 1 + $urandom_range(0, PED_SEG_BITS - 1);
        opnd = '0;
        for (int b = 0; b < OPND_BYTES / 32; b++) opnd[256*b+:256] = rand_fe();
        msg = ped_message(opnd, bit_len);
        seg = '0;
        for (int i = 0; i < s; i++) seg[i] = pallas_s_reduce(ped_segment_scalar(CURVE_PALLAS, msg,
                                                                                bit_len, i));
        seg[s] = opnd[255:0];
        desc = ped_desc(CURVE_PALLAS, bit_len, 1'(c), 1'b0, 24'o76543210);
        for (int i = 0; i < 8; i++) pts[i] = pallas_slot_point(slots[i%4].base);
        want = pallas_commitn(s + c, seg, pts);
        res = expect_job(desc, opnd, keys, '0, slots, MAX_SLOTS);
        if (res.code != ST_OK || res.result != pallas_encode(want)) begin
          $display("MODEL Pallas: PEDHASH S = %0d c = %0d gives code %h and %h", s, c, res.code,
                   res.result);
          errors++;
        end
        desc.ped_u = 1'b1;
        res = expect_job(desc, opnd, keys, '0, slots, MAX_SLOTS);
        if (res.code != ST_OK || res.result != want.x || res.result >= PALLAS_P) begin
          $display("MODEL Pallas: PEDHASH u output S = %0d c = %0d gives %h", s, c, res.result);
          errors++;
        end
      end
    end
    if (pallas_result(pallas_identity(), 1'b1) != '0 || pallas_result(pallas_identity(), 1'b0) != '0)
    begin
      $display("MODEL Pallas: the identity's result is not zero");
      errors++;
    end
    desc = ped_desc(CURVE_PALLAS, 10, 1'b0, 1'b1, 24'o00000004);
    if (expect_job(desc, opnd, keys, '0, slots, MAX_SLOTS).code != ST_SLOT) begin
      $display("MODEL Pallas: PEDHASH on an Ed25519 slot is not SLOT");
      errors++;
    end

    // Entropy words
    if (spec_entropy_words(MODE_COMMIT2, CURVE_PALLAS, 2) != 11 ||
        spec_entropy_words(MODE_COMMITN, CURVE_PALLAS, 8) != 41 ||
        spec_entropy_words(MODE_PEDHASH, CURVE_PALLAS, 3) != 16 ||
        spec_entropy_words(MODE_BUILD, CURVE_PALLAS, 1) != 2 ||
        spec_entropy_words(MODE_COMMITN, CURVE_ED25519, 8) != 33) begin
      $display("MODEL Pallas: entropy word counts are wrong");
      errors++;
    end
    for (int n = 1; n <= 8; n++) begin
      if (spec_entropy_words(MODE_COMMITN, CURVE_PALLAS, n) !=
          int'(entropy_words(CFG, MODE_COMMITN, CURVE_PALLAS, 4'(n)))) begin
        $display("MODEL Pallas: COMMITN of %0d takes %0d words, the package says %0d", n,
                 spec_entropy_words(MODE_COMMITN, CURVE_PALLAS, n),
                 entropy_words(CFG, MODE_COMMITN, CURVE_PALLAS, 4'(n)));
        errors++;
      end
    end
    return errors;
  endfunction

  // The job model on Pallas: REDUCE and HASH mod q, VALIDATE by the
  // decompression rules, every mode taken, BAD_DESC for a curve past
  // Pallas, and the Edwards curves as before
  function automatic int unsigned pallas_check_job_model();
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    mode_e late[2] = '{MODE_VARMUL, MODE_BATCH};
    fe_t invalid[4] = '{'0, PALLAS_P, fe_t'(1) << 255, pallas_non_square_enc()};
    bdl_desc_t desc = '0;
    opnd_t opnd = '0;
    key_t [7:0] keys = '0;
    slot_model_t [7:0] slots = '0;
    batch_records_t recs = '{default: '0};
    job_expect_t res;
    batch_expect_t batch;
    hash_expect_t hash[2];
    wide_t x = rand_wide();
    byte_q_t msg = hash_message($urandom(), 300);
    logic [127:0] person = {$urandom(), $urandom(), $urandom(), $urandom()};

    desc.mode = MODE_REDUCE;
    desc.curve = CURVE_PALLAS;
    opnd[511:0] = x;
    res = expect_job(desc, opnd, keys, '0, slots, MAX_SLOTS);
    if (res.code != ST_OK || !res.has_result || res.result != pallas_reduce_wide(x) ||
        res.result >= PALLAS_Q) begin
      $display("MODEL Pallas: REDUCE gives code %h and %h", res.code, res.result);
      errors++;
    end
    desc.curve = CURVE_JUBJUB;
    res = expect_job(desc, opnd, keys, '0, slots, MAX_SLOTS);
    if (res.code != ST_OK || res.result != mod_reduce(x, CFG.curve[CURVE_JUBJUB].l.modulus)) begin
      $display("MODEL Pallas: REDUCE on Jubjub no longer reduces mod l");
      errors++;
    end

    desc.mode = MODE_VALIDATE;
    desc.curve = CURVE_PALLAS;
    opnd = '0;
    opnd[255:0] = pallas_encode(pallas_rand_point());
    res = expect_job(desc, opnd, keys, '0, slots, MAX_SLOTS);
    if (res.code != ST_OK || res.has_result) begin
      $display("MODEL Pallas: VALIDATE of a valid point gives code %h", res.code);
      errors++;
    end
    foreach (invalid[i]) begin
      opnd[255:0] = invalid[i];
      res = expect_job(desc, opnd, keys, '0, slots, MAX_SLOTS);
      if (res.code != ST_INVALID || res.has_result) begin
        $display("MODEL Pallas: VALIDATE of %h gives code %h", invalid[i], res.code);
        errors++;
      end
    end

    // VARMUL and BATCH, the last modes to run on Pallas
    foreach (late[i]) begin
      desc = '0;
      desc.mode = late[i];
      desc.curve = CURVE_PALLAS;
      desc.num_bases = base_idx_t'(1);
      res = expect_job(desc, opnd, keys, '0, slots, MAX_SLOTS);
      batch = expect_batch(desc, recs);
      if (((late[i] == MODE_BATCH) ? batch.code : res.code) == ST_BAD_DESC) begin
        $display("MODEL Pallas: mode %0d is refused", late[i]);
        errors++;
      end
      if (!curve_refused(8'd3, late[i]) || !curve_refused(8'hff, late[i]) ||
          curve_refused(8'd2, late[i]) || curve_refused(8'd1, late[i])) begin
        $display("MODEL Pallas: the curve rule of mode %0d is wrong", late[i]);
        errors++;
      end
    end
    desc = '0;
    desc.curve = curve_e'(3);
    for (int m = 0; m < 3; m++) begin
      desc.mode = (m == 0) ? MODE_REDUCE : (m == 1) ? MODE_VALIDATE : MODE_HASH;
      res = expect_job(desc, opnd, keys, '0, slots, MAX_SLOTS);
      if (res.code != ST_BAD_DESC || !curve_refused(8'd3, desc.mode) ||
          curve_refused(8'd2, desc.mode) || curve_refused(8'd0, desc.mode)) begin
        $display("MODEL Pallas: curve 3 or 2 in mode %0d is judged wrong", desc.mode);
        errors++;
      end
    end

    hash[0] = expect_hash(CURVE_PALLAS, PREFIX_NONE, '0, msg, person);
    hash[1] = expect_hash(CURVE_ED25519, PREFIX_NONE, '0, msg, person);
    if (hash[0].digest != hash[1].digest || hash[0].scalar != pallas_reduce_wide(hash[0].digest))
    begin
      $display("MODEL Pallas: HASH does not reduce the digest mod q");
      errors++;
    end
    errors += pallas_check_slot_jobs();
    errors += pallas_check_varmul_jobs();
    return errors;
  endfunction


  // --------------------------------------------------------------------------
  // VARMUL jobs
  // --------------------------------------------------------------------------
  function automatic bdl_desc_t pallas_varmul_desc();
    /*verilator no_inline_task*/
    bdl_desc_t desc = '0;
    desc.mode = MODE_VARMUL;
    desc.curve = CURVE_PALLAS;
    return desc;
  endfunction

  // The job model's VARMUL of one encoding and a 256-bit k
  function automatic job_expect_t pallas_varmul_job(input fe_t enc, input fe_t k);
    /*verilator no_inline_task*/
    opnd_t opnd = '0;
    key_t [7:0] keys = '0;
    slot_model_t [7:0] slots = '0;
    opnd[255:0] = enc;
    opnd[511:256] = k;
    return expect_job(pallas_varmul_desc(), opnd, keys, '0, slots, MAX_SLOTS);
  endfunction

  // k-table rows of a Pallas VARMUL by the window digits of this package
  function automatic row_seq_t pallas_varmul_rows(input pallas_scalar_t s,
                                                  input logic [PALLAS_VAR_MASK_W-1:0] mask,
                                                  input logic ctx);
    /*verilator no_inline_task*/
    row_seq_t rows;
    row_t base = scratch_base(MAX_SLOTS, ctx);
    pallas_var_digit_t digit;
    for (int j = PALLAS_VAR_WINDOWS - 1; j >= 0; j--) begin
      digit = pallas_var_digit(s, j, mask);
      for (int unsigned coord = 0; coord < VAR_ROWS; coord++) begin
        rows.push_back(base + row_t'(VAR_ROWS * int'(digit.pos) + coord));
      end
    end
    return rows;
  endfunction

  // VARMUL on Pallas in the job model: the window count, k P by the group
  // law and by the window walk, corner scalars, a key-slot k, the rejected
  // encodings, the entropy words and the predicted k-table rows
  function automatic int unsigned pallas_check_varmul_jobs();
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    fe_t high = fe_t'(1) << 255;
    fe_t invalid[7] = '{'0, high, PALLAS_P, PALLAS_P | high, PALLAS_P + fe_t'(1), high - fe_t'(1),
                        pallas_non_square_enc()};
    fe_t corners[6] = '{'0, fe_t'(1), PALLAS_Q - fe_t'(1), PALLAS_Q, PALLAS_Q + fe_t'(1), '1};
    pallas_pt_t h = pallas_rand_point();
    fe_t enc = pallas_encode(h);
    fe_t k = rand_fe();
    bdl_desc_t desc = pallas_varmul_desc();
    opnd_t opnd = '0;
    key_t [7:0] keys = '0;
    slot_model_t [7:0] slots = '0;
    job_expect_t res;
    entropy_seq_t words;
    pallas_rho_t rho = '0;
    logic [PALLAS_VAR_MASK_W-1:0] mask = PALLAS_VAR_MASK_W'($urandom());
    row_seq_t rows;
    row_seq_t want;
    var_digit_t digit;
    pallas_var_digit_t own;
    pallas_scalar_t s;

    // Window geometry: 104 windows of 4 bits cover k' < 2^415
    if (var_window_count(CURVE_PALLAS) != PALLAS_VAR_WINDOWS || PALLAS_VAR_WINDOWS != 104 ||
        PALLAS_VAR_MASK_W != VAR_MASK_W || PALLAS_VAR_ENTRIES != VAR_ENTRIES) begin
      $display("MODEL Pallas: VARMUL has %0d windows in the job model, %0d here, %s",
               var_window_count(CURVE_PALLAS), PALLAS_VAR_WINDOWS,
               "or its k table differs from the Edwards one");
      errors++;
    end
    if (var_windows(CFG, CURVE_PALLAS) != PALLAS_VAR_WINDOWS) begin
      $display("MODEL Pallas: the package gives VARMUL %0d windows, the recoding needs %0d",
               var_windows(CFG, CURVE_PALLAS), PALLAS_VAR_WINDOWS);
      errors++;
    end
    if (curve_refused(8'(CURVE_PALLAS), MODE_VARMUL)) begin
      $display("MODEL Pallas: VARMUL is refused");
      errors++;
    end

    // k P by the group law and by the window walk
    res = pallas_varmul_job(enc, k);
    s = pallas_blind(k, pallas_rho_t'(rand_wide()));
    if (res.code != ST_OK || !res.has_result || res.result != pallas_varmul(enc, k).result ||
        res.result != pallas_encode(pallas_var_mul(pallas_var_table(h, mask), mask, s))) begin
      $display("MODEL Pallas: VARMUL job gives code %h and %s", res.code,
               pallas_enc_text(res.result));
      errors++;
    end

    // Corner scalars: 0 and q give 32 zero bytes, q - 1 gives -P
    foreach (corners[i]) begin
      res = pallas_varmul_job(enc, corners[i]);
      if (res.code != ST_OK || !res.has_result ||
          res.result != pallas_encode(pallas_mul_mod(corners[i], h))) begin
        $display("MODEL Pallas: VARMUL by %h gives code %h and %s", corners[i], res.code,
                 pallas_enc_text(res.result));
        errors++;
      end
    end
    if (pallas_varmul_job(enc, '0).result != '0 || pallas_varmul_job(enc, PALLAS_Q).result != '0 ||
        pallas_varmul_job(enc, PALLAS_Q - fe_t'(1)).result != (enc ^ high) ||
        pallas_varmul_job(enc, fe_t'(1)).result != enc) begin
      $display("MODEL Pallas: VARMUL by 0, q, q - 1 or 1 misses the identity, -P or P");
      errors++;
    end

    // k from a key slot, reduced from 512 bits, and a key not valid
    keys[2] = '1;
    desc.key_sel[0] = '{en: 1'b1, slot: 3'd2, scalar: 3'd0};
    opnd[255:0] = enc;
    opnd[511:256] = k;
    res = expect_job(desc, opnd, keys, 8'h04, slots, MAX_SLOTS);
    if (res.code != ST_OK || res.result != pallas_encode(pallas_mul_mod(pallas_reduce_wide('1), h)))
    begin
      $display("MODEL Pallas: VARMUL with the all-ones key gives code %h and %s", res.code,
               pallas_enc_text(res.result));
      errors++;
    end
    if (expect_job(desc, opnd, keys, 8'h00, slots, MAX_SLOTS).code != ST_KEY) begin
      $display("MODEL Pallas: VARMUL with a key slot not valid is not KEY");
      errors++;
    end
    desc.key_sel[0].scalar = 3'd1;
    if (expect_job(desc, opnd, keys, 8'h04, slots, MAX_SLOTS).code != ST_BAD_DESC) begin
      $display("MODEL Pallas: VARMUL with a key select of scalar 1 is not BAD_DESC");
      errors++;
    end

    // Rejected encodings
    foreach (invalid[i]) begin
      res = pallas_varmul_job(invalid[i], k);
      if (res.code != ST_INVALID || res.has_result) begin
        $display("MODEL Pallas: VARMUL of %h gives code %h", invalid[i], res.code);
        errors++;
      end
    end

    // Entropy words: Z, five rho words and the mask word
    if (spec_entropy_words(MODE_VARMUL, CURVE_PALLAS, 1) != 7 ||
        int'(entropy_words(CFG, MODE_VARMUL, CURVE_PALLAS, '0)) != 7) begin
      $display("MODEL Pallas: VARMUL takes %0d entropy words, the package says %0d, not 7",
               spec_entropy_words(MODE_VARMUL, CURVE_PALLAS, 1),
               entropy_words(CFG, MODE_VARMUL, CURVE_PALLAS, '0));
      errors++;
    end

    // Digits and k-table rows of the job model against this package's
    words.push_back($urandom());
    for (int q = 0; q < int'(PALLAS_BLIND_W) / 32; q++) begin
      words.push_back($urandom());
      rho[32*q+:32] = words[$];
    end
    words.push_back({29'($urandom()), mask});
    desc = pallas_varmul_desc();
    opnd[511:256] = k;
    s = pallas_blind(k, rho);
    for (int j = 0; j < PALLAS_VAR_WINDOWS; j++) begin
      digit = var_digit(CURVE_PALLAS, scalar_t'(s), j, mask);
      own = pallas_var_digit(s, j, mask);
      if (digit.digit != own.digit || digit.neg != own.neg || digit.index != own.index ||
          digit.pos != own.pos) begin
        $display("MODEL Pallas: window %0d of the job model's recoding differs", j);
        errors++;
      end
    end
    rows = job_lookup_rows(desc, opnd, keys, words, '0, MAX_SLOTS, 1'b1);
    want = pallas_varmul_rows(s, mask, 1'b1);
    if (rows.size() != VAR_ROWS * PALLAS_VAR_WINDOWS || rows.size() != want.size()) begin
      $display("MODEL Pallas: %0d predicted k-table rows, %0d by the window digits", rows.size(),
               want.size());
      errors++;
    end else begin
      foreach (rows[i]) begin
        if (rows[i] != want[i]) begin
          $display("MODEL Pallas: predicted k-table row %0d is %0d, by the window digits %0d", i,
                   rows[i], want[i]);
          errors++;
          break;
        end
      end
    end
    return errors;
  endfunction

  // --------------------------------------------------------------------------
  // Vector file
  // --------------------------------------------------------------------------
  // Records of dv/tests/cases/pallas_vectors.txt, fields split by single
  // spaces: const, valid, invalid, add, mul and reduce
  typedef string pallas_words_t[$];

  typedef struct {
    int unsigned records;
    int unsigned consts;
    int unsigned valid;
    int unsigned invalid;
    int unsigned add;
    int unsigned mul;
    int unsigned reduce;
    logic [4:0]  base_consts;
    logic [2:0]  reasons;
    logic [5:0]  mul_corners;
    logic        add_identity;
    logic        add_double;
  } pallas_file_counts_t;

  // Fields of a line without its line end; an empty field gives ok 0
  function automatic pallas_words_t pallas_split(input string line, output logic ok);
    /*verilator no_inline_task*/
    pallas_words_t words;
    int last = line.len();
    int start = 0;
    ok = 1'b1;
    while (last > 0 && (line[last-1] == "\n" || line[last-1] == "\r")) last--;
    if (last == 0) return words;
    for (int i = 0; i <= last; i++) begin
      if (i == last || line[i] == " ") begin
        if (i == start) ok = 1'b0;
        else words.push_back(line.substr(start, i - 1));
        start = i + 1;
      end
    end
    return words;
  endfunction

  // Exactly digits hex digits, most significant first
  function automatic wide_t pallas_hex(input string text, input int unsigned digits,
                                       output logic ok);
    /*verilator no_inline_task*/
    wide_t value = '0;
    int digit;
    ok = text.len() == digits && digits <= 128;
    for (int i = 0; ok && i < text.len(); i++) begin
      digit = hex_digit(text[i]);
      if (digit < 0) ok = 1'b0;
      else value = (value << 4) | wide_t'(digit);
    end
    return value;
  endfunction

  // 32 bytes, byte 0 first
  function automatic fe_t pallas_hex_enc(input string text, output logic ok);
    /*verilator no_inline_task*/
    return fe_t'(text_bytes(pallas_hex(text, 64, ok), 32));
  endfunction

  function automatic string pallas_enc_text(input fe_t enc);
    /*verilator no_inline_task*/
    string text = "";
    for (int i = 0; i < 32; i++) text = {text, $sformatf("%02x", enc[8*i+:8])};
    return text;
  endfunction

  // Value of a named constant; known 0 for a name the model does not derive.
  // Names ending in _m are Montgomery forms mod p.
  function automatic fe_t pallas_named_constant(input string name, output logic known);
    /*verilator no_inline_task*/
    pallas_mod_t pm = pallas_mont_constants(PALLAS_P);
    pallas_mod_t qm = pallas_mont_constants(PALLAS_Q);
    fe_t root16 = pallas_f_pow(pallas_root_of_unity(), fe_t'(1) << (PALLAS_TWO_ADICITY - 4));
    string plain = name;
    logic mont = 1'b0;
    int unsigned index;
    fe_t value;

    known = 1'b1;
    if (name.len() > 2 && name.substr(name.len() - 2, name.len() - 1) == "_m") begin
      plain = name.substr(0, name.len() - 3);
      mont  = 1'b1;
    end
    if (name.len() == 13 && name.substr(0, 10) == "p_root16_m_") begin
      plain = {"p_root16_", name.substr(11, 12)};
      mont  = 1'b1;
    end

    // Plain values
    if (plain == "p") value = PALLAS_P;
    else if (plain == "q") value = PALLAS_Q;
    else if (plain == "b") value = PALLAS_B;
    else if (plain == "b3") value = fe_t'(3) * PALLAS_B;
    else if (plain == "cofactor") value = fe_t'(1);
    else if (plain == "gx") value = PALLAS_GX;
    else if (plain == "gy") value = PALLAS_GY;
    else if (plain == "p_r1") value = pm.r1;
    else if (plain == "p_r2") value = pm.r2;
    else if (plain == "p_r3") value = pm.r3;
    else if (plain == "p_nr2") value = pm.nr2;
    else if (plain == "p_ninv") value = fe_t'(pm.ninv);
    else if (plain == "q_r1") value = qm.r1;
    else if (plain == "q_r2") value = qm.r2;
    else if (plain == "q_r3") value = qm.r3;
    else if (plain == "q_nr2") value = qm.nr2;
    else if (plain == "q_ninv") value = fe_t'(qm.ninv);
    else if (plain == "p_inv_exp") value = PALLAS_P - fe_t'(2);
    else if (plain == "p_two_adicity") value = fe_t'(PALLAS_TWO_ADICITY);
    else if (plain == "p_t") value = pallas_odd_part();
    else if (plain == "p_sqrt_exp") value = (pallas_odd_part() - fe_t'(1)) >> 1;
    else if (plain == "p_root") value = pallas_root_of_unity();
    else begin
      index = 16;
      for (int unsigned i = 0; i < 16; i++) begin
        if (plain == $sformatf("p_root16_%0d%0d", i / 10, i % 10)) index = i;
      end
      if (index == 16) begin
        known = 1'b0;
        return '0;
      end
      value = pallas_f_pow(root16, fe_t'(index));
    end

    // Montgomery forms exist only of field elements
    if (!mont) return value;
    if (plain != "b" && plain != "b3" && plain != "gx" && plain != "gy" && plain != "p_root" &&
        (plain.len() != 11 || plain.substr(0, 8) != "p_root16_")) begin
      known = 1'b0;
      return '0;
    end
    return to_mont(value, PALLAS_P);
  endfunction

  // One record against the model; the number of errors it shows
  function automatic int unsigned pallas_check_record(input pallas_words_t words,
                                                      input string where,
                                                      inout pallas_file_counts_t counts);
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    logic [5:0] ok;
    logic known;
    string reason;
    fe_t value;
    fe_t enc[3];
    fe_t k;
    fe_t x;
    fe_t y;
    wide_t wide;
    pallas_decoded_t dec[2];
    pallas_pt_t want;
    pallas_expect_t res;
    job_expect_t job;
    fe_t corners[6];
    string names[5] = '{"p", "q", "b", "gx", "gy"};

    ok = '1;
    unique case (words[0])
      "const": begin
        if (words.size() != 3) begin
          $display("MODEL %s: a const record has three fields", where);
          return 1;
        end
        value = fe_t'(pallas_hex(words[2], 64, ok[0]));
        k = pallas_named_constant(words[1], known);
        if (!ok[0] || !known) begin
          $display("MODEL %s: constant %s does not parse or is not one the model derives", where,
                   words[1]);
          return 1;
        end
        if (value != k) begin
          $display("MODEL %s: constant %s is %h, the model gives %h", where, words[1], value, k);
          errors++;
        end
        foreach (names[i]) if (words[1] == names[i]) counts.base_consts[i] = 1'b1;
        counts.consts++;
      end
      "valid": begin
        if (words.size() != 4) begin
          $display("MODEL %s: a valid record has four fields", where);
          return 1;
        end
        enc[0] = pallas_hex_enc(words[1], ok[0]);
        x = fe_t'(pallas_hex(words[2], 64, ok[1]));
        y = fe_t'(pallas_hex(words[3], 64, ok[2]));
        if (ok[2:0] != '1) begin
          $display("MODEL %s: a field of the valid record does not parse", where);
          return 1;
        end
        dec[0] = pallas_decode(enc[0]);
        if (dec[0].verdict != PALLAS_DEC_OK || !pallas_equal(dec[0].pt, pallas_point(x, y)) ||
            !pallas_on_curve(pallas_point(x, y)) || pallas_encode(pallas_point(x, y)) != enc[0] ||
            pallas_validate(enc[0]) != ST_OK) begin
          $display("MODEL %s: valid encoding decodes with verdict %0d to (%h, %h)", where,
                   dec[0].verdict, dec[0].pt.x, dec[0].pt.y);
          errors++;
        end
        counts.valid++;
      end
      "invalid": begin
        if (words.size() != 3) begin
          $display("MODEL %s: an invalid record has three fields", where);
          return 1;
        end
        enc[0] = pallas_hex_enc(words[1], ok[0]);
        reason = words[2];
        if (!ok[0] || (reason != "x_ge_p" && reason != "nonsquare" && reason != "identity")) begin
          $display("MODEL %s: the invalid record does not parse", where);
          return 1;
        end
        dec[0] = pallas_decode(enc[0]);
        if (dec[0].verdict != ((reason == "x_ge_p") ? PALLAS_DEC_X_RANGE :
                               (reason == "nonsquare") ? PALLAS_DEC_NON_SQUARE :
                               PALLAS_DEC_IDENTITY) ||
            pallas_validate(enc[0]) != ST_INVALID || pallas_varmul(enc[0], fe_t'(1)).has_result ||
            pallas_varmul_job(enc[0], fe_t'(1)).code != ST_INVALID ||
            pallas_varmul_job(enc[0], fe_t'(1)).has_result) begin
          $display("MODEL %s: invalid encoding (%s) decodes with verdict %0d", where, reason,
                   dec[0].verdict);
          errors++;
        end
        if (reason == "x_ge_p") counts.reasons[0] = 1'b1;
        if (reason == "nonsquare") counts.reasons[1] = 1'b1;
        if (reason == "identity") counts.reasons[2] = 1'b1;
        counts.invalid++;
      end
      "add": begin
        if (words.size() != 4) begin
          $display("MODEL %s: an add record has four fields", where);
          return 1;
        end
        for (int i = 0; i < 3; i++) enc[i] = pallas_hex_enc(words[1+i], ok[i]);
        if (ok[2:0] != '1) begin
          $display("MODEL %s: a field of the add record does not parse", where);
          return 1;
        end
        for (int i = 0; i < 2; i++) dec[i] = pallas_decode(enc[i]);
        if (!pallas_decodes(dec[0].verdict) || !pallas_decodes(dec[1].verdict)) begin
          $display("MODEL %s: an operand of the add record does not decode", where);
          return 1;
        end
        want = pallas_add(dec[0].pt, dec[1].pt);
        if (pallas_encode(want) != enc[2] ||
            pallas_encode(pallas_add(dec[1].pt, dec[0].pt)) != enc[2] ||
            !pallas_equal(pallas_sub(want, dec[1].pt), dec[0].pt)) begin
          $display("MODEL %s: P + Q is %s", where, pallas_enc_text(pallas_encode(want)));
          errors++;
        end
        if (want.identity && !dec[0].pt.identity) counts.add_identity = 1'b1;
        if (enc[0] == enc[1] && !dec[0].pt.identity) counts.add_double = 1'b1;
        counts.add++;
      end
      "mul": begin
        if (words.size() != 4) begin
          $display("MODEL %s: a mul record has four fields", where);
          return 1;
        end
        k = fe_t'(pallas_hex(words[1], 64, ok[0]));
        enc[0] = pallas_hex_enc(words[2], ok[1]);
        enc[1] = pallas_hex_enc(words[3], ok[2]);
        if (ok[2:0] != '1) begin
          $display("MODEL %s: a field of the mul record does not parse", where);
          return 1;
        end
        dec[0] = pallas_decode(enc[0]);
        if (!pallas_decodes(dec[0].verdict)) begin
          $display("MODEL %s: the base of the mul record does not decode", where);
          return 1;
        end
        want = pallas_mul_mod(k, dec[0].pt);
        if (pallas_encode(want) != enc[1] || !pallas_equal(pallas_mul(k, dec[0].pt), want)) begin
          $display("MODEL %s: (k mod q) P is %s", where, pallas_enc_text(pallas_encode(want)));
          errors++;
        end
        res = pallas_varmul(enc[0], k);
        if (dec[0].verdict == PALLAS_DEC_OK &&
            (res.code != ST_OK || !res.has_result || res.result != enc[1])) begin
          $display("MODEL %s: VARMUL gives code %h and %s", where, res.code,
                   pallas_enc_text(res.result));
          errors++;
        end
        job = pallas_varmul_job(enc[0], k);
        if (dec[0].verdict == PALLAS_DEC_OK &&
            (job.code != ST_OK || !job.has_result || job.result != enc[1])) begin
          $display("MODEL %s: the job model's VARMUL gives code %h and %s", where, job.code,
                   pallas_enc_text(job.result));
          errors++;
        end
        corners = '{'0, fe_t'(1), PALLAS_Q - fe_t'(1), PALLAS_Q, PALLAS_Q + fe_t'(1), '1};
        foreach (corners[i]) if (k == corners[i]) counts.mul_corners[i] = 1'b1;
        counts.mul++;
      end
      "reduce": begin
        if (words.size() != 3) begin
          $display("MODEL %s: a reduce record has three fields", where);
          return 1;
        end
        wide = pallas_hex(words[1], 128, ok[0]);
        value = fe_t'(pallas_hex(words[2], 64, ok[1]));
        if (ok[1:0] != '1) begin
          $display("MODEL %s: a field of the reduce record does not parse", where);
          return 1;
        end
        if (pallas_reduce_wide(wide) != value) begin
          $display("MODEL %s: x mod q is %h", where, pallas_reduce_wide(wide));
          errors++;
        end
        counts.reduce++;
      end
      default: begin
        $display("MODEL %s: unknown record kind %s", where, words[0]);
        return 1;
      end
    endcase
    counts.records++;
    return errors;
  endfunction

  // Every record of the file; a missing file, a line that does not parse or
  // a record kind or corner that the file lacks counts as an error
  function automatic int unsigned pallas_check_vectors(input string path);
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    int unsigned line_no = 0;
    pallas_file_counts_t counts = '{default: 0};
    pallas_words_t words;
    string line;
    logic ok;
    int fd;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("MODEL cannot open %s", path);
      return 1;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      line_no++;
      if (line.len() > 0 && line[0] == "#") continue;
      words = pallas_split(line, ok);
      if (ok && words.size() == 0) continue;
      if (!ok) begin
        $display("MODEL %s line %0d: fields are not split by single spaces", path, line_no);
        errors++;
        continue;
      end
      errors += pallas_check_record(words, $sformatf("%s line %0d", path, line_no), counts);
    end
    $fclose(fd);

    if (counts.base_consts != '1 || counts.valid == 0 || counts.reduce == 0 ||
        counts.reasons != '1 || counts.mul_corners != '1 || !counts.add_identity ||
        !counts.add_double) begin
      $display("MODEL %s lacks records: %s %b, reasons %b, mul scalars %b, %s %0d %0d, %s %0d %0d",
               path, "constants p q b gx gy", counts.base_consts, counts.reasons,
               counts.mul_corners, "P + (-P) and P + P", counts.add_identity, counts.add_double,
               "valid and reduce", counts.valid, counts.reduce);
      errors++;
    end
    $display("MODEL %0d Pallas records of %s read: %s", counts.records, path,
             $sformatf("%0d const, %0d valid, %0d invalid, %0d add, %0d mul, %0d reduce",
                       counts.consts, counts.valid, counts.invalid, counts.add, counts.mul,
                       counts.reduce));
    return errors;
  endfunction

  // --------------------------------------------------------------------------
  // BATCH job model
  // --------------------------------------------------------------------------
  // A batch descriptor on Pallas of n records
  function automatic bdl_desc_t pallas_batch_desc(input int unsigned n);
    /*verilator no_inline_task*/
    bdl_desc_t desc = '0;
    desc.mode = MODE_BATCH;
    desc.curve = CURVE_PALLAS;
    desc.num_bases = base_idx_t'(n);
    return desc;
  endfunction

  // The job model of BATCH on Pallas against the standalone model and the
  // Booth walk: random sums, sums that cancel, corner scalars, every
  // rejection at the first, a middle and the last index, and the refused
  // shapes
  function automatic int unsigned pallas_check_batch_model();
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    int unsigned n;
    int unsigned at;
    fe_t corner[6] = '{'0, PALLAS_Q - fe_t'(1), PALLAS_Q, PALLAS_Q + fe_t'(1), '1, fe_t'(1)};
    fe_t rejected[6] = '{PALLAS_P, {1'b1, PALLAS_P[254:0] + 255'd1}, {1'b0, {255{1'b1}}},
                          fe_t'(1) << 255, '0, pallas_non_square_enc()};
    bdl_desc_t desc;
    batch_records_t recs = '{default: '0};
    batch_scalars_t c;
    batch_scalars_t enc;
    pallas_points_t base;
    batch_expect_t res;
    pallas_batch_expect_t alone;
    pallas_pt_t pt;

    // Random records, and the same closed by a last record c_n P_n = -S
    for (int round = 0; round < 3; round++) begin
      n = (round == 0) ? 1 : (round == 1) ? 5 : 9;
      for (int unsigned i = 0; i < n; i++) begin
        base[i] = (i == 0) ? pallas_generator() : pallas_rand_point();
        enc[i] = pallas_encode(base[i]);
        c[i] = (i < 6 && round == 2) ? corner[i] : rand_fe();
        recs[i] = '{scalar: c[i], enc: enc[i]};
      end
      res = expect_batch(pallas_batch_desc(n), recs);
      alone = pallas_batch(n, c, enc);
      pt = pallas_batch_walk(n, c, base);
      if (res.code != alone.code || res.result != alone.result || !res.has_result ||
          res.result != pallas_encode(pt) || (res.code == ST_OK) != pt.identity) begin
        $display("MODEL Pallas: BATCH of %0d gives code %h and %h, the walk %h", n, res.code,
                 res.result, pallas_encode(pt));
        errors++;
      end

      // T of the first n - 1 records, then T (q - 1) as the last record
      alone = pallas_batch(n - 1, c, enc);
      recs[n-1] = alone.result == '0 ? '{scalar: PALLAS_Q, enc: enc[n-1]} :
          '{scalar: PALLAS_Q - fe_t'(1), enc: alone.result};
      res = expect_batch(pallas_batch_desc(n), recs);
      if (res.code != ST_OK || !res.has_result || res.result != '0) begin
        $display("MODEL Pallas: BATCH of %0d closed to the identity gives code %h and %h", n,
                 res.code, res.result);
        errors++;
      end
    end

    // c and q - c on one point, all scalars 0, and c = q
    pt = pallas_rand_point();
    c[0] = rand_fe();
    recs[0] = '{scalar: c[0], enc: pallas_encode(pt)};
    recs[1] = '{scalar: PALLAS_Q - pallas_s_reduce(c[0]), enc: pallas_encode(pt)};
    recs[2] = '{scalar: '0, enc: pallas_encode(pallas_rand_point())};
    recs[3] = '{scalar: PALLAS_Q, enc: pallas_encode(pallas_generator())};
    res = expect_batch(pallas_batch_desc(4), recs);
    if (res.code != ST_OK || !res.has_result || res.result != '0) begin
      $display("MODEL Pallas: c P + (q - c) P + 0 Q + q G gives code %h and %h", res.code,
               res.result);
      errors++;
    end

    // Each rejection at the first, a middle and the last index, with a
    // later rejection of another kind that must not count
    pt = pallas_rand_point();
    for (int kind = 0; kind < 6; kind++) begin
      for (int place = 0; place < 3; place++) begin
        n = 7;
        at = (place == 0) ? 0 : (place == 1) ? 3 : n - 1;
        for (int unsigned i = 0; i < n; i++) begin
          recs[i] = '{scalar: rand_fe(), enc: pallas_encode((i % 2 == 0) ? pt : pallas_neg(pt))};
        end
        recs[at].enc = rejected[kind];
        if (at + 1 < n) recs[at+1].enc = rejected[(kind+1)%6];
        res = expect_batch(pallas_batch_desc(n), recs);
        if (res.code != ST_INVALID || res.index != 8'(at) || res.has_result) begin
          $display("MODEL Pallas: rejection %0d at %0d gives code %h index %0d", kind, at,
                   res.code, res.index);
          errors++;
        end
      end
    end

    // Refused shapes
    for (int shape = 0; shape < 4; shape++) begin
      desc = pallas_batch_desc((shape == 0) ? 0 : (shape == 1) ? BATCH_MAX + 1 : 4);
      if (shape == 2) desc.key_sel[0] = '{en: 1'b1, slot: 3'd0, scalar: 3'd0};
      if (shape == 3) desc.result_addr = 64'd8;
      if (expect_batch(desc, recs).code != ST_BAD_DESC) begin
        $display("MODEL Pallas: refused BATCH shape %0d is taken", shape);
        errors++;
      end
    end
    if (curve_refused(8'(CURVE_PALLAS), MODE_BATCH) || !curve_refused(8'd3, MODE_BATCH)) begin
      $display("MODEL Pallas: the curve rule of BATCH is wrong");
      errors++;
    end
    return errors;
  endfunction

  // Records of the vector file where a batch applies: a valid encoding and
  // its negation sum to the identity, a rejected encoding at index 1 gives
  // INVALID there, a mul record is a batch of one and an add record of two
  // points a batch of two with scalars 1 and q + 1
  function automatic int unsigned pallas_check_batch_vectors(input string path);
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    int unsigned checked = 0;
    int unsigned line_no = 0;
    pallas_words_t words;
    batch_records_t recs = '{default: '0};
    batch_expect_t res;
    string line;
    fe_t enc[3];
    fe_t k;
    logic [2:0] ok;
    logic parsed;
    int fd;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("MODEL cannot open %s", path);
      return 1;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      line_no++;
      if (line.len() > 0 && line[0] == "#") continue;
      words = pallas_split(line, parsed);
      if (!parsed || words.size() < 3) continue;
      ok = '1;
      res = '{code: ST_NONE, has_result: 1'b0, result: '0, index: '0};
      if (words[0] == "valid") begin
        enc[0] = pallas_hex_enc(words[1], ok[0]);
        recs[0] = '{scalar: fe_t'(1), enc: enc[0]};
        recs[1] = '{scalar: PALLAS_Q + fe_t'(1), enc: enc[0] ^ (fe_t'(1) << 255)};
        res = expect_batch(pallas_batch_desc(2), recs);
        if (ok[0] && (res.code != ST_OK || res.result != '0 || !res.has_result)) begin
          $display("MODEL %s line %0d: P - P in a batch gives code %h", path, line_no, res.code);
          errors++;
        end
        checked++;
      end else if (words[0] == "invalid") begin
        enc[0] = pallas_hex_enc(words[1], ok[0]);
        recs[0] = '{scalar: rand_fe(), enc: pallas_encode(pallas_generator())};
        recs[1] = '{scalar: rand_fe(), enc: enc[0]};
        recs[2] = '{scalar: rand_fe(), enc: '0};
        res = expect_batch(pallas_batch_desc(3), recs);
        if (ok[0] && (res.code != ST_INVALID || res.index != 8'd1 || res.has_result)) begin
          $display("MODEL %s line %0d: a rejected base gives code %h index %0d", path, line_no,
                   res.code, res.index);
          errors++;
        end
        checked++;
      end else if (words[0] == "mul" && words.size() == 4) begin
        k = fe_t'(pallas_hex(words[1], 64, ok[0]));
        enc[0] = pallas_hex_enc(words[2], ok[1]);
        enc[1] = pallas_hex_enc(words[3], ok[2]);
        if (ok == '1 && pallas_decode(enc[0]).verdict == PALLAS_DEC_OK) begin
          recs[0] = '{scalar: k, enc: enc[0]};
          res = expect_batch(pallas_batch_desc(1), recs);
          if (res.result != enc[1] || !res.has_result ||
              res.code != ((enc[1] == '0) ? ST_OK : ST_MISMATCH)) begin
            $display("MODEL %s line %0d: a batch of one gives code %h and %h", path, line_no,
                     res.code, res.result);
            errors++;
          end
          checked++;
        end
      end else if (words[0] == "add" && words.size() == 4) begin
        for (int i = 0; i < 3; i++) enc[i] = pallas_hex_enc(words[1+i], ok[i]);
        if (ok == '1 && pallas_decode(enc[0]).verdict == PALLAS_DEC_OK &&
            pallas_decode(enc[1]).verdict == PALLAS_DEC_OK) begin
          recs[0] = '{scalar: fe_t'(1), enc: enc[0]};
          recs[1] = '{scalar: fe_t'(1) + PALLAS_Q, enc: enc[1]};
          res = expect_batch(pallas_batch_desc(2), recs);
          if (res.result != enc[2] || !res.has_result ||
              res.code != ((enc[2] == '0) ? ST_OK : ST_MISMATCH)) begin
            $display("MODEL %s line %0d: a batch of two gives code %h and %h", path, line_no,
                     res.code, res.result);
            errors++;
          end
          checked++;
        end
      end
      if (ok != '1) begin
        $display("MODEL %s line %0d: a field does not parse", path, line_no);
        errors++;
      end
    end
    $fclose(fd);
    if (checked == 0) begin
      $display("MODEL %s holds no record that a batch applies to", path);
      errors++;
    end
    $display("MODEL %0d Pallas records of %s checked as batches", checked, path);
    return errors;
  endfunction

  // --------------------------------------------------------------------------
  // Self-check
  // --------------------------------------------------------------------------
  // Stops the run before a test trusts a wrong constant
  task automatic check_pallas_constants();
    /*verilator no_inline_task*/
    int unsigned errors = pallas_check_constants();
    if (errors != 0) $fatal(1, "MODEL Pallas constant check failed with %0d errors", errors);
    $display("MODEL Pallas constants checked");
  endtask

  task automatic check_pallas();
    /*verilator no_inline_task*/
    int unsigned errors;
    string path = "dv/tests/cases/pallas_vectors.txt";
    check_pallas_constants();
    errors = pallas_check_entries();
    if (errors != 0) $fatal(1, "MODEL Pallas table entry check failed with %0d errors", errors);
    $display("MODEL Pallas comb, VARMUL and BATCH entries checked");
    errors = pallas_check_recoding();
    if (errors != 0) $fatal(1, "MODEL Pallas recoding check failed with %0d errors", errors);
    $display("MODEL Pallas recodings checked");
    errors = pallas_check_encoding() + pallas_check_jobs() + pallas_check_job_model();
    if (errors != 0) begin
      $fatal(1, "MODEL Pallas encoding and job check failed with %0d errors", errors);
    end
    $display("MODEL Pallas encodings and jobs checked");
    errors = pallas_check_batch_model();
    if (errors != 0) $fatal(1, "MODEL Pallas BATCH check failed with %0d errors", errors);
    $display("MODEL Pallas BATCH job model checked");
    void'($value$plusargs("pallas_vectors=%s", path));
    errors = pallas_check_vectors(path) + pallas_check_batch_vectors(path);
    if (errors != 0) $fatal(1, "MODEL Pallas vector check failed with %0d errors", errors);
    $display("MODEL Pallas vectors checked");
  endtask

endpackage
