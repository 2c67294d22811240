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

  // Unsigned comb of release 1.0; the signed comb takes its geometry from bdl_pkg
  localparam int unsigned UNSIGNED_TEETH = 5;
  localparam int unsigned COMB_COLUMNS = 13;
  localparam int unsigned COMB_ROW_BITS = 52;

  // Rows of one VARMUL k-table entry
  localparam int unsigned VAR_ROWS = 4;

  // Entropy words in the order a job took them, word 0 first
  typedef logic [31:0] entropy_seq_t[$];

  // Table-RAM rows in the order a job reads them
  typedef row_t row_seq_t[$];

  // Masks m_t of the four tables of a slot, m_t at [t]
  typedef logic [COMB_TABLES-1:0][MASK_W-1:0] comb_masks_t;

  // Entropy of one job, split
  typedef struct packed {
    logic [31:0]           z;
    rho_t [MAX_BASES-1:0]  rho;
    comb_masks_t           build_masks;
    logic [VAR_MASK_W-1:0] var_mask;
  } job_entropy_t;

  // Signed comb lookup of one table and column
  typedef struct packed {
    logic              neg;
    logic [MASK_W-1:0] index;
    logic [MASK_W-1:0] pos;
  } comb_lookup_t;

  // Odd digit of one VARMUL window
  typedef struct packed {
    logic signed [4:0]     digit;
    logic                  neg;
    logic [2:0]            index;
    logic [VAR_MASK_W-1:0] pos;
  } var_digit_t;

  // Stored entry (y + x, y - x, 2dxy), Montgomery form
  typedef logic [ENTRY_ROWS-1:0][FE_W-1:0] niels_t;

  // Rows of one slot, row 384 s + offset at [offset]
  typedef fe_t slot_image_t[SLOT_ROWS];

  // --------------------------------------------------------------------------
  // Curve constants
  // --------------------------------------------------------------------------
  // Pallas, y^2 = x^3 + 5 over F_p of prime order q with generator (-1, 2),
  // as the Pasta curves are published. The model takes p and q from here,
  // and the configuration's Pallas entry must match them. The published
  // decimal forms of p and q are 2^254 plus the low parts below, which the
  // self-check compares.
  localparam fe_t PALLAS_P =
      256'h4000000000000000_0000000000000000_224698fc094cf91b_992d30ed00000001;
  localparam fe_t PALLAS_Q =
      256'h4000000000000000_0000000000000000_224698fc0994a8dd_8c46eb2100000001;
  localparam fe_t PALLAS_B = 256'd5;
  localparam fe_t PALLAS_GX =
      256'h4000000000000000_0000000000000000_224698fc094cf91b_992d30ed00000000;
  localparam fe_t PALLAS_GY = 256'd2;
  localparam int unsigned PALLAS_TWO_ADICITY = 32;

  localparam string PALLAS_P_LOW = "45560315531419706090280762371685220353";
  localparam string PALLAS_Q_LOW = "45560315531506369815346746415080538113";

  function automatic fe_t field_p(input curve_e c);
    /*verilator no_inline_task*/
    return (c == CURVE_PALLAS) ? PALLAS_P : CFG.curve[c].p.modulus;
  endfunction

  function automatic fe_t order_l(input curve_e c);
    /*verilator no_inline_task*/
    return (c == CURVE_PALLAS) ? PALLAS_Q : CFG.curve[c].l.modulus;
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

  // Curve byte of a descriptor that the ring refuses in its mode. Every
  // mode runs on the three curves, so only a value past Pallas is refused.
  function automatic logic curve_refused(input logic [7:0] curve, input mode_e mode);
    /*verilator no_inline_task*/
    return curve > 8'(CURVE_PALLAS);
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

  function automatic fe_t from_mont(input fe_t a, input fe_t m);
    /*verilator no_inline_task*/
    return mod_mul(a, mod_inv(mod_reduce({255'b0, 1'b1, 256'b0}, m), m), m);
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

  function automatic logic mod_is_square(input fe_t a, input fe_t p);
    /*verilator no_inline_task*/
    if (mod_reduce(wide_t'(a), p) == '0) return 1'b1;
    return mod_pow(a, (p - fe_t'(1)) >> 1, p) == fe_t'(1);
  endfunction

  // Tonelli-Shanks, valid for any odd prime field
  function automatic root_t mod_sqrt(input fe_t a, input fe_t p);
    /*verilator no_inline_task*/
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
    if (!mod_is_square(a, p)) return res;

    while (!q[0]) begin
      q = q >> 1;
      s++;
    end
    while (mod_is_square(z, p)) z = z + fe_t'(1);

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

  function automatic logic f_is_square(input curve_e c, input fe_t a);
    /*verilator no_inline_task*/
    return mod_is_square(a, field_p(c));
  endfunction

  function automatic root_t f_sqrt(input curve_e c, input fe_t a);
    /*verilator no_inline_task*/
    return mod_sqrt(a, field_p(c));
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

  function automatic logic in_subgroup(input curve_e c, input point_t pt);
    /*verilator no_inline_task*/
    return is_identity(pt_mul(c, order_l(c), pt));
  endfunction

  // Order exactly 2^e
  function automatic logic has_order_pow2(input curve_e c, input point_t pt, input int unsigned e);
    /*verilator no_inline_task*/
    point_t acc = pt;
    for (int unsigned i = 1; i < e; i++) acc = pt_dbl(c, acc);
    return !is_identity(acc) && is_identity(pt_dbl(c, acc));
  endfunction

  // --------------------------------------------------------------------------
  // Encoding
  // --------------------------------------------------------------------------
  function automatic fe_t compress(input point_t pt);
    /*verilator no_inline_task*/
    return {pt.x[0], pt.y[254:0]};
  endfunction

  // A batch base skips the subgroup test, so a point with a torsion
  // component decodes as valid there
  function automatic decoded_t decode_point(input curve_e c, input fe_t enc, input logic subgroup);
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
    if (subgroup && !in_subgroup(c, res.pt)) begin
      res.verdict = DEC_SUBGROUP;
      return res;
    end
    return res;
  endfunction

  function automatic decoded_t decompress(input curve_e c, input fe_t enc);
    /*verilator no_inline_task*/
    return decode_point(c, enc, 1'b1);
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
    for (int unsigned i = 0; i < UNSIGNED_TEETH; i++) e[i] = kk[COMB_ROW_BITS*i+COMB_COLUMNS*t+j];
    return e;
  endfunction

  // Scalar with every digit of column j forced to zero
  function automatic fe_t clear_comb_column(input fe_t k, input int unsigned j);
    /*verilator no_inline_task*/
    fe_t r = k;
    for (int unsigned t = 0; t < COMB_TABLES; t++) begin
      for (int unsigned i = 0; i < UNSIGNED_TEETH; i++) begin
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
    point_t [UNSIGNED_TEETH*COMB_TABLES-1:0] teeth;
    point_t acc = base;
    comb_table_t table_entries;
    for (int unsigned m = 0; m < UNSIGNED_TEETH * COMB_TABLES; m++) begin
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
  // Windowed Pedersen hash
  // --------------------------------------------------------------------------
  // Message of a PEDHASH, bit k of M at [k], in the whole beats that carry it
  localparam int unsigned PED_MSG_W = 64 * ((PED_BITS_MAX + 63) / 64);
  typedef logic [PED_MSG_W-1:0] ped_msg_t;

  // Segment scalar as two magnitudes, P - N = <M_i>
  typedef struct packed {
    fe_t pos;
    fe_t neg;
  } ped_mag_t;

  function automatic int unsigned ped_segment_count(input int unsigned bit_len);
    /*verilator no_inline_task*/
    return (bit_len + PED_SEG_BITS - 1) / PED_SEG_BITS;
  endfunction

  // Operand bytes 32 on, bits at or past N cleared
  function automatic ped_msg_t ped_message(input opnd_t opnd, input int unsigned bit_len);
    /*verilator no_inline_task*/
    ped_msg_t msg = opnd[256+:PED_MSG_W];
    for (int unsigned k = bit_len; k < PED_MSG_W; k++) msg[k] = 1'b0;
    return msg;
  endfunction

  // Chunk j of segment i: e = (1 - 2 s2)(1 + s0 + 2 s1), zero when missing
  function automatic int ped_chunk(input ped_msg_t msg, input int unsigned bit_len,
                                   input int unsigned seg, input int unsigned j);
    /*verilator no_inline_task*/
    int unsigned k = PED_SEG_BITS * seg + PED_CHUNK_BITS * j;
    int magnitude;
    if (k >= bit_len) return 0;
    magnitude = 1 + int'(msg[k]) + ((k + 1 < bit_len) ? 2 * int'(msg[k+1]) : 0);
    if (k + 2 < bit_len && msg[k+2]) return -magnitude;
    return magnitude;
  endfunction

  // Positive and negative chunks summed apart, each below 2^250.1
  function automatic ped_mag_t ped_magnitudes(input ped_msg_t msg, input int unsigned bit_len,
                                              input int unsigned seg);
    /*verilator no_inline_task*/
    ped_mag_t res = '0;
    int e;
    for (int unsigned j = 0; j < PED_SEG_CHUNKS; j++) begin
      e = ped_chunk(msg, bit_len, seg, j);
      if (e > 0) res.pos += fe_t'(e) << (PED_DIGIT_W * j);
      if (e < 0) res.neg += fe_t'(-e) << (PED_DIGIT_W * j);
    end
    return res;
  endfunction

  // 4 in every digit field of a segment
  function automatic fe_t ped_fill();
    /*verilator no_inline_task*/
    fe_t fill = '0;
    for (int unsigned j = 0; j < PED_SEG_CHUNKS; j++) fill[PED_DIGIT_W*j+:PED_DIGIT_W] = 4'd4;
    return fill;
  endfunction

  // Decoder form of a present segment: field j holds e + 4, which is 4 for
  // a missing chunk, so that P - F = <M_i>
  function automatic fe_t ped_decoder_fields(input ped_msg_t msg, input int unsigned bit_len,
                                             input int unsigned seg);
    /*verilator no_inline_task*/
    fe_t res = '0;
    for (int unsigned j = 0; j < PED_SEG_CHUNKS; j++) begin
      res[PED_DIGIT_W*j+:PED_DIGIT_W] = PED_DIGIT_W'(ped_chunk(msg, bit_len, seg, j) + 4);
    end
    return res;
  endfunction

  // <M_i> mod l
  function automatic fe_t ped_segment_scalar(input curve_e c, input ped_msg_t msg,
                                             input int unsigned bit_len, input int unsigned seg);
    /*verilator no_inline_task*/
    ped_mag_t m = ped_magnitudes(msg, bit_len, seg);
    return mod_sub(m.pos, m.neg, order_l(c));
  endfunction

  // Sum <M_i> G_i, plus r R at base S for a commitment
  function automatic point_t pedhash_point(input curve_e c, input int unsigned bit_len,
                                           input ped_msg_t msg, input logic commit, input fe_t r,
                                           input point_t [7:0] base);
    /*verilator no_inline_task*/
    int unsigned segments = ped_segment_count(bit_len);
    ped_msg_t masked = msg;
    point_t acc = identity();
    for (int unsigned k = bit_len; k < PED_MSG_W; k++) masked[k] = 1'b0;
    for (int unsigned i = 0; i < segments; i++) begin
      acc = pt_add(c, acc, pt_mul(c, ped_segment_scalar(c, masked, bit_len, i), base[i]));
    end
    if (commit) acc = pt_add(c, acc, pt_mul(c, reduce_scalar(c, r), base[segments]));
    return acc;
  endfunction

  // The encoding, or the canonical affine x for the u output
  function automatic fe_t pedhash(input curve_e c, input int unsigned bit_len, input ped_msg_t msg,
                                  input logic commit, input fe_t r, input point_t [7:0] base,
                                  input logic u_out);
    /*verilator no_inline_task*/
    point_t acc = pedhash_point(c, bit_len, msg, commit, r, base);
    return u_out ? acc.x : compress(acc);
  endfunction

  // r of a PEDHASH: operand bytes 0 to 31, or the key reduced mod l
  function automatic fe_t ped_r(input bdl_desc_t desc, input opnd_t opnd, input key_t [7:0] keys);
    /*verilator no_inline_task*/
    if (desc.key_sel[0].en) return reduce_wide(desc.curve, keys[desc.key_sel[0].slot]);
    return opnd_fe(opnd, 0);
  endfunction

  // Descriptor of mode 8: n = S + c, bases 0 to S - 1 the generators and
  // base S the slot of R
  function automatic bdl_desc_t ped_desc(input curve_e c, input int unsigned bit_len,
                                         input logic commit, input logic u_out,
                                         input logic [7:0][2:0] slots, input logic key_en = 1'b0,
                                         input logic [2:0] key_slot = '0);
    /*verilator no_inline_task*/
    bdl_desc_t d = '0;
    d.mode       = MODE_PEDHASH;
    d.curve      = c;
    d.num_bases  = base_idx_t'(ped_segment_count(bit_len) + int'(commit));
    d.slots      = slots;
    d.key_sel[0] = '{en: key_en, slot: key_slot, scalar: 3'd0};
    d.msg_len    = 16'(bit_len);
    d.ped_commit = commit;
    d.ped_u      = u_out;
    return d;
  endfunction

  // Descriptor bytes of mode 8
  function automatic desc_raw_t ped_encode_desc(input bdl_desc_t d);
    /*verilator no_inline_task*/
    desc_raw_t r = '0;
    r[7:0]   = d.mode;
    r[15:8]  = 8'(d.curve);
    r[23:16] = 8'(d.num_bases);
    r[31:24] = 8'(d.build_slot);
    r[47:32] = d.tag;
    for (int k = 0; k < MAX_BASES; k++) r[64+8*k+:8] = 8'(d.slots[k]);
    for (int s = 0; s < 2; s++) begin
      r[128+16*s+:8] = {d.key_sel[s].en, 4'd0, d.key_sel[s].slot};
      r[136+16*s+:8] = 8'(d.key_sel[s].scalar);
    end
    r[160+:16] = d.msg_len;
    r[176+:8]  = 8'(d.ped_commit);
    r[184+:8]  = 8'(d.ped_u);
    r[192+:64] = d.opnd_addr;
    r[256+:64] = d.result_addr;
    r[320+:64] = d.status_addr;
    return r;
  endfunction

  // Refusals of mode 8 that the decoded descriptor can express
  function automatic logic ped_desc_refused(input bdl_desc_t d, input int unsigned num_slots);
    /*verilator no_inline_task*/
    int unsigned n = int'(d.num_bases);
    int unsigned bit_len = int'(d.msg_len);
    if (curve_refused(8'(d.curve), MODE_PEDHASH)) return 1'b1;
    if (bit_len == 0 || bit_len > PED_BITS_MAX || n == 0 || n > MAX_BASES) return 1'b1;
    if (n != ped_segment_count(bit_len) + int'(d.ped_commit)) return 1'b1;
    if (d.key_sel[0].en && !d.ped_commit) return 1'b1;
    if (d.key_sel[0].scalar != '0 || d.key_sel[1] != '0 || d.build_slot != '0) return 1'b1;
    for (int unsigned i = 0; i < n; i++) if (int'(d.slots[i]) >= num_slots) return 1'b1;
    if (d.opnd_addr[2:0] != '0 || d.status_addr[2:0] != '0 || d.result_addr[4:0] != '0) begin
      return 1'b1;
    end
    return 1'b0;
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

  function automatic point_t order2_point(input curve_e c);
    /*verilator no_inline_task*/
    return '{x: '0, y: field_p(c) - fe_t'(1)};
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
  // Pallas types
  // --------------------------------------------------------------------------
  // Affine point, the identity flagged with x = y = 0
  typedef struct packed {
    logic identity;
    fe_t  x;
    fe_t  y;
  } pallas_pt_t;

  typedef enum logic [1:0] {
    PALLAS_DEC_OK         = 2'd0,
    PALLAS_DEC_X_RANGE    = 2'd1,
    PALLAS_DEC_NON_SQUARE = 2'd2,
    PALLAS_DEC_IDENTITY   = 2'd3
  } pallas_dec_e;

  typedef struct packed {
    pallas_dec_e verdict;
    pallas_pt_t  pt;
  } pallas_decoded_t;

  // Montgomery constants of one modulus, R = 2^256
  typedef struct packed {
    fe_t         modulus;
    fe_t         r1;
    fe_t         r2;
    fe_t         r3;
    fe_t         nr2;
    logic [63:0] ninv;
  } pallas_mod_t;

  // --------------------------------------------------------------------------
  // Pallas field and scalar arithmetic
  // --------------------------------------------------------------------------
  function automatic fe_t pallas_f_add(input fe_t a, input fe_t b);
    /*verilator no_inline_task*/
    return mod_add(a, b, PALLAS_P);
  endfunction

  function automatic fe_t pallas_f_sub(input fe_t a, input fe_t b);
    /*verilator no_inline_task*/
    return mod_sub(a, b, PALLAS_P);
  endfunction

  function automatic fe_t pallas_f_mul(input fe_t a, input fe_t b);
    /*verilator no_inline_task*/
    return mod_mul(a, b, PALLAS_P);
  endfunction

  function automatic fe_t pallas_f_neg(input fe_t a);
    /*verilator no_inline_task*/
    return mod_sub('0, a, PALLAS_P);
  endfunction

  function automatic fe_t pallas_f_inv(input fe_t a);
    /*verilator no_inline_task*/
    return mod_inv(a, PALLAS_P);
  endfunction

  function automatic fe_t pallas_f_pow(input fe_t a, input fe_t e);
    /*verilator no_inline_task*/
    return mod_pow(a, e, PALLAS_P);
  endfunction

  function automatic logic pallas_is_square(input fe_t a);
    /*verilator no_inline_task*/
    return mod_is_square(a, PALLAS_P);
  endfunction

  // Odd part t of p - 1
  function automatic fe_t pallas_odd_part();
    /*verilator no_inline_task*/
    return (PALLAS_P - fe_t'(1)) >> PALLAS_TWO_ADICITY;
  endfunction

  // Primitive 2^32-th root of unity 5^t, 5 being a non-residue
  function automatic fe_t pallas_root_of_unity();
    /*verilator no_inline_task*/
    return pallas_f_pow(PALLAS_B, pallas_odd_part());
  endfunction

  function automatic root_t pallas_sqrt(input fe_t a);
    /*verilator no_inline_task*/
    return mod_sqrt(a, PALLAS_P);
  endfunction

  function automatic fe_t pallas_s_reduce(input fe_t k);
    /*verilator no_inline_task*/
    return mod_reduce(wide_t'(k), PALLAS_Q);
  endfunction

  // Wide reduction of REDUCE, HASH and PEDHASH
  function automatic fe_t pallas_reduce_wide(input wide_t x);
    /*verilator no_inline_task*/
    return mod_reduce(x, PALLAS_Q);
  endfunction

  function automatic fe_t pallas_s_add(input fe_t a, input fe_t b);
    /*verilator no_inline_task*/
    return mod_add(pallas_s_reduce(a), pallas_s_reduce(b), PALLAS_Q);
  endfunction

  function automatic fe_t pallas_s_mul(input fe_t a, input fe_t b);
    /*verilator no_inline_task*/
    return mod_mul(a, b, PALLAS_Q);
  endfunction

  // R, R^2, R^3 and -R^2 mod M, and -M^-1 mod 2^64
  function automatic pallas_mod_t pallas_mont_constants(input fe_t m);
    /*verilator no_inline_task*/
    pallas_mod_t res;
    logic [63:0] inverse = 64'd1;
    res.modulus = m;
    res.r1  = mod_reduce({255'b0, 1'b1, 256'b0}, m);
    res.r2  = mod_mul(res.r1, res.r1, m);
    res.r3  = mod_mul(res.r2, res.r1, m);
    res.nr2 = mod_sub('0, res.r2, m);
    for (int i = 0; i < 6; i++) inverse = inverse * (64'd2 - m[63:0] * inverse);
    res.ninv = -inverse;
    return res;
  endfunction

  // --------------------------------------------------------------------------
  // Pallas group law, affine
  // --------------------------------------------------------------------------
  function automatic pallas_pt_t pallas_identity();
    /*verilator no_inline_task*/
    return '{identity: 1'b1, x: '0, y: '0};
  endfunction

  function automatic pallas_pt_t pallas_point(input fe_t x, input fe_t y);
    /*verilator no_inline_task*/
    return '{identity: 1'b0, x: x, y: y};
  endfunction

  function automatic pallas_pt_t pallas_generator();
    /*verilator no_inline_task*/
    return pallas_point(PALLAS_GX, PALLAS_GY);
  endfunction

  function automatic fe_t pallas_curve_rhs(input fe_t x);
    /*verilator no_inline_task*/
    return pallas_f_add(pallas_f_mul(pallas_f_mul(x, x), x), PALLAS_B);
  endfunction

  function automatic logic pallas_on_curve(input pallas_pt_t pt);
    /*verilator no_inline_task*/
    if (pt.identity) return pt.x == '0 && pt.y == '0;
    if (pt.x >= PALLAS_P || pt.y >= PALLAS_P) return 1'b0;
    return pallas_f_mul(pt.y, pt.y) == pallas_curve_rhs(pt.x);
  endfunction

  function automatic logic pallas_equal(input pallas_pt_t a, input pallas_pt_t b);
    /*verilator no_inline_task*/
    if (a.identity || b.identity) return a.identity && b.identity;
    return a.x == b.x && a.y == b.y;
  endfunction

  function automatic pallas_pt_t pallas_neg(input pallas_pt_t a);
    /*verilator no_inline_task*/
    if (a.identity) return a;
    return pallas_point(a.x, pallas_f_neg(a.y));
  endfunction

  // No point has y = 0, since the group order is odd
  function automatic pallas_pt_t pallas_dbl(input pallas_pt_t a);
    /*verilator no_inline_task*/
    fe_t slope, x3, y3;
    if (a.identity || a.y == '0) return pallas_identity();
    slope = pallas_f_mul(pallas_f_mul(fe_t'(3), pallas_f_mul(a.x, a.x)),
                         pallas_f_inv(pallas_f_add(a.y, a.y)));
    x3 = pallas_f_sub(pallas_f_mul(slope, slope), pallas_f_add(a.x, a.x));
    y3 = pallas_f_sub(pallas_f_mul(slope, pallas_f_sub(a.x, x3)), a.y);
    return pallas_point(x3, y3);
  endfunction

  function automatic pallas_pt_t pallas_add(input pallas_pt_t a, input pallas_pt_t b);
    /*verilator no_inline_task*/
    fe_t slope, x3, y3;
    if (a.identity) return b;
    if (b.identity) return a;
    if (a.x == b.x) return (a.y == b.y) ? pallas_dbl(a) : pallas_identity();
    slope = pallas_f_mul(pallas_f_sub(b.y, a.y), pallas_f_inv(pallas_f_sub(b.x, a.x)));
    x3 = pallas_f_sub(pallas_f_sub(pallas_f_mul(slope, slope), a.x), b.x);
    y3 = pallas_f_sub(pallas_f_mul(slope, pallas_f_sub(a.x, x3)), a.y);
    return pallas_point(x3, y3);
  endfunction

  function automatic pallas_pt_t pallas_sub(input pallas_pt_t a, input pallas_pt_t b);
    /*verilator no_inline_task*/
    return pallas_add(a, pallas_neg(b));
  endfunction

  // Binary ladder over a 512-bit multiplier, no reduction
  function automatic pallas_pt_t pallas_mul_wide(input wide_t k, input pallas_pt_t pt);
    /*verilator no_inline_task*/
    pallas_pt_t acc = pallas_identity();
    int top = -1;
    for (int i = 511; i >= 0; i--) begin
      if (k[i]) begin
        top = i;
        break;
      end
    end
    for (int i = top; i >= 0; i--) begin
      acc = pallas_dbl(acc);
      if (k[i]) acc = pallas_add(acc, pt);
    end
    return acc;
  endfunction

  function automatic pallas_pt_t pallas_mul(input fe_t k, input pallas_pt_t pt);
    /*verilator no_inline_task*/
    return pallas_mul_wide(wide_t'(k), pt);
  endfunction

  // (k mod q) P
  function automatic pallas_pt_t pallas_mul_mod(input fe_t k, input pallas_pt_t pt);
    /*verilator no_inline_task*/
    return pallas_mul(pallas_s_reduce(k), pt);
  endfunction

  // --------------------------------------------------------------------------
  // Pallas encoding
  // --------------------------------------------------------------------------
  // x little-endian with y mod 2 in bit 255, the identity as zero bytes
  function automatic fe_t pallas_encode(input pallas_pt_t pt);
    /*verilator no_inline_task*/
    if (pt.identity) return '0;
    return {pt.y[0], pt.x[254:0]};
  endfunction

  // The identity encoding decodes to the identity with its own verdict,
  // which a job base rejects and an operand of the group law accepts
  function automatic pallas_decoded_t pallas_decode(input fe_t enc);
    /*verilator no_inline_task*/
    fe_t x = {1'b0, enc[254:0]};
    logic sign = enc[255];
    root_t root;
    pallas_decoded_t res;

    res.pt = pallas_identity();
    if (x >= PALLAS_P) begin
      res.verdict = PALLAS_DEC_X_RANGE;
      return res;
    end
    if (enc == '0) begin
      res.verdict = PALLAS_DEC_IDENTITY;
      return res;
    end
    root = pallas_sqrt(pallas_curve_rhs(x));
    if (!root.ok) begin
      res.verdict = PALLAS_DEC_NON_SQUARE;
      return res;
    end
    res.verdict = PALLAS_DEC_OK;
    res.pt = pallas_point(x, (root.value[0] == sign) ? root.value : pallas_f_neg(root.value));
    return res;
  endfunction

  // A point of the group law, the identity included
  function automatic logic pallas_decodes(input pallas_dec_e verdict);
    /*verilator no_inline_task*/
    return verdict inside {PALLAS_DEC_OK, PALLAS_DEC_IDENTITY};
  endfunction

  // Outcome of VALIDATE, which rejects the identity encoding as every job base
  function automatic status_e pallas_validate(input fe_t enc);
    /*verilator no_inline_task*/
    return (pallas_decode(enc).verdict == PALLAS_DEC_OK) ? ST_OK : ST_INVALID;
  endfunction

  // Slot base of a Pallas slot, held as x and y in the slot model
  function automatic pallas_pt_t pallas_slot_point(input point_t base);
    /*verilator no_inline_task*/
    return pallas_point(base.x, base.y);
  endfunction

  // Point of a BUILD operand as the slot model holds it
  function automatic point_t build_base(input curve_e c, input fe_t enc);
    /*verilator no_inline_task*/
    pallas_decoded_t dec;
    if (c != CURVE_PALLAS) return decompress(c, enc).pt;
    dec = pallas_decode(enc);
    return '{x: dec.pt.x, y: dec.pt.y};
  endfunction

  // Result of a Pallas point: the encoding, or the affine x (0 for the
  // identity) for the u output
  function automatic fe_t pallas_result(input pallas_pt_t pt, input logic u_out);
    /*verilator no_inline_task*/
    if (!u_out) return pallas_encode(pt);
    return pt.identity ? '0 : pt.x;
  endfunction

  // Sum of (k_i mod q) B_i over n slot bases
  function automatic pallas_pt_t pallas_slot_sum(input int unsigned n, input fe_t [7:0] k,
                                                 input point_t [7:0] base);
    /*verilator no_inline_task*/
    pallas_pt_t acc = pallas_identity();
    for (int unsigned i = 0; i < n && i < MAX_BASES; i++) begin
      acc = pallas_add(acc, pallas_mul(pallas_s_reduce(k[i]), pallas_slot_point(base[i])));
    end
    return acc;
  endfunction

  // --------------------------------------------------------------------------
  // Pallas random points
  // --------------------------------------------------------------------------
  function automatic fe_t pallas_rand_scalar();
    /*verilator no_inline_task*/
    return pallas_reduce_wide(rand_wide());
  endfunction

  function automatic pallas_pt_t pallas_rand_point();
    /*verilator no_inline_task*/
    fe_t k;
    do k = pallas_rand_scalar(); while (k == '0);
    return pallas_mul(k, pallas_generator());
  endfunction

  // x < p whose x^3 + 5 is a non-square, with a random sign
  function automatic fe_t pallas_non_square_enc();
    /*verilator no_inline_task*/
    fe_t x;
    forever begin
      x = rand_fe() % PALLAS_P;
      if (!pallas_is_square(pallas_curve_rhs(x))) return {1'($urandom()), x[254:0]};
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
    int unsigned bit_len = int'(desc.msg_len);
    if (desc.mode == MODE_PEDHASH) begin
      if (index < ped_segment_count(bit_len)) begin
        return wide_t'(ped_segment_scalar(desc.curve, ped_message(opnd, bit_len), bit_len, index));
      end
      if (desc.key_sel[0].en) return keys[desc.key_sel[0].slot];
      return wide_t'(opnd_fe(opnd, 0));
    end
    for (int s = 0; s < 2; s++) begin
      if (desc.key_sel[s].en && desc.key_sel[s].scalar == 3'(index)) begin
        return keys[desc.key_sel[s].slot];
      end
    end
    return wide_t'(opnd_fe(opnd, first + index));
  endfunction

  // Sum <M_i> G_i mod q, plus (r mod q) R at base S for a commitment
  function automatic pallas_pt_t pallas_pedhash_point(input int unsigned bit_len,
                                                      input ped_msg_t msg, input logic commit,
                                                      input fe_t r, input point_t [7:0] base);
    /*verilator no_inline_task*/
    int unsigned segments = ped_segment_count(bit_len);
    fe_t [7:0] k = '0;
    for (int unsigned i = 0; i < segments && i < MAX_BASES; i++) begin
      k[i] = ped_segment_scalar(CURVE_PALLAS, msg, bit_len, i);
    end
    if (commit && segments < MAX_BASES) k[segments] = r;
    return pallas_slot_sum(segments + int'(commit), k, base);
  endfunction

  function automatic job_expect_t expect_pedhash(
      input bdl_desc_t desc, input opnd_t opnd, input key_t [7:0] keys, input logic [7:0] key_valid,
      input slot_model_t [7:0] slots, input int unsigned num_slots);
    /*verilator no_inline_task*/
    job_expect_t res = '{code: ST_OK, has_result: 1'b0, result: '0};
    int unsigned n = int'(desc.num_bases);
    int unsigned bit_len = int'(desc.msg_len);
    point_t [7:0] base = '0;

    if (ped_desc_refused(desc, num_slots)) begin
      res.code = ST_BAD_DESC;
      return res;
    end
    if (desc.key_sel[0].en && !key_valid[desc.key_sel[0].slot]) begin
      res.code = ST_KEY;
      return res;
    end
    for (int unsigned i = 0; i < n; i++) begin
      if (!slots[desc.slots[i]].ready || slots[desc.slots[i]].curve != desc.curve) begin
        res.code = ST_SLOT;
        return res;
      end
      base[i] = slots[desc.slots[i]].base;
    end
    res.has_result = 1'b1;
    if (desc.curve == CURVE_PALLAS) begin
      res.result = pallas_result(pallas_pedhash_point(bit_len, ped_message(opnd, bit_len),
                                                      desc.ped_commit, ped_r(desc, opnd, keys),
                                                      base), desc.ped_u);
      return res;
    end
    res.result = pedhash(desc.curve, bit_len, ped_message(opnd, bit_len), desc.ped_commit,
                         ped_r(desc, opnd, keys), base, desc.ped_u);
    return res;
  endfunction

  // k P of a decoded Pallas point, the identity as 32 zero bytes; an x at or
  // above p or a non-square x^3 + 5 gives INVALID
  function automatic job_expect_t expect_pallas_varmul(input bdl_desc_t desc, input opnd_t opnd,
                                                       input key_t [7:0] keys);
    /*verilator no_inline_task*/
    job_expect_t res = '{code: ST_OK, has_result: 1'b0, result: '0};
    pallas_decoded_t dec = pallas_decode(opnd_fe(opnd, 0));
    if (dec.verdict != PALLAS_DEC_OK) begin
      res.code = ST_INVALID;
      return res;
    end
    res.has_result = 1'b1;
    res.result = pallas_encode(pallas_mul_mod(pallas_reduce_wide(job_scalar(desc, opnd, 0, keys)),
                                              dec.pt));
    return res;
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
    fe_t [7:0] scalars = '0;
    point_t [7:0] bases = '0;

    res.code = ST_OK;
    res.has_result = 1'b0;
    res.result = '0;

    if (desc.mode == MODE_PEDHASH) begin
      return expect_pedhash(desc, opnd, keys, key_valid, slots, num_slots);
    end

    // Descriptor checks
    if (!(desc.mode inside {MODE_COMMIT2, MODE_COMMITN, MODE_VARMUL, MODE_BUILD, MODE_REDUCE,
                            MODE_VALIDATE}) || curve_refused(8'(c), desc.mode)) begin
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
        if (c == CURVE_PALLAS) begin
          for (int unsigned i = 0; i < n; i++) begin
            scalars[i] = reduce_wide(c, job_scalar(desc, opnd, i, keys));
            bases[i]   = slots[desc.slots[i]].base;
          end
          res.has_result = 1'b1;
          res.result = pallas_encode(pallas_slot_sum(n, scalars, bases));
          return res;
        end
        acc = identity();
        for (int unsigned i = 0; i < n; i++) begin
          k   = reduce_wide(c, job_scalar(desc, opnd, i, keys));
          acc = pt_add(c, acc, pt_mul(c, k, slots[desc.slots[i]].base));
        end
        res.has_result = 1'b1;
        res.result = compress(acc);
      end
      MODE_VARMUL: begin
        if (c == CURVE_PALLAS) return expect_pallas_varmul(desc, opnd, keys);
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
        if (c == CURVE_PALLAS) begin
          res.code = pallas_validate(opnd_fe(opnd, 0));
        end else begin
          dec = decompress(c, opnd_fe(opnd, 0));
          if (dec.verdict != DEC_OK) res.code = ST_INVALID;
        end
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
  // BLAKE2b-512
  // --------------------------------------------------------------------------
  // The parameter block is the one of BLAKE2 as its authors publish it, since
  // RFC 7693 leaves the personalization zero: digest length 64, key length 0,
  // fanout 1, depth 1, zero salt, and the personalization in bytes 48 to 63.
  typedef logic [7:0] byte_q_t[$];
  typedef logic [7:0][63:0] blake_hash_t;
  typedef logic [15:0][63:0] blake_block_t;

  typedef struct packed {
    wide_t digest;  // byte k at [8k+7:8k]
    fe_t   scalar;
  } hash_expect_t;

  localparam int unsigned BLAKE_BLOCK_BYTES = 128;
  localparam int unsigned BLAKE_ROUNDS      = 12;
  localparam logic [63:0] BLAKE_PARAM_0     = 64'h0000_0000_0101_0040;

  localparam blake_hash_t BLAKE_IV = {
    64'h5be0cd19137e2179,
    64'h1f83d9abfb41bd6b,
    64'h9b05688c2b3e6c1f,
    64'h510e527fade682d1,
    64'ha54ff53a5f1d36f1,
    64'h3c6ef372fe94f82b,
    64'hbb67ae8584caa73b,
    64'h6a09e667f3bcc908
  };

  // Row r of σ, entry j in nibble j
  localparam logic [9:0][63:0] BLAKE_SIGMA = {
    64'h0dc3e9bf5167482a,
    64'h5a417d2c803b9ef6,
    64'ha2684f05931ce7bd,
    64'hb8293670a4def15c,
    64'h91ef57d438b0a6c2,
    64'hd386cb1efa427509,
    64'h8f04a562ebcd1397,
    64'h491763eadf250c8b,
    64'h357b20c16df984ae,
    64'hfedcba9876543210
  };

  // Words a, b, c, d of each G step (a in the low nibble): columns, then diagonals
  localparam logic [7:0][15:0] BLAKE_LANES = {
    16'he943,
    16'hd872,
    16'hcb61,
    16'hfa50,
    16'hfb73,
    16'hea62,
    16'hd951,
    16'hc840
  };

  function automatic logic [63:0] rotr64(input logic [63:0] x, input int unsigned n);
    /*verilator no_inline_task*/
    return (x >> n) | (x << (64 - n));
  endfunction

  // Words a, b, c, d at [0] to [3]
  function automatic logic [3:0][63:0] blake2b_g(input logic [3:0][63:0] w_in,
                                                 input logic [63:0] x, input logic [63:0] y);
    /*verilator no_inline_task*/
    logic [3:0][63:0] w = w_in;
    w[0] = w[0] + w[1] + x;
    w[3] = rotr64(w[3] ^ w[0], 32);
    w[2] = w[2] + w[3];
    w[1] = rotr64(w[1] ^ w[2], 24);
    w[0] = w[0] + w[1] + y;
    w[3] = rotr64(w[3] ^ w[0], 16);
    w[2] = w[2] + w[3];
    w[1] = rotr64(w[1] ^ w[2], 63);
    return w;
  endfunction

  function automatic blake_hash_t blake2b_compress(input blake_hash_t h, input blake_block_t m,
                                                   input logic [127:0] count, input logic last);
    /*verilator no_inline_task*/
    logic [15:0][63:0] v;
    logic [3:0][63:0] w;
    logic [63:0] sigma;
    logic [15:0] lane;
    blake_hash_t h_out;

    v = {BLAKE_IV, h};
    v[12] = v[12] ^ count[63:0];
    v[13] = v[13] ^ count[127:64];
    if (last) v[14] = ~v[14];

    for (int unsigned r = 0; r < BLAKE_ROUNDS; r++) begin
      sigma = BLAKE_SIGMA[r%10];
      for (int unsigned i = 0; i < 8; i++) begin
        lane = BLAKE_LANES[i];
        for (int unsigned k = 0; k < 4; k++) w[k] = v[lane[4*k+:4]];
        w = blake2b_g(w, m[sigma[8*i+:4]], m[sigma[8*i+4+:4]]);
        for (int unsigned k = 0; k < 4; k++) v[lane[4*k+:4]] = w[k];
      end
    end

    for (int unsigned i = 0; i < 8; i++) h_out[i] = h[i] ^ v[i] ^ v[i+8];
    return h_out;
  endfunction

  // Blocks of a message of size bytes, one for the empty message
  function automatic int unsigned blake2b_blocks(input int unsigned size);
    /*verilator no_inline_task*/
    return (size == 0) ? 1 : (size + BLAKE_BLOCK_BYTES - 1) / BLAKE_BLOCK_BYTES;
  endfunction

  // Digest as a 512-bit little-endian number; person byte k at [8k+7:8k]
  function automatic wide_t blake2b_512(input byte_q_t data, input logic [127:0] person);
    /*verilator no_inline_task*/
    blake_hash_t h = BLAKE_IV;
    logic [1023:0] block;
    int unsigned size = data.size();
    int unsigned blocks = blake2b_blocks(size);
    int unsigned first;
    logic [127:0] count;

    h[0] = h[0] ^ BLAKE_PARAM_0;
    h[6] = h[6] ^ person[63:0];
    h[7] = h[7] ^ person[127:64];

    for (int unsigned b = 0; b < blocks; b++) begin
      first = b * BLAKE_BLOCK_BYTES;
      block = '0;
      for (int unsigned k = 0; k < BLAKE_BLOCK_BYTES && first + k < size; k++) begin
        block[8*k+:8] = data[first+k];
      end
      count = (b == blocks - 1) ? 128'(size) : 128'(first + BLAKE_BLOCK_BYTES);
      h = blake2b_compress(h, block, count, b == blocks - 1);
    end
    return wide_t'(h);
  endfunction

  // Message rule of the vector file: byte i is
  // (seed byte (i mod 4) + 131 i + 7 (i >> 8)) mod 256
  function automatic byte_q_t hash_message(input logic [31:0] seed, input int unsigned length);
    /*verilator no_inline_task*/
    byte_q_t msg;
    for (int unsigned i = 0; i < length; i++) begin
      msg.push_back(8'(32'(seed[8*(i%4)+:8]) + 131 * i + 7 * (i >> 8)));
    end
    return msg;
  endfunction

  function automatic int unsigned prefix_bytes(input prefix_e prefix);
    /*verilator no_inline_task*/
    unique case (prefix)
      PREFIX_32: return 32;
      PREFIX_64: return 64;
      default:   return 0;
    endcase
  endfunction

  // Digest of the key prefix and the message, and the digest reduced mod l
  function automatic hash_expect_t expect_hash(input curve_e c, input prefix_e prefix,
                                               input key_t key, input byte_q_t msg,
                                               input logic [127:0] person);
    /*verilator no_inline_task*/
    hash_expect_t res;
    byte_q_t data;
    for (int unsigned k = 0; k < prefix_bytes(prefix); k++) data.push_back(key[8*k+:8]);
    foreach (msg[i]) data.push_back(msg[i]);
    res.digest = blake2b_512(data, person);
    res.scalar = reduce_wide(c, res.digest);
    return res;
  endfunction

  // --------------------------------------------------------------------------
  // Entropy and blinding
  // --------------------------------------------------------------------------
  function automatic rho_t blind_factor(input curve_e c, input rho_t raw);
    /*verilator no_inline_task*/
    rho_t keep = (rho_t'(1) << CFG.curve[c].blind_w) - rho_t'(1);
    rho_t rho = raw & keep;
    rho[0] = 1'b1;
    return rho;
  endfunction

  // Word 0 is Z, then blind_w / 32 words per blinded scalar (low word first),
  // then the mask word of BUILD or VARMUL
  function automatic job_entropy_t split_entropy(
      input mode_e mode, input curve_e c, input logic [3:0] num_bases, input entropy_seq_t words);
    /*verilator no_inline_task*/
    job_entropy_t res = '0;
    int unsigned per_scalar = int'(CFG.curve[c].blind_w) / 32;
    int unsigned scalars = int'(blinded_scalars(mode, num_bases));
    int unsigned needed;
    int unsigned mask_at;
    logic [31:0] mask_word;
    rho_t raw;

    if (scalars > MAX_BASES) scalars = MAX_BASES;
    needed  = 1 + scalars * per_scalar + ((mode inside {MODE_BUILD, MODE_VARMUL}) ? 1 : 0);
    mask_at = 1 + scalars * per_scalar;
    if (needed != int'(entropy_words(CFG, mode, c, num_bases))) begin
      $error("MODEL entropy word count %0d disagrees with the package's %0d", needed,
             entropy_words(CFG, mode, c, num_bases));
    end
    if (words.size() < needed) begin
      $error("MODEL job took %0d entropy words, needs %0d", words.size(), needed);
      return res;
    end

    res.z = words[0];
    for (int unsigned j = 0; j < scalars; j++) begin
      raw = '0;
      for (int unsigned q = 0; q < per_scalar; q++) raw[32*q+:32] = words[1+j*per_scalar+q];
      res.rho[j] = blind_factor(c, raw);
    end
    mask_word = (mode inside {MODE_BUILD, MODE_VARMUL}) ? words[mask_at] : '0;
    if (mode == MODE_BUILD) begin
      for (int unsigned t = 0; t < COMB_TABLES; t++) begin
        res.build_masks[t] = mask_word[MASK_W*t+:MASK_W];
      end
    end
    if (mode == MODE_VARMUL) res.var_mask = mask_word[VAR_MASK_W-1:0];
    return res;
  endfunction

  // Entropy words of a job as the specification counts them: Z, then
  // BLIND_W / 32 words per blinded scalar (4 on Ed25519, 2 on Jubjub, 5 on
  // Pallas), then the mask word of BUILD and VARMUL
  function automatic int unsigned spec_entropy_words(input mode_e mode, input curve_e c,
                                                     input int unsigned n);
    /*verilator no_inline_task*/
    int unsigned per_scalar = (c == CURVE_ED25519) ? 4 : (c == CURVE_JUBJUB) ? 2 : 5;
    int unsigned scalars = 0;
    unique case (mode)
      MODE_COMMIT2:               scalars = 2;
      MODE_COMMITN, MODE_PEDHASH: scalars = n;
      MODE_VARMUL:                scalars = 1;
      default:                    scalars = 0;
    endcase
    return 1 + per_scalar * scalars + ((mode inside {MODE_BUILD, MODE_VARMUL}) ? 1 : 0);
  endfunction

  // Multiple of l added to k. Bit 0 of the factor is the complement of k[0],
  // because an odd factor times the odd l leaves an odd k even.
  function automatic rho_t blind_multiple(input curve_e c, input fe_t k, input rho_t rho);
    /*verilator no_inline_task*/
    fe_t  kr = reduce_scalar(c, k);
    rho_t factor = blind_factor(c, rho);
    factor[0] = !kr[0];
    return factor;
  endfunction

  // k' = (k mod l) + multiple l, odd
  function automatic scalar_t blind(input curve_e c, input fe_t k, input rho_t rho);
    /*verilator no_inline_task*/
    scalar_t kr = scalar_t'(reduce_scalar(c, k));
    return kr + scalar_t'(blind_multiple(c, k, rho)) * scalar_t'(order_l(c));
  endfunction

  function automatic scalar_t job_blinded(input bdl_desc_t desc, input opnd_t opnd,
                                          input int unsigned index, input key_t [7:0] keys,
                                          input rho_t rho);
    /*verilator no_inline_task*/
    return blind(desc.curve, reduce_wide(desc.curve, job_scalar(desc, opnd, index, keys)), rho);
  endfunction

  // --------------------------------------------------------------------------
  // Signed comb
  // --------------------------------------------------------------------------
  function automatic int unsigned comb_columns(input curve_e c);
    /*verilator no_inline_task*/
    return comb_cols(CFG, c);
  endfunction

  // Digits b of an odd s below 2^n, n = 24 C: s = sum (2 b_p - 1) 2^p
  function automatic scalar_t comb_recode(input curve_e c, input scalar_t s);
    /*verilator no_inline_task*/
    int unsigned n = COMB_TEETH * COMB_TABLES * comb_columns(c);
    scalar_t b = s >> 1;
    if (!s[0] || (s >> n) != '0) $error("MODEL comb recoding needs an odd scalar below 2^%0d", n);
    b[n-1] = 1'b1;
    return b;
  endfunction

  // Tooth i of table t at column j is digit 4Ci + Ct + j; tooth 5 picks the sign
  function automatic comb_lookup_t comb_lookup(input curve_e c, input scalar_t s,
                                               input int unsigned t, input int unsigned j,
                                               input logic [MASK_W-1:0] mask);
    /*verilator no_inline_task*/
    int unsigned cols = comb_columns(c);
    scalar_t b = comb_recode(c, s);
    logic [COMB_TEETH-1:0] teeth;
    comb_lookup_t res;
    for (int unsigned i = 0; i < COMB_TEETH; i++) teeth[i] = b[COMB_TABLES*cols*i+cols*t+j];
    res.neg   = !teeth[COMB_TEETH-1];
    res.index = res.neg ? ~teeth[MASK_W-1:0] : teeth[MASK_W-1:0];
    res.pos   = res.index ^ mask;
    return res;
  endfunction

  function automatic row_t comb_row(input logic [2:0] slot, input int unsigned t,
                                    input logic [MASK_W-1:0] pos, input int unsigned coord);
    /*verilator no_inline_task*/
    return slot_row(slot) + row_t'(ENTRY_ROWS * (TABLE_ENTRIES * t + int'(pos)) + coord);
  endfunction

  // Three rows of one lookup, in coordinate order
  function automatic void push_comb_lookup(
      inout row_seq_t rows, input curve_e c, input logic [2:0] slot, input scalar_t s,
      input comb_masks_t masks, input int unsigned t, input int unsigned j);
    /*verilator no_inline_task*/
    comb_lookup_t lookup = comb_lookup(c, s, t, j, masks[t]);
    for (int unsigned coord = 0; coord < ENTRY_ROWS; coord++) begin
      rows.push_back(comb_row(slot, t, lookup.pos, coord));
    end
  endfunction

  // Lookup rows of COMMIT2 (bases 1 then 0 per table) and COMMITN (bases
  // n-1 down to 0, tables inside), columns from the top
  function automatic row_seq_t commit_rows(
      input mode_e mode, input curve_e c, input int unsigned num_bases,
      input logic [7:0][2:0] slots, input scalar_t [MAX_BASES-1:0] s,
      input comb_masks_t [MAX_SLOTS-1:0] slot_masks);
    /*verilator no_inline_task*/
    row_seq_t rows;
    int cols = int'(comb_columns(c));
    int bases = (mode == MODE_COMMIT2) ? 2 : int'(num_bases);
    if (!(mode inside {MODE_COMMIT2, MODE_COMMITN, MODE_PEDHASH})) return rows;
    if (bases > int'(MAX_BASES)) bases = int'(MAX_BASES);
    for (int j = cols - 1; j >= 0; j--) begin
      if (mode == MODE_COMMIT2) begin
        for (int unsigned t = 0; t < COMB_TABLES; t++) begin
          for (int b = 1; b >= 0; b--) begin
            push_comb_lookup(rows, c, slots[b], s[b], slot_masks[slots[b]], t, j);
          end
        end
      end else begin
        for (int b = bases - 1; b >= 0; b--) begin
          for (int unsigned t = 0; t < COMB_TABLES; t++) begin
            push_comb_lookup(rows, c, slots[b], s[b], slot_masks[slots[b]], t, j);
          end
        end
      end
    end
    return rows;
  endfunction

  // --------------------------------------------------------------------------
  // VARMUL odd digits
  // --------------------------------------------------------------------------
  // Pallas has no l chain, so its W is the least that covers k'
  function automatic int unsigned var_window_count(input curve_e c);
    /*verilator no_inline_task*/
    if (c == CURVE_PALLAS) return (bit_length(PALLAS_Q) + int'(CFG.curve[c].blind_w) + 3) / 4;
    return var_windows(CFG, c);
  endfunction

  // Nibbles of b with n = 4W: s = sum (2 nib_j - 15) 16^j
  function automatic scalar_t var_recode(input curve_e c, input scalar_t s);
    /*verilator no_inline_task*/
    int unsigned n = 4 * var_window_count(c);
    scalar_t b = s >> 1;
    if (!s[0] || (s >> n) != '0) $error("MODEL window recoding needs an odd scalar below 2^%0d", n);
    b[n-1] = 1'b1;
    return b;
  endfunction

  function automatic var_digit_t var_digit(input curve_e c, input scalar_t s, input int unsigned j,
                                           input logic [VAR_MASK_W-1:0] mask);
    /*verilator no_inline_task*/
    scalar_t b = var_recode(c, s);
    logic [3:0] nib = b[4*j+:4];
    var_digit_t res;
    res.digit = 5'(2 * int'(nib) - 15);
    res.neg   = !nib[3];
    res.index = res.neg ? ~nib[2:0] : nib[2:0];
    res.pos   = res.index ^ mask;
    return res;
  endfunction

  function automatic row_t scratch_base(input int unsigned num_slots, input logic ctx);
    /*verilator no_inline_task*/
    return row_t'(num_slots * SLOT_ROWS + (ctx ? SCRATCH_ROWS : 0));
  endfunction

  // k-table rows of the k chain, windows from the top
  function automatic row_seq_t varmul_rows(input curve_e c, input scalar_t s,
                                           input logic [VAR_MASK_W-1:0] mask,
                                           input int unsigned num_slots, input logic ctx);
    /*verilator no_inline_task*/
    row_seq_t rows;
    row_t base = scratch_base(num_slots, ctx);
    var_digit_t digit;
    for (int j = int'(var_window_count(c)) - 1; j >= 0; j--) begin
      digit = var_digit(c, s, j, mask);
      for (int unsigned coord = 0; coord < VAR_ROWS; coord++) begin
        rows.push_back(base + row_t'(VAR_ROWS * int'(digit.pos) + coord));
      end
    end
    return rows;
  endfunction

  // --------------------------------------------------------------------------
  // Lookup rows of one job
  // --------------------------------------------------------------------------
  // Valid only for a job that computes: its descriptor, key and slot checks
  // passed. BUILD, REDUCE and VALIDATE read no secret-indexed row.
  function automatic row_seq_t job_lookup_rows(
      input bdl_desc_t desc, input opnd_t opnd, input key_t [7:0] keys, input entropy_seq_t words,
      input comb_masks_t [MAX_SLOTS-1:0] slot_masks, input int unsigned num_slots, input logic ctx);
    /*verilator no_inline_task*/
    row_seq_t rows;
    job_entropy_t entropy = split_entropy(desc.mode, desc.curve, desc.num_bases, words);
    scalar_t [MAX_BASES-1:0] s = '0;
    int unsigned n = int'(blinded_scalars(desc.mode, desc.num_bases));
    if (n > MAX_BASES) n = MAX_BASES;
    for (int unsigned i = 0; i < n; i++) s[i] = job_blinded(desc, opnd, i, keys, entropy.rho[i]);
    unique case (desc.mode)
      MODE_COMMIT2, MODE_COMMITN, MODE_PEDHASH: begin
        rows = commit_rows(desc.mode, desc.curve, n, desc.slots, s, slot_masks);
      end
      MODE_VARMUL: rows = varmul_rows(desc.curve, s[0], entropy.var_mask, num_slots, ctx);
      default: ;
    endcase
    return rows;
  endfunction

  // --------------------------------------------------------------------------
  // BUILD contents
  // --------------------------------------------------------------------------
  // Entry e of table t: Q_t(e) = sum_i (2 e_i - 1) B_(4i+t) + B_(20+t), with
  // B_m = 2^(Cm) P and i = 0..4
  function automatic comb_table_t signed_comb_table(input curve_e c, input point_t base);
    /*verilator no_inline_task*/
    int unsigned cols = comb_columns(c);
    point_t [COMB_TEETH*COMB_TABLES-1:0] bases;
    point_t [(COMB_TEETH-1)*COMB_TABLES-1:0] steps;
    point_t acc = base;
    comb_table_t entries;
    int unsigned low;
    for (int unsigned m = 0; m < COMB_TEETH * COMB_TABLES; m++) begin
      bases[m] = acc;
      if (m < (COMB_TEETH - 1) * COMB_TABLES) steps[m] = pt_dbl(c, acc);
      for (int unsigned j = 0; j < cols; j++) acc = pt_dbl(c, acc);
    end
    for (int unsigned t = 0; t < COMB_TABLES; t++) begin
      entries[t][0] = bases[COMB_TABLES*(COMB_TEETH-1)+t];
      for (int unsigned i = 0; i < COMB_TEETH - 1; i++) begin
        entries[t][0] = pt_sub(c, entries[t][0], bases[COMB_TABLES*i+t]);
      end
      for (int unsigned e = 1; e < TABLE_ENTRIES; e++) begin
        low = 0;
        while (!e[low]) low++;
        entries[t][e] = pt_add(c, entries[t][e&~(1<<low)], steps[COMB_TABLES*low+t]);
      end
    end
    return entries;
  endfunction

  // Position pos of table t holds entry pos ^ m_t
  function automatic slot_image_t slot_image(input curve_e c, input comb_table_t entries,
                                             input comb_masks_t masks);
    /*verilator no_inline_task*/
    slot_image_t image;
    niels_t entry;
    for (int unsigned t = 0; t < COMB_TABLES; t++) begin
      for (int unsigned pos = 0; pos < TABLE_ENTRIES; pos++) begin
        entry = comb_niels(c, entries[t][MASK_W'(pos)^masks[t]]);
        for (int unsigned coord = 0; coord < ENTRY_ROWS; coord++) begin
          image[ENTRY_ROWS*(TABLE_ENTRIES*t+pos)+coord] = entry[coord];
        end
      end
    end
    return image;
  endfunction

  function automatic slot_image_t build_image(input curve_e c, input point_t base,
                                              input comb_masks_t masks);
    /*verilator no_inline_task*/
    return slot_image(c, signed_comb_table(c, base), masks);
  endfunction

  // Swap y + x and y - x, negate 2dxy
  function automatic niels_t niels_negate(input curve_e c, input niels_t entry);
    /*verilator no_inline_task*/
    niels_t res;
    res[0] = entry[1];
    res[1] = entry[0];
    res[2] = f_neg(c, entry[2]);
    return res;
  endfunction

  function automatic point_t niels_point(input curve_e c, input niels_t entry);
    /*verilator no_inline_task*/
    fe_t p = field_p(c);
    fe_t sum = from_mont(entry[0], p);
    fe_t diff = from_mont(entry[1], p);
    fe_t half = f_inv(c, fe_t'(2));
    point_t res;
    res.x = f_mul(c, f_sub(c, sum, diff), half);
    res.y = f_mul(c, f_add(c, sum, diff), half);
    return res;
  endfunction

  // --------------------------------------------------------------------------
  // Recoding check
  // --------------------------------------------------------------------------
  typedef logic signed [SCALAR_W+1:0] signed_sum_t;

  // Signed comb digits summed as integers, for one lookup
  function automatic signed_sum_t comb_lookup_value(input curve_e c, input comb_lookup_t lookup,
                                                    input int unsigned t, input int unsigned j);
    /*verilator no_inline_task*/
    int unsigned cols = comb_columns(c);
    signed_sum_t value = signed_sum_t'(1) <<< (COMB_TABLES * cols * (COMB_TEETH - 1) + cols * t);
    for (int unsigned i = 0; i < COMB_TEETH - 1; i++) begin
      if (lookup.index[i]) value += signed_sum_t'(1) <<< (COMB_TABLES * cols * i + cols * t);
      else value -= signed_sum_t'(1) <<< (COMB_TABLES * cols * i + cols * t);
    end
    value = value <<< j;
    return lookup.neg ? -value : value;
  endfunction

  // Integer sums of both recodings against k', many scalars
  function automatic int unsigned check_recoding_sums(input curve_e c, input fe_t k,
                                                      input rho_t rho);
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    scalar_t s = blind(c, k, rho);
    signed_sum_t sum = '0;
    comb_masks_t masks;
    logic [VAR_MASK_W-1:0] var_mask = VAR_MASK_W'($urandom());
    comb_lookup_t lookup;
    var_digit_t digit;
    int value;
    wide_t expected;

    for (int unsigned t = 0; t < COMB_TABLES; t++) masks[t] = MASK_W'($urandom());
    expected = wide_t'(blind_multiple(c, k, rho)) * wide_t'(order_l(c));
    expected += wide_t'(reduce_scalar(c, k));
    if (wide_t'(s) != expected || !s[0] || (s >> blinded_bits(CFG, c)) != '0) begin
      $display("MODEL blinding of k %h by rho %h is wrong", k, rho);
      errors++;
    end
    for (int j = int'(comb_columns(c)) - 1; j >= 0; j--) begin
      for (int unsigned t = 0; t < COMB_TABLES; t++) begin
        lookup = comb_lookup(c, s, t, j, masks[t]);
        if ((lookup.pos ^ masks[t]) != lookup.index) begin
          $display("MODEL comb position of %h is not its index under the mask", s);
          errors++;
        end
        sum += comb_lookup_value(c, lookup, t, j);
      end
    end
    if (sum != signed_sum_t'(s)) begin
      $display("MODEL signed comb digits of %h do not sum to it", s);
      errors++;
    end
    sum = '0;
    for (int j = int'(var_window_count(c)) - 1; j >= 0; j--) begin
      digit = var_digit(c, s, j, var_mask);
      value = int'($signed(digit.digit));
      if (digit.neg != (value < 0) || (digit.pos ^ var_mask) != digit.index ||
          value != (digit.neg ? -1 : 1) * (2 * int'(digit.index) + 1)) begin
        $display("MODEL odd digit %0d of %h is wrong", j, s);
        errors++;
      end
      sum += signed_sum_t'(value) <<< (4 * j);
    end
    if (sum != signed_sum_t'(s)) begin
      $display("MODEL odd window digits of %h do not sum to it", s);
      errors++;
    end
    return errors;
  endfunction

  // Signed comb through a masked slot image, and the odd-digit windows
  // through a masked k table, against k P and k' P
  function automatic int unsigned check_recoding_points(
      input curve_e c, input slot_image_t image, input comb_masks_t masks, input point_t base,
      input fe_t k, input rho_t rho);
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    scalar_t s = blind(c, k, rho);
    point_t expected = pt_mul(c, reduce_scalar(c, k), base);
    point_t acc = identity();
    point_t [VAR_ENTRIES-1:0] var_table;
    logic [VAR_MASK_W-1:0] var_mask = VAR_MASK_W'($urandom());
    comb_lookup_t lookup;
    var_digit_t digit;
    niels_t entry;
    point_t odd;

    if (!pt_equal(pt_mul_wide(c, wide_t'(s), base), expected)) begin
      $display("MODEL k' P differs from k P");
      errors++;
    end

    // Comb
    for (int j = int'(comb_columns(c)) - 1; j >= 0; j--) begin
      if (j != int'(comb_columns(c)) - 1) acc = pt_dbl(c, acc);
      for (int unsigned t = 0; t < COMB_TABLES; t++) begin
        lookup = comb_lookup(c, s, t, j, masks[t]);
        for (int unsigned coord = 0; coord < ENTRY_ROWS; coord++) begin
          entry[coord] = image[ENTRY_ROWS*(TABLE_ENTRIES*t+int'(lookup.pos))+coord];
        end
        if (lookup.neg) entry = niels_negate(c, entry);
        acc = pt_add(c, acc, niels_point(c, entry));
      end
    end
    if (!pt_equal(acc, expected)) begin
      $display("MODEL signed comb of k %h, rho %h misses k P", k, rho);
      errors++;
    end

    // Odd-digit windows, entry e = (2e + 1) P at position e ^ m
    odd = base;
    for (int unsigned e = 0; e < VAR_ENTRIES; e++) begin
      var_table[VAR_MASK_W'(e)^var_mask] = odd;
      odd = pt_add(c, odd, pt_dbl(c, base));
    end
    acc = identity();
    for (int j = int'(var_window_count(c)) - 1; j >= 0; j--) begin
      for (int d = 0; d < 4; d++) acc = pt_dbl(c, acc);
      digit = var_digit(c, s, j, var_mask);
      acc = digit.neg ? pt_sub(c, acc, var_table[digit.pos]) : pt_add(c, acc, var_table[digit.pos]);
    end
    if (!pt_equal(acc, expected)) begin
      $display("MODEL odd window digits of k %h, rho %h miss k P", k, rho);
      errors++;
    end
    return errors;
  endfunction

  // Contract figures of the geometry and the entropy counts
  function automatic int unsigned check_geometry(
      input string name, input curve_e c, input int unsigned cols, input int unsigned windows,
      input int unsigned per_scalar);
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    int unsigned comb_bits = COMB_TEETH * COMB_TABLES * cols;
    int unsigned window_bits = 4 * windows;
    int unsigned needed = blinded_bits(CFG, c);
    logic [5:0] commit2 = entropy_words(CFG, MODE_COMMIT2, c, 4'd2);
    logic [5:0] varmul = entropy_words(CFG, MODE_VARMUL, c, 4'd1);
    logic [5:0] build = entropy_words(CFG, MODE_BUILD, c, 4'd1);
    logic [5:0] reduce = entropy_words(CFG, MODE_REDUCE, c, 4'd1);
    logic [5:0] validate = entropy_words(CFG, MODE_VALIDATE, c, 4'd1);

    if (comb_columns(c) != cols || var_window_count(c) != windows) begin
      $display("MODEL %s: comb columns or window count are wrong", name);
      errors++;
    end
    if (comb_bits > SCALAR_W || window_bits > SCALAR_W || needed > comb_bits ||
        needed > window_bits) begin
      $display("MODEL %s: blinded scalars do not fit the recodings", name);
      errors++;
    end
    if (commit2 != 6'(1 + 2 * per_scalar) || varmul != 6'(2 + per_scalar) || build != 6'd2 ||
        reduce != 6'd1 || validate != 6'd1) begin
      $display("MODEL %s: entropy word counts are wrong", name);
      errors++;
    end
    for (int unsigned n = 1; n <= MAX_BASES; n++) begin
      if (entropy_words(CFG, MODE_COMMITN, c, 4'(n)) != 6'(1 + n * per_scalar)) begin
        $display("MODEL %s: COMMITN entropy word count is wrong for %0d bases", name, n);
        errors++;
      end
    end
    return errors;
  endfunction

  function automatic int unsigned check_recoding_curve(input string name, input curve_e c);
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    fe_t l = order_l(c);
    rho_t rho_max = '1;
    point_t base = rand_point(c);
    comb_masks_t masks;
    comb_table_t entries = signed_comb_table(c, base);
    slot_image_t image;
    rho_t rho;
    int unsigned cols = comb_columns(c);
    wide_t coefficient;

    // Integer sums
    for (int i = 0; i < 64; i++) begin
      rho = rho_t'(rand_fe());
      errors += check_recoding_sums(c, rand_scalar(c), rho);
    end
    errors += check_recoding_sums(c, '0, '0);
    errors += check_recoding_sums(c, l - fe_t'(1), rho_max);
    errors += check_recoding_sums(c, l - fe_t'(1), '0);
    errors += check_recoding_sums(c, '0, rho_max);
    errors += check_recoding_sums(c, fe_t'(1), '0);
    errors += check_recoding_sums(c, l - fe_t'(2), rho_max);

    // No entry is the identity for any base of order l
    for (int unsigned e = 0; e < TABLE_ENTRIES; e++) begin
      coefficient = wide_t'(1) << (COMB_TABLES * cols * (COMB_TEETH - 1));
      for (int unsigned i = 0; i < COMB_TEETH - 1; i++) begin
        if (e[i]) coefficient += wide_t'(1) << (COMB_TABLES * cols * i);
        else coefficient -= wide_t'(1) << (COMB_TABLES * cols * i);
      end
      if (coefficient % wide_t'(l) == '0) begin
        $display("MODEL %s: comb entry %0d is a multiple of l", name, e);
        errors++;
      end
    end

    // Table entries and their image
    for (int unsigned t = 0; t < COMB_TABLES; t++) begin
      masks[t] = MASK_W'($urandom());
      for (int unsigned e = 0; e < TABLE_ENTRIES; e++) begin
        if (is_identity(entries[t][e]) || !on_curve(c, entries[t][e])) begin
          $display("MODEL %s: comb entry %0d of table %0d is the identity or off the curve", name,
                   e, t);
          errors++;
        end
      end
    end
    image = slot_image(c, entries, masks);
    for (int unsigned row = 0; row < SLOT_ROWS; row++) begin
      for (int unsigned w = 0; w < FE_W / WORD_W; w++) begin
        if (image[row][WORD_W*w+:WORD_W] == '0) begin
          $display("MODEL %s: word %0d of slot row %0d is zero", name, w, row);
          errors++;
        end
      end
    end
    if (!pt_equal(niels_point(c, comb_niels(c, entries[1][7])), entries[1][7])) begin
      $display("MODEL %s: stored entry does not decode to its point", name);
      errors++;
    end

    // Points: random, then k' = l and the largest k'
    rho = rho_t'(rand_fe());
    errors += check_recoding_points(c, image, masks, base, rand_scalar(c), rho);
    errors += check_recoding_points(c, image, masks, base, '0, '0);
    errors += check_recoding_points(c, image, masks, base, l - fe_t'(1), rho_max);
    return errors;
  endfunction

  function automatic int unsigned check_recoding();
    /*verilator no_inline_task*/
    int unsigned errors;
    errors = check_geometry("Ed25519", CURVE_ED25519, 16, 96, 4) +
        check_geometry("Jubjub", CURVE_JUBJUB, 14, 80, 2);
    if (errors != 0) return errors;
    errors = check_recoding_curve("Ed25519", CURVE_ED25519) +
        check_recoding_curve("Jubjub", CURVE_JUBJUB);
    return errors;
  endfunction

  // --------------------------------------------------------------------------
  // Batch
  // --------------------------------------------------------------------------
  // One record as it lies in memory: the encoding in bytes 0 to 31, the
  // scalar in bytes 32 to 63
  typedef struct packed {
    fe_t scalar;
    fe_t enc;
  } batch_record_t;

  typedef batch_record_t batch_records_t[BATCH_MAX];
  typedef point_t batch_points_t[BATCH_MAX];
  typedef fe_t batch_scalars_t[BATCH_MAX];

  typedef struct packed {
    status_e    code;
    logic       has_result;
    fe_t        result;
    logic [7:0] index;
  } batch_expect_t;

  function automatic decoded_t batch_decode(input curve_e c, input fe_t enc);
    /*verilator no_inline_task*/
    return decode_point(c, enc, 1'b0);
  endfunction

  // Bases padded to a multiple of four
  function automatic int unsigned batch_padded_count(input int unsigned n);
    /*verilator no_inline_task*/
    return 4 * ((n + 3) / 4);
  endfunction

  // Sum of k_i P_i by one shared double-and-add over the bits of every k_i
  function automatic point_t batch_sum(input curve_e c, input int unsigned n,
                                       input batch_scalars_t k, input batch_points_t base);
    /*verilator no_inline_task*/
    point_t acc = identity();
    int top = -1;
    for (int unsigned i = 0; i < n; i++) begin
      for (int b = 255; b > top; b--) begin
        if (k[i][b]) begin
          top = b;
          break;
        end
      end
    end
    for (int b = top; b >= 0; b--) begin
      if (b != top) acc = pt_dbl(c, acc);
      for (int unsigned i = 0; i < n; i++) begin
        if (k[i][b]) acc = pt_add(c, acc, base[i]);
      end
    end
    return acc;
  endfunction

  // Sum of k_i P_i on Pallas by one shared double-and-add over the bits of
  // every k_i
  function automatic pallas_pt_t pallas_batch_sum(input int unsigned n, input batch_scalars_t k,
                                                  input pallas_pt_t base[BATCH_MAX]);
    /*verilator no_inline_task*/
    pallas_pt_t acc = pallas_identity();
    int top = -1;
    for (int unsigned i = 0; i < n; i++) begin
      for (int b = FE_W - 1; b > top; b--) begin
        if (k[i][b]) begin
          top = b;
          break;
        end
      end
    end
    for (int b = top; b >= 0; b--) begin
      acc = pallas_dbl(acc);
      for (int unsigned i = 0; i < n; i++) begin
        if (k[i][b]) acc = pallas_add(acc, base[i]);
      end
    end
    return acc;
  endfunction

  // Pallas batch on n checked records: the first base that does not decode
  // (x at or above p, a non-square, the identity's encoding), then
  // S = sum (c_i mod q) P_i, OK when S is the identity. The cofactor is 1.
  function automatic batch_expect_t pallas_expect_batch(input int unsigned n,
                                                        input batch_records_t recs);
    /*verilator no_inline_task*/
    batch_expect_t res = '{code: ST_OK, has_result: 1'b0, result: '0, index: '0};
    batch_scalars_t k;
    pallas_pt_t base[BATCH_MAX];
    pallas_decoded_t dec;
    pallas_pt_t sum;

    for (int unsigned i = 0; i < n; i++) begin
      dec = pallas_decode(recs[i].enc);
      if (dec.verdict != PALLAS_DEC_OK) begin
        res.code  = ST_INVALID;
        res.index = 8'(i);
        return res;
      end
      base[i] = dec.pt;
      k[i] = pallas_s_reduce(recs[i].scalar);
    end
    sum = pallas_batch_sum(n, k, base);
    res.has_result = 1'b1;
    res.result = pallas_encode(sum);
    res.code = sum.identity ? ST_OK : ST_MISMATCH;
    return res;
  endfunction

  // Outcome of a batch on n records: descriptor checks, the first rejected
  // base, then S = sum (c_i mod l) P_i and the verdict on 8 S, or on S for
  // Pallas
  function automatic batch_expect_t expect_batch(input bdl_desc_t desc,
                                                 input batch_records_t recs);
    /*verilator no_inline_task*/
    batch_expect_t res;
    curve_e c = desc.curve;
    int unsigned n = int'(desc.num_bases);
    batch_scalars_t k;
    batch_points_t base;
    decoded_t dec;
    point_t sum;

    res.code = ST_OK;
    res.has_result = 1'b0;
    res.result = '0;
    res.index = '0;

    // Descriptor checks
    if (desc.mode != MODE_BATCH || curve_refused(8'(c), desc.mode) || n == 0 || n > BATCH_MAX ||
        desc.key_sel[0].en || desc.key_sel[1].en || desc.opnd_addr[2:0] != '0 ||
        desc.status_addr[2:0] != '0 || desc.result_addr[4:0] != '0) begin
      res.code = ST_BAD_DESC;
      return res;
    end

    if (c == CURVE_PALLAS) return pallas_expect_batch(n, recs);

    // Bases
    for (int unsigned i = 0; i < n; i++) begin
      dec = batch_decode(c, recs[i].enc);
      if (dec.verdict != DEC_OK) begin
        res.code  = ST_INVALID;
        res.index = 8'(i);
        return res;
      end
      base[i] = dec.pt;
      k[i] = reduce_scalar(c, recs[i].scalar);
    end

    sum = batch_sum(c, n, k, base);
    res.has_result = 1'b1;
    res.result = compress(sum);
    res.code = is_identity(pt_mul(c, fe_t'(CFG.curve[c].cofactor), sum)) ? ST_OK : ST_MISMATCH;
    return res;
  endfunction

  // Encoding of a point on the curve, whatever its order; the Pallas
  // identity is 32 zero bytes
  function automatic logic enc_on_curve(input curve_e c, input fe_t enc);
    /*verilator no_inline_task*/
    decode_e verdict = batch_decode(c, enc).verdict;
    if (c == CURVE_PALLAS) return pallas_decodes(pallas_decode(enc).verdict);
    return verdict == DEC_OK || verdict == DEC_SMALL_ORDER;
  endfunction

  // Radix-16 Booth digit of window w, with bit -1 taken as zero
  function automatic int booth_digit(input fe_t k, input int unsigned w);
    /*verilator no_inline_task*/
    int d = -8 * int'(k[4*w+3]) + 4 * int'(k[4*w+2]) + 2 * int'(k[4*w+1]) + int'(k[4*w]);
    if (w != 0) d += int'(k[4*w-1]);
    return d;
  endfunction

  // Digits -8 to 8 seen in the windows of k mod l, digit d at bit d + 8
  function automatic logic [16:0] booth_digits_seen(input curve_e c, input fe_t k);
    /*verilator no_inline_task*/
    logic [16:0] seen = '0;
    fe_t kr = reduce_scalar(c, k);
    for (int unsigned w = 0; w < FE_W / 4; w++) seen[booth_digit(kr, w)+8] = 1'b1;
    return seen;
  endfunction

  // Scalar below 2^250 whose even windows 2 to 32 take the 5-bit patterns
  // first .. first + 15, pattern bits 4:1 the window and bit 0 the bit below
  function automatic fe_t booth_pattern_scalar(input int unsigned first);
    /*verilator no_inline_task*/
    fe_t k = rand_fe();
    logic [4:0] pattern;
    k[255:250] = '0;
    for (int unsigned q = 0; q < 16; q++) begin
      pattern = 5'(first + q);
      k[4*(2*q+2)+:4] = pattern[4:1];
      k[4*(2*q+2)-1] = pattern[0];
    end
    return k;
  endfunction

  // Booth sums against the scalar, and the DR16 reduction of a torsion base
  function automatic int unsigned check_batch_curve(input string name, input curve_e c);
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    fe_t l = order_l(c);
    fe_t k;
    logic signed [FE_W+1:0] sum;
    logic [16:0] seen = '0;
    bdl_desc_t desc = '0;
    batch_records_t recs;
    batch_expect_t res;
    point_t base = rand_point(c);
    point_t mixed = pt_add(c, base, order8_point(c));

    for (int i = 0; i < 6; i++) begin
      k = (i < 2) ? booth_pattern_scalar(16 * i) : (i == 2) ? l - fe_t'(1) : rand_scalar(c);
      sum = '0;
      for (int w = FE_W / 4 - 1; w >= 0; w--) sum = (sum <<< 4) + booth_digit(k, w);
      if (sum != (FE_W + 2)'(k)) begin
        $display("MODEL %s: Booth digits of %h do not sum to it", name, k);
        errors++;
      end
      if (i < 2) seen |= booth_digits_seen(c, k);
    end
    if (seen != '1) begin
      $display("MODEL %s: Booth pattern scalars miss digits, seen %b", name, seen);
      errors++;
    end

    // (l + 1)(P + T8) counts as P + T8, and adding (l - 1) P leaves T8
    desc.mode = MODE_BATCH;
    desc.curve = c;
    desc.num_bases = 7'd2;
    recs[0] = '{scalar: l + fe_t'(1), enc: compress(mixed)};
    recs[1] = '{scalar: l - fe_t'(1), enc: compress(base)};
    res = expect_batch(desc, recs);
    if (res.code != ST_OK || res.result != compress(order8_point(c))) begin
      $display("MODEL %s: torsion batch gives code %h and %h", name, res.code, res.result);
      errors++;
    end
    recs[1].enc = non_square_enc(c);
    res = expect_batch(desc, recs);
    if (res.code != ST_INVALID || res.index != 8'd1 || res.has_result) begin
      $display("MODEL %s: a non-square base gives code %h index %0d", name, res.code, res.index);
      errors++;
    end
    return errors;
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
    fe_t ped_rest;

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
    // H 2^256 + F vanishes mod l, F with 4 in every digit field of a segment
    ped_rest = mod_reduce({cv.ped_high, FE_W'(0)} + wide_t'(ped_fill()), cv.l.modulus);
    if (cv.ped_high >= cv.l.modulus || ped_rest != '0) begin
      $display("MODEL %s: high half of the PEDHASH segments is wrong", name);
      errors++;
    end
    return errors;
  endfunction

  // The configuration's Pallas entry against the model's curve
  function automatic int unsigned check_pallas_config();
    /*verilator no_inline_task*/
    bdl_curve_t cv = CFG.curve[CURVE_PALLAS];
    int unsigned errors = 0;
    fe_t ped_rest;

    errors += check_modulus("Pallas p", cv.p);
    errors += check_modulus("Pallas q", cv.l);
    if (cv.form != FORM_WEIERSTRASS || cv.p.modulus != PALLAS_P || cv.l.modulus != PALLAS_Q ||
        cv.b != PALLAS_B || cv.d != '0 || cv.cofactor != 4'd1) begin
      $display("MODEL Pallas: form, p, q, b, d or cofactor of the configuration is wrong");
      errors++;
    end
    if (cv.gx != PALLAS_GX || cv.gy != PALLAS_GY || cv.gx_m != to_mont(PALLAS_GX, PALLAS_P) ||
        cv.gy_m != to_mont(PALLAS_GY, PALLAS_P)) begin
      $display("MODEL Pallas: generator of the configuration is wrong");
      errors++;
    end
    ped_rest = mod_reduce({cv.ped_high, FE_W'(0)} + wide_t'(ped_fill()), PALLAS_Q);
    if (cv.ped_high >= PALLAS_Q || ped_rest != '0) begin
      $display("MODEL Pallas: high half of the PEDHASH segments is wrong");
      errors++;
    end
    return errors;
  endfunction

  // Torsion points and the points that carry them
  function automatic int unsigned check_torsion(input string name, input curve_e c);
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    point_t t8 = order8_point(c);
    point_t t2 = order2_point(c);
    point_t mixed[2];
    decoded_t dec;
    logic small_order;

    if (!on_curve(c, t8) || !has_order_pow2(c, t8, 3)) begin
      $display("MODEL %s: T8 is off the curve or not of order 8", name);
      errors++;
    end
    if (!on_curve(c, t2) || !has_order_pow2(c, t2, 1)) begin
      $display("MODEL %s: T2 is off the curve or not of order 2", name);
      errors++;
    end
    if (!pt_equal(pt_mul(c, fe_t'(4), t8), t2)) begin
      $display("MODEL %s: 4 T8 is not T2", name);
      errors++;
    end
    if (!in_subgroup(c, generator(c)) || in_subgroup(c, t8) || in_subgroup(c, t2)) begin
      $display("MODEL %s: subgroup test is wrong on G, T8 or T2", name);
      errors++;
    end

    // G + T8 and G + T2 decode, are not of small order and fail only the l test
    mixed[0] = pt_add(c, generator(c), t8);
    mixed[1] = pt_add(c, generator(c), t2);
    for (int i = 0; i < 2; i++) begin
      dec = decompress(c, compress(mixed[i]));
      small_order = is_identity(pt_mul(c, fe_t'(8), mixed[i]));
      if (small_order || dec.verdict != DEC_SUBGROUP || !pt_equal(dec.pt, mixed[i])) begin
        $display("MODEL %s: G + T%0d decodes with verdict %0d", name, (i == 0) ? 8 : 2,
                 dec.verdict);
        errors++;
      end
    end
    return errors;
  endfunction

  // Hex text of the vector file gives byte 0 first
  function automatic wide_t text_bytes(input logic [511:0] text, input int unsigned bytes);
    /*verilator no_inline_task*/
    wide_t value = '0;
    for (int unsigned i = 0; i < bytes; i++) value[8*i+:8] = text[8*(bytes-1-i)+:8];
    return value;
  endfunction

  // Digests, reductions and block counts against hashlib's vectors
  function automatic int unsigned check_blake2b();
    /*verilator no_inline_task*/
    string path = "dv/tests/cases/blake2b_vectors.txt";
    string line;
    int fd;
    int unsigned errors = 0;
    int unsigned count = 0;
    int unsigned prefix_len;
    int unsigned length;
    int unsigned blocks;
    logic [127:0] person_text;
    logic [511:0] key_text;
    logic [31:0] seed;
    logic [511:0] digest_text;
    logic [255:0] ed25519_text;
    logic [255:0] jubjub_text;
    prefix_e prefix;
    key_t key;
    logic [127:0] person;
    wide_t digest;
    hash_expect_t res;

    void'($value$plusargs("blake2b_vectors=%s", path));
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("MODEL cannot open %s", path);
      return 1;
    end

    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d %h %h %h %h %h %h", prefix_len, length, person_text, key_text, seed,
                  digest_text, ed25519_text, jubjub_text) != 8 ||
          !(prefix_len inside {0, 32, 64}) || length > 65535) begin
        $display("MODEL bad BLAKE2b vector line: %s", line);
        errors++;
        continue;
      end
      prefix = (prefix_len == 64) ? PREFIX_64 : (prefix_len == 32) ? PREFIX_32 : PREFIX_NONE;
      key    = text_bytes(key_text, 64);
      person = 128'(text_bytes(512'(person_text), 16));
      digest = text_bytes(digest_text, 64);

      res = expect_hash(CURVE_ED25519, prefix, key, hash_message(seed, length), person);
      if (res.digest != digest) begin
        $display("MODEL BLAKE2b vector %0d (prefix %0d, L %0d): digest %h", count, prefix_len,
                 length, res.digest);
        errors++;
      end
      if (wide_t'(res.scalar) != text_bytes(512'(ed25519_text), 32)) begin
        $display("MODEL BLAKE2b vector %0d: digest mod l of Ed25519 disagrees", count);
        errors++;
      end
      if (wide_t'(reduce_wide(CURVE_JUBJUB, res.digest)) != text_bytes(512'(jubjub_text), 32)) begin
        $display("MODEL BLAKE2b vector %0d: digest mod l of Jubjub disagrees", count);
        errors++;
      end
      blocks = 32'(hash_blocks(prefix, 16'(length)));
      if (blocks != blake2b_blocks(prefix_len + length)) begin
        $display("MODEL BLAKE2b vector %0d: the package counts %0d blocks", count, blocks);
        errors++;
      end
      count++;
    end
    $fclose(fd);

    if (count == 0) begin
      $display("MODEL %s holds no vectors", path);
      errors++;
    end
    $display("MODEL %0d BLAKE2b vectors read", count);
    return errors;
  endfunction

  // --------------------------------------------------------------------------
  // PEDHASH vectors
  // --------------------------------------------------------------------------
  // One line of the vector files: label curve N S c r message encoding x,
  // then the generator id and the encoding of each base
  typedef struct {
    string       label;
    curve_e      curve;
    int unsigned bit_len;
    int unsigned segments;
    logic        commit;
    fe_t         r;
    ped_msg_t    msg;
    fe_t         enc;
    fe_t         x;
    int unsigned id      [8];
    fe_t         base_enc[8];
  } ped_vector_t;

  typedef ped_vector_t ped_vector_q_t[$];

  function automatic int hex_digit(input byte ch);
    /*verilator no_inline_task*/
    if (ch >= "0" && ch <= "9") return int'(ch - "0");
    if (ch >= "a" && ch <= "f") return int'(ch - "a") + 10;
    if (ch >= "A" && ch <= "F") return int'(ch - "A") + 10;
    return -1;
  endfunction

  // Byte string, byte 0 first; a bad digit gives ok 0
  function automatic ped_msg_t hex_message(input string text, output logic ok);
    /*verilator no_inline_task*/
    ped_msg_t msg = '0;
    int high;
    int low;
    ok = text.len() % 2 == 0 && text.len() / 2 <= PED_MSG_W / 8;
    for (int i = 0; ok && i < text.len() / 2; i++) begin
      high = hex_digit(text[2*i]);
      low  = hex_digit(text[2*i+1]);
      if (high < 0 || low < 0) ok = 1'b0;
      else msg[8*i+:8] = 8'(16 * high + low);
    end
    return msg;
  endfunction

  // Vectors of one file; the count of bad lines in errors
  function automatic ped_vector_q_t ped_read_vectors(input string path,
                                                     output int unsigned errors);
    /*verilator no_inline_task*/
    ped_vector_q_t vectors;
    ped_vector_t v;
    string line;
    string message;
    int fd;
    int unsigned curve_id;
    int unsigned commit;
    logic [255:0] enc_text;
    logic [255:0] base_text[8];
    logic ok;

    errors = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("MODEL cannot open %s", path);
      errors = 1;
      return vectors;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(
              line,
              "%s %d %d %d %d %h %s %h %h %d %d %d %d %d %d %d %d %h %h %h %h %h %h %h %h",
              v.label, curve_id, v.bit_len, v.segments, commit, v.r, message, enc_text, v.x,
              v.id[0], v.id[1], v.id[2], v.id[3], v.id[4], v.id[5], v.id[6], v.id[7],
              base_text[0], base_text[1], base_text[2], base_text[3], base_text[4],
              base_text[5], base_text[6], base_text[7]
          ) != 25 || curve_id > 1 || commit > 1) begin
        $display("MODEL bad PEDHASH vector line: %s", line);
        errors++;
        continue;
      end
      v.curve  = curve_e'(curve_id);
      v.commit = 1'(commit);
      v.msg    = hex_message(message, ok);
      if (!ok || message.len() != 2 * ((v.bit_len + 7) / 8)) begin
        $display("MODEL bad PEDHASH message in line: %s", line);
        errors++;
        continue;
      end
      v.enc = fe_t'(text_bytes(512'(enc_text), 32));
      for (int b = 0; b < 8; b++) v.base_enc[b] = fe_t'(text_bytes(512'(base_text[b]), 32));
      vectors.push_back(v);
    end
    $fclose(fd);
    if (vectors.size() == 0) begin
      $display("MODEL %s holds no vectors", path);
      errors++;
    end
    return vectors;
  endfunction

  // The bases of a vector as points; a base that fails to decode counts
  function automatic int unsigned ped_vector_bases(input ped_vector_t v,
                                                   output point_t [7:0] base);
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    int unsigned n = v.segments + int'(v.commit);
    decoded_t dec;
    base = '0;
    for (int unsigned b = 0; b < MAX_BASES; b++) begin
      if (b >= n) begin
        if (v.id[b] != 255 || v.base_enc[b] != '0) errors++;
        continue;
      end
      dec = decompress(v.curve, v.base_enc[b]);
      if (dec.verdict != DEC_OK) errors++;
      base[b] = dec.pt;
    end
    return errors;
  endfunction

  // Both output kinds of every vector, and the descriptor shape it implies
  function automatic int unsigned check_ped_vectors(input string path);
    /*verilator no_inline_task*/
    int unsigned errors;
    ped_vector_q_t vectors = ped_read_vectors(path, errors);
    point_t [7:0] base;
    point_t acc;
    bdl_desc_t desc;
    foreach (vectors[i]) begin
      if (ped_vector_bases(vectors[i], base) != 0) begin
        $display("MODEL %s vector %0d: a base is unused yet named, or does not decode", path, i);
        errors++;
        continue;
      end
      desc = ped_desc(vectors[i].curve, vectors[i].bit_len, vectors[i].commit, 1'b0, '0);
      if (ped_segment_count(vectors[i].bit_len) != vectors[i].segments ||
          ped_desc_refused(desc, MAX_SLOTS)) begin
        $display("MODEL %s vector %0d: N = %0d, S = %0d, c = %0d is no valid job", path, i,
                 vectors[i].bit_len, vectors[i].segments, vectors[i].commit);
        errors++;
        continue;
      end
      acc = pedhash_point(vectors[i].curve, vectors[i].bit_len, vectors[i].msg,
                          vectors[i].commit, vectors[i].r, base);
      if (compress(acc) != vectors[i].enc || acc.x != vectors[i].x) begin
        $display("MODEL %s vector %0d (%s, N = %0d): gives %h and x %h", path, i,
                 vectors[i].label, vectors[i].bit_len, compress(acc), acc.x);
        errors++;
      end
    end
    $display("MODEL %0d PEDHASH vectors of %s read", vectors.size(), path);
    return errors;
  endfunction

  // --------------------------------------------------------------------------
  // PEDHASH check
  // --------------------------------------------------------------------------
  // Bit k of M as the interface places it: bit k mod 8 of operand byte
  // 32 + k / 8, zero at or past N
  function automatic logic ped_opnd_bit(input opnd_t opnd, input int unsigned bit_len,
                                        input int unsigned k);
    /*verilator no_inline_task*/
    if (k >= bit_len) return 1'b0;
    return opnd[8*(32+k/8)+k%8];
  endfunction

  // The definition chunk by chunk on points: e_j (16^j G_i) summed
  function automatic point_t ped_direct(input curve_e c, input opnd_t opnd,
                                        input int unsigned bit_len, input point_t [7:0] base);
    /*verilator no_inline_task*/
    point_t acc = identity();
    point_t step;
    point_t term;
    int unsigned k;
    for (int unsigned i = 0; i < ped_segment_count(bit_len); i++) begin
      step = base[i];
      for (int unsigned j = 0; j < PED_SEG_CHUNKS; j++) begin
        k = PED_SEG_BITS * i + PED_CHUNK_BITS * j;
        if (k >= bit_len) break;
        term = pt_mul(c, fe_t'(1 + ped_opnd_bit(opnd, bit_len, k) +
                              2 * ped_opnd_bit(opnd, bit_len, k + 1)), step);
        if (ped_opnd_bit(opnd, bit_len, k + 2)) term = pt_neg(c, term);
        acc = pt_add(c, acc, term);
        for (int d = 0; d < PED_DIGIT_W; d++) step = pt_dbl(c, step);
      end
    end
    return acc;
  endfunction

  // Montgomery product mod l, R = 2^256
  function automatic fe_t ped_montmul(input curve_e c, input fe_t a, input fe_t b);
    /*verilator no_inline_task*/
    fe_t l = order_l(c);
    return mod_mul(mod_mul(a, b, l), mod_inv(CFG.curve[c].l.r1, l), l);
  endfunction

  // Decoder fields and the reduction of every segment with the high half H
  // against <M_i>
  function automatic int unsigned check_ped_scalars(input string name, input curve_e c,
                                                    input opnd_t opnd, input int unsigned bit_len);
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    bdl_mod_t lm = CFG.curve[c].l;
    ped_msg_t msg = ped_message(opnd, bit_len);
    ped_mag_t mag;
    fe_t fields;
    fe_t high;
    fe_t k;
    for (int unsigned i = 0; i < ped_segment_count(bit_len); i++) begin
      mag = ped_magnitudes(msg, bit_len, i);
      fields = ped_decoder_fields(msg, bit_len, i);
      if (wide_t'(fields) + wide_t'(mag.neg) != wide_t'(ped_fill()) + wide_t'(mag.pos)) begin
        $display("MODEL %s: decoder fields of segment %0d of N = %0d miss <M_i>", name, i, bit_len);
        errors++;
      end
      if ((fields >> PED_MAG_W) != '0) begin
        $display("MODEL %s: decoder fields of segment %0d exceed 252 bits", name, i);
        errors++;
      end
      for (int unsigned j = 0; j < PED_SEG_CHUNKS; j++) begin
        if (fields[PED_DIGIT_W*j+:PED_DIGIT_W] > 4'd8) begin
          $display("MODEL %s: decoder field %0d of segment %0d is above 8", name, j, i);
          errors++;
        end
      end
      high = ped_montmul(c, CFG.curve[c].ped_high, lm.r3);
      k = ped_montmul(c, mod_add(ped_montmul(c, fields, lm.r2), high, lm.modulus), fe_t'(1));
      if (k != ped_segment_scalar(c, msg, bit_len, i)) begin
        $display("MODEL %s: reduction of segment %0d of N = %0d gives %h", name, i, bit_len, k);
        errors++;
      end
    end
    return errors;
  endfunction

  // Single chunks whose values are known, then random messages with set
  // bits past N against the definition on points
  function automatic int unsigned check_pedhash_curve(input string name, input curve_e c);
    /*verilator no_inline_task*/
    int unsigned errors = 0;
    int unsigned lengths[7] = '{1, 4, 8, 188, 190, 378, 582};
    point_t [7:0] base;
    opnd_t opnd;
    int unsigned n;
    bdl_desc_t desc;
    fe_t r;
    fe_t got;
    point_t want;

    for (int i = 0; i < 8; i++) base[i] = rand_point(c);

    // 0 gives G, 1 gives 2 G, 111 gives -4 G, 0000 gives 17 G
    opnd = '1;
    opnd[256+:4] = 4'b0000;
    if (pedhash(c, 1, ped_message(opnd, 1), 1'b0, '0, base, 1'b0) != compress(base[0]) ||
        pedhash(c, 4, ped_message(opnd, 4), 1'b0, '0, base, 1'b0) !=
        compress(pt_mul(c, fe_t'(17), base[0]))) begin
      $display("MODEL %s: chunks of zero bits are not +1", name);
      errors++;
    end
    opnd[256+:3] = 3'b111;
    if (pedhash(c, 1, ped_message(opnd, 1), 1'b0, '0, base, 1'b0) !=
        compress(pt_dbl(c, base[0])) ||
        pedhash(c, 3, ped_message(opnd, 3), 1'b0, '0, base, 1'b1) !=
        pt_neg(c, pt_mul(c, fe_t'(4), base[0])).x) begin
      $display("MODEL %s: chunks 1 and 111 are not +2 and -4", name);
      errors++;
    end

    foreach (lengths[i]) begin
      for (int b = 0; b < OPND_BYTES / 32; b++) opnd[256*b+:256] = rand_fe();
      n = ped_segment_count(lengths[i]);
      r = rand_fe();
      opnd[255:0] = r;
      errors += check_ped_scalars(name, c, opnd, lengths[i]);
      want = ped_direct(c, opnd, lengths[i], base);
      got = pedhash(c, lengths[i], ped_message(opnd, lengths[i]), 1'b0, '0, base, 1'b0);
      if (got != compress(want)) begin
        $display("MODEL %s: hash of N = %0d is %h, the definition gives %h", name, lengths[i],
                 got, compress(want));
        errors++;
      end
      if (n < MAX_BASES) begin
        want = pt_add(c, want, pt_mul(c, reduce_scalar(c, r), base[n]));
        got = pedhash(c, lengths[i], opnd[256+:PED_MSG_W], 1'b1, r, base, 1'b1);
        if (got != want.x) begin
          $display("MODEL %s: commitment u of N = %0d is %h, the definition gives %h", name,
                   lengths[i], got, want.x);
          errors++;
        end
      end
    end

    // Descriptor rules
    desc = ped_desc(c, 190, 1'b1, 1'b0, '0);
    if (desc.num_bases != 7'd3 || ped_desc_refused(desc, MAX_SLOTS)) begin
      $display("MODEL %s: descriptor of N = 190 with r is wrong", name);
      errors++;
    end
    desc.num_bases = 7'd2;
    if (!ped_desc_refused(desc, MAX_SLOTS)) begin
      $display("MODEL %s: n = S passes with a commitment", name);
      errors++;
    end
    desc = ped_desc(c, PED_BITS_MAX + 1, 1'b0, 1'b0, '0);
    desc.num_bases = 7'd8;
    if (!ped_desc_refused(desc, MAX_SLOTS) || !ped_desc_refused(ped_desc(c, 0, 1'b0, 1'b0, '0),
                                                                 MAX_SLOTS)) begin
      $display("MODEL %s: N = 0 or N = 1,513 passes", name);
      errors++;
    end
    desc = ped_desc(c, 8, 1'b0, 1'b0, '0, 1'b1, 3'd2);
    if (!ped_desc_refused(desc, MAX_SLOTS)) begin
      $display("MODEL %s: a key for r passes without a commitment", name);
      errors++;
    end
    return errors;
  endfunction

  task automatic check_pedhash();
    /*verilator no_inline_task*/
    int unsigned errors;
    string random_path = "dv/tests/cases/pedersen_random.txt";
    string sapling_path = "dv/tests/cases/pedersen_sapling.txt";
    errors = check_pedhash_curve("Ed25519", CURVE_ED25519) +
        check_pedhash_curve("Jubjub", CURVE_JUBJUB);
    if (errors != 0) $fatal(1, "MODEL PEDHASH check failed with %0d errors", errors);
    $display("MODEL PEDHASH checked against its definition");
    void'($value$plusargs("pedersen_random=%s", random_path));
    void'($value$plusargs("pedersen_sapling=%s", sapling_path));
    errors = check_ped_vectors(random_path) + check_ped_vectors(sapling_path);
    if (errors != 0) $fatal(1, "MODEL PEDHASH vector check failed with %0d errors", errors);
    $display("MODEL PEDHASH vectors checked");
  endtask

  // Stops the run before any test trusts a wrong constant, recoding or digest
  task automatic check_constants();
    /*verilator no_inline_task*/
    int unsigned errors;
    errors = check_curve("Ed25519", CURVE_ED25519) + check_curve("Jubjub", CURVE_JUBJUB) +
        check_pallas_config();
    if (BDL_CFG_PNR.curve != BDL_CFG_DEFAULT.curve) begin
      $display("MODEL configurations disagree on the curve constants");
      errors++;
    end
    if (errors != 0) $fatal(1, "MODEL constant check failed with %0d errors", errors);
    $display("MODEL constants checked");
    errors = check_torsion("Ed25519", CURVE_ED25519) + check_torsion("Jubjub", CURVE_JUBJUB);
    if (errors != 0) $fatal(1, "MODEL torsion check failed with %0d errors", errors);
    $display("MODEL torsion points checked");
    errors = check_recoding();
    if (errors != 0) $fatal(1, "MODEL recoding check failed with %0d errors", errors);
    $display("MODEL recodings checked");
    errors = check_batch_curve("Ed25519", CURVE_ED25519) + check_batch_curve("Jubjub", CURVE_JUBJUB);
    if (errors != 0) $fatal(1, "MODEL batch check failed with %0d errors", errors);
    $display("MODEL batch digits and torsion checked");
    errors = check_blake2b();
    if (errors != 0) $fatal(1, "MODEL BLAKE2b check failed with %0d errors", errors);
    $display("MODEL BLAKE2b digests checked");
  endtask

endpackage
