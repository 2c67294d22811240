// ============================================================================
// tb_scalar.sv : scalar unit testbench
// ============================================================================

module tb_scalar;
  import bdl_pkg::*;

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  localparam int unsigned RandomBlinds = 120;
  localparam int unsigned BackToBack = 12;
  localparam int unsigned ClearCases = 8;
  localparam int unsigned FaultCases = 12;
  localparam int unsigned Watchdog = 2000000;
  localparam int unsigned OrderWindows = 64;
  localparam int unsigned WideW = 2 * SCALAR_W;
  localparam int unsigned LastWordLow = WORD_W * ((SCALAR_W - 1) / WORD_W);

  typedef logic [WideW-1:0] wide_t;
  typedef logic signed [WideW-1:0] signed_wide_t;

  // Curve figures of the hardening contract, written out here rather than
  // taken from the package functions, which are checked against them
  typedef struct {
    fe_t         order;
    int unsigned blind_w;
    int unsigned order_bits;
    int unsigned cols;
    int unsigned windows;
  } geometry_t;

  function automatic geometry_t geometry(input curve_e curve);
    geometry_t g;
    unique case (curve)
      CURVE_ED25519: begin
        g.order      = 256'h1000000000000000_0000000000000000_14def9dea2f79cd6_5812631a5cf5d3ed;
        g.blind_w    = 128;
        g.order_bits = 253;
        g.cols       = 16;
        g.windows    = 96;
      end
      CURVE_JUBJUB: begin
        g.order      = 256'h0e7db4ea6533afa9_06673b0101343b00_a6682093ccc81082_d0970e5ed6f72cb7;
        g.blind_w    = 64;
        g.order_bits = 252;
        g.cols       = 14;
        g.windows    = 80;
      end
      default: begin
        g.order      = 256'h4000000000000000_0000000000000000_224698fc0994a8dd_8c46eb2100000001;
        g.blind_w    = 160;
        g.order_bits = 255;
        g.cols       = 18;
        g.windows    = 104;
      end
    endcase
    return g;
  endfunction

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic clear_i = 1'b0;
  curve_e curve_i = CURVE_ED25519;
  logic we_i = 1'b0;
  logic [2:0] wr_idx_i = '0;
  fe_t wr_data_i = '0;
  rho_t [MAX_BASES-1:0] rho_i = '0;
  logic blind_i = 1'b0;
  logic [2:0] blind_idx_i = '0;
  logic blind_busy_o;
  logic mask_load_i = 1'b0;
  table_mask_t [MAX_BASES-1:0] masks_i = '0;
  logic mask_check_i = 1'b1;
  logic var_mask_load_i = 1'b0;
  logic [VAR_MASK_W-1:0] var_mask_i = '0;
  logic [MAX_BASES-1:0] mask_bad_o;
  logic var_mask_bad_o;
  logic [2:0] comb_base_i = '0;
  logic [1:0] comb_table_i = '0;
  logic [COL_W-1:0] comb_column_i = '0;
  logic [MASK_W-1:0] comb_pos_o;
  logic comb_neg_o;
  logic [WINDOW_W-1:0] dig_idx_i = '0;
  logic dig_order_i = 1'b0;
  logic dig_sign_o;
  logic [3:0] dig_abs_o;

  bdl_scalar dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .curve_i        (curve_i),
      .we_i           (we_i),
      .wr_idx_i       (wr_idx_i),
      .wr_data_i      (wr_data_i),
      .rho_i          (rho_i),
      .blind_i        (blind_i),
      .blind_idx_i    (blind_idx_i),
      .blind_busy_o   (blind_busy_o),
      .mask_load_i    (mask_load_i),
      .masks_i        (masks_i),
      .mask_check_i   (mask_check_i),
      .var_mask_load_i(var_mask_load_i),
      .var_mask_i     (var_mask_i),
      .mask_bad_o     (mask_bad_o),
      .var_mask_bad_o (var_mask_bad_o),
      .comb_base_i    (comb_base_i),
      .comb_table_i   (comb_table_i),
      .comb_column_i  (comb_column_i),
      .comb_pos_o     (comb_pos_o),
      .comb_neg_o     (comb_neg_o),
      .dig_idx_i      (dig_idx_i),
      .dig_order_i    (dig_order_i),
      .dig_sign_o     (dig_sign_o),
      .dig_abs_o      (dig_abs_o)
  );

  always #100 clk_i = ~clk_i;

  // Reset falls after time 0, so the flops take it before the first edge
  initial #1 rst_ni = 1'b0;

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned checks = 0;
  scalar_t model_reg[MAX_BASES];
  table_mask_t model_masks[MAX_BASES];
  logic [VAR_MASK_W-1:0] model_var_mask = '0;

  function automatic void error(input string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
  endfunction

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) begin
      error(msg);
    end
  endfunction

  function automatic fe_t order(input curve_e curve);
    return geometry(curve).order;
  endfunction

  function automatic wide_t power2(input int unsigned exponent);
    return wide_t'(1) << exponent;
  endfunction

  // rho reduced to its width, with its parity opposite to that of k, so that
  // k + rho * l is odd
  function automatic wide_t effective_rho(input rho_t rho, input scalar_t k, input curve_e curve);
    wide_t value;
    value = wide_t'(rho) % power2(geometry(curve).blind_w);
    return value - value % 2 + (1 - wide_t'(k) % 2);
  endfunction

  function automatic wide_t blinded(input scalar_t k, input rho_t rho, input curve_e curve);
    return wide_t'(k) + effective_rho(rho, k, curve) * wide_t'(order(curve));
  endfunction

  // b = (s + 2^n - 1) / 2 for odd s below 2^n
  function automatic wide_t signed_bits(input scalar_t s, input int unsigned n);
    return (wide_t'(s) + power2(n) - 1) / 2;
  endfunction

  function automatic bit bit_of(input wide_t value, input int unsigned position);
    return 1'((value / power2(position)) % 2);
  endfunction

  function automatic int unsigned field_of(input wide_t value, input int unsigned position,
                                           input int unsigned width);
    return int'((value / power2(position)) % power2(width));
  endfunction

  // Signed radix-16 digits of l by plain integer arithmetic
  function automatic void order_digits(input fe_t value, output int digit[OrderWindows]);
    signed_wide_t rest;
    int nibble;
    rest = signed_wide_t'(value);
    for (int unsigned i = 0; i < OrderWindows; i++) begin
      nibble = int'(rest % 16);
      digit[i] = (nibble >= 8) ? nibble - 16 : nibble;
      rest = (rest - signed_wide_t'(digit[i])) / 16;
    end
    if (rest != 0) begin
      error("model recoding of l left a remainder");
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus helpers
  // --------------------------------------------------------------------------
  function automatic table_mask_t good_mask();
    table_mask_t mask;
    for (int unsigned t = 0; t < COMB_TABLES; t++) begin
      mask.mask[t]   = MASK_W'($urandom());
      mask.parity[t] = ^mask.mask[t];
    end
    return mask;
  endfunction

  function automatic rho_t random_rho();
    rho_t value;
    for (int unsigned i = 0; i < BLIND_MAX / 32; i++) begin
      value[i*32+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic fe_t random_below(input fe_t limit);
    fe_t value;
    int unsigned bits;
    bits = bit_length(limit);
    do begin
      for (int unsigned i = 0; i < FE_W / 32; i++) begin
        value[i*32+:32] = $urandom();
      end
      value = value % (fe_t'(1) << bits);
    end while (value >= limit);
    return value;
  endfunction

  function automatic int unsigned other_index(input int unsigned avoid);
    return (avoid + 1 + $urandom_range(MAX_BASES - 2)) % MAX_BASES;
  endfunction

  task automatic write_reg(input int unsigned idx, input fe_t value);
    we_i           = 1'b1;
    wr_idx_i       = 3'(idx);
    wr_data_i      = value;
    model_reg[idx] = scalar_t'(value);
    @(negedge clk_i);
    we_i      = 1'b0;
    wr_data_i = '0;
  endtask

  task automatic load_masks(input table_mask_t mask[MAX_BASES]);
    mask_load_i = 1'b1;
    for (int unsigned b = 0; b < MAX_BASES; b++) begin
      masks_i[b]     = mask[b];
      model_masks[b] = mask[b];
    end
    @(negedge clk_i);
    mask_load_i = 1'b0;
    masks_i     = '0;
  endtask

  task automatic load_good_masks();
    table_mask_t mask[MAX_BASES];
    for (int unsigned b = 0; b < MAX_BASES; b++) begin
      mask[b] = ($urandom_range(7) == 0) ? '0 : good_mask();
    end
    load_masks(mask);
  endtask

  task automatic load_var_mask(input logic [VAR_MASK_W-1:0] mask);
    var_mask_load_i = 1'b1;
    var_mask_i      = mask;
    model_var_mask  = mask;
    @(negedge clk_i);
    var_mask_load_i = 1'b0;
    var_mask_i      = '0;
  endtask

  task automatic do_clear();
    clear_i = 1'b1;
    @(negedge clk_i);
    clear_i = 1'b0;
    for (int unsigned b = 0; b < MAX_BASES; b++) begin
      model_reg[b]   = '0;
      model_masks[b] = '0;
    end
    model_var_mask = '0;
  endtask

  // --------------------------------------------------------------------------
  // Checks of the combinational reads
  // --------------------------------------------------------------------------
  // Every lookup of one base; the sweep stays within the idle unit, so it may
  // run past clock edges.
  task automatic check_comb(input int unsigned base, input curve_e curve, input string what);
    geometry_t g;
    int unsigned n;
    int unsigned position;
    scalar_t s;
    wide_t b;
    wide_t b_dut;
    logic [MASK_W-1:0] entry;
    logic [MASK_W-1:0] mask;
    logic sign;
    logic [5:0] teeth;
    g = geometry(curve);
    n = 24 * g.cols;
    check(g.cols <= 2 ** COL_W, $sformatf(
          "%s comb: a column index of %0d bits does not reach column %0d", what, COL_W,
          g.cols - 1));
    s = model_reg[base];
    b = signed_bits(s, n);
    b_dut = '0;
    curve_i = curve;
    comb_base_i = 3'(base);
    for (int unsigned t = 0; t < COMB_TABLES; t++) begin
      for (int unsigned j = 0; j < g.cols; j++) begin
        comb_table_i  = 2'(t);
        comb_column_i = COL_W'(j);
        #1;
        for (int unsigned i = 0; i < COMB_TEETH; i++) begin
          teeth[i] = bit_of(b, 4 * g.cols * i + g.cols * t + j);
        end
        sign  = teeth[5];
        entry = sign ? teeth[4:0] : ~teeth[4:0];
        mask  = model_masks[base].mask[t];
        check(comb_neg_o === !sign && comb_pos_o === (entry ^ mask), $sformatf(
              "%s comb base %0d table %0d column %0d: pos %b neg %b, expected pos %b neg %b",
              what,
              base,
              t,
              j,
              comb_pos_o,
              comb_neg_o,
              entry ^ mask,
              !sign
              ));
        // Rebuild b from the outputs alone
        entry = comb_pos_o ^ mask;
        sign  = !comb_neg_o;
        for (int unsigned i = 0; i < COMB_TEETH; i++) begin
          position = 4 * g.cols * i + g.cols * t + j;
          if ((i == 5) ? sign : (sign ? entry[i] : !entry[i])) begin
            b_dut = b_dut + power2(position);
          end
        end
      end
    end
    check(2 * b_dut - (power2(n) - 1) == wide_t'(s), $sformatf(
          "%s comb of base %0d does not sum to the scalar", what, base));
  endtask

  // Every window digit of register 0
  task automatic check_windows(input curve_e curve, input string what);
    geometry_t g;
    scalar_t s;
    wide_t b;
    int unsigned nibble;
    logic [2:0] entry;
    logic sign;
    signed_wide_t sum;
    signed_wide_t digit;
    g = geometry(curve);
    s = model_reg[0];
    b = signed_bits(s, 4 * g.windows);
    sum = '0;
    curve_i = curve;
    dig_order_i = 1'b0;
    for (int unsigned j = 0; j < g.windows; j++) begin
      dig_idx_i = WINDOW_W'(j);
      #1;
      nibble = field_of(b, 4 * j, 4);
      sign   = (nibble < 8);
      entry  = sign ? 3'(7 - nibble) : 3'(nibble - 8);
      check(dig_sign_o === sign && dig_abs_o === {1'b0, entry ^ model_var_mask}, $sformatf(
            "%s window %0d: sign %b abs %0d, expected sign %b abs %0d",
            what,
            j,
            dig_sign_o,
            dig_abs_o,
            sign,
            entry ^ model_var_mask
            ));
      // Digit 2 * nibble - 15 rebuilt from the outputs
      entry = dig_abs_o[2:0] ^ model_var_mask;
      digit = signed_wide_t'(2 * int'(entry) + 1);
      sum   = sum + (dig_sign_o ? -digit : digit) * signed_wide_t'(power2(4 * j));
    end
    check(sum == signed_wide_t'(s), $sformatf("%s windows do not sum to the scalar", what));
  endtask

  task automatic check_order_digits(input curve_e curve);
    int digit[OrderWindows];
    int got;
    signed_wide_t sum;
    order_digits(order(curve), digit);
    sum = '0;
    curve_i = curve;
    dig_order_i = 1'b1;
    for (int unsigned i = 0; i < OrderWindows; i++) begin
      dig_idx_i = WINDOW_W'(i);
      #1;
      got = dig_sign_o ? -int'(dig_abs_o) : int'(dig_abs_o);
      check(got == digit[i] && !(dig_sign_o && dig_abs_o == 0), $sformatf(
            "digit %0d of l on curve %0d = %0d, expected %0d", i, curve, got, digit[i]));
      sum = sum + signed_wide_t'(got) * signed_wide_t'(power2(4 * i));
    end
    check(sum == signed_wide_t'(order(curve)), "digits of l do not sum to l");
    dig_order_i = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Blinding
  // --------------------------------------------------------------------------
  // Starts in the pulse cycle and returns in the cycle k' is due, so that the
  // next pulse may follow at once. Other registers may be written meanwhile.
  task automatic blind_run(input int unsigned idx, input curve_e curve, input rho_t rho,
                           input bit side_writes);
    wide_t expected;
    scalar_t got;
    int unsigned other;
    fe_t value;
    expected = blinded(model_reg[idx], rho, curve);
    check(expected % 2 == 1, "model k' is even");
    check(expected < power2(geometry(curve).order_bits + geometry(curve).blind_w),
          "model k' exceeds the blinded bits");
    check(expected < power2(24 * geometry(curve).cols), "model k' exceeds the comb bits");
    check(expected < power2(4 * geometry(curve).windows),
          "model k' exceeds the window bits");
    for (int unsigned b = 0; b < MAX_BASES; b++) begin
      rho_i[b] = (b == idx) ? rho : random_rho();
    end
    curve_i     = curve;
    blind_i     = 1'b1;
    blind_idx_i = 3'(idx);
    @(negedge clk_i);
    blind_i     = 1'b0;
    blind_idx_i = 3'(other_index(idx));
    for (int unsigned cycle = 1; cycle <= BLIND_LAT; cycle++) begin
      check(blind_busy_o === (cycle < BLIND_LAT), $sformatf(
            "busy = %b at cycle %0d of blinding", blind_busy_o, cycle));
      if (cycle == BLIND_LAT - 1 && expected / power2(LastWordLow) != 0) begin
        got = dut.scalar_q[idx];
        check(wide_t'(got) != expected, "k' complete before BLIND_LAT");
      end
      if (cycle == BLIND_LAT) begin
        break;
      end
      if (side_writes && $urandom_range(3) == 0) begin
        other = other_index(idx);
        value = random_below(order(curve));
        we_i = 1'b1;
        wr_idx_i = 3'(other);
        wr_data_i = value;
        model_reg[other] = scalar_t'(value);
      end
      @(negedge clk_i);
      we_i = 1'b0;
      wr_data_i = '0;
    end
    got = dut.scalar_q[idx];
    check(wide_t'(got) == expected, $sformatf(
          "k' of register %0d on curve %0d = %h, expected %h", idx, curve, got, expected));
    model_reg[idx] = scalar_t'(expected);
  endtask

  // Register contents
  task automatic check_registers(input string what);
    scalar_t got;
    for (int unsigned b = 0; b < MAX_BASES; b++) begin
      got = dut.scalar_q[b];
      check(got === model_reg[b], $sformatf(
            "%s register %0d = %h, expected %h", what, b, got, model_reg[b]));
    end
  endtask

  task automatic blind_case(input int unsigned idx, input curve_e curve, input fe_t k,
                            input rho_t rho, input string what);
    write_reg(idx, k);
    blind_run(idx, curve, rho, 1'b1);
    check_registers(what);
    check_mask_flags('0, 1'b0, what);
    check_comb(idx, curve, what);
    if (idx == 0) begin
      check_windows(curve, what);
    end
    @(negedge clk_i);
  endtask

  // --------------------------------------------------------------------------
  // Mask faults
  // --------------------------------------------------------------------------
  task automatic check_mask_flags(input logic [MAX_BASES-1:0] bases, input bit var_bad,
                                  input string what);
    check(mask_bad_o === bases && var_mask_bad_o === var_bad, $sformatf(
          "%s: mask_bad %b var_mask_bad %b, expected %b %b",
          what,
          mask_bad_o,
          var_mask_bad_o,
          bases,
          var_bad
          ));
  endtask

  // Good copies with one flipped mask or parity bit in the bases of bad
  task automatic bad_masks(output table_mask_t mask[MAX_BASES], output logic [MAX_BASES-1:0] bad);
    int unsigned t;
    int unsigned position;
    bad = MAX_BASES'($urandom());
    if (bad == '0) begin
      bad[$urandom_range(MAX_BASES-1)] = 1'b1;
    end
    for (int unsigned b = 0; b < MAX_BASES; b++) begin
      mask[b] = good_mask();
      if (bad[b]) begin
        t = $urandom_range(COMB_TABLES - 1);
        if ($urandom_range(1) == 0) begin
          mask[b].parity[t] = !mask[b].parity[t];
        end else begin
          position = $urandom_range(MASK_W - 1);
          mask[b].mask[t][position] = !mask[b].mask[t][position];
        end
      end
    end
  endtask

  task automatic mask_fault_case();
    table_mask_t mask[MAX_BASES];
    logic [MAX_BASES-1:0] bad;
    logic [MAX_BASES-1:0] later;
    bad_masks(mask, bad);
    load_masks(mask);
    check_mask_flags('0, 1'b0, "cycle after a bad mask load");
    @(negedge clk_i);
    check_mask_flags(bad, 1'b0, "second cycle after a bad mask load");

    // Sticky over good loads, and more bases can join
    load_good_masks();
    check_mask_flags(bad, 1'b0, "good load after a bad one");
    later = bad | (MAX_BASES'(1) << $urandom_range(MAX_BASES - 1));
    for (int unsigned b = 0; b < MAX_BASES; b++) begin
      mask[b] = good_mask();
      if (later[b] && !bad[b]) begin
        mask[b].mask   = '0;
        mask[b].parity = 4'b0001;
      end
    end
    load_masks(mask);
    @(negedge clk_i);
    check_mask_flags(later, 1'b0, "second bad load");
    repeat ($urandom_range(4)) @(negedge clk_i);
    check_mask_flags(later, 1'b0, "held fault");

    do_clear();
    check_mask_flags('0, 1'b0, "after clear");
    repeat (3) @(negedge clk_i);
    check_mask_flags('0, 1'b0, "zero copies after clear");
  endtask

  // Bad copies loaded with the check off, as by a start that fails, raise
  // no fault until the check is on, and the clear wipes them unchecked
  task automatic unchecked_case();
    table_mask_t mask[MAX_BASES];
    logic [MAX_BASES-1:0] bad;
    bad_masks(mask, bad);
    mask_check_i = 1'b0;
    load_masks(mask);
    repeat ($urandom_range(0, 5)) @(negedge clk_i);
    check_mask_flags('0, 1'b0, "bad copies without the check");
    if ($urandom_range(1) == 0) begin
      do_clear();
      mask_check_i = 1'b1;
      repeat (2) @(negedge clk_i);
      check(dut.masks_q == '0, "copies left after a clear without the check");
      check_mask_flags('0, 1'b0, "bad copies cleared without the check");
    end else begin
      mask_check_i = 1'b1;
      @(negedge clk_i);
      check_mask_flags(bad, 1'b0, "bad copies once the check is on");
      do_clear();
      check_mask_flags('0, 1'b0, "after clear of checked copies");
    end
  endtask

  // A bit of a held copy flips after its load. The forced values are static,
  // since a force may not read an automatic variable.
  table_mask_t [MAX_BASES-1:0] flipped;
  logic [VAR_MASK_W-1:0] var_flipped;

  task automatic copy_flip_case();
    int unsigned base;
    int unsigned position;
    base = $urandom_range(MAX_BASES - 1);
    load_good_masks();
    load_var_mask(VAR_MASK_W'($urandom()));
    repeat (2) @(negedge clk_i);
    check_mask_flags('0, 1'b0, "good copies");

    flipped = dut.masks_q;
    position = $urandom_range($bits(table_mask_t) - 1);
    flipped[base][position] = !flipped[base][position];
    force dut.masks_q = flipped;
    #1 release dut.masks_q;
    @(negedge clk_i);
    @(negedge clk_i);
    check_mask_flags(MAX_BASES'(1) << base, 1'b0, "flipped table-mask copy");

    var_flipped = dut.var_mask_q;
    position = $urandom_range(VAR_MASK_W - 1);
    var_flipped[position] = !var_flipped[position];
    force dut.var_mask_q = var_flipped;
    #1 release dut.var_mask_q;
    @(negedge clk_i);
    @(negedge clk_i);
    check_mask_flags(MAX_BASES'(1) << base, 1'b1, "flipped k-table mask copy");

    // A fresh k-table mask load does not drop the fault
    load_var_mask(VAR_MASK_W'($urandom()));
    @(negedge clk_i);
    check_mask_flags(MAX_BASES'(1) << base, 1'b1, "k-table mask reloaded");

    do_clear();
    @(negedge clk_i);
    check_mask_flags('0, 1'b0, "after clear");
  endtask

  // --------------------------------------------------------------------------
  // Clear during blinding
  // --------------------------------------------------------------------------
  task automatic clear_case(input curve_e curve);
    int unsigned idx;
    int unsigned stop;
    idx  = $urandom_range(MAX_BASES - 1);
    stop = $urandom_range(1, BLIND_LAT - 1);
    write_reg(idx, random_below(order(curve)));
    for (int unsigned b = 0; b < MAX_BASES; b++) begin
      rho_i[b] = random_rho();
    end
    curve_i     = curve;
    blind_i     = 1'b1;
    blind_idx_i = 3'(idx);
    @(negedge clk_i);
    blind_i = 1'b0;
    repeat (stop - 1) @(negedge clk_i);
    check(blind_busy_o === 1'b1, "busy before the clear");
    do_clear();
    check(blind_busy_o === 1'b0, "busy after clear");
    check(dut.rho_q == '0 && dut.sum_q == '0 && dut.carry_q == '0 && dut.word_carry_q == '0,
          $sformatf("blinding state left after clear at step %0d", stop));
    check_registers($sformatf("clear at step %0d", stop));
    check_mask_flags('0, 1'b0, "clear during blinding");
    repeat (2) @(negedge clk_i);
    check_registers("after clear");

    // The unit blinds again at once
    load_good_masks();
    blind_case(idx, curve, random_below(order(curve)), random_rho(), "after clear");
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  int unsigned seed = 1;
  curve_e curve;
  geometry_t figures;
  rho_t all_ones;
  rho_t rho;
  int unsigned idx;
  int unsigned order_idx[MAX_BASES];
  rho_t rho_of[MAX_BASES];

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($urandom(seed));
    for (int unsigned i = 0; i < MAX_BASES; i++) begin
      model_reg[i]   = '0;
      model_masks[i] = '0;
    end
    all_ones = '1;

    // Contract figures against the package
    for (int c = 0; c < NUM_CURVES; c++) begin
      curve   = curve_e'(c);
      figures = geometry(curve);
      check(figures.order == BDL_CFG_DEFAULT.curve[curve].l.modulus, $sformatf(
            "group order of curve %0d in the package", c));
      check(figures.order_bits == bit_length(figures.order), "bits of the group order");
      check(figures.blind_w == int'(BDL_CFG_DEFAULT.curve[curve].blind_w),
            "blind_w of the package");
      check(figures.cols == comb_cols(BDL_CFG_DEFAULT, curve), "comb columns of the package");
      check(figures.windows == var_windows(BDL_CFG_DEFAULT, curve), "windows of the package");
    end

    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);
    check(blind_busy_o === 1'b0, "busy out of reset");
    check_mask_flags('0, 1'b0, "out of reset");

    // Digits of l
    check_order_digits(CURVE_ED25519);
    check_order_digits(CURVE_JUBJUB);
    @(negedge clk_i);

    // Extremes of k and rho on every curve
    for (int c = 0; c < NUM_CURVES; c++) begin
      curve = curve_e'(c);
      load_good_masks();
      load_var_mask(VAR_MASK_W'($urandom()));
      blind_case(0, curve, random_below(order(curve)), '0, "rho zero");
      blind_case(0, curve, random_below(order(curve)), all_ones, "rho all ones");
      blind_case(0, curve, order(curve) - 1, all_ones, "largest k'");
      blind_case(0, curve, '0, '0, "k zero, rho zero");
      blind_case(0, curve, '0, all_ones, "k zero, rho all ones");
      blind_case(2, curve, '0, random_rho(), "k zero");
      blind_case(6, curve, order(curve) - 1, random_rho(), "largest k");
      blind_case(5, curve, order(curve) - 2, all_ones, "odd k, rho all ones");
      if (geometry(curve).blind_w < BLIND_MAX) begin
        rho = rho_t'(1) << geometry(curve).blind_w;
        blind_case(7, curve, order(curve) - 1, rho, "rho above its width");
      end
      rho = ~(rho_t'(1) << (geometry(curve).blind_w - 1));
      blind_case(3, curve, random_below(order(curve)), rho, "top rho bit clear");
    end

    // Random scalars and factors
    for (int unsigned i = 0; i < NUM_CURVES * RandomBlinds; i++) begin
      curve = curve_e'(i % NUM_CURVES);
      if ($urandom_range(7) == 0) begin
        load_good_masks();
      end
      if ($urandom_range(7) == 0) begin
        load_var_mask(VAR_MASK_W'($urandom()));
      end
      idx = ($urandom_range(2) == 0) ? 0 : $urandom_range(MAX_BASES - 1);
      blind_case(idx, curve, random_below(order(curve)), random_rho(), "random");
    end

    // Every register blinded back to back, the next pulse in the cycle k' is due
    for (int unsigned round = 0; round < NUM_CURVES * BackToBack; round++) begin
      curve = curve_e'(round % NUM_CURVES);
      load_good_masks();
      load_var_mask(VAR_MASK_W'($urandom()));
      for (int unsigned b = 0; b < MAX_BASES; b++) begin
        write_reg(b, random_below(order(curve)));
        order_idx[b] = b;
        rho_of[b] = random_rho();
      end
      order_idx.shuffle();
      for (int unsigned b = 0; b < MAX_BASES; b++) begin
        blind_run(order_idx[b], curve, rho_of[b], 1'b0);
      end
      check_registers("back to back");
      for (int unsigned b = 0; b < MAX_BASES; b++) begin
        check_comb(b, curve, "back to back");
      end
      check_windows(curve, "back to back");
      @(negedge clk_i);
    end

    // Mask faults
    for (int unsigned i = 0; i < FaultCases; i++) begin
      mask_fault_case();
      copy_flip_case();
      unchecked_case();
    end

    // Clear during blinding
    for (int unsigned i = 0; i < NUM_CURVES * ClearCases; i++) begin
      clear_case(curve_e'(i % NUM_CURVES));
    end

    $display("%0d checks", checks);
    if (errors == 0) begin
      $display("PASS tb_scalar");
      $finish;
    end else begin
      $display("FAIL tb_scalar: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    repeat (Watchdog) @(posedge clk_i);
    $display("FAIL tb_scalar: watchdog expired");
    $fatal(1);
  end

endmodule
