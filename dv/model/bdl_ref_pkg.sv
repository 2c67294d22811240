// ============================================================================
// bdl_ref_pkg.sv : transaction-level reference model
// ============================================================================

// Every function and task below is kept out of line in Verilator
// (no_inline_task), because inlining them at each call made the top-level
// testbench's C++ too large to compile.
package bdl_ref_pkg;

  import bdl_pkg::*;

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------
  typedef logic [511:0] wide_t;
  typedef logic [1023:0] dwide_t;

  typedef struct packed {
    fe_t x;
    fe_t y;
  } point_t;

  typedef struct packed {
    logic ok;
    fe_t  value;
  } root_t;

  typedef enum logic [2:0] {
    DEC_OK          = 3'd0,
    DEC_Y_RANGE     = 3'd1,
    DEC_NON_SQUARE  = 3'd2,
    DEC_ZERO_SIGN   = 3'd3,
    DEC_SMALL_ORDER = 3'd4,
    DEC_SUBGROUP    = 3'd5
  } decode_e;

  typedef struct packed {
    decode_e verdict;
    point_t  pt;
  } decoded_t;

  // Slot contents as the testbench tracks them
  typedef struct packed {
    logic   ready;
    curve_e curve;
    point_t base;
  } slot_model_t;

  // Operand area of one job, byte k at bits [8k+7:8k]
  localparam int unsigned OPND_BYTES = 256;
  typedef logic [OPND_BYTES*8-1:0] opnd_t;

  typedef struct packed {
    status_e code;
    logic    has_result;
    fe_t     result;
  } job_expect_t;

  localparam bdl_cfg_t CFG = BDL_CFG_DEFAULT;

  // Comb geometry
  localparam int unsigned COMB_TEETH = 5;
  localparam int unsigned COMB_TABLES = 4;
  localparam int unsigned COMB_COLUMNS = 13;
  localparam int unsigned COMB_ROW_BITS = 52;

  // --------------------------------------------------------------------------
  // Curve constants
  // --------------------------------------------------------------------------
  function automatic fe_t field_p(input curve_e c);
    /*verilator no_inline_task*/
    return CFG.curve[c].p.modulus;
  endfunction

  function automatic fe_t order_l(input curve_e c);
    /*verilator no_inline_task*/
    return CFG.curve[c].l.modulus;
  endfunction

  function automatic fe_t curve_d(input curve_e c);
    /*verilator no_inline_task*/
    return CFG.curve[c].d;
  endfunction

  function automatic point_t generator(input curve_e c);
    /*verilator no_inline_task*/
    return '{x: CFG.curve[c].gx, y: CFG.curve[c].gy};
  endfunction

  function automatic point_t identity();
    /*verilator no_inline_task*/
    return '{x: '0, y: fe_t'(1)};
  endfunction

  // --------------------------------------------------------------------------
  // Modular arithmetic on any modulus
  // --------------------------------------------------------------------------
  function automatic fe_t mod_reduce(input wide_t a, input fe_t m);
    /*verilator no_inline_task*/
    return fe_t'(a % wide_t'(m));
  endfunction

  function automatic fe_t mod_add(input fe_t a, input fe_t b, input fe_t m);
    /*verilator no_inline_task*/
    return mod_reduce(wide_t'(a) + wide_t'(b), m);
  endfunction

  function automatic fe_t mod_sub(input fe_t a, input fe_t b, input fe_t m);
    /*verilator no_inline_task*/
    wide_t ar = wide_t'(mod_reduce(wide_t'(a), m));
    wide_t br = wide_t'(mod_reduce(wide_t'(b), m));
    return mod_reduce(ar + wide_t'(m) - br, m);
  endfunction

  function automatic fe_t mod_mul(input fe_t a, input fe_t b, input fe_t m);
    /*verilator no_inline_task*/
    return mod_reduce(wide_t'(a) * wide_t'(b), m);
  endfunction

  function automatic fe_t mod_pow(input fe_t a, input fe_t e, input fe_t m);
    /*verilator no_inline_task*/
    fe_t r = mod_reduce(wide_t'(1), m);
    fe_t base = mod_reduce(wide_t'(a), m);
    for (int i = 255; i >= 0; i--) begin
      r = mod_mul(r, r, m);
      if (e[i]) r = mod_mul(r, base, m);
    end
    return r;
  endfunction

  // Binary extended Euclid, odd modulus, zero maps to zero
  function automatic fe_t mod_inv(input fe_t a, input fe_t m);
    /*verilator no_inline_task*/
    logic [256:0] u = 257'(mod_reduce(wide_t'(a), m));
    logic [256:0] v = 257'(m);
    logic [256:0] x1 = 257'(1);
    logic [256:0] x2 = '0;
    logic [256:0] mm = 257'(m);
    if (u == '0) return '0;
    while (u != 257'(1) && v != 257'(1)) begin
      while (!u[0]) begin
        u  = u >> 1;
        x1 = x1[0] ? (x1 + mm) >> 1 : x1 >> 1;
      end
      while (!v[0]) begin
        v  = v >> 1;
        x2 = x2[0] ? (x2 + mm) >> 1 : x2 >> 1;
      end
      if (u >= v) begin
        u  = u - v;
        x1 = (x1 >= x2) ? x1 - x2 : x1 + mm - x2;
      end else begin
        v  = v - u;
        x2 = (x2 >= x1) ? x2 - x1 : x2 + mm - x1;
      end
    end
    return (u == 257'(1)) ? fe_t'(x1) : fe_t'(x2);
  endfunction

  // Montgomery form with R = 2^256
  function automatic fe_t to_mont(input fe_t a, input fe_t m);
    /*verilator no_inline_task*/
    return mod_reduce({a, 256'b0}, m);
  endfunction

  // --------------------------------------------------------------------------
  // Field operations
  // --------------------------------------------------------------------------
  function automatic fe_t f_add(input curve_e c, input fe_t a, input fe_t b);
    /*verilator no_inline_task*/
    return mod_add(a, b, field_p(c));
  endfunction

  function automatic fe_t f_sub(input curve_e c, input fe_t a, input fe_t b);
    /*verilator no_inline_task*/
    return mod_sub(a, b, field_p(c));
  endfunction

  function automatic fe_t f_mul(input curve_e c, input fe_t a, input fe_t b);
    /*verilator no_inline_task*/
    return mod_mul(a, b, field_p(c));
  endfunction

  function automatic fe_t f_neg(input curve_e c, input fe_t a);
    /*verilator no_inline_task*/
    return mod_sub('0, a, field_p(c));
  endfunction

  function automatic fe_t f_inv(input curve_e c, input fe_t a);
    /*verilator no_inline_task*/
    return mod_inv(a, field_p(c));
  endfunction

  function automatic logic f_is_square(input curve_e c, input fe_t a);
    /*verilator no_inline_task*/
    fe_t p = field_p(c);
    if (mod_reduce(wide_t'(a), p) == '0) return 1'b1;
    return mod_pow(a, (p - fe_t'(1)) >> 1, p) == fe_t'(1);
  endfunction

  // Tonelli-Shanks, valid for both fields
  function automatic root_t f_sqrt(input curve_e c, input fe_t a);
    /*verilator no_inline_task*/
    fe_t p = field_p(c);
    fe_t q = p - fe_t'(1);
    int unsigned s = 0;
    int unsigned m;
    int unsigned i;
    fe_t z = fe_t'(2);
    fe_t cc, t, r, b, tt;
    root_t res;

    res.ok = 1'b0;
    res.value = '0;
    if (mod_reduce(wide_t'(a), p) == '0) begin
      res.ok = 1'b1;
      return res;
    end
    if (!f_is_square(c, a)) return res;

    while (!q[0]) begin
      q = q >> 1;
      s++;
    end
    while (f_is_square(c, z)) z = z + fe_t'(1);

    m  = s;
    cc = mod_pow(z, q, p);
    t  = mod_pow(a, q, p);
    r  = mod_pow(a, (q + fe_t'(1)) >> 1, p);
    while (t != fe_t'(1)) begin
      i  = 0;
      tt = t;
      while (tt != fe_t'(1)) begin
        tt = mod_mul(tt, tt, p);
        i++;
      end
      b = cc;
      for (int unsigned j = 0; j + i + 1 < m; j++) b = mod_mul(b, b, p);
      m  = i;
      cc = mod_mul(b, b, p);
      t  = mod_mul(t, cc, p);
      r  = mod_mul(r, b, p);
    end
    res.ok = 1'b1;
    res.value = r;
    return res;
  endfunction

  // --------------------------------------------------------------------------
  // Group law, affine, a = -1
  // --------------------------------------------------------------------------
  function automatic logic on_curve(input curve_e c, input point_t pt);
    /*verilator no_inline_task*/
    fe_t p = field_p(c);
    fe_t x2, y2, lhs, rhs;
    if (pt.x >= p || pt.y >= p) return 1'b0;
    x2  = f_mul(c, pt.x, pt.x);
    y2  = f_mul(c, pt.y, pt.y);
    lhs = f_sub(c, y2, x2);
    rhs = f_add(c, fe_t'(1), f_mul(c, curve_d(c), f_mul(c, x2, y2)));
    return lhs == rhs;
  endfunction

  function automatic logic is_identity(input point_t pt);
    /*verilator no_inline_task*/
    return pt.x == '0 && pt.y == fe_t'(1);
  endfunction

  // Complete addition: both denominators share one inversion
  function automatic point_t pt_add(input curve_e c, input point_t a, input point_t b);
    /*verilator no_inline_task*/
    fe_t t, num_x, num_y, den_x, den_y, inv;
    point_t r;
    t = f_mul(c, curve_d(c), f_mul(c, f_mul(c, a.x, b.x), f_mul(c, a.y, b.y)));
    num_x = f_add(c, f_mul(c, a.x, b.y), f_mul(c, a.y, b.x));
    num_y = f_add(c, f_mul(c, a.y, b.y), f_mul(c, a.x, b.x));
    den_x = f_add(c, fe_t'(1), t);
    den_y = f_sub(c, fe_t'(1), t);
    inv = f_inv(c, f_mul(c, den_x, den_y));
    r.x = f_mul(c, num_x, f_mul(c, den_y, inv));
    r.y = f_mul(c, num_y, f_mul(c, den_x, inv));
    return r;
  endfunction

  function automatic point_t pt_dbl(input curve_e c, input point_t a);
    /*verilator no_inline_task*/
    return pt_add(c, a, a);
  endfunction

  function automatic point_t pt_neg(input curve_e c, input point_t a);
    /*verilator no_inline_task*/
    return '{x: f_neg(c, a.x), y: a.y};
  endfunction

  function automatic point_t pt_sub(input curve_e c, input point_t a, input point_t b);
    /*verilator no_inline_task*/
    return pt_add(c, a, pt_neg(c, b));
  endfunction

  // Plain binary ladder over a 512-bit scalar, no reduction
  function automatic point_t pt_mul_wide(input curve_e c, input wide_t k, input point_t pt);
    /*verilator no_inline_task*/
    point_t acc = identity();
    int top = -1;
    for (int i = 511; i >= 0; i--) begin
      if (k[i]) begin
        top = i;
        break;
      end
    end
    for (int i = top; i >= 0; i--) begin
      acc = pt_dbl(c, acc);
      if (k[i]) acc = pt_add(c, acc, pt);
    end
    return acc;
  endfunction

  function automatic point_t pt_mul(input curve_e c, input fe_t k, input point_t pt);
    /*verilator no_inline_task*/
    return pt_mul_wide(c, wide_t'(k), pt);
  endfunction

  function automatic logic pt_equal(input point_t a, input point_t b);
    /*verilator no_inline_task*/
    return a.x == b.x && a.y == b.y;
  endfunction

  // --------------------------------------------------------------------------
  // Encoding
  // --------------------------------------------------------------------------
  function automatic fe_t compress(input point_t pt);
    /*verilator no_inline_task*/
    return {pt.x[0], pt.y[254:0]};
  endfunction

  function automatic decoded_t decompress(input curve_e c, input fe_t enc);
    /*verilator no_inline_task*/
    fe_t  p = field_p(c);
    fe_t  y = {1'b0, enc[254:0]};
    logic sign = enc[255];
    fe_t y2, u, v;
    root_t root;
    decoded_t res;

    res.verdict = DEC_OK;
    res.pt = identity();
    if (y >= p) begin
      res.verdict = DEC_Y_RANGE;
      return res;
    end
    y2 = f_mul(c, y, y);
    u = f_sub(c, y2, fe_t'(1));
    v = f_add(c, f_mul(c, curve_d(c), y2), fe_t'(1));
    root = f_sqrt(c, f_mul(c, u, f_inv(c, v)));
    if (!root.ok) begin
      res.verdict = DEC_NON_SQUARE;
      return res;
    end
    if (root.value == '0 && sign) begin
      res.verdict = DEC_ZERO_SIGN;
      return res;
    end
    res.pt.y = y;
    res.pt.x = (root.value[0] == sign) ? root.value : f_neg(c, root.value);
    if (is_identity(pt_mul(c, fe_t'(CFG.curve[c].cofactor), res.pt))) begin
      res.verdict = DEC_SMALL_ORDER;
      return res;
    end
    if (!is_identity(pt_mul(c, order_l(c), res.pt))) begin
      res.verdict = DEC_SUBGROUP;
      return res;
    end
    return res;
  endfunction

  // --------------------------------------------------------------------------
  // Scalars
  // --------------------------------------------------------------------------
  function automatic fe_t reduce_wide(input curve_e c, input wide_t x);
    /*verilator no_inline_task*/
    return mod_reduce(x, order_l(c));
  endfunction

  function automatic fe_t reduce_scalar(input curve_e c, input fe_t k);
    /*verilator no_inline_task*/
    return mod_reduce(wide_t'(k), order_l(c));
  endfunction

  function automatic fe_t s_add(input curve_e c, input fe_t a, input fe_t b);
    /*verilator no_inline_task*/
    return mod_add(reduce_scalar(c, a), reduce_scalar(c, b), order_l(c));
  endfunction

  // Comb index of table t at column j: bit i is scalar bit 52i + 13t + j
  function automatic logic [4:0] comb_index(input fe_t k, input int unsigned t,
                                            input int unsigned j);
    /*verilator no_inline_task*/
    logic [  4:0] e;
    logic [259:0] kk = 260'(k);
    for (int unsigned i = 0; i < COMB_TEETH; i++) e[i] = kk[COMB_ROW_BITS*i+COMB_COLUMNS*t+j];
    return e;
  endfunction

  // Scalar with every digit of column j forced to zero
  function automatic fe_t clear_comb_column(input fe_t k, input int unsigned j);
    /*verilator no_inline_task*/
    fe_t r = k;
    for (int unsigned t = 0; t < COMB_TABLES; t++) begin
      for (int unsigned i = 0; i < COMB_TEETH; i++) begin
        if (COMB_ROW_BITS * i + COMB_COLUMNS * t + j < FE_W) begin
          r[COMB_ROW_BITS*i+COMB_COLUMNS*t+j] = 1'b0;
        end
      end
    end
    return r;
  endfunction

  typedef point_t [COMB_TABLES-1:0][31:0] comb_table_t;

  // Entry e of table t: sum over set bits i of 2^(52i + 13t) P
  function automatic comb_table_t comb_table(input curve_e c, input point_t base);
    /*verilator no_inline_task*/
    point_t [COMB_TEETH*COMB_TABLES-1:0] teeth;
    point_t acc = base;
    comb_table_t table_entries;
    for (int unsigned m = 0; m < COMB_TEETH * COMB_TABLES; m++) begin
      teeth[m] = acc;
      for (int unsigned j = 0; j < COMB_COLUMNS; j++) acc = pt_dbl(c, acc);
    end
    for (int unsigned t = 0; t < COMB_TABLES; t++) begin
      table_entries[t][0] = identity();
      for (int unsigned e = 1; e < 32; e++) begin
        int unsigned low = 0;
        while (!e[low]) low++;
        table_entries[t][e] = pt_add(c, table_entries[t][e&~(1<<low)], teeth[COMB_TABLES*low+t]);
      end
    end
    return table_entries;
  endfunction

  // Stored form (y + x, y - x, 2dxy), Montgomery, identity as (1, 1, 0)
  function automatic logic [2:0][255:0] comb_niels(input curve_e c, input point_t pt);
    /*verilator no_inline_task*/
    logic [2:0][255:0] row;
    fe_t p = field_p(c);
    row[0] = to_mont(f_add(c, pt.y, pt.x), p);
    row[1] = to_mont(f_sub(c, pt.y, pt.x), p);
    row[2] = to_mont(f_mul(c, f_mul(c, fe_t'(2), curve_d(c)), f_mul(c, pt.x, pt.y)), p);
    return row;
  endfunction

  // Comb evaluation through the table entries, as the engine walks it
  function automatic point_t comb_mul(input curve_e c, input fe_t k, input point_t base);
    /*verilator no_inline_task*/
    comb_table_t table_entries = comb_table(c, base);
    point_t acc = identity();
    fe_t kr = reduce_scalar(c, k);
    for (int j = COMB_COLUMNS - 1; j >= 0; j--) begin
      if (j != COMB_COLUMNS - 1) acc = pt_dbl(c, acc);
      for (int unsigned t = 0; t < COMB_TABLES; t++) begin
        acc = pt_add(c, acc, table_entries[t][comb_index(kr, t, j)]);
      end
    end
    return acc;
  endfunction

  // --------------------------------------------------------------------------
  // Commitments
  // --------------------------------------------------------------------------
  function automatic point_t commit(input curve_e c, input int unsigned n, input fe_t [7:0] k,
                                    input point_t [7:0] base);
    /*verilator no_inline_task*/
    point_t acc = identity();
    for (int unsigned i = 0; i < n; i++) begin
      acc = pt_add(c, acc, pt_mul(c, reduce_scalar(c, k[i]), base[i]));
    end
    return acc;
  endfunction

  function automatic fe_t commit2_enc(input curve_e c, input fe_t v, input fe_t r, input point_t g,
                                      input point_t h);
    /*verilator no_inline_task*/
    fe_t [7:0] k = '0;
    point_t [7:0] b = '0;
    k[0] = v;
    k[1] = r;
    b[0] = g;
    b[1] = h;
    return compress(commit(c, 2, k, b));
  endfunction

  // --------------------------------------------------------------------------
  // Random valid points and encodings
  // --------------------------------------------------------------------------
  function automatic fe_t rand_fe();
    /*verilator no_inline_task*/
    fe_t r;
    for (int i = 0; i < 8; i++) r[32*i+:32] = $urandom();
    return r;
  endfunction

  function automatic wide_t rand_wide();
    /*verilator no_inline_task*/
    return {rand_fe(), rand_fe()};
  endfunction

  function automatic fe_t rand_scalar(input curve_e c);
    /*verilator no_inline_task*/
    return reduce_wide(c, rand_wide());
  endfunction

  function automatic point_t rand_point(input curve_e c);
    /*verilator no_inline_task*/
    fe_t k;
    do k = rand_scalar(c); while (k == '0);
    return pt_mul(c, k, generator(c));
  endfunction

  // Point of order exactly 8 (valid for the subgroup test's rejection)
  function automatic point_t order8_point(input curve_e c);
    /*verilator no_inline_task*/
    fe_t y = fe_t'(2);
    decoded_t dec;
    point_t q;
    forever begin
      dec.verdict = DEC_OK;
      dec.pt = identity();
      begin
        fe_t y2 = f_mul(c, y, y);
        root_t root = f_sqrt(
            c,
            f_mul(
                c, f_sub(c, y2, fe_t'(1)), f_inv(c, f_add(c, f_mul(c, curve_d(c), y2), fe_t'(1))))
        );
        if (root.ok) begin
          q = pt_mul(c, order_l(c), '{x: root.value, y: y});
          if (!is_identity(pt_mul(c, fe_t'(4), q))) return q;
        end
      end
      y = y + fe_t'(1);
    end
  endfunction

  // Encoding whose y decodes to a non-square x^2
  function automatic fe_t non_square_enc(input curve_e c);
    /*verilator no_inline_task*/
    fe_t y;
    fe_t y2;
    forever begin
      y  = rand_fe() % field_p(c);
      y2 = f_mul(c, y, y);
      if (!f_is_square(
              c,
              f_mul(
                  c, f_sub(c, y2, fe_t'(1)), f_inv(c, f_add(c, f_mul(c, curve_d(c), y2), fe_t'(1))))
          )) begin
        return y;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Expected outcome of one job
  // --------------------------------------------------------------------------
  function automatic fe_t opnd_fe(input opnd_t opnd, input int unsigned index);
    /*verilator no_inline_task*/
    return opnd[256*index+:256];
  endfunction

  function automatic wide_t opnd_wide(input opnd_t opnd);
    /*verilator no_inline_task*/
    return opnd[511:0];
  endfunction

  // Scalar k of a job: from the operand area or from a key slot
  function automatic wide_t job_scalar(input bdl_desc_t desc, input opnd_t opnd,
                                       input int unsigned index, input key_t [7:0] keys);
    /*verilator no_inline_task*/
    int unsigned first = (desc.mode == MODE_VARMUL) ? 1 : 0;
    for (int s = 0; s < 2; s++) begin
      if (desc.key_sel[s].en && desc.key_sel[s].scalar == 3'(index)) begin
        return keys[desc.key_sel[s].slot];
      end
    end
    return wide_t'(opnd_fe(opnd, first + index));
  endfunction

  function automatic job_expect_t expect_job(
      input bdl_desc_t desc, input opnd_t opnd, input key_t [7:0] keys, input logic [7:0] key_valid,
      input slot_model_t [7:0] slots, input int unsigned num_slots);
    /*verilator no_inline_task*/
    job_expect_t res;
    curve_e c = desc.curve;
    int unsigned n;
    decoded_t dec;
    point_t acc;
    fe_t k;

    res.code = ST_OK;
    res.has_result = 1'b0;
    res.result = '0;

    // Descriptor checks
    if (!(desc.mode inside {MODE_COMMIT2, MODE_COMMITN, MODE_VARMUL, MODE_BUILD, MODE_REDUCE,
                            MODE_VALIDATE})) begin
      res.code = ST_BAD_DESC;
      return res;
    end
    if (desc.mode == MODE_COMMIT2 && desc.num_bases != 4'd2) begin
      res.code = ST_BAD_DESC;
      return res;
    end
    if (desc.mode == MODE_COMMITN && (desc.num_bases == 0 || int'(desc.num_bases) > MAX_BASES)) begin
      res.code = ST_BAD_DESC;
      return res;
    end
    n = (desc.mode inside {MODE_COMMIT2, MODE_COMMITN}) ? int'(desc.num_bases) : 1;
    if (desc.mode inside {MODE_COMMIT2, MODE_COMMITN}) begin
      for (int unsigned i = 0; i < n; i++) begin
        if (int'(desc.slots[i]) >= num_slots) begin
          res.code = ST_BAD_DESC;
          return res;
        end
      end
    end
    if (desc.mode == MODE_BUILD && int'(desc.build_slot) >= num_slots) begin
      res.code = ST_BAD_DESC;
      return res;
    end
    for (int s = 0; s < 2; s++) begin
      if (desc.key_sel[s].en && (!(desc.mode inside {MODE_COMMIT2, MODE_COMMITN, MODE_VARMUL}) ||
                                 int'(desc.key_sel[s].scalar) >= n)) begin
        res.code = ST_BAD_DESC;
        return res;
      end
    end
    if (desc.key_sel[0].en && desc.key_sel[1].en &&
        desc.key_sel[0].scalar == desc.key_sel[1].scalar) begin
      res.code = ST_BAD_DESC;
      return res;
    end
    if (desc.opnd_addr[2:0] != '0 || desc.status_addr[2:0] != '0) begin
      res.code = ST_BAD_DESC;
      return res;
    end
    if (desc.result_addr[4:0] != '0 &&
        desc.mode inside {MODE_COMMIT2, MODE_COMMITN, MODE_VARMUL, MODE_REDUCE}) begin
      res.code = ST_BAD_DESC;
      return res;
    end

    // Key slots, then table slots
    for (int s = 0; s < 2; s++) begin
      if (desc.key_sel[s].en && !key_valid[desc.key_sel[s].slot]) begin
        res.code = ST_KEY;
        return res;
      end
    end
    if (desc.mode inside {MODE_COMMIT2, MODE_COMMITN}) begin
      for (int unsigned i = 0; i < n; i++) begin
        if (!slots[desc.slots[i]].ready || slots[desc.slots[i]].curve != c) begin
          res.code = ST_SLOT;
          return res;
        end
      end
    end

    unique case (desc.mode)
      MODE_COMMIT2, MODE_COMMITN: begin
        acc = identity();
        for (int unsigned i = 0; i < n; i++) begin
          k   = reduce_wide(c, job_scalar(desc, opnd, i, keys));
          acc = pt_add(c, acc, pt_mul(c, k, slots[desc.slots[i]].base));
        end
        res.has_result = 1'b1;
        res.result = compress(acc);
      end
      MODE_VARMUL: begin
        dec = decompress(c, opnd_fe(opnd, 0));
        if (dec.verdict != DEC_OK) begin
          res.code = ST_INVALID;
          return res;
        end
        k = reduce_wide(c, job_scalar(desc, opnd, 0, keys));
        res.has_result = 1'b1;
        res.result = compress(pt_mul(c, k, dec.pt));
      end
      MODE_BUILD, MODE_VALIDATE: begin
        dec = decompress(c, opnd_fe(opnd, 0));
        if (dec.verdict != DEC_OK) res.code = ST_INVALID;
      end
      MODE_REDUCE: begin
        res.has_result = 1'b1;
        res.result = reduce_wide(c, opnd_wide(opnd));
      end
      default: res.code = ST_BAD_DESC;
    endcase
    return res;
  endfunction

  // --------------------------------------------------------------------------
  // Constant check
  // --------------------------------------------------------------------------
  function automatic int unsigned check_modulus(input string name, input bdl_mod_t m);
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    fe_t r2;
    logic [63:0] prod;
    if (!m.modulus[0]) begin
      $display("MODEL %s: modulus is even", name);
      errors++;
    end
    if (mod_pow(fe_t'(2), m.modulus - fe_t'(1), m.modulus) != fe_t'(1)) begin
      $display("MODEL %s: modulus fails the Fermat test", name);
      errors++;
    end
    if (m.r1 != mod_reduce({255'b0, 1'b1, 256'b0}, m.modulus)) begin
      $display("MODEL %s: R mod M is wrong", name);
      errors++;
    end
    r2 = mod_mul(m.r1, m.r1, m.modulus);
    if (m.r2 != r2) begin
      $display("MODEL %s: R^2 mod M is wrong", name);
      errors++;
    end
    if (m.r3 != mod_mul(r2, m.r1, m.modulus)) begin
      $display("MODEL %s: R^3 mod M is wrong", name);
      errors++;
    end
    prod = m.modulus[63:0] * m.ninv;
    if (prod != '1) begin
      $display("MODEL %s: -M^-1 mod 2^64 is wrong", name);
      errors++;
    end
    return errors;
  endfunction

  function automatic int unsigned check_curve(input string name, input curve_e c);
    /*verilator no_inline_task*/
    bdl_curve_t cv = CFG.curve[c];
    fe_t p = cv.p.modulus;
    int unsigned errors = 0;
    fe_t sqrtm1;

    errors += check_modulus({name, " p"}, cv.p);
    errors += check_modulus({name, " l"}, cv.l);
    if (f_is_square(c, cv.d)) begin
      $display("MODEL %s: d is a square", name);
      errors++;
    end
    if (cv.cofactor != 4'd8) begin
      $display("MODEL %s: cofactor is not 8", name);
      errors++;
    end
    if (!on_curve(c, generator(c))) begin
      $display("MODEL %s: generator is not on the curve", name);
      errors++;
    end
    if (!is_identity(pt_mul(c, cv.l.modulus, generator(c)))) begin
      $display("MODEL %s: l G is not the identity", name);
      errors++;
    end
    if (is_identity(generator(c))) begin
      $display("MODEL %s: generator is the identity", name);
      errors++;
    end
    if (cv.d_m != to_mont(cv.d, p)) begin
      $display("MODEL %s: Montgomery d is wrong", name);
      errors++;
    end
    if (cv.d2_m != to_mont(f_add(c, cv.d, cv.d), p)) begin
      $display("MODEL %s: Montgomery 2d is wrong", name);
      errors++;
    end
    if (cv.gx_m != to_mont(cv.gx, p) || cv.gy_m != to_mont(cv.gy, p)) begin
      $display("MODEL %s: Montgomery generator is wrong", name);
      errors++;
    end
    if (c == CURVE_ED25519) begin
      sqrtm1 = mod_pow(fe_t'(2), (p - fe_t'(1)) >> 2, p);
      if (cv.sqrtm1_m != to_mont(sqrtm1, p)) begin
        $display("MODEL %s: Montgomery sqrt(-1) is wrong", name);
        errors++;
      end
      if (f_mul(c, sqrtm1, sqrtm1) != p - fe_t'(1)) begin
        $display("MODEL %s: sqrt(-1) does not square to -1", name);
        errors++;
      end
    end
    return errors;
  endfunction

  // Stops the run before any test trusts a wrong constant
  task automatic check_constants();
    /*verilator no_inline_task*/
    int unsigned errors;
    errors = check_curve("Ed25519", CURVE_ED25519) + check_curve("Jubjub", CURVE_JUBJUB);
    if (BDL_CFG_PNR.curve != BDL_CFG_DEFAULT.curve) begin
      $display("MODEL configurations disagree on the curve constants");
      errors++;
    end
    if (errors != 0) $fatal(1, "MODEL constant check failed with %0d errors", errors);
    $display("MODEL constants checked");
  endtask

endpackage
