// ============================================================================
// tb_blind_stats.sv : key dependence of blinded table addresses
// ============================================================================

module tb_blind_stats;
  import bdl_pkg::*;
  import bdl_ref_pkg::*;
  import bdl_ref_pallas_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int unsigned BLINDINGS = 10000;
  localparam int unsigned KEYS      = 4;
  localparam real         BOUND     = 5.0;

  // Comb lookup buckets: five index bits and the sign of each table and column
  localparam int unsigned LOOKUP_BUCKETS = MASK_W + 1;
  localparam int unsigned COMB_BUCKETS   = PALLAS_COMB_COLS * COMB_TABLES * LOOKUP_BUCKETS;
  localparam int unsigned DIGIT_VALUES = 2 * PALLAS_VAR_ENTRIES;
  localparam int unsigned DIGIT_BUCKETS  = PALLAS_VAR_WINDOWS * DIGIT_VALUES;

  typedef enum int {
    KIND_ED25519,
    KIND_JUBJUB,
    KIND_PALLAS,
    KIND_PALLAS_128
  } kind_e;

  // Largest difference between two keys over a set of buckets
  typedef struct {
    real         score;
    int unsigned bucket;
    int unsigned key_a;
    int unsigned key_b;
    real         freq_a;
    real         freq_b;
  } worst_t;

  // --------------------------------------------------------------------------
  // Generator and histograms
  // --------------------------------------------------------------------------
  logic [63:0] state;
  int unsigned comb_count [KEYS][COMB_BUCKETS];
  int unsigned digit_count[KEYS][DIGIT_BUCKETS];
  int unsigned top_count  [KEYS][2];
  fe_t         keys       [KEYS];

  // SplitMix64, so every simulator draws the same blindings
  function automatic logic [63:0] next64();
    logic [63:0] z;
    state = state + 64'h9e3779b97f4a7c15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hbf58476d1ce4e5b9;
    z = (z ^ (z >> 27)) * 64'h94d049bb133111eb;
    return z ^ (z >> 31);
  endfunction

  function automatic wide_t next_wide();
    wide_t value;
    for (int i = 0; i < 8; i++) value[64*i+:64] = next64();
    return value;
  endfunction

  function automatic void clear_counts();
    for (int unsigned a = 0; a < KEYS; a++) begin
      top_count[a] = '{0, 0};
      for (int unsigned bucket = 0; bucket < COMB_BUCKETS; bucket++) comb_count[a][bucket] = 0;
      for (int unsigned bucket = 0; bucket < DIGIT_BUCKETS; bucket++) digit_count[a][bucket] = 0;
    end
  endfunction

  function automatic void count_lookup(input int unsigned a, input int unsigned t,
                                       input int unsigned j, input comb_lookup_t lookup);
    int unsigned base = LOOKUP_BUCKETS * (COMB_TABLES * j + t);
    for (int unsigned i = 0; i < MASK_W; i++) if (lookup.index[i]) comb_count[a][base+i]++;
    if (lookup.neg) comb_count[a][base+MASK_W]++;
  endfunction

  function automatic void count_digit(input int unsigned a, input int unsigned j,
                                      input int unsigned values, input int value);
    digit_count[a][values*j+(value+int'(values)-1)/2]++;
  endfunction

  // --------------------------------------------------------------------------
  // One blinding of key a
  // --------------------------------------------------------------------------
  function automatic void blind_edwards(input curve_e c, input int unsigned a,
                                        input int unsigned top_bit);
    rho_t rho = rho_t'(next_wide());
    scalar_t s = blind(c, keys[a], rho);
    int unsigned cols = comb_columns(c);
    var_digit_t digit;
    for (int unsigned i = 0; i < 2; i++) if (s[top_bit+i]) top_count[a][i]++;
    for (int unsigned j = 0; j < cols; j++) begin
      for (int unsigned t = 0; t < COMB_TABLES; t++) begin
        count_lookup(a, t, j, comb_lookup(c, s, t, j, '0));
      end
    end
    for (int unsigned j = 0; j < var_window_count(c); j++) begin
      digit = var_digit(c, s, j, '0);
      count_digit(a, j, 2 * VAR_ENTRIES, int'($signed(digit.digit)));
    end
  endfunction

  function automatic void blind_pallas(input int unsigned a, input int unsigned width);
    pallas_rho_t rho = pallas_rho_t'(next_wide());
    pallas_scalar_t s = pallas_blind(keys[a], rho, width);
    int unsigned cols = pallas_comb_cols(width);
    pallas_scalar_t b = pallas_comb_recode(s, cols);
    pallas_var_digit_t digit;
    for (int unsigned i = 0; i < 2; i++) if (s[PALLAS_Q_BITS-2+i]) top_count[a][i]++;
    for (int unsigned j = 0; j < cols; j++) begin
      for (int unsigned t = 0; t < COMB_TABLES; t++) begin
        count_lookup(a, t, j, pallas_comb_lookup_digits(b, t, j, cols, '0));
      end
    end
    b = pallas_var_recode(s);
    for (int unsigned j = 0; j < PALLAS_VAR_WINDOWS; j++) begin
      digit = pallas_var_digit_of(b, j, '0);
      count_digit(a, j, DIGIT_VALUES, int'($signed(digit.digit)));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Comparison
  // --------------------------------------------------------------------------
  // Difference of two frequencies in standard deviations of the difference
  // under a common frequency, the pooled one
  function automatic real difference_score(input int unsigned count_a, input int unsigned count_b);
    real pooled = real'(count_a + count_b) / real'(2 * BLINDINGS);
    real diff = real'(count_a) / real'(BLINDINGS) - real'(count_b) / real'(BLINDINGS);
    if (count_a == count_b) return 0.0;
    if (diff < 0.0) diff = -diff;
    return diff / $sqrt(2.0 * pooled * (1.0 - pooled) / real'(BLINDINGS));
  endfunction

  function automatic worst_t worst_of(input logic digits, input int unsigned buckets);
    worst_t worst = '{score: -1.0, bucket: 0, key_a: 0, key_b: 0, freq_a: 0.0, freq_b: 0.0};
    int unsigned count_a;
    int unsigned count_b;
    real score;
    for (int unsigned a = 0; a < KEYS; a++) begin
      for (int unsigned b = a + 1; b < KEYS; b++) begin
        for (int unsigned bucket = 0; bucket < buckets; bucket++) begin
          count_a = digits ? digit_count[a][bucket] : comb_count[a][bucket];
          count_b = digits ? digit_count[b][bucket] : comb_count[b][bucket];
          score = difference_score(count_a, count_b);
          if (score > worst.score) begin
            worst = '{score: score, bucket: bucket, key_a: a, key_b: b,
                      freq_a: 100.0 * real'(count_a) / real'(BLINDINGS),
                      freq_b: 100.0 * real'(count_b) / real'(BLINDINGS)};
          end
        end
      end
    end
    return worst;
  endfunction

  function automatic string comb_bucket_name(input int unsigned bucket);
    int unsigned i = bucket % LOOKUP_BUCKETS;
    int unsigned t = (bucket / LOOKUP_BUCKETS) % COMB_TABLES;
    int unsigned j = bucket / (LOOKUP_BUCKETS * COMB_TABLES);
    if (i == MASK_W) return $sformatf("sign of table %0d column %0d", t, j);
    return $sformatf("index bit %0d of table %0d column %0d", i, t, j);
  endfunction

  function automatic string digit_bucket_name(input int unsigned bucket, input int unsigned values);
    return $sformatf("digit %0d of window %0d", 2 * int'(bucket % values) - int'(values) + 1,
                     bucket / values);
  endfunction

  function automatic string key_name(input int unsigned a, input int unsigned top_bit);
    unique case (a)
      0: return "k = 1";
      1: return $sformatf("k = 2^%0d", top_bit);
      2: return $sformatf("k = 2^%0d + 1", top_bit);
      default: return "random k";
    endcase
  endfunction

  function automatic string worst_text(input worst_t worst, input string bucket,
                                       input int unsigned top_bit);
    return $sformatf("%0.2f sd at %s, %s %0.2f %% against %s %0.2f %%", worst.score, bucket,
                     key_name(worst.key_a, top_bit), worst.freq_a, key_name(worst.key_b, top_bit),
                     worst.freq_b);
  endfunction

  // --------------------------------------------------------------------------
  // One curve: keys 1, 2^(bits - 2), 2^(bits - 2) + 1 and a random key
  // --------------------------------------------------------------------------
  task automatic run_curve(input string name, input kind_e kind, output worst_t comb_worst,
                           output worst_t digit_worst);
    int unsigned bits = (kind == KIND_ED25519) ? bit_length(order_l(CURVE_ED25519)) :
        (kind == KIND_JUBJUB) ? bit_length(order_l(CURVE_JUBJUB)) : PALLAS_Q_BITS;
    fe_t order = (kind == KIND_ED25519) ? order_l(CURVE_ED25519) :
        (kind == KIND_JUBJUB) ? order_l(CURVE_JUBJUB) : PALLAS_Q;
    int unsigned top_bit = bits - 2;
    int unsigned cols;
    int unsigned digit_values;
    int unsigned windows;
    string line;

    unique case (kind)
      KIND_ED25519, KIND_JUBJUB: begin
        cols = comb_columns((kind == KIND_ED25519) ? CURVE_ED25519 : CURVE_JUBJUB);
        windows = var_window_count((kind == KIND_ED25519) ? CURVE_ED25519 : CURVE_JUBJUB);
        digit_values = 2 * VAR_ENTRIES;
      end
      KIND_PALLAS: begin
        cols = PALLAS_COMB_COLS;
        windows = PALLAS_VAR_WINDOWS;
        digit_values = DIGIT_VALUES;
      end
      default: begin
        cols = pallas_comb_cols(128);
        windows = PALLAS_VAR_WINDOWS;
        digit_values = DIGIT_VALUES;
      end
    endcase

    keys[0] = fe_t'(1);
    keys[1] = fe_t'(1) << top_bit;
    keys[2] = keys[1] + fe_t'(1);
    keys[3] = mod_reduce(next_wide(), order);
    clear_counts();
    for (int unsigned a = 0; a < KEYS; a++) begin
      for (int unsigned n = 0; n < BLINDINGS; n++) begin
        unique case (kind)
          KIND_ED25519: blind_edwards(CURVE_ED25519, a, top_bit);
          KIND_JUBJUB:  blind_edwards(CURVE_JUBJUB, a, top_bit);
          KIND_PALLAS:  blind_pallas(a, PALLAS_BLIND_W);
          default:      blind_pallas(a, 128);
        endcase
      end
    end

    for (int unsigned i = 0; i < 2; i++) begin
      line = $sformatf("STATS %s: bit %0d of k' set for", name, top_bit + i);
      for (int unsigned a = 0; a < KEYS; a++) begin
        line = {line, $sformatf(" %s %0.2f %%", key_name(a, top_bit),
                                100.0 * real'(top_count[a][i]) / real'(BLINDINGS))};
        if (a + 1 < KEYS) line = {line, ","};
      end
      $display("%s", line);
    end
    comb_worst = worst_of(1'b0, LOOKUP_BUCKETS * COMB_TABLES * cols);
    $display("STATS %s: worst comb lookup difference %s", name,
             worst_text(comb_worst, comb_bucket_name(comb_worst.bucket), top_bit));
    digit_worst = worst_of(1'b1, windows * digit_values);
    if (windows != 0) begin
      $display("STATS %s: worst VARMUL digit difference %s", name,
               worst_text(digit_worst, digit_bucket_name(digit_worst.bucket, digit_values),
                          top_bit));
    end
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  initial begin
    automatic worst_t comb_worst;
    automatic worst_t digit_worst;
    automatic int unsigned errors = 0;
    automatic logic [63:0] seed = 64'h0000_0000_0000_dc28;
    void'($value$plusargs("stats_seed=%h", seed));
    state = seed;
    $display("STATS %0d blindings a key, bound %0.1f sd, seed %h", BLINDINGS, BOUND, seed);

    // Ed25519 keeps its bias (a stated limit), so it is printed only
    run_curve("Ed25519", KIND_ED25519, comb_worst, digit_worst);

    run_curve("Jubjub", KIND_JUBJUB, comb_worst, digit_worst);
    if (comb_worst.score > BOUND || digit_worst.score > BOUND) begin
      $display("STATS Jubjub: the recodings follow the key");
      errors++;
    end

    run_curve("Pallas", KIND_PALLAS, comb_worst, digit_worst);
    if (comb_worst.score > BOUND || digit_worst.score > BOUND) begin
      $display("STATS Pallas: the recodings follow the key");
      errors++;
    end

    // A 128-bit rho on Pallas must show the bias of DR28 in both recodings,
    // or the check is blind
    run_curve("Pallas, 128-bit rho", KIND_PALLAS_128, comb_worst, digit_worst);
    if (comb_worst.score <= BOUND || digit_worst.score <= BOUND) begin
      $display("STATS Pallas: the bias of a 128-bit rho stays below the bound");
      errors++;
    end

    if (errors != 0) $fatal(1, "STATS blinding statistics failed with %0d errors", errors);
    $display("PASS tb_blind_stats");
    $finish;
  end

endmodule
