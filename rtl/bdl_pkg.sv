// ============================================================================
// bdl_pkg.sv : configuration, bus types and unit interfaces
// ============================================================================

// Each build uses a subset of the shared constants and functions
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNUSEDSIGNAL */
package bdl_pkg;

  // --------------------------------------------------------------------------
  // Basic widths
  // --------------------------------------------------------------------------
  localparam int unsigned FE_W        = 256;
  localparam int unsigned WORD_W      = 64;
  localparam int unsigned NUM_CTX     = 2;
  localparam int unsigned NUM_KEYS    = 8;
  localparam int unsigned KEY_W       = 512;
  localparam int unsigned MAX_SLOTS   = 8;
  localparam int unsigned MAX_BASES   = 8;
  localparam int unsigned BATCH_MAX   = 64;
  localparam int unsigned BASES_W     = 7;
  localparam int unsigned BANK_DEPTH  = 16;
  localparam int unsigned NUM_FLAGS   = 8;
  localparam int unsigned NUM_DIGITS  = 8;
  localparam int unsigned EB_COORDS   = 4;

  typedef logic [FE_W-1:0]   fe_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [KEY_W-1:0]  key_t;

  // --------------------------------------------------------------------------
  // Latencies and frame
  // --------------------------------------------------------------------------
  localparam int unsigned L_MUL       = 18;
  localparam int unsigned MUL_SLOT    = 16;
  localparam int unsigned L_ALU       = 2;
  localparam int unsigned FRAME_LEN   = 4;
  localparam int unsigned RAM_RD_LAT  = 2;
  localparam int unsigned ZEROIZE_MAX = 64;

  typedef logic [1:0] phase_t;

  // --------------------------------------------------------------------------
  // Curves and moduli
  // --------------------------------------------------------------------------
  localparam int unsigned NUM_CURVES = 3;

  typedef enum logic [1:0] {
    CURVE_ED25519 = 2'd0,
    CURVE_JUBJUB  = 2'd1,
    CURVE_PALLAS  = 2'd2
  } curve_e;

  // Point arithmetic of a curve
  typedef enum logic {
    FORM_EDWARDS     = 1'b0,   // twisted Edwards, a = -1
    FORM_WEIERSTRASS = 1'b1    // short Weierstrass, a = 0
  } curve_form_e;

  // {order, curve}: 0 to 2 the field moduli p, 4 to 6 the group orders, in
  // curve order
  typedef logic [2:0] mod_sel_t;

  function automatic mod_sel_t mod_sel(input logic order, input curve_e curve);
    return {order, curve};
  endfunction

  // --------------------------------------------------------------------------
  // Configuration struct
  // --------------------------------------------------------------------------
  typedef struct packed {
    fe_t         modulus;
    fe_t         r1;     // R mod M
    fe_t         r2;     // R^2 mod M
    fe_t         r3;     // R^3 mod M
    logic [63:0] ninv;   // -M^-1 mod 2^64
  } bdl_mod_t;

  typedef struct packed {
    curve_form_e form;
    bdl_mod_t   p;
    bdl_mod_t   l;
    fe_t        d;      // Edwards d, 0 on a Weierstrass curve
    fe_t        b;      // Weierstrass b, 0 on an Edwards curve
    logic [3:0] cofactor;
    fe_t        gx;
    fe_t        gy;
    // Montgomery forms, R = 2^256
    fe_t        d_m;
    fe_t        d2_m;
    fe_t        sqrtm1_m;
    fe_t        gx_m;
    fe_t        gy_m;
    // Width of the blinding factor of a secret scalar
    logic [7:0] blind_w;
    // High half of every PEDHASH segment scalar, -F / 2^256 mod l, where F
    // holds 4 in each of the 63 digit fields of a segment
    fe_t        ped_high;
  } bdl_curve_t;

  typedef struct packed {
    logic [3:0]                  num_slots;
    bdl_curve_t [NUM_CURVES-1:0] curve;
  } bdl_cfg_t;

  // Ed25519: p, d, l and the base point from RFC 8032, section 5.1.
  // Jubjub: p (the BLS12-381 scalar field), d and the subgroup order from the
  // Zcash Protocol Specification, section 5.4.9.3. The generator is the
  // prime-order subgroup generator of the zkcrypto jubjub library.
  // Derived constants follow from these. The reference model recomputes and
  // checks every one of them before a test uses it.
  localparam bdl_curve_t CURVE_ED25519_CFG = '{
    form: FORM_EDWARDS,
    p: '{
      modulus: 256'h7fffffffffffffff_ffffffffffffffff_ffffffffffffffff_ffffffffffffffed,
      r1:      256'h0000000000000000_0000000000000000_0000000000000000_0000000000000026,
      r2:      256'h0000000000000000_0000000000000000_0000000000000000_00000000000005a4,
      r3:      256'h0000000000000000_0000000000000000_0000000000000000_000000000000d658,
      ninv:    64'h86bca1af286bca1b
    },
    l: '{
      modulus: 256'h1000000000000000_0000000000000000_14def9dea2f79cd6_5812631a5cf5d3ed,
      r1:      256'h0fffffffffffffff_fffffffffffffffe_c6ef5bf4737dcf70_d6ec31748d98951d,
      r2:      256'h0399411b7c309a3d_ceec73d217f5be65_d00e1ba768859347_a40611e3449c0f01,
      r3:      256'h0e530b773599cec7_8065dc6c04ec5b65_278324e6aef7f3ec_2a9e49687b83a2db,
      ninv:    64'hd2b51da312547e1b
    },
    b:        '0,
    d:        256'h52036cee2b6ffe73_8cc740797779e898_00700a4d4141d8ab_75eb4dca135978a3,
    cofactor: 4'd8,
    gx:       256'h216936d3cd6e53fe_c0a4e231fdd6dc5c_692cc7609525a7b2_c9562d608f25d51a,
    gy:       256'h6666666666666666_6666666666666666_6666666666666666_6666666666666658,
    d_m:      256'h2c822b5a729fc526_e5939207bc188690_10a18777afc62973_80ed8bfedf47e9fa,
    d2_m:     256'h590456b4e53f8a4d_cb27240f78310d20_21430eef5f8c52e7_01db17fdbe8fd3f4,
    sqrtm1_m: 256'h75776b0bd6c71ba8_6d6e16bf336202d1_03f590fdb51be9ed_3b5807d4fe2bdb04,
    gx_m:     256'h759e23707e6077d0_9879936bade4b5b7_9ca598562396e489_e2cabc553f9da287,
    gy_m:     256'h3333333333333333_3333333333333333_3333333333333333_333333333333334a,
    blind_w:  8'd128,
    ped_high: 256'h0b6db6840a6604ab_916a416759980e99_4d9a0b23aca1a479_4c03648b5d1804dd
  };

  localparam bdl_curve_t CURVE_JUBJUB_CFG = '{
    form: FORM_EDWARDS,
    p: '{
      modulus: 256'h73eda753299d7d48_3339d80809a1d805_53bda402fffe5bfe_ffffffff00000001,
      r1:      256'h1824b159acc5056f_998c4fefecbc4ff5_5884b7fa00034802_00000001fffffffe,
      r2:      256'h0748d9d99f59ff11_05d314967254398f_2b6cedcb87925c23_c999e990f3f29c6d,
      r3:      256'h6e2a5bb9c8db33e9_73d13c71c7b5f418_1b3e0d188cf06990_c62c1807439b73af,
      ninv:    64'hfffffffeffffffff
    },
    l: '{
      modulus: 256'h0e7db4ea6533afa9_06673b0101343b00_a6682093ccc81082_d0970e5ed6f72cb7,
      r1:      256'h09a6fc6f479155c6_932514eeeb8814f4_f315d62f66b6e750_25f80bb3b99607d9,
      r2:      256'h04f6547b8d127688_69dab7fac026e9a5_51b0cef09ce3fc26_67719aa495e57731,
      r3:      256'h05874f84946737ec_f0fea3004c2e2ba8_323e3883598d0f85_e0d6c6563d830544,
      ninv:    64'h1ba3a358ef788ef9
    },
    b:        '0,
    d:        256'h2a9318e74bfa2b48_f5fd9207e6bd7fd4_292d7f6d37579d26_01065fd6d6343eb1,
    cofactor: 4'd8,
    gx:       256'h0926d4f32059c712_d418a7ff26753b6a_d5b9a7d3ef8e2827_47bf46920a95a753,
    gy:       256'h57a1019e6de9b675_53bb37d0c21cfd05_6d65674dcedbddbc_305632adaaf2b530,
    d_m:      256'h57f8f6a8fe0e262e_7a08fb94c27628d1_fc6cc9ef0d9acab3_2a522455b974f6b0,
    d2_m:     256'h3c0445fed27ecf14_c0d81f217b4a799e_a51befdb1b373967_54a448ac72e9ed5f,
    sqrtm1_m: '0,
    gx_m:     256'h0af4897169c1851e_87a02da79c8b7ef8_15ba8508eb7f13c5_9fea675eb63e8cf6,
    gy_m:     256'h6dde055ca112d037_8770a243986a6eb9_77f3f8c6fd45d5e5_fb63146264e65a56,
    blind_w:  8'd64,
    ped_high: 256'h0e351c1697dae4df_bc5d9029d8afdccd_14ad6bf9b3d3865a_3caa25bb2b7d0768
  };

  // Pallas: p, q, b and the generator (-1, 2) from the Pasta curve
  // definition (the pasta_curves library), as the Zcash Protocol
  // Specification, section 5.4.9.6, uses them.
  localparam bdl_curve_t CURVE_PALLAS_CFG = '{
    form: FORM_WEIERSTRASS,
    p: '{
      modulus: 256'h4000000000000000_0000000000000000_224698fc094cf91b_992d30ed00000001,
      r1:      256'h3fffffffffffffff_ffffffffffffffff_992c350be41914ad_34786d38fffffffd,
      r2:      256'h096d41af7b9cb714_7797a99bc3c95d18_d7d30dbd8b0de0e7_8c78ecb30000000f,
      r3:      256'h2ae309222d2d9910_df8d1014353fd42c_f6a68f3b6ac5b1d1_f185a5993a9e10f9,
      ninv:    64'h992d30ecffffffff
    },
    l: '{
      modulus: 256'h4000000000000000_0000000000000000_224698fc0994a8dd_8c46eb2100000001,
      r1:      256'h3fffffffffffffff_ffffffffffffffff_992c350be3420567_5b2b3e9cfffffffd,
      r2:      256'h096d41af7ccfdaa9_7fae231004ccf590_67bb433d891a16e3_fc9678ff0000000f,
      r3:      256'h07dd97a06e6792c8_88fececb8e15cb63_e13bda50dba41326_008b421c249dae4c,
      ninv:    64'h8c46eb20ffffffff
    },
    b:        256'h0000000000000000_0000000000000000_0000000000000000_0000000000000005,
    d:        '0,
    cofactor: 4'd1,
    gx:       256'h4000000000000000_0000000000000000_224698fc094cf91b_992d30ed00000000,
    gy:       256'h0000000000000000_0000000000000000_0000000000000000_0000000000000002,
    d_m:      '0,
    d2_m:     '0,
    sqrtm1_m: '0,
    gx_m:     256'h0000000000000000_0000000000000000_891a63f02533e46e_64b4c3b400000004,
    gy_m:     256'h3fffffffffffffff_ffffffffffffffff_1011d11bbee5303e_cfc3a984fffffff9,
    blind_w:  8'd160,
    ped_high: 256'h0531be5d174dfe38_5b9e10a03348c405_444cf8a8a10f809a_17256cbdb2b1b755
  };

  localparam bdl_cfg_t BDL_CFG_DEFAULT = '{
    num_slots: 4'd8,
    curve:     '{CURVE_PALLAS_CFG, CURVE_JUBJUB_CFG, CURVE_ED25519_CFG}
  };

  localparam bdl_cfg_t BDL_CFG_PNR = '{
    num_slots: 4'd2,
    curve:     '{CURVE_PALLAS_CFG, CURVE_JUBJUB_CFG, CURVE_ED25519_CFG}
  };

  // Curve entry of a job. Code 3 names no curve and reads zeros, so no
  // select ever indexes past the array.
  function automatic bdl_curve_t curve_cfg(input bdl_cfg_t cfg, input curve_e curve);
    return (int'(curve) < NUM_CURVES) ? cfg.curve[curve] : '0;
  endfunction

  function automatic bdl_mod_t cfg_mod(input bdl_cfg_t cfg, input mod_sel_t sel);
    return sel[2] ? cfg.curve[sel[1:0]].l : cfg.curve[sel[1:0]].p;
  endfunction

  // Curve constants that the operand network reads, R-dependent ones by
  // order (0 for p, 1 for l)
  localparam int unsigned NUM_ORDERS = 2;

  typedef struct packed {
    fe_t [NUM_ORDERS-1:0] mone;
    fe_t [NUM_ORDERS-1:0] r2;
    fe_t [NUM_ORDERS-1:0] r3;
    fe_t                  d;
    fe_t                  d2;
    fe_t                  sqrtm1;
    fe_t                  gx;
    fe_t                  gy;
  } curve_const_t;

  function automatic curve_const_t curve_consts(input bdl_cfg_t cfg, input curve_e curve);
    curve_const_t consts;
    consts.mone   = {cfg.curve[curve].l.r1, cfg.curve[curve].p.r1};
    consts.r2     = {cfg.curve[curve].l.r2, cfg.curve[curve].p.r2};
    consts.r3     = {cfg.curve[curve].l.r3, cfg.curve[curve].p.r3};
    consts.d      = cfg.curve[curve].d_m;
    consts.d2     = cfg.curve[curve].d2_m;
    consts.sqrtm1 = cfg.curve[curve].sqrtm1_m;
    consts.gx     = cfg.curve[curve].gx_m;
    consts.gy     = cfg.curve[curve].gy_m;
    return consts;
  endfunction

  // --------------------------------------------------------------------------
  // Scalar blinding and comb geometry
  // --------------------------------------------------------------------------
  // k' = k + rho * l is below 2^(bits of l + BLIND_W). The signed comb takes
  // 24 * C bits of it. On an Edwards curve the odd-digit windows take 4 * W
  // bits, with W a multiple of the 16 groups that the l chain is spread
  // over. A Weierstrass curve has no l chain, and its W windows just cover k'.
  localparam int unsigned BLIND_MAX     = 160;
  localparam int unsigned SCALAR_W      = 432;
  localparam int unsigned BLIND_LAT     = 40;
  localparam int unsigned COMB_TEETH    = 6;
  localparam int unsigned COMB_TABLES   = 4;
  localparam int unsigned TABLE_ENTRIES = 32;
  localparam int unsigned MASK_W        = 5;
  localparam int unsigned MAX_COLS      = 18;
  localparam int unsigned COL_W         = 5;
  localparam int unsigned VAR_ENTRIES   = 8;
  localparam int unsigned VAR_MASK_W    = 3;
  localparam int unsigned L_WINDOWS     = 64;
  localparam int unsigned SPREAD_GROUPS = 16;
  localparam int unsigned MAX_WINDOWS   = 104;
  localparam int unsigned WINDOW_W      = 7;

  typedef logic [SCALAR_W-1:0] scalar_t;
  typedef logic [BLIND_MAX-1:0] rho_t;

  // Masks of the four tables of a slot, one even-parity bit each
  typedef struct packed {
    logic [COMB_TABLES-1:0]             parity;
    logic [COMB_TABLES-1:0][MASK_W-1:0] mask;
  } table_mask_t;

  function automatic int unsigned bit_length(input fe_t value);
    int unsigned length;
    length = 0;
    for (int unsigned i = 0; i < FE_W; i++) begin
      if (value[i]) begin
        length = i + 1;
      end
    end
    return length;
  endfunction

  function automatic int unsigned blinded_bits(input bdl_cfg_t cfg, input curve_e curve);
    return bit_length(cfg.curve[curve].l.modulus) + int'(cfg.curve[curve].blind_w);
  endfunction

  function automatic int unsigned comb_cols(input bdl_cfg_t cfg, input curve_e curve);
    return (blinded_bits(cfg, curve) + 4 * COMB_TEETH - 1) / (4 * COMB_TEETH);
  endfunction

  function automatic int unsigned var_windows(input bdl_cfg_t cfg, input curve_e curve);
    if (cfg.curve[curve].form == FORM_WEIERSTRASS) begin
      return (blinded_bits(cfg, curve) + 3) / 4;
    end
    return SPREAD_GROUPS *
        ((blinded_bits(cfg, curve) + 4 * SPREAD_GROUPS - 1) / (4 * SPREAD_GROUPS));
  endfunction

  // --------------------------------------------------------------------------
  // Table RAM geometry
  // --------------------------------------------------------------------------
  localparam int unsigned ENTRY_ROWS     = 3;
  localparam int unsigned SLOT_ENTRIES   = 128;
  localparam int unsigned SLOT_ROWS      = SLOT_ENTRIES * ENTRY_ROWS;
  localparam int unsigned SCRATCH_ROWS   = 128;
  localparam int unsigned RAM_PARITY_W   = 4;
  localparam int unsigned RAM_ROW_W      = 13;

  // Batch area after the scratch rows: one record of 26 rows per base, the
  // encoding, the scalar and entries 1P to 8P of three rows each
  localparam int unsigned BATCH_REC_ROWS = 26;
  localparam int unsigned BATCH_ROWS     = BATCH_MAX * BATCH_REC_ROWS;
  localparam int unsigned BATCH_ENC      = 0;
  localparam int unsigned BATCH_SCALAR   = 1;
  localparam int unsigned BATCH_ENTRY    = 2;
  localparam int unsigned BATCH_ENTRIES  = 8;
  // Scratch rows of the identity entry that a zero Booth digit reads
  localparam int unsigned BATCH_IDENT    = 120;

  typedef logic [RAM_ROW_W-1:0] row_t;
  typedef logic [BASES_W-1:0] base_idx_t;

  function automatic int unsigned ram_rows(input bdl_cfg_t cfg);
    return cfg.num_slots * SLOT_ROWS + NUM_CTX * SCRATCH_ROWS + BATCH_ROWS;
  endfunction

  function automatic row_t batch_row(input bdl_cfg_t cfg);
    return row_t'(cfg.num_slots * SLOT_ROWS + NUM_CTX * SCRATCH_ROWS);
  endfunction

  // Bases a batch computes on: n rounded up to a multiple of four. The
  // intake fills the padding records with the generator and scalar zero.
  function automatic logic [BASES_W:0] batch_padded(input base_idx_t num_bases);
    return {(BASES_W + 1 - 2)'((num_bases + BASES_W'(3)) >> 2), 2'b00};
  endfunction

  function automatic row_t slot_row(input logic [2:0] slot);
    return row_t'(slot) * row_t'(SLOT_ROWS);
  endfunction

  function automatic row_t scratch_row(input bdl_cfg_t cfg, input logic ctx);
    return row_t'(cfg.num_slots * SLOT_ROWS) + (ctx ? row_t'(SCRATCH_ROWS) : '0);
  endfunction

  // --------------------------------------------------------------------------
  // AXI4-Lite, 32-bit data
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [31:0] awaddr;
    logic [2:0]  awprot;
    logic        awvalid;
    logic [31:0] wdata;
    logic [3:0]  wstrb;
    logic        wvalid;
    logic        bready;
    logic [31:0] araddr;
    logic [2:0]  arprot;
    logic        arvalid;
    logic        rready;
  } bdl_axil_req_t;

  typedef struct packed {
    logic        awready;
    logic        wready;
    logic [1:0]  bresp;
    logic        bvalid;
    logic        arready;
    logic [31:0] rdata;
    logic [1:0]  rresp;
    logic        rvalid;
  } bdl_axil_rsp_t;

  // --------------------------------------------------------------------------
  // AXI4, 64-bit data and address
  // --------------------------------------------------------------------------
  localparam int unsigned AXI_ID_W = 4;

  typedef logic [AXI_ID_W-1:0] axi_id_t;

  localparam logic [1:0] AXI_RESP_OKAY   = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR  = 2'b01;

  typedef struct packed {
    axi_id_t     id;
    logic [63:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic [3:0]  cache;
    logic [2:0]  prot;
  } bdl_axi_ax_t;

  typedef struct packed {
    bdl_axi_ax_t aw;
    logic        aw_valid;
    logic [63:0] w_data;
    logic [7:0]  w_strb;
    logic        w_last;
    logic        w_valid;
    logic        b_ready;
    bdl_axi_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } bdl_axi_req_t;

  typedef struct packed {
    logic        aw_ready;
    logic        w_ready;
    axi_id_t     b_id;
    logic [1:0]  b_resp;
    logic        b_valid;
    logic        ar_ready;
    axi_id_t     r_id;
    logic [63:0] r_data;
    logic [1:0]  r_resp;
    logic        r_last;
    logic        r_valid;
  } bdl_axi_rsp_t;

  // --------------------------------------------------------------------------
  // Job modes, descriptor and status
  // --------------------------------------------------------------------------
  typedef enum logic [7:0] {
    MODE_COMMIT2  = 8'd0,
    MODE_COMMITN  = 8'd1,
    MODE_VARMUL   = 8'd2,
    MODE_BUILD    = 8'd3,
    MODE_REDUCE   = 8'd4,
    MODE_VALIDATE = 8'd5,
    MODE_BATCH    = 8'd6,
    MODE_HASH     = 8'd7,
    MODE_PEDHASH  = 8'd8,
    // Engine routine of a PEDHASH with the u output. The ring refuses it as
    // a descriptor mode, the context selects it for the engine.
    MODE_PEDHASH_U = 8'h88
  } mode_e;

  typedef enum logic [7:0] {
    ST_NONE     = 8'h00,
    ST_OK       = 8'h01,
    ST_INVALID  = 8'h02,
    ST_BAD_DESC = 8'h03,
    ST_SLOT     = 8'h04,
    ST_BUSY     = 8'h05,
    ST_KEY      = 8'h06,
    ST_BUS_ERR  = 8'h07,
    ST_FAULT    = 8'h08,
    ST_ABORTED  = 8'h09,
    ST_MISMATCH = 8'h0A
  } status_e;

  typedef struct packed {
    logic       en;
    logic [2:0] slot;
    logic [2:0] scalar;
  } key_sel_t;

  // Raw 64-byte descriptor, dword k at bits [64k+63:64k], little-endian
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned DESC_BEATS = DESC_BYTES / 8;

  typedef logic [DESC_BYTES*8-1:0] desc_raw_t;

  // Decoded descriptor
  typedef struct packed {
    mode_e          mode;
    curve_e         curve;
    base_idx_t      num_bases;   // 1..8, BATCH 1..64
    logic [2:0]     build_slot;
    logic [15:0]    tag;
    logic [7:0][2:0] slots;      // slot of base k
    key_sel_t [1:0] key_sel;
    logic [63:0]    opnd_addr;
    logic [63:0]    result_addr;
    logic [63:0]    status_addr;
    logic [15:0]    msg_len;     // HASH message bytes, PEDHASH message bits
    logic [127:0]   person;      // HASH personalization
    logic           ped_commit;  // PEDHASH commitment, r in base n - 1
    logic           ped_u;       // PEDHASH result is the affine x
  } bdl_desc_t;

  typedef struct packed {
    logic [31:0] cycles;
    logic [15:0] tag;
    logic [7:0]  index;      // BATCH INVALID: first rejected base
    status_e     code;
  } status_word_t;

  // Operand beats per mode (8 bytes each), a BATCH record being 8 beats
  localparam int unsigned BEAT_IDX_W = 9;
  localparam int unsigned RECORD_BEATS = 8;

  typedef logic [BEAT_IDX_W:0] beat_count_t;

  // --------------------------------------------------------------------------
  // Windowed Pedersen hash
  // --------------------------------------------------------------------------
  // Chunks of 3 bits, segments of 63 chunks. The message starts at operand
  // byte 32 (lane bit 256), r takes bytes 0 to 31.
  localparam int unsigned PED_CHUNK_BITS = 3;
  localparam int unsigned PED_SEG_CHUNKS = 63;
  localparam int unsigned PED_SEG_BITS   = PED_CHUNK_BITS * PED_SEG_CHUNKS;
  localparam int unsigned PED_SEG_MAX    = MAX_BASES;
  localparam int unsigned PED_BITS_MAX   = PED_SEG_BITS * PED_SEG_MAX;
  localparam int unsigned PED_LEN_W      = 11;
  localparam int unsigned PED_MSG_BEAT   = 4;
  localparam int unsigned PED_BEATS_MAX  = PED_MSG_BEAT + (PED_BITS_MAX + 63) / 64;
  // 4-bit digit field of each chunk in a segment scalar
  localparam int unsigned PED_DIGIT_W    = 4;
  localparam int unsigned PED_MAG_W      = PED_DIGIT_W * PED_SEG_CHUNKS;
  // A PEDHASH never enables key select 1, so the high half of that key copy
  // holds the high half of the segment scalars
  localparam int unsigned PED_HIGH_SEL   = 1;

  typedef logic [PED_LEN_W-1:0] ped_len_t;

  // Segments of a message of N bits, ceil(N / 189), by compares only
  function automatic logic [3:0] ped_segments(input ped_len_t bit_len);
    logic [3:0] segments;
    segments = '0;
    for (int unsigned s = 0; s < PED_SEG_MAX; s++) begin
      if (32'(bit_len) > s * PED_SEG_BITS) begin
        segments = 4'(s + 1);
      end
    end
    return segments;
  endfunction

  // Message beats of a message of N bits
  function automatic beat_count_t ped_msg_beats(input ped_len_t bit_len);
    return beat_count_t'((32'(bit_len) + 63) >> 6);
  endfunction

  function automatic beat_count_t opnd_beats(input mode_e mode, input base_idx_t num_bases);
    unique case (mode)
      MODE_COMMIT2:  return beat_count_t'(8);
      MODE_COMMITN:  return beat_count_t'({num_bases, 2'b00});
      MODE_VARMUL:   return beat_count_t'(8);
      MODE_BUILD:    return beat_count_t'(4);
      MODE_REDUCE:   return beat_count_t'(8);
      MODE_VALIDATE: return beat_count_t'(4);
      MODE_BATCH:    return beat_count_t'({num_bases, 3'b000});
      MODE_PEDHASH:  return beat_count_t'(PED_BEATS_MAX);
      default:       return '0;
    endcase
  endfunction

  // Scalars blinded by a job, in descriptor order
  function automatic logic [3:0] blinded_scalars(input mode_e mode, input base_idx_t num_bases);
    unique case (mode)
      MODE_COMMIT2: return 4'd2;
      MODE_COMMITN: return num_bases[3:0];
      MODE_PEDHASH: return num_bases[3:0];
      MODE_VARMUL:  return 4'd1;
      default:      return 4'd0;
    endcase
  endfunction

  // Entropy words of a job: Z, then blind_w / 32 per blinded scalar, then the
  // mask word of BUILD and VARMUL
  function automatic logic [5:0] entropy_words(input bdl_cfg_t cfg, input mode_e mode,
                                               input curve_e curve, input base_idx_t num_bases);
    logic [5:0] words;
    words = 6'd1 + 6'(blinded_scalars(mode, num_bases)) * 6'(curve_cfg(cfg, curve).blind_w >> 5);
    if (mode == MODE_BUILD || mode == MODE_VARMUL) begin
      words = words + 6'd1;
    end
    return words;
  endfunction

  // Mode and base count that the ring passes to a context
  function automatic logic job_shape_ok(input mode_e mode, input base_idx_t num_bases);
    unique case (mode)
      MODE_COMMIT2, MODE_VARMUL, MODE_BUILD, MODE_REDUCE, MODE_VALIDATE,
          MODE_HASH: return 1'b1;
      MODE_COMMITN, MODE_PEDHASH:
      return (num_bases != '0) && (num_bases <= BASES_W'(MAX_BASES));
      MODE_BATCH:   return (num_bases != '0) && (32'(num_bases) <= BATCH_MAX);
      default:      return 1'b0;
    endcase
  endfunction

  // Modes that a curve runs, by the engine's mode. Every curve runs every
  // mode, and the unused curve code is refused.
  function automatic logic curve_mode_ok(input mode_e mode, input curve_e curve);
    unique case (curve)
      CURVE_ED25519, CURVE_JUBJUB, CURVE_PALLAS: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Register map (byte offsets in the 4 KiB window)
  // --------------------------------------------------------------------------
  localparam logic [11:0] REG_ID          = 12'h000;
  localparam logic [11:0] REG_VERSION     = 12'h004;
  localparam logic [11:0] REG_CONFIG      = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS  = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE  = 12'h014;
  localparam logic [11:0] REG_ALARM       = 12'h018;
  localparam logic [11:0] REG_SLOT_STATE  = 12'h01C;
  localparam logic [11:0] REG_KEY_VALID   = 12'h020;
  localparam logic [11:0] REG_KEY_CLEAR   = 12'h024;
  localparam logic [11:0] REG_SLOT_CURVE  = 12'h028;
  localparam logic [11:0] REG_CTX_BASE    = 12'h100;
  localparam logic [11:0] REG_CTX_STRIDE  = 12'h040;
  localparam logic [11:0] CTX_RING_LO     = 12'h000;
  localparam logic [11:0] CTX_RING_HI     = 12'h004;
  localparam logic [11:0] CTX_RING_SIZE   = 12'h008;
  localparam logic [11:0] CTX_PROD        = 12'h00C;
  localparam logic [11:0] CTX_CONS        = 12'h010;
  localparam logic [11:0] CTX_CTRL        = 12'h014;
  localparam logic [11:0] CTX_STATUS      = 12'h018;
  localparam logic [11:0] CTX_CYCLES      = 12'h01C;
  localparam logic [11:0] REG_KEY_BASE    = 12'h800;
  localparam logic [11:0] REG_KEY_STRIDE  = 12'h040;

  localparam logic [31:0] BDL_ID_VALUE      = 32'h4244_4C45;
  localparam logic [31:0] BDL_VERSION_VALUE = 32'h0001_0501;

  // Alarm causes, ALARM bit 4 + cause
  localparam int unsigned FAULT_W     = 9;
  localparam int unsigned FAULT_CTX0  = 0;
  localparam int unsigned FAULT_CTX1  = 1;
  localparam int unsigned FAULT_COMB  = 2;
  localparam int unsigned FAULT_OTHER = 3;
  localparam int unsigned FAULT_RING0 = 4;
  localparam int unsigned FAULT_RING1 = 5;
  localparam int unsigned FAULT_AXI   = 6;
  localparam int unsigned FAULT_CSR   = 7;
  localparam int unsigned FAULT_MASK  = 8;

  // --------------------------------------------------------------------------
  // Register interfaces of one context
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [63:0] ring_base;
    logic [3:0]  ring_log2;
    logic [15:0] prod_idx;
    logic        run;
    logic        abort_req;   // one-cycle pulse
    logic        cons_write;  // one-cycle pulse, taken by a stopped idle ring
    logic [15:0] cons_value;  // write data, bytes 1 and 0
    logic [1:0]  cons_strb;
  } bdl_ring_cfg_t;

  typedef struct packed {
    logic [15:0] cons_idx;
    logic        busy;
    logic        halted;
    status_e     err_code;
    logic [15:0] err_idx;
    logic [31:0] last_cycles;
    logic        done_pulse;
    logic        error_pulse;
  } bdl_ring_sts_t;

  // --------------------------------------------------------------------------
  // Context and ring job interface
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                  valid;
    logic [BEAT_IDX_W-1:0] idx;
    word_t                 data;
  } bdl_opnd_beat_t;

  typedef struct packed {
    status_e     code;
    logic [31:0] cycles;
    logic        has_result;
    logic [7:0]  index;
  } bdl_job_done_t;

  // --------------------------------------------------------------------------
  // Hash unit
  // --------------------------------------------------------------------------
  localparam int unsigned HASH_BLOCK_BEATS = 16;
  localparam int unsigned HASH_BUF_BLOCKS  = 3;
  localparam int unsigned HASH_BUF_BEATS   = HASH_BUF_BLOCKS * HASH_BLOCK_BEATS;
  localparam int unsigned HASH_SPACE_W     = 6;
  localparam int unsigned HASH_LEN_W       = 16;
  localparam int unsigned HASH_PERSON_W    = 128;
  localparam int unsigned HASH_ROUNDS      = 12;
  // Set-up, 48 half-G cycles and the feed-forward of one block
  localparam int unsigned HASH_BLOCK_CYCLES = 50;
  // Message beats of the longest message, 65,535 bytes
  localparam int unsigned HASH_BEATS_W     = 13;

  typedef enum logic [1:0] {
    PREFIX_NONE = 2'd0,
    PREFIX_32   = 2'd1,
    PREFIX_64   = 2'd2
  } prefix_e;

  // Sampled by the hash unit at its start; the prefix is the key copy of
  // the prefix select, of which the first 32 or 64 bytes are hashed
  typedef struct packed {
    logic [HASH_PERSON_W-1:0] person;
    logic [HASH_LEN_W-1:0]    msg_len;
    prefix_e                  prefix;
    key_t                     prefix_key;
  } bdl_hash_job_t;

  // Blocks of a message of prefix and msg_len bytes, at least one
  function automatic logic [HASH_BEATS_W-1:0] hash_blocks(input prefix_e prefix,
                                                          input logic [HASH_LEN_W-1:0] msg_len);
    logic [HASH_LEN_W:0] total;
    total = {1'b0, msg_len} + ((prefix == PREFIX_64) ? 17'd64 :
                               (prefix == PREFIX_32) ? 17'd32 : 17'd0);
    return (total == '0) ? HASH_BEATS_W'(1) : HASH_BEATS_W'((total + 17'd127) >> 7);
  endfunction

  // Message beats read from memory, the last one possibly partial
  function automatic logic [HASH_BEATS_W:0] hash_msg_beats(input logic [HASH_LEN_W-1:0] msg_len);
    return (HASH_BEATS_W + 1)'(({1'b0, msg_len} + 17'd7) >> 3);
  endfunction

  // --------------------------------------------------------------------------
  // Key slots
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic        valid;
    logic [2:0]  slot;
    logic [3:0]  word;       // 32-bit word of the 512-bit key
    logic [31:0] data;
  } bdl_key_wr_t;

  // Reservation of a HASH destination, asked for in the job's start cycle
  typedef struct packed {
    logic       valid;
    logic [2:0] dest;
    logic       prefix_en;
    logic [2:0] prefix;
  } bdl_key_res_t;

  // --------------------------------------------------------------------------
  // Table RAM port and slot claims
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic valid;
    logic we;
    row_t row;
    fe_t  wdata;
  } bdl_ram_req_t;

  typedef struct packed {
    logic valid;
    fe_t  rdata;
    logic perr;
  } bdl_ram_rsp_t;

  typedef enum logic [1:0] {
    SLOT_EMPTY    = 2'd0,
    SLOT_BUILDING = 2'd1,
    SLOT_READY    = 2'd2
  } slot_state_e;

  typedef struct packed {
    slot_state_e state;
    curve_e      curve;
    logic        owner;
  } slot_info_t;

  typedef struct packed {
    logic       valid;
    logic       build;
    curve_e     curve;
    logic [7:0] use_mask;
    logic [2:0] build_slot;
  } bdl_claim_req_t;

  typedef enum logic [1:0] {
    CLAIM_OK   = 2'd0,
    CLAIM_SLOT = 2'd1,
    CLAIM_BUSY = 2'd2
  } claim_e;

  // A successful BUILD hands its table masks over with the release
  typedef struct packed {
    logic                               valid;
    logic                               built_ok;
    logic [COMB_TABLES-1:0][MASK_W-1:0] masks;
  } bdl_release_t;

  // --------------------------------------------------------------------------
  // Multiplier interface
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic       ctx;
    logic [3:0] dst;
  } mul_tag_t;

  typedef struct packed {
    logic     valid;
    mod_sel_t mod_sel;
    fe_t      a;
    fe_t      b;
    mul_tag_t tag;
  } bdl_mul_req_t;

  typedef struct packed {
    logic     valid;
    fe_t      res;
    mul_tag_t tag;
  } bdl_mul_rsp_t;

  // Pinned slot pattern: context served by multiplier m in phase ph
  function automatic logic slot_owner(input logic mul_idx, input phase_t ph);
    return mul_idx ^ ph[0];
  endfunction

  // --------------------------------------------------------------------------
  // Micro-op word
  // --------------------------------------------------------------------------
  typedef logic [6:0] src_t;

  localparam src_t SRC_BANK = 7'h00;  // + entry 0..15
  localparam src_t SRC_EB   = 7'h10;  // + coordinate 0..3 of the current half
  localparam src_t SRC_K    = 7'h20;  // + const_e
  localparam src_t SRC_OPL  = 7'h40;  // + scalar 0..7, low 256 bits
  localparam src_t SRC_OPH  = 7'h48;  // + scalar 0..7, high 256 bits
  localparam src_t SRC_PT   = 7'h50;  // point encoding, raw
  localparam src_t SRC_Z    = 7'h51;  // entropy word, forced odd, raw
  localparam src_t SRC_OPLI = 7'h52;  // low word of scalar [loop counter 1]
  localparam src_t SRC_OPHI = 7'h53;  // high word of scalar [loop counter 1]

  // Constants, per curve of the job; R-dependent values use the op's modulus
  typedef enum logic [4:0] {
    K_ZERO   = 5'd0,
    K_ONE    = 5'd1,   // plain 1
    K_MONE   = 5'd2,   // R mod M
    K_R2     = 5'd3,
    K_R3     = 5'd4,
    K_D      = 5'd5,
    K_D2     = 5'd6,
    K_SQRTM1 = 5'd7,
    K_GX     = 5'd8,
    K_GY     = 5'd9
  } const_e;

  typedef enum logic [4:0] {
    // Arithmetic, modulus from the field's order bit
    A_NOP    = 5'd0,
    A_ADD    = 5'd1,   // dst = a + b mod M
    A_SUB    = 5'd2,   // dst = a - b mod M
    A_CNEG   = 5'd3,   // dst = flag ? M - a : a, with 0 kept as 0
    A_CSEL   = 5'd4,   // dst = flag ? a : b
    A_MOV    = 5'd5,   // dst = a
    A_CLR255 = 5'd6,   // dst = a with bit 255 cleared
    // Flags
    A_EQ     = 5'd7,   // flag = (a == b)
    A_LTM    = 5'd8,   // flag = (a < M), a raw
    A_BIT    = 5'd9,   // flag = a[imm[7:0]]
    A_FLOP   = 5'd10,  // flag = fn(flag[imm[2:0]], flag[imm[5:3]]), fn = imm[9:8]
    A_FSET   = 5'd11,  // flag = imm[0]
    // Jubjub square root
    A_ROOT16 = 5'd12,  // digit[imm[2:0]] = k with a == ROOT16[k]; flag = found
    A_LUT    = 5'd13,  // dst = TS_LUT[imm[7:4]][digit[imm[2:0]]]
    // Table RAM and entry buffer
    M_RD     = 5'd16,  // idle half <- rows at address mode imm[11:9], param imm[8:0]
    M_WR     = 5'd17,  // row at address mode imm[11:9], param imm[8:0] <- a
    M_SWAP   = 5'd18,  // swap entry buffer halves
    // Context units
    S_SCL    = 5'd20,  // scalar register imm[2:0] (imm[3]: [loop 1]) <- a, plain
    S_DIG    = 5'd21,  // flag and digit[0] of a digit or comb lookup, kind imm[9:8] (dig_kind_e)
    S_RES    = 5'd22,  // result buffer <- a with bit 255 = flag
    S_VERD   = 5'd23,  // verdict of kind imm[1:0] (verd_kind_e) |= flag
    S_TB     = 5'd24,  // table builder step, imm gives the action
    S_BLND   = 5'd25   // start the blinding of scalar register imm[2:0] (imm[3]: [loop 1])
  } alu_op_e;

  // Kinds of S_DIG. A window digit has index [loop 0] * group + [loop 2] +
  // imm[6:0], the group being W / 16 windows for k and the microcode's
  // L_GROUP of the curve for l. The comb sign takes base, table and column
  // as AM_COMB does.
  typedef enum logic [1:0] {
    DIG_K    = 2'd0,   // flag = negate, digit[0] = masked position of k' digit
    DIG_L    = 2'd1,   // flag = negate, digit[0] = |digit| of l, 0..8
    DIG_COMB = 2'd2    // flag = negate of the comb lookup, digit[0] = 0
  } dig_kind_e;

  // Kinds of S_VERD. A base verdict also keeps the lowest base index seen
  // with the flag set, the index being the batch base + imm[8:7].
  typedef enum logic [1:0] {
    VERD_POINT    = 2'd0,   // invalid point
    VERD_MISMATCH = 2'd1,   // batch sum not of small order
    VERD_BASE     = 2'd2    // invalid point of a batch base
  } verd_kind_e;

  typedef enum logic [1:0] {
    FN_AND  = 2'd0,
    FN_OR   = 2'd1,
    FN_ANDN = 2'd2,    // f0 & ~f1
    FN_XOR  = 2'd3
  } flag_fn_e;

  // Table RAM address modes of M_RD and M_WR. The batch modes address the
  // record of base b = batch base + imm[8:7], the batch base being loop
  // counter 1 scaled as its loop was opened.
  typedef enum logic [2:0] {
    AM_COMB = 3'd0,    // slot of base imm[4:2] (imm[5]: [loop 1]), table imm[1:0], masked position at column [loop 0]
    AM_SCR  = 3'd1,    // scratch row imm[6:0]
    AM_SDIG = 3'd2,    // scratch row imm[6:0] + 4 * digit[0]
    AM_TB   = 3'd3,    // table builder address of kind imm[7:2], coordinate imm[1:0]
    AM_BAT  = 3'd4,    // record row imm[4:0] of base b, imm[6:5] + 1 rows for a read
    AM_BDIG = 3'd5     // scalar row of base b, then the three rows of its Booth entry
  } amode_e;

  localparam int unsigned IMM_W = 12;

  typedef struct packed {
    logic       en;
    logic       order;
    logic [3:0] dst;
    src_t       a;
    src_t       b;
  } uop_mul_t;

  typedef struct packed {
    alu_op_e    op;
    logic       order;
    logic [3:0] dst;
    src_t       a;
    src_t       b;
    logic [2:0]       flag;
    logic [IMM_W-1:0] imm;
  } uop_alu_t;

  // Operand fields each ALU op reads
  function automatic logic alu_reads_a(input alu_op_e op);
    logic reads;
    unique case (op)
      A_ADD, A_SUB, A_CNEG, A_CSEL, A_MOV, A_CLR255, A_EQ, A_LTM, A_BIT, A_ROOT16, M_WR, S_SCL,
          S_RES:
      reads = 1'b1;
      default: reads = 1'b0;
    endcase
    return reads;
  endfunction

  function automatic logic alu_reads_b(input alu_op_e op);
    logic reads;
    unique case (op)
      A_ADD, A_SUB, A_CSEL, A_EQ: reads = 1'b1;
      default: reads = 1'b0;
    endcase
    return reads;
  endfunction

  // A loop with nbase takes its count from the job's base count n. With
  // target[3] set it counts batch groups instead, padded(n) >> target[1:0],
  // and on counter 1 it also sets the batch base to the counter shifted
  // left by target[1:0], counting up from zero when target[2] is set.
  localparam int unsigned UCODE_AW = 14;

  typedef enum logic [2:0] {
    C_NEXT  = 3'd0,
    C_LOOP  = 3'd1,    // open loop on counter cnt, count from target (or base count)
    C_ENDL  = 3'd2,    // close innermost loop: back to the word after its C_LOOP
    C_CALL  = 3'd3,
    C_RET   = 3'd4,
    C_JUMP  = 3'd5,
    C_END   = 3'd6
  } ctl_op_e;

  typedef struct packed {
    ctl_op_e     op;
    logic [1:0]  cnt;      // loop counter 0..2
    logic        nbase;    // loop count from the job's base count
    logic [4:0]          rep;      // extra issues of this word
    logic [UCODE_AW-1:0] target;
  } uop_ctl_t;

  typedef struct packed {
    uop_ctl_t ctl;
    uop_mul_t mul;
    uop_alu_t alu;
  } uop_t;

  // --------------------------------------------------------------------------
  // Scoreboard interface: resources 0..15 bank, 16..23 flags, 24..31 digits
  // --------------------------------------------------------------------------
  localparam int unsigned SB_RES = 32;

  typedef struct packed {
    logic              valid;
    logic [SB_RES-1:0] rd;         // resources read by either field
    logic              mul_en;
    logic [4:0]        mul_dst;    // resource written at L_MUL
    logic [SB_RES-1:0] alu_wr;     // resources written at L_ALU
    logic              eb_rd;      // reads the current entry-buffer half
    logic              ram;        // M_RD or M_WR
  } bdl_sb_req_t;

endpackage
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNUSEDPARAM */
