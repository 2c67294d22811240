// ============================================================================
// tb_scalar.sv : scalar unit testbench
// ============================================================================

module tb_scalar;
  import bdl_pkg::*;

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  localparam int unsigned NumWindows = 64;
  localparam int unsigned DigitLatency = 4;
  localparam int unsigned RandomScalars = 200;
  localparam int unsigned Watchdog = 1000000;
  localparam int unsigned ScalarBits = 253;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic clear_i = 1'b0;
  curve_e curve_i = CURVE_ED25519;
  logic we_i = 1'b0;
  logic [2:0] wr_idx_i = '0;
  fe_t wr_data_i = '0;
  logic [2:0] comb_base_i = '0;
  logic [1:0] comb_table_i = '0;
  logic [7:0] comb_column_i = '0;
  logic [4:0] comb_idx_o;
  logic [5:0] dig_idx_i = '0;
  logic dig_order_i = 1'b0;
  logic dig_sign_o;
  logic [3:0] dig_abs_o;

  bdl_scalar dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .curve_i      (curve_i),
      .we_i         (we_i),
      .wr_idx_i     (wr_idx_i),
      .wr_data_i    (wr_data_i),
      .comb_base_i  (comb_base_i),
      .comb_table_i (comb_table_i),
      .comb_column_i(comb_column_i),
      .comb_idx_o   (comb_idx_o),
      .dig_idx_i    (dig_idx_i),
      .dig_order_i  (dig_order_i),
      .dig_sign_o   (dig_sign_o),
      .dig_abs_o    (dig_abs_o)
  );

  always #100 clk_i = ~clk_i;

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned checks = 0;
  fe_t model_reg[MAX_BASES];

  function automatic void error(input string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
  endfunction

  function automatic logic [4:0] model_comb(input fe_t value, input int unsigned tbl,
                                            input int unsigned column);
    logic [4:0] index;
    int unsigned pos;
    for (int unsigned i = 0; i < 5; i++) begin
      pos = 52 * i + 13 * tbl + column;
      index[i] = (pos < FE_W) ? value[pos] : 1'b0;
    end
    return index;
  endfunction

  // Signed radix-16 digits by plain integer arithmetic
  function automatic void model_digits(input fe_t value, output int digit[NumWindows]);
    logic [FE_W+7:0] rest;
    int nibble;
    rest = {8'd0, value};
    for (int unsigned i = 0; i < NumWindows; i++) begin
      nibble = int'(rest[3:0]);
      digit[i] = (nibble >= 8) ? nibble - 16 : nibble;
      rest = (rest - (FE_W + 8)'(signed'(digit[i]))) >> 4;
    end
    if (rest != '0) begin
      error("model recoding left a remainder");
    end
  endfunction

  function automatic fe_t reconstruct(input int digit[NumWindows]);
    logic signed [FE_W+7:0] sum;
    sum = '0;
    for (int i = NumWindows - 1; i >= 0; i--) begin
      sum = (sum <<< 4) + (FE_W + 8)'(digit[i]);
    end
    return FE_W'(sum);
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus helpers
  // --------------------------------------------------------------------------
  function automatic fe_t random_scalar();
    fe_t value;
    for (int unsigned i = 0; i < FE_W / 32; i++) begin
      value[i*32+:32] = $urandom();
    end
    return value & ((fe_t'(1) << ScalarBits) - fe_t'(1));
  endfunction

  task automatic write_reg(input int unsigned idx, input fe_t value);
    @(negedge clk_i);
    we_i           = 1'b1;
    wr_idx_i       = 3'(idx);
    wr_data_i      = value;
    model_reg[idx] = value;
    @(negedge clk_i);
    we_i      = 1'b0;
    wr_data_i = '0;
  endtask

  // Sweeps every digit within one clock cycle, since the read is combinational.
  task automatic check_digits(input fe_t value, input bit order, input curve_e curve,
                              input string what);
    int digit[NumWindows];
    int got  [NumWindows];
    model_digits(value, digit);
    dig_order_i = order;
    curve_i     = curve;
    for (int unsigned i = 0; i < NumWindows; i++) begin
      dig_idx_i = 6'(i);
      #1;
      got[i] = dig_sign_o ? -int'(dig_abs_o) : int'(dig_abs_o);
      checks++;
      if (got[i] != digit[i] || (dig_sign_o && dig_abs_o == 0)) begin
        error($sformatf("%s digit %0d = %0d, expected %0d", what, i, got[i], digit[i]));
      end
      if (got[i] < -8 || got[i] > 7) begin
        error($sformatf("%s digit %0d = %0d out of range", what, i, got[i]));
      end
    end
    if (reconstruct(got) != value) begin
      error($sformatf("%s digits do not reconstruct the scalar", what));
    end
    dig_order_i = 1'b0;
  endtask

  task automatic check_comb(input int unsigned base, input int unsigned last_column);
    logic [4:0] expect_idx;
    comb_base_i = 3'(base);
    for (int unsigned t = 0; t < 4; t++) begin
      for (int unsigned j = 0; j <= last_column; j++) begin
        comb_table_i  = 2'(t);
        comb_column_i = 8'(j);
        #1;
        expect_idx = model_comb(model_reg[base], t, j);
        checks++;
        if (comb_idx_o !== expect_idx) begin
          error($sformatf(
                "comb base %0d table %0d column %0d = %b, expected %b",
                base,
                t,
                j,
                comb_idx_o,
                expect_idx
                ));
        end
      end
    end
  endtask

  // Digits must be ready exactly DigitLatency cycles after the write cycle.
  task automatic digit_case(input fe_t value, input string what);
    write_reg(0, value);
    repeat (DigitLatency - 1) @(negedge clk_i);
    #1;
    check_digits(value, 1'b0, curve_i, what);
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  int unsigned seed = 1;
  fe_t value;

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($urandom(seed));
    for (int unsigned i = 0; i < MAX_BASES; i++) model_reg[i] = '0;

    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    // Window digits
    digit_case('0, "zero");
    digit_case(BDL_CFG_DEFAULT.curve[CURVE_ED25519].l.modulus - fe_t'(1), "Ed25519 l-1");
    digit_case(BDL_CFG_DEFAULT.curve[CURVE_JUBJUB].l.modulus - fe_t'(1), "Jubjub l-1");
    digit_case((fe_t'(1) << ScalarBits) - fe_t'(1), "all ones");
    digit_case({4'h0, {31{8'h77}}, 4'h7}, "sevens");
    digit_case({4'h0, {31{8'h88}}, 4'h8}, "eights");
    digit_case({4'h0, {31{8'h78}}, 4'h7}, "sevens and eights");
    digit_case({4'h1, {31{8'hf7}}, 4'hf}, "carry chain");
    for (int unsigned i = 0; i < RandomScalars; i++) begin
      digit_case(random_scalar(), "random");
    end

    // Constant digits of l
    check_digits(BDL_CFG_DEFAULT.curve[CURVE_ED25519].l.modulus, 1'b1, CURVE_ED25519, "Ed25519 l");
    check_digits(BDL_CFG_DEFAULT.curve[CURVE_JUBJUB].l.modulus, 1'b1, CURVE_JUBJUB, "Jubjub l");

    // Back-to-back writes: the last one counts
    @(negedge clk_i);
    value = random_scalar();
    write_reg(0, random_scalar());
    write_reg(0, value);
    repeat (DigitLatency - 1) @(negedge clk_i);
    #1;
    check_digits(value, 1'b0, CURVE_ED25519, "rewrite");

    // Comb index of every register
    for (int unsigned round = 0; round < 20; round++) begin
      for (int unsigned i = 0; i < MAX_BASES; i++) begin
        write_reg(i, random_scalar());
      end
      @(negedge clk_i);
      for (int unsigned i = 0; i < MAX_BASES; i++) begin
        check_comb(i, (round == 0) ? 255 : 12);
      end
    end
    write_reg(5, (fe_t'(1) << ScalarBits) - fe_t'(1));
    @(negedge clk_i);
    check_comb(5, 40);

    // Clear
    write_reg(0, random_scalar());
    repeat (DigitLatency) @(negedge clk_i);
    clear_i = 1'b1;
    @(negedge clk_i);
    clear_i = 1'b0;
    for (int unsigned i = 0; i < MAX_BASES; i++) model_reg[i] = '0;
    for (int unsigned i = 0; i < MAX_BASES; i++) check_comb(i, 12);
    check_digits('0, 1'b0, CURVE_ED25519, "cleared");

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
