// ============================================================================
// tb_frf.sv : register bank and modular ALU testbench
// ============================================================================

module tb_frf;
  import bdl_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam bdl_cfg_t Cfg = BDL_CFG_DEFAULT;
  localparam int unsigned ClkHalf = 5;
  localparam int unsigned RandomCycles = 30000;
  localparam int unsigned LimitRandoms = 4;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned DefaultSeed = 1;
  localparam int unsigned NumRoots = 16;
  localparam int unsigned NumLuts = 16;
  localparam int unsigned NumSrcCodes = 128;
  localparam int unsigned NumCurves = NUM_CURVES;
  localparam int unsigned NumTables = 2;
  localparam int unsigned MulSrcCopies = 4;
  localparam int unsigned TwoAdicity = 32;
  localparam int unsigned RootWindow = 4;
  localparam string DefaultVectors = "dv/tests/cases/pallas_vectors.txt";

  typedef logic [FE_W:0] wide_t;
  typedef logic [2*FE_W-1:0] double_t;

  typedef struct packed {
    logic       bank_we;
    logic [3:0] dst;
    fe_t        data;
    logic       flag_we;
    logic [2:0] flag;
    logic       flag_value;
    logic       digit_we;
    logic [2:0] digit;
    logic [3:0] digit_value;
  } result_t;

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic clear;
  logic kill;
  curve_e curve;
  curve_e job_curve;
  logic issue;
  uop_mul_t mul;
  src_t [MulSrcCopies-1:0] mul_a_copy;
  src_t [MulSrcCopies-1:0] mul_b_copy;
  uop_alu_t alu;
  logic [2:0] base;
  fe_t [MAX_BASES-1:0] opl;
  fe_t [MAX_BASES-1:0] oph;
  fe_t pt;
  fe_t z;
  fe_t mul_a;
  fe_t mul_b;
  bdl_mul_rsp_t mul_rsp;
  fe_t alu_a;
  logic [NUM_FLAGS-1:0] flags;
  logic [3:0] digit0;
  logic dig_sign;
  logic [3:0] dig_abs;
  logic eb_we;
  logic eb_half;
  logic [1:0] eb_coord;
  fe_t eb_data;
  logic eb_cur;

  bdl_frf #(
      .Cfg         (Cfg),
      .MulSrcCopies(MulSrcCopies)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clear_i     (clear),
      .kill_i      (kill),
      .curve_i     (curve),
      .job_curve_i (job_curve),
      .issue_i     (issue),
      .mul_i       (mul),
      .mul_a_copy_i(mul_a_copy),
      .mul_b_copy_i(mul_b_copy),
      .alu_i       (alu),
      .base_i      (base),
      .opl_i       (opl),
      .oph_i       (oph),
      .pt_i        (pt),
      .z_i         (z),
      .mul_a_o     (mul_a),
      .mul_b_o     (mul_b),
      .mul_rsp_i   (mul_rsp),
      .alu_a_o     (alu_a),
      .flags_o     (flags),
      .digit0_o    (digit0),
      .dig_sign_i  (dig_sign),
      .dig_abs_i   (dig_abs),
      .eb_we_i     (eb_we),
      .eb_half_i   (eb_half),
      .eb_coord_i  (eb_coord),
      .eb_data_i   (eb_data),
      .eb_cur_o    (eb_cur)
  );

  initial begin
    clk = 1'b0;
    forever #(ClkHalf) clk = ~clk;
  end

  // The sequencer loads the source copies with the multiply field
  assign mul_a_copy = {MulSrcCopies{mul.a}};
  assign mul_b_copy = {MulSrcCopies{mul.b}};

  // The job curve follows the test's curve, and the random test moves it
  // apart at times
  always @(curve) job_curve = curve;

  // Reset falls after time 0, so the flops take it before the first edge
  initial #1 rst_n = 1'b0;

  // --------------------------------------------------------------------------
  // Reference model state
  // --------------------------------------------------------------------------
  fe_t m_bank[BANK_DEPTH];
  fe_t m_eb[2][EB_COORDS];
  logic m_cur;
  logic [NUM_FLAGS-1:0] m_flags;
  logic [3:0] m_digits[NUM_DIGITS];
  result_t m_pending;
  logic [3:0] m_due[longint unsigned];
  bdl_mul_rsp_t stub_due[longint unsigned];
  logic load_valid;
  fe_t load_value;

  // Constant tables copied once, so the model reads plain arrays. The bank
  // registers the constants of the job curve through a copy of the curve, so
  // a source reads those of the curve that the job curve held two cycles
  // before, curve 0 one cycle out of reset, and zero before that.
  localparam int unsigned NumConsts = 10;
  fe_t t_const[NumCurves][2][NumConsts];
  fe_t t_mod[NumCurves][2];
  fe_t t_root[NumTables][NumRoots];
  fe_t t_lut[NumTables][NumLuts][NumRoots];
  fe_t vectors[string];
  curve_e m_const_curve;
  curve_e m_copy_curve;
  logic m_const_live;

  int unsigned errors;
  int unsigned seed;
  longint unsigned now;
  int unsigned ops_checked;
  logic expect_valid;
  fe_t expect_value;
  string expect_what;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", now, what);
  endtask

  function automatic fe_t modulus_of(input logic order, input curve_e c);
    return t_mod[c][order];
  endfunction

  // --------------------------------------------------------------------------
  // Wide-integer arithmetic and square-root tables
  // --------------------------------------------------------------------------
  function automatic fe_t mul_mod(input fe_t a, input fe_t b, input fe_t m);
    double_t product;
    product = double_t'(a) * double_t'(b);
    return FE_W'(product % double_t'(m));
  endfunction

  function automatic fe_t pow_mod(input fe_t base, input fe_t exponent, input fe_t m);
    fe_t result;
    result = FE_W'(1);
    for (int i = FE_W - 1; i >= 0; i--) begin
      result = mul_mod(result, result, m);
      if (exponent[i]) result = mul_mod(result, base, m);
    end
    return result;
  endfunction

  function automatic fe_t to_mont(input fe_t value, input fe_t m);
    double_t shifted;
    shifted = {value, {FE_W{1'b0}}};
    return FE_W'(shifted % double_t'(m));
  endfunction

  // Table 0 is Jubjub's and table 1 Pallas's. Ed25519 has none.
  function automatic int unsigned table_of(input curve_e c);
    return (c == CURVE_PALLAS) ? 1 : 0;
  endfunction

  function automatic curve_e curve_of_table(input int unsigned table_sel);
    return (table_sel == 1) ? CURVE_PALLAS : CURVE_JUBJUB;
  endfunction

  // With c = g^t for the non-residue g, p - 1 = 2^32 t, and w = c^(2^28):
  // ROOT16[k] = w^k, TS_LUT[s][d] = c^(-d 2^(4s)) for s below 8,
  // TS_LUT[8][d] = c^(-(d >> 1)) and TS_LUT[8 + j][d] = c^(-d 2^(4j - 1)),
  // all in Montgomery form
  task automatic compute_tables();
    for (int table_sel = 0; table_sel < NumTables; table_sel++) begin
      fe_t p;
      fe_t t;
      fe_t generator;
      fe_t c;
      fe_t c_inv;
      fe_t w;
      fe_t step;
      fe_t value;
      p = t_mod[curve_of_table(table_sel)][0];
      generator = (table_sel == 1) ? FE_W'(5) : FE_W'(7);
      t = (p - FE_W'(1)) >> TwoAdicity;
      if (!t[0] || (t << TwoAdicity) != p - FE_W'(1))
        fail($sformatf("table %0d: p - 1 is not 2^32 times an odd number", table_sel));
      if (pow_mod(generator, (p - FE_W'(1)) >> 1, p) != p - FE_W'(1))
        fail($sformatf("table %0d: generator is a square", table_sel));
      c = pow_mod(generator, t, p);
      if (pow_mod(c, FE_W'(1) << (TwoAdicity - 1), p) != p - FE_W'(1))
        fail($sformatf("table %0d: c is not a primitive 2^32-th root", table_sel));
      c_inv = pow_mod(c, (FE_W'(1) << TwoAdicity) - FE_W'(1), p);
      if (mul_mod(c, c_inv, p) != FE_W'(1))
        fail($sformatf("table %0d: c inverse wrong", table_sel));
      w = pow_mod(c, FE_W'(1) << (TwoAdicity - RootWindow), p);
      value = FE_W'(1);
      for (int k = 0; k < NumRoots; k++) begin
        t_root[table_sel][k] = to_mont(value, p);
        value = mul_mod(value, w, p);
      end
      if (value != FE_W'(1)) fail($sformatf("table %0d: w^16 is not 1", table_sel));
      for (int s = 0; s < NumLuts; s++) begin
        if (s < 8) step = pow_mod(c_inv, FE_W'(1) << (4 * s), p);
        else if (s == 8) step = c_inv;
        else step = pow_mod(c_inv, FE_W'(1) << (4 * (s - 8) - 1), p);
        value = FE_W'(1);
        for (int d = 0; d < NumRoots; d++) begin
          t_lut[table_sel][s][d] = to_mont(value, p);
          if (s != 8 || d % 2 == 1) value = mul_mod(value, step, p);
        end
      end
    end
  endtask

  // Constant records of the Pallas vector file
  task automatic read_vectors();
    string path;
    string line;
    string name;
    fe_t value;
    int fd;
    path = DefaultVectors;
    void'($value$plusargs("pallas_vectors=%s", path));
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL tb_frf: cannot open %s", path);
      $fatal(1);
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 6 || line.substr(0, 5) != "const ") continue;
      if ($sscanf(line, "const %s %h", name, value) != 2) fail($sformatf("bad record: %s", line));
      else vectors[name] = value;
    end
    $fclose(fd);
  endtask

  // A missing constant reads as zero, and check_tables reports it
  function automatic fe_t vector(input string name);
    return vectors.exists(name) ? vectors[name] : '0;
  endfunction

  // Pallas's configuration and tables against the vector file, and the
  // generated tables against the ones computed here
  task automatic check_tables();
    string  names  [$];
    curve_e pallas;
    pallas = CURVE_PALLAS;
    names = '{
        "p",
        "q",
        "p_r1",
        "p_r2",
        "p_r3",
        "q_r1",
        "q_r2",
        "q_r3",
        "gx_m",
        "gy_m",
        "p_t",
        "p_root_m"
    };
    for (int k = 0; k < NumRoots; k++) names.push_back($sformatf("p_root16_m_%02d", k));
    foreach (names[i]) begin
      if (!vectors.exists(names[i]))
        fail($sformatf("constant %s missing from the vector file", names[i]));
    end
    if (t_mod[pallas][0] != vector("p")) fail("Pallas p differs from the vector file");
    if (t_mod[pallas][1] != vector("q")) fail("Pallas q differs from the vector file");
    if (t_const[pallas][0][int'(K_MONE)] != vector("p_r1")) fail("Pallas R mod p differs");
    if (t_const[pallas][0][int'(K_R2)] != vector("p_r2")) fail("Pallas R^2 mod p differs");
    if (t_const[pallas][0][int'(K_R3)] != vector("p_r3")) fail("Pallas R^3 mod p differs");
    if (t_const[pallas][1][int'(K_MONE)] != vector("q_r1")) fail("Pallas R mod q differs");
    if (t_const[pallas][1][int'(K_R2)] != vector("q_r2")) fail("Pallas R^2 mod q differs");
    if (t_const[pallas][1][int'(K_R3)] != vector("q_r3")) fail("Pallas R^3 mod q differs");
    if (t_const[pallas][0][int'(K_GX)] != vector("gx_m")) fail("Pallas gx differs");
    if (t_const[pallas][0][int'(K_GY)] != vector("gy_m")) fail("Pallas gy differs");
    for (int k = int'(K_D); k <= int'(K_SQRTM1); k++) begin
      if (t_const[pallas][0][k] != '0) fail($sformatf("Pallas constant %0d is not zero", k));
    end
    if (to_mont(pow_mod(FE_W'(5), vector("p_t"), vector("p")), vector("p")) != vector("p_root_m"))
      fail("Pallas root of unity differs from the vector file");
    for (int k = 0; k < NumRoots; k++) begin
      if (t_root[1][k] != vector($sformatf("p_root16_m_%02d", k)))
        fail($sformatf("Pallas ROOT16[%0d] differs from the vector file", k));
    end
    for (int table_sel = 0; table_sel < NumTables; table_sel++) begin
      for (int k = 0; k < NumRoots; k++) begin
        if (bdl_tsqrt_pkg::ROOT16[table_sel][k] !== t_root[table_sel][k])
          fail($sformatf("generated ROOT16[%0d][%0d] differs", table_sel, k));
      end
      for (int s = 0; s < NumLuts; s++) begin
        for (int d = 0; d < NumRoots; d++) begin
          if (bdl_tsqrt_pkg::TS_LUT[table_sel][s][d] !== t_lut[table_sel][s][d])
            fail($sformatf("generated TS_LUT[%0d][%0d][%0d] differs", table_sel, s, d));
        end
      end
    end
  endtask

  task automatic load_tables();
    for (int c = 0; c < NumCurves; c++) begin
      for (int order = 0; order < 2; order++) begin
        bdl_mod_t field;
        field = (order != 0) ? Cfg.curve[c].l : Cfg.curve[c].p;
        t_mod[c][order] = field.modulus;
        t_const[c][order][int'(K_ZERO)] = '0;
        t_const[c][order][int'(K_ONE)] = FE_W'(1);
        t_const[c][order][int'(K_MONE)] = field.r1;
        t_const[c][order][int'(K_R2)] = field.r2;
        t_const[c][order][int'(K_R3)] = field.r3;
        t_const[c][order][int'(K_D)] = Cfg.curve[c].d_m;
        t_const[c][order][int'(K_D2)] = Cfg.curve[c].d2_m;
        t_const[c][order][int'(K_SQRTM1)] = Cfg.curve[c].sqrtm1_m;
        t_const[c][order][int'(K_GX)] = Cfg.curve[c].gx_m;
        t_const[c][order][int'(K_GY)] = Cfg.curve[c].gy_m;
      end
    end
    compute_tables();
    read_vectors();
    check_tables();
  endtask

  // A job curve above the last loads the last curve's constants
  function automatic int unsigned const_curve(input curve_e c);
    return (int'(c) < NumCurves) ? int'(c) : NumCurves - 1;
  endfunction

  // Source value as seen this cycle, with the multiplier write forwarded
  function automatic fe_t m_src(input src_t code, input logic order);
    int unsigned c;
    c = int'(code);
    if (c < 16) begin
      if (m_due.exists(now) && m_due[now] == 4'(c)) return mul_rsp.res;
      return m_bank[c];
    end
    if (c >= 16 && c < 20) return m_eb[m_cur][c-16];
    if (c >= 32 && c < 32 + NumConsts) begin
      if (!m_const_live && c >= 32 + int'(K_MONE)) return '0;
      return t_const[const_curve(m_const_curve)][order][c-32];
    end
    if (c >= 64 && c < 72) return opl[c-64];
    if (c >= 72 && c < 80) return oph[c-72];
    if (c == 80) return pt;
    if (c == 81) return z;
    if (c == 82) return opl[base];
    if (c == 83) return oph[base];
    return '0;
  endfunction

  function automatic logic m_flag_fn(input logic first, input logic second, input logic [1:0] fn);
    case (fn)
      2'd0: return first && second;
      2'd1: return first || second;
      2'd2: return first && !second;
      default: return first != second;
    endcase
  endfunction

  function automatic result_t m_exec(input uop_alu_t word, input fe_t a, input fe_t b);
    result_t res;
    wide_t   m;
    m = {1'b0, modulus_of(word.order, curve)};
    res = '0;
    res.dst = word.dst;
    res.flag = word.flag;
    res.bank_we = 1'b1;
    res.flag_we = 1'b1;
    case (word.op)
      A_ADD: begin
        res.flag_we = 1'b0;
        res.data = FE_W'(({1'b0, a} + {1'b0, b}) % m);
      end
      A_SUB: begin
        res.flag_we = 1'b0;
        res.data = FE_W'(({1'b0, a} + m - {1'b0, b}) % m);
      end
      A_CNEG: begin
        res.flag_we = 1'b0;
        res.data = m_flags[word.flag] ? FE_W'((m - {1'b0, a}) % m) : a;
      end
      A_CSEL: begin
        res.flag_we = 1'b0;
        res.data = m_flags[word.flag] ? a : b;
      end
      A_MOV: begin
        res.flag_we = 1'b0;
        res.data = a;
      end
      A_CLR255: begin
        res.flag_we = 1'b0;
        res.data = a;
        res.data[FE_W-1] = 1'b0;
      end
      A_LUT: begin
        res.flag_we = 1'b0;
        res.data = t_lut[table_of(curve)][word.imm[7:4]][m_digits[word.imm[2:0]]];
      end
      A_EQ: begin
        res.bank_we = 1'b0;
        res.flag_value = (a == b);
      end
      A_LTM: begin
        res.bank_we = 1'b0;
        res.flag_value = ({1'b0, a} < m);
      end
      A_BIT: begin
        res.bank_we = 1'b0;
        res.flag_value = a[word.imm[7:0]];
      end
      A_FLOP: begin
        res.bank_we = 1'b0;
        res.flag_value = m_flag_fn(m_flags[word.imm[2:0]], m_flags[word.imm[5:3]], word.imm[9:8]);
      end
      A_FSET: begin
        res.bank_we = 1'b0;
        res.flag_value = word.imm[0];
      end
      A_ROOT16: begin
        res.bank_we = 1'b0;
        res.digit_we = 1'b1;
        res.digit = word.imm[2:0];
        for (int k = 0; k < NumRoots; k++) begin
          if (a == t_root[table_of(curve)][k]) begin
            res.flag_value  = 1'b1;
            res.digit_value = 4'(k);
          end
        end
      end
      S_DIG: begin
        res.bank_we = 1'b0;
        res.flag_value = dig_sign;
        res.digit_we = 1'b1;
        res.digit = '0;
        res.digit_value = dig_abs;
      end
      // The table builder's subtract flag arrives on the digit-sign input
      S_TB: begin
        res.bank_we = 1'b0;
        res.flag_we = (word.imm[1:0] == 2'd0);
        res.flag_value = dig_sign;
      end
      default: begin
        res.bank_we = 1'b0;
        res.flag_we = 1'b0;
      end
    endcase
    return res;
  endfunction

  task automatic model_clear();
    for (int i = 0; i < BANK_DEPTH; i++) m_bank[i] = '0;
    for (int h = 0; h < 2; h++) begin
      for (int c = 0; c < EB_COORDS; c++) m_eb[h][c] = '0;
    end
    for (int i = 0; i < NUM_DIGITS; i++) m_digits[i] = '0;
    m_cur = 1'b0;
    m_flags = '0;
    m_pending = '0;
  endtask

  // --------------------------------------------------------------------------
  // Cycle step: compare, then advance model and clock
  // --------------------------------------------------------------------------
  task automatic set_idle();
    clear = 1'b0;
    kill = 1'b0;
    issue = 1'b0;
    mul = '0;
    alu = '0;
    mul_rsp = '0;
    eb_we = 1'b0;
    eb_half = 1'b0;
    eb_coord = '0;
    eb_data = '0;
    dig_sign = 1'b0;
    dig_abs = '0;
    load_valid = 1'b0;
  endtask

  // The model compares and steps at the falling edge, once per cycle.
  task automatic model_step();
    result_t issued;
    fe_t exp_mul_a;
    fe_t exp_mul_b;
    fe_t exp_alu_a;
    fe_t exp_alu_b;
    logic product_due;
    logic [3:0] product_dst;

    stub_due.delete(now);
    product_due = m_due.exists(now);
    product_dst = product_due ? m_due[now] : '0;
    if (product_due && !(mul_rsp.valid && mul_rsp.tag.dst == product_dst))
      fail("stub sent no response for a product due");
    exp_mul_a = m_src(mul.a, mul.order);
    exp_mul_b = m_src(mul.b, mul.order);
    exp_alu_a = m_src(alu.a, alu.order);
    exp_alu_b = m_src(alu.b, alu.order);
    m_due.delete(now);
    if (mul_a !== exp_mul_a) fail($sformatf("mul_a_o of source %02h differs", mul.a));
    if (mul_b !== exp_mul_b) fail($sformatf("mul_b_o of source %02h differs", mul.b));
    if (alu_a !== exp_alu_a) fail($sformatf("alu_a_o of source %02h differs", alu.a));
    if (flags !== m_flags) fail($sformatf("flags %02h, expected %02h", flags, m_flags));
    if (digit0 !== m_digits[0])
      fail($sformatf("digit 0 is %0d, expected %0d", digit0, m_digits[0]));
    if (eb_cur !== m_cur) fail("current entry-buffer half differs");
    if (expect_valid && mul_a !== expect_value) fail(expect_what);
    expect_valid = 1'b0;

    issued = issue ? m_exec(alu, exp_alu_a, exp_alu_b) : '0;
    // A kill drops every product in flight and one issued with it, in the
    // bank and in the multipliers alike. A clear leaves them in flight.
    if (kill) begin
      m_due.delete();
      stub_due.delete();
    end else if (issue && mul.en) begin
      bdl_mul_rsp_t rsp;
      rsp.valid = 1'b1;
      rsp.res   = FE_W'({1'b0, exp_mul_a ^ exp_mul_b} % {1'b0, modulus_of(mul.order, curve)});
      if (load_valid) rsp.res = load_value;
      rsp.tag.ctx = 1'b0;
      rsp.tag.dst = mul.dst;
      stub_due[now+longint'(L_MUL)] = rsp;
      m_due[now+longint'(L_MUL)] = mul.dst;
    end

    if (clear) begin
      model_clear();
    end else begin
      if (m_pending.bank_we) m_bank[m_pending.dst] = m_pending.data;
      if (m_pending.flag_we) m_flags[m_pending.flag] = m_pending.flag_value;
      if (m_pending.digit_we) m_digits[m_pending.digit] = m_pending.digit_value;
      if (product_due) m_bank[product_dst] = mul_rsp.res;
      if (eb_we) m_eb[eb_half][eb_coord] = eb_data;
      if (issue && alu.op == M_SWAP) m_cur = !m_cur;
      m_pending = issued;
      if (issue && (issued.bank_we || issued.flag_we || issued.digit_we)) ops_checked++;
    end
    m_const_curve = m_copy_curve;
    m_copy_curve  = job_curve;
    m_const_live  = 1'b1;
  endtask

  always @(negedge clk) begin
    if (rst_n) model_step();
  end

  // Inputs are set 1 time unit after the rising edge, before tick is called.
  task automatic tick();
    if (!mul_rsp.valid && stub_due.exists(now)) mul_rsp = stub_due[now];
    @(posedge clk);
    #1;
    now++;
    set_idle();
  endtask

  // --------------------------------------------------------------------------
  // Value generators
  // --------------------------------------------------------------------------
  function automatic fe_t rand_fe();
    fe_t value;
    for (int i = 0; i < FE_W / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic fe_t rand_below(input fe_t limit);
    return FE_W'({1'b0, rand_fe()} % {1'b0, limit});
  endfunction

  function automatic fe_t rand_value();
    fe_t m;
    m = modulus_of(1'($urandom), curve_e'($urandom % NumCurves));
    case ($urandom % 10)
      0, 1, 2, 3: return rand_below(m);
      4: return FE_W'($urandom % 4);
      5: return m - FE_W'(1 + $urandom % 4);
      6: return t_root[$urandom%NumTables][$urandom%NumRoots];
      7: return m + FE_W'($urandom % 2);
      default: return rand_fe();
    endcase
  endfunction

  function automatic src_t rand_src(input logic allow_undefined);
    case ($urandom % 20)
      0, 1, 2, 3, 4, 5, 6, 7, 8, 9: return SRC_BANK + src_t'($urandom % 16);
      10, 11: return SRC_EB + src_t'($urandom % 4);
      12, 13, 14: return SRC_K + src_t'($urandom % NumConsts);
      15: return SRC_OPL + src_t'($urandom % 8);
      16: return SRC_OPH + src_t'($urandom % 8);
      17: return SRC_PT + src_t'($urandom % 4);
      default: begin
        if (allow_undefined) return src_t'($urandom);
        return SRC_BANK + src_t'($urandom % 16);
      end
    endcase
  endfunction

  function automatic alu_op_e rand_op();
    alu_op_e ops[22] = '{
        A_NOP,
        A_ADD,
        A_SUB,
        A_CNEG,
        A_CSEL,
        A_MOV,
        A_CLR255,
        A_EQ,
        A_LTM,
        A_BIT,
        A_FLOP,
        A_FSET,
        A_ROOT16,
        A_LUT,
        M_RD,
        M_WR,
        M_SWAP,
        S_SCL,
        S_DIG,
        S_RES,
        S_VERD,
        S_TB
    };
    return ops[$urandom%22];
  endfunction

  task automatic rand_operands();
    for (int i = 0; i < MAX_BASES; i++) begin
      opl[i] = rand_value();
      oph[i] = rand_value();
    end
    pt = rand_value();
    z  = rand_fe() | FE_W'(1);
  endtask

  // --------------------------------------------------------------------------
  // Directed helpers
  // --------------------------------------------------------------------------
  // Multiply whose stubbed product is the given value
  task automatic issue_load(input int unsigned entry, input fe_t value);
    issue      = 1'b1;
    mul.en     = 1'b1;
    mul.dst    = 4'(entry);
    load_valid = 1'b1;
    load_value = value;
  endtask

  // Returns in the cycle that the product arrives, forwarded and written
  task automatic load_bank(input int unsigned entry, input fe_t value);
    issue_load(entry, value);
    repeat (L_MUL) tick();
  endtask

  task automatic issue_alu(input alu_op_e op, input logic order, input int unsigned dst,
                           input src_t a, input src_t b, input int unsigned flag,
                           input logic [9:0] imm);
    issue     = 1'b1;
    alu.op    = op;
    alu.order = order;
    alu.dst   = 4'(dst);
    alu.a     = a;
    alu.b     = b;
    alu.flag  = 3'(flag);
    alu.imm   = imm;
  endtask

  task automatic expect_mul_a(input fe_t value, input string what);
    expect_valid = 1'b1;
    expect_value = value;
    expect_what  = what;
  endtask

  task automatic observe(input int unsigned entry);
    mul.a = SRC_BANK + src_t'(entry);
  endtask

  // One op on x and y: x in bank 0, y in entry-buffer coordinate 0, the
  // condition in flag 3, the result in bank 5 and flag 6.
  task automatic run_op(input alu_op_e op, input logic order, input fe_t x, input fe_t y,
                        input logic cond, input logic [9:0] imm);
    load_bank(0, x);
    eb_we    = 1'b1;
    eb_half  = m_cur;
    eb_coord = 2'd0;
    eb_data  = y;
    issue_alu(A_FSET, 1'b0, 0, SRC_BANK, SRC_BANK, 3, 10'(cond));
    tick();
    tick();
    issue_alu(op, order, 5, SRC_BANK, SRC_EB, (op == A_CNEG || op == A_CSEL) ? 3 : 6, imm);
    tick();
    tick();
    observe(5);
    tick();
  endtask

  // --------------------------------------------------------------------------
  // Directed tests
  // --------------------------------------------------------------------------
  task automatic test_limits();
    fe_t values[$];
    fe_t raw[$];
    for (int sel = 0; sel < 2 * NumCurves; sel++) begin
      logic order;
      fe_t  m;
      order = 1'(sel / NumCurves);
      curve = curve_e'(sel % NumCurves);
      m = modulus_of(order, curve);
      values = {};
      values.push_back('0);
      values.push_back(FE_W'(1));
      values.push_back(FE_W'(2));
      values.push_back(m - FE_W'(1));
      values.push_back(m - FE_W'(2));
      values.push_back(m >> 1);
      values.push_back((m >> 1) + FE_W'(1));
      for (int i = 0; i < LimitRandoms; i++) values.push_back(rand_below(m));
      raw = values;
      raw.push_back(m);
      raw.push_back(m + FE_W'(1));
      raw.push_back('1);
      raw.push_back({1'b1, {(FE_W - 1) {1'b0}}});

      foreach (values[i]) begin
        foreach (values[j]) begin
          run_op(A_ADD, order, values[i], values[j], 1'b0, '0);
          run_op(A_SUB, order, values[i], values[j], 1'b0, '0);
          run_op(A_CNEG, order, values[i], values[j], 1'(j & 1), '0);
          run_op(A_CSEL, order, values[i], values[j], 1'(j & 1), '0);
          run_op(A_EQ, order, values[i], (j % 2 == 1) ? values[i] : values[j], 1'b0, '0);
        end
      end
      foreach (raw[i]) begin
        run_op(A_LTM, order, raw[i], '0, 1'b0, '0);
        run_op(A_MOV, order, raw[i], '0, 1'b0, '0);
        run_op(A_CLR255, order, raw[i], '0, 1'b0, '0);
        run_op(A_BIT, order, raw[i], '0, 1'b0, 10'($urandom % FE_W));
        run_op(A_BIT, order, raw[i], '0, 1'b0, 10'(FE_W - 1));
        run_op(A_BIT, order, raw[i], '0, 1'b0, '0);
      end
    end
  endtask

  task automatic test_flag_ops();
    for (int fn = 0; fn < 4; fn++) begin
      for (int pattern = 0; pattern < 4; pattern++) begin
        issue_alu(A_FSET, 1'b0, 0, SRC_BANK, SRC_BANK, 1, 10'(pattern & 1));
        tick();
        issue_alu(A_FSET, 1'b0, 0, SRC_BANK, SRC_BANK, 2, 10'(pattern >> 1));
        tick();
        tick();
        issue_alu(A_FLOP, 1'b0, 0, SRC_BANK, SRC_BANK, 7, {2'(fn), 2'b00, 3'd2, 3'd1});
        tick();
        tick();
      end
    end
    for (int sign = 0; sign < 2; sign++) begin
      for (int magnitude = 0; magnitude <= 8; magnitude++) begin
        issue_alu(S_DIG, 1'b0, 0, SRC_BANK, SRC_BANK, 4, '0);
        dig_sign = 1'(sign);
        dig_abs  = 4'(magnitude);
        tick();
        tick();
      end
    end
  endtask

  // Bypass of the multiplier write and the two-cycle ALU latency
  task automatic test_latency();
    fe_t old_value;
    fe_t new_value;
    old_value = rand_fe();
    new_value = rand_fe();

    load_bank(7, new_value);
    mul.a = SRC_BANK + src_t'(7);
    issue_alu(A_MOV, 1'b0, 8, SRC_BANK + src_t'(7), SRC_BANK, 0, '0);
    expect_mul_a(new_value, "multiplier write not forwarded");
    tick();
    tick();
    observe(8);
    expect_mul_a(new_value, "forwarded value not moved");
    tick();

    load_bank(11, old_value);
    eb_we    = 1'b1;
    eb_half  = m_cur;
    eb_coord = 2'd2;
    eb_data  = new_value;
    tick();
    issue_alu(A_MOV, 1'b0, 11, SRC_EB + src_t'(2), SRC_BANK, 0, '0);
    observe(11);
    expect_mul_a(old_value, "ALU result visible in its issue cycle");
    tick();
    observe(11);
    expect_mul_a(old_value, "ALU result visible one cycle after issue");
    tick();
    observe(11);
    expect_mul_a(new_value, "ALU result not visible two cycles after issue");
    tick();

    // Product of a multiply issued 18 cycles earlier
    curve = CURVE_JUBJUB;
    issue = 1'b1;
    mul.en = 1'b1;
    mul.order = 1'b0;
    mul.dst = 4'd9;
    mul.a = SRC_K + src_t'(K_R2);
    mul.b = SRC_K + src_t'(K_MONE);
    tick();
    for (int i = 1; i < L_MUL; i++) begin
      observe(9);
      tick();
    end
    issue_alu(A_MOV, 1'b0, 10, SRC_BANK + src_t'(9), SRC_BANK, 0, '0);
    observe(9);
    tick();
    tick();
    observe(10);
    tick();
  endtask

  // Products in flight at a kill are dropped, and so is one issued with it.
  // The product due in the first kill cycle is still written.
  task automatic test_kill();
    localparam int unsigned KillCycles = 3;
    fe_t prior  [BANK_DEPTH];
    fe_t dropped[BANK_DEPTH];
    fe_t after  [BANK_DEPTH];
    fe_t last;

    for (int i = 0; i < BANK_DEPTH; i++) begin
      prior[i]   = rand_fe();
      dropped[i] = rand_fe();
      after[i]   = rand_fe();
      issue_load(i, prior[i]);
      tick();
    end
    repeat (L_MUL) tick();

    // One product due in the kill cycle, one issued in every cycle up to it
    last = rand_fe();
    issue_load(0, last);
    tick();
    for (int i = 1; i < L_MUL; i++) begin
      issue_load(1 + (i % (BANK_DEPTH - 1)), dropped[1+(i%(BANK_DEPTH-1))]);
      tick();
    end
    for (int k = 0; k < KillCycles; k++) begin
      kill = 1'b1;
      if (k == 0) begin
        issue_load(0, dropped[0]);
        observe(0);
        expect_mul_a(last, "product due in the kill cycle not forwarded");
      end else begin
        observe(1 + k);
        expect_mul_a(prior[1+k], "killed product forwarded");
      end
      tick();
    end

    // Products issued after the kill land as usual
    for (int i = 1; i < BANK_DEPTH; i++) begin
      issue_load(i, after[i]);
      observe(i);
      expect_mul_a(prior[i], "killed product written");
      tick();
    end
    repeat (L_MUL - BANK_DEPTH + 1) begin
      observe(0);
      expect_mul_a(last, "product due in the kill cycle not written");
      tick();
    end
    for (int i = 1; i < BANK_DEPTH; i++) begin
      observe(i);
      expect_mul_a(after[i], "product issued after the kill not forwarded");
      tick();
    end
    for (int i = 1; i < BANK_DEPTH; i++) begin
      observe(i);
      expect_mul_a(after[i], "product issued after the kill not written");
      tick();
    end
  endtask

  task automatic test_entry_buffer();
    fe_t values[2][EB_COORDS];
    for (int h = 0; h < 2; h++) begin
      for (int c = 0; c < EB_COORDS; c++) begin
        values[h][c] = rand_fe();
        eb_we = 1'b1;
        eb_half = 1'(h);
        eb_coord = 2'(c);
        eb_data = values[h][c];
        tick();
      end
    end
    for (int swap = 0; swap < 3; swap++) begin
      for (int c = 0; c < EB_COORDS; c++) begin
        mul.a = SRC_EB + src_t'(c);
        mul.b = SRC_EB + src_t'(4 + c);
        alu.a = SRC_EB + src_t'(c);
        expect_mul_a(values[m_cur][c], "entry-buffer read differs");
        tick();
      end
      issue_alu(M_SWAP, 1'b0, 0, SRC_EB, SRC_BANK, 0, '0);
      mul.a = SRC_EB;
      expect_mul_a(values[m_cur][0], "swap changed the half of its own word");
      tick();
      mul.a = SRC_EB;
      expect_mul_a(values[m_cur][0], "swap did not change the current half");
      tick();
    end
  endtask

  // Roots of the job curve's table are found, and the other table's are not.
  // Pallas's roots are taken from the vector file.
  task automatic test_roots(input int unsigned table_sel);
    fe_t probes[$];
    for (int k = 0; k < NumRoots; k++) begin
      if (table_sel == 1) probes.push_back(vector($sformatf("p_root16_m_%02d", k)));
      else probes.push_back(t_root[table_sel][k]);
    end
    probes.push_back('0);
    probes.push_back(t_root[table_sel][0] + FE_W'(1));
    probes.push_back(t_root[table_sel][5] ^ {1'b1, {(FE_W - 1) {1'b0}}});
    probes.push_back(rand_fe());
    for (int k = 0; k < NumRoots; k += 5) probes.push_back(t_root[1-table_sel][k]);
    curve = curve_of_table(table_sel);
    foreach (probes[p]) begin
      int unsigned slot;
      logic root;
      slot = p % NUM_DIGITS;
      root = 1'b0;
      for (int k = 0; k < NumRoots; k++) root |= (probes[p] == t_root[table_sel][k]);
      if ((p < NumRoots) != root)
        fail($sformatf("table %0d: probe %0d misclassified", table_sel, p));
      load_bank(1, probes[p]);
      tick();
      issue_alu(A_ROOT16, 1'b0, 0, SRC_BANK + src_t'(1), SRC_BANK, p % NUM_FLAGS, 10'(slot));
      tick();
      tick();
      if (root && !flags[p%NUM_FLAGS])
        fail($sformatf("table %0d: root probe %0d not found", table_sel, p));
      if (!root && flags[p%NUM_FLAGS])
        fail($sformatf("table %0d: non-root probe %0d matched", table_sel, p));
      for (int t = 0; t < NumLuts; t++) begin
        issue_alu(A_LUT, 1'b0, t, SRC_BANK, SRC_BANK, 0, {2'b00, 4'(t), 1'b0, 3'(slot)});
        if (t >= 2) observe(t - 2);
        tick();
      end
      observe(NumLuts - 2);
      tick();
      observe(NumLuts - 1);
      tick();
    end
  endtask

  // Every source code with both orders on every curve
  task automatic test_sources();
    rand_operands();
    for (int c = 0; c < NumCurves; c++) begin
      curve = curve_e'(c);
      for (int order = 0; order < 2; order++) begin
        for (int code = 0; code < NumSrcCodes; code++) begin
          base = 3'($urandom);
          mul.a = src_t'(code);
          mul.b = src_t'(NumSrcCodes - 1 - code);
          mul.order = 1'(order);
          alu.a = src_t'(code);
          alu.order = (order == 0);
          tick();
        end
      end
    end
  endtask

  task automatic fill_state();
    for (int i = 0; i < BANK_DEPTH; i++) begin
      issue_load(i, rand_fe());
      eb_we = 1'b1;
      eb_half = 1'(i >> 2);
      eb_coord = 2'(i);
      eb_data = rand_fe();
      if (i < NUM_FLAGS) issue_alu(A_FSET, 1'b0, 0, SRC_BANK, SRC_BANK, i, 10'd1);
      tick();
    end
    load_bank(2, t_root[0][3]);
    tick();
    curve = CURVE_JUBJUB;
    issue_alu(A_ROOT16, 1'b0, 0, SRC_BANK + src_t'(2), SRC_BANK, 0, '0);
    tick();
    issue_alu(M_SWAP, 1'b0, 0, SRC_BANK, SRC_BANK, 0, '0);
    tick();
  endtask

  task automatic sweep();
    for (int i = 0; i < BANK_DEPTH; i++) begin
      mul.a = SRC_BANK + src_t'(i);
      mul.b = SRC_EB + src_t'(i % EB_COORDS);
      tick();
    end
  endtask

  task automatic test_clear();
    fill_state();
    issue_load(4, rand_fe());
    repeat (L_MUL - 1) tick();
    issue_alu(A_MOV, 1'b0, 3, SRC_BANK, SRC_BANK, 0, '0);
    tick();
    clear   = 1'b1;
    eb_we   = 1'b1;
    eb_data = rand_fe();
    issue_alu(A_ADD, 1'b0, 5, SRC_K + src_t'(K_ONE), SRC_K + src_t'(K_ONE), 0, '0);
    tick();
    if (dut.u_alu.stage_q !== '0) fail("ALU stage not cleared");
    if (flags !== '0 || digit0 !== '0 || eb_cur !== 1'b0) fail("flags, digits or half not cleared");
    sweep();
    issue_alu(M_SWAP, 1'b0, 0, SRC_BANK, SRC_BANK, 0, '0);
    tick();
    sweep();
  endtask

  // Every op code against the decode that the bank's assertions use
  task automatic test_decode();
    for (int code = 0; code < 2 ** $bits(alu_op_e); code++) begin
      alu_op_e op;
      logic defined;
      logic reads_a;
      logic reads_b;
      op = alu_op_e'(code);
      defined = 1'b0;
      reads_a = 1'b0;
      reads_b = 1'b0;
      case (op)
        A_ADD, A_SUB, A_CSEL, A_EQ: {defined, reads_a, reads_b} = 3'b111;
        A_CNEG, A_MOV, A_CLR255, A_LTM, A_BIT, A_ROOT16, M_WR, S_SCL, S_RES:
        {defined, reads_a} = 2'b11;
        A_NOP, A_FLOP, A_FSET, A_LUT, M_RD, M_SWAP, S_DIG, S_VERD, S_TB, S_BLND: defined = 1'b1;
        default: ;
      endcase
      if (dut.op_defined(op) !== defined)
        fail($sformatf("op code %0d taken as %s", code, defined ? "undefined" : "defined"));
      if (alu_reads_a(op) !== reads_a) fail($sformatf("source a use of op code %0d differs", code));
      if (alu_reads_b(op) !== reads_b) fail($sformatf("source b use of op code %0d differs", code));
    end
    for (int code = 0; code < NumSrcCodes; code++) begin
      logic defined;
      defined = code < 20 || (code >= 32 && code < 32 + NumConsts) || (code >= 64 && code < 84);
      if (dut.src_defined(src_t'(code)) !== defined)
        fail($sformatf("source code %02h taken as %s", code, defined ? "undefined" : "defined"));
    end
  endtask

  // --------------------------------------------------------------------------
  // Random test
  // --------------------------------------------------------------------------
  function automatic logic needs_reduced_a(input alu_op_e op);
    return op == A_ADD || op == A_SUB || op == A_CNEG;
  endfunction

  function automatic logic needs_reduced_b(input alu_op_e op);
    return op == A_ADD || op == A_SUB;
  endfunction

  task automatic test_random();
    for (int cycle = 0; cycle < RandomCycles; cycle++) begin
      logic alu_conflict;
      fe_t  m;

      if ($urandom % 100 == 0) curve = curve_e'($urandom % NumCurves);
      if ($urandom % 100 == 0) job_curve = curve_e'($urandom);
      if ($urandom % 50 == 0) rand_operands();
      base = 3'($urandom);

      if (stub_due.exists(now)) mul_rsp = stub_due[now];
      if ($urandom % 4 == 0) begin
        eb_we = 1'b1;
        eb_half = 1'($urandom);
        eb_coord = 2'($urandom);
        eb_data = rand_value();
      end
      dig_sign = 1'($urandom);
      dig_abs = 4'($urandom % 9);

      issue = $urandom % 4 != 0;
      mul.en = $urandom % 4 != 0;
      mul.order = 1'($urandom);
      mul.dst = 4'($urandom);
      mul.a = rand_src(!(issue && mul.en));
      mul.b = rand_src(!(issue && mul.en));
      if ($urandom % 2 == 0) begin
        load_valid = 1'b1;
        load_value = rand_value();
      end

      alu.op = rand_op();
      if (curve == CURVE_ED25519 && alu.op inside {A_ROOT16, A_LUT}) alu.op = A_MOV;
      alu.order = 1'($urandom);
      alu.dst = 4'($urandom);
      alu.flag = 3'($urandom);
      alu.imm = 10'($urandom);
      alu.a = rand_src(!issue);
      alu.b = rand_src(!issue);

      // Name the entry of the product arriving now on one source at times
      if (m_due.exists(now) && $urandom % 3 == 0) begin
        case ($urandom % 4)
          0: mul.a = SRC_BANK + src_t'(m_due[now]);
          1: mul.b = SRC_BANK + src_t'(m_due[now]);
          2: alu.a = SRC_BANK + src_t'(m_due[now]);
          default: alu.b = SRC_BANK + src_t'(m_due[now]);
        endcase
      end

      // Keep the ALU write clear of a product landing next cycle
      alu_conflict = m_due.exists(now + 1) && m_due[now+1] == alu.dst;
      if (alu_conflict) alu.dst = alu.dst + 4'd1;

      m = modulus_of(alu.order, curve);
      for (int attempt = 0; attempt < 16; attempt++) begin
        if (!issue) break;
        if (needs_reduced_a(alu.op) && m_src(alu.a, alu.order) >= m) alu.a = rand_src(1'b0);
        else if (needs_reduced_b(alu.op) && m_src(alu.b, alu.order) >= m) alu.b = rand_src(1'b0);
        else break;
      end
      if (issue && ((needs_reduced_a(
              alu.op
          ) && m_src(
              alu.a, alu.order
          ) >= m) || (needs_reduced_b(
              alu.op
          ) && m_src(
              alu.b, alu.order
          ) >= m))) begin
        alu.op = A_MOV;
      end

      clear = $urandom % 500 == 0;
      tick();
    end
    // Idle until the last products and ALU ops have written their entries
    repeat (L_MUL + 1) tick();
  endtask

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL tb_frf: watchdog expired");
    $fatal(1);
  end

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin
    errors = 0;
    ops_checked = 0;
    expect_valid = 1'b0;
    now = 0;
    seed = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    curve = CURVE_ED25519;
    m_const_curve = CURVE_ED25519;
    m_copy_curve = CURVE_ED25519;
    m_const_live = 1'b0;
    base = '0;
    opl = '0;
    oph = '0;
    pt = '0;
    z = '0;
    set_idle();
    model_clear();
    load_tables();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    test_decode();
    sweep();
    test_sources();
    test_latency();
    test_kill();
    test_entry_buffer();
    test_flag_ops();
    for (int table_sel = 0; table_sel < NumTables; table_sel++) test_roots(table_sel);
    test_clear();
    test_limits();
    rand_operands();
    test_random();
    test_clear();

    if (ops_checked < 1000) fail($sformatf("only %0d ALU ops checked", ops_checked));
    if (errors == 0) begin
      $display("PASS tb_frf");
      $finish;
    end else begin
      $display("FAIL tb_frf: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
