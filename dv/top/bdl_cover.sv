// ============================================================================
// bdl_cover.sv : functional cover points of the top level
// ============================================================================

`timescale 1ns / 1ps

module bdl_cover
  import bdl_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input bdl_axil_req_t axil_req_i,
    input bdl_axil_rsp_t axil_rsp_i,
    input bdl_axi_req_t  axi_req_i,
    input bdl_axi_rsp_t  axi_rsp_i,
    input logic          entropy_valid_i,
    input logic          entropy_ready_i,
    input logic          alarm_i
);

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef enum logic [2:0] {
    XFER_NONE,
    XFER_DESC,
    XFER_OPND,
    XFER_RESULT,
    XFER_STATUS
  } xfer_e;

  typedef enum logic [2:0] {
    CTX_IDLE,
    CTX_DESC_FETCH,
    CTX_OPND_READ,
    CTX_COMPUTE,
    CTX_RESULT_WRITE,
    CTX_STATUS_WRITE
  } ctx_state_e;

  typedef enum logic [1:0] {
    OUTCOME_OK,
    OUTCOME_SLOT,
    OUTCOME_BUSY
  } claim_outcome_e;

  typedef struct packed {
    xfer_e kind;
    logic  ctx;
  } tag_t;

  typedef enum logic [1:0] {
    PREFIX_LEN_NONE,
    PREFIX_LEN_32,
    PREFIX_LEN_64
  } prefix_len_e;

  typedef enum logic [1:0] {
    CANCEL_HOST_WORD,
    CANCEL_CLEAR_DEST,
    CANCEL_CLEAR_PREFIX,
    CANCEL_ALARM
  } cancel_e;

  typedef enum logic [3:0] {
    PALLAS_REDUCE,
    PALLAS_HASH,
    PALLAS_VALID,
    PALLAS_INVALID,
    PALLAS_REFUSED,
    PALLAS_BUILD_OK,
    PALLAS_BUILD_INVALID,
    PALLAS_COMMIT2,
    PALLAS_COMMITN,
    PALLAS_PEDHASH,
    PALLAS_PEDHASH_U,
    PALLAS_IDENTITY,
    PALLAS_SLOT,
    PALLAS_OTHER
  } pallas_job_e;

  typedef enum logic [2:0] {
    PALLAS_VARMUL_OK,
    PALLAS_VARMUL_IDENTITY,
    PALLAS_VARMUL_X_RANGE,
    PALLAS_VARMUL_X_ZERO,
    PALLAS_VARMUL_X_ZERO_SIGN,
    PALLAS_VARMUL_NON_SQUARE,
    PALLAS_VARMUL_OTHER
  } pallas_varmul_e;

  localparam fe_t PallasP = BDL_CFG_DEFAULT.curve[CURVE_PALLAS].p.modulus;

  // ==========================================================================
  // Register snooping
  // ==========================================================================
  logic [63:0] ring_base    [2];
  logic [ 3:0] ring_log2    [2];
  logic        ring_run     [2];
  logic        aw_taken;
  logic [11:0] aw_offset;
  logic        w_taken;
  logic [31:0] w_data;
  logic [ 3:0] w_strb;
  logic [11:0] ar_offset;

  // ==========================================================================
  // Job tracking per context
  // ==========================================================================
  logic        job_active   [2];
  logic        desc_pending [2];
  logic        desc_dropped [2];
  desc_raw_t   desc_raw     [2];
  logic [63:0] last_desc    [2];
  int unsigned opnd_expected[2];
  int unsigned opnd_limit   [2];
  int unsigned opnd_seen    [2];
  logic        result_open  [2];
  logic        status_open  [2];
  logic [15:0] cons_count   [2];
  logic        batch_waited [2];
  logic [3:0]  hash_cancels [2];
  logic        alarm_q;

  tag_t        rd_tags      [16][$];
  tag_t        wr_tags      [16][$];
  tag_t        w_order      [$];
  int unsigned rd_beat      [16];
  logic [ 1:0] rd_error     [16];
  logic [63:0] status_data  [2];
  logic        result_zero  [2];
  logic [63:0] rd_addr      [16][$];
  fe_t         opnd_point   [2];
  pallas_varmul_e cov_pallas_varmul;

  function automatic logic [63:0] desc_addr(input int k, input int unsigned dword);
    return desc_raw[k][64*dword+:64];
  endfunction

  function automatic logic in_ring(input int k, input logic [63:0] addr);
    logic [63:0] span = 64'(DESC_BYTES) << ring_log2[k];
    return addr >= ring_base[k] && addr < ring_base[k] + span;
  endfunction

  function automatic tag_t classify_read(input logic [63:0] addr);
    tag_t t;
    t.kind = XFER_NONE;
    t.ctx  = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (job_active[k] && addr >= desc_addr(k, 3) &&
          addr < desc_addr(k, 3) + 64'(8 * opnd_limit[k])) begin
        t.kind = XFER_OPND;
        t.ctx  = 1'(k);
      end else if (in_ring(k, addr)) begin
        t.kind = XFER_DESC;
        t.ctx  = 1'(k);
      end
    end
    return t;
  endfunction

  function automatic tag_t classify_write(input logic [63:0] addr);
    tag_t t;
    logic [63:0] status_addr;
    t.kind = XFER_NONE;
    t.ctx  = 1'b0;
    for (int k = 0; k < 2; k++) begin
      status_addr = desc_addr(k, 5);
      if (job_active[k] && addr[63:3] == status_addr[63:3]) begin
        t.kind = XFER_STATUS;
        t.ctx  = 1'(k);
      end else if (job_active[k] && addr >= desc_addr(k, 4) && addr < desc_addr(k, 4) + 64'd32) begin
        t.kind = XFER_RESULT;
        t.ctx  = 1'(k);
      end
    end
    return t;
  endfunction

  function automatic ctx_state_e ctx_state(input int k);
    if (status_open[k]) return CTX_STATUS_WRITE;
    if (result_open[k]) return CTX_RESULT_WRITE;
    if (job_active[k]) return (opnd_seen[k] < opnd_expected[k]) ? CTX_OPND_READ : CTX_COMPUTE;
    if (desc_pending[k]) return CTX_DESC_FETCH;
    return CTX_IDLE;
  endfunction

  // ==========================================================================
  // Sample values
  // ==========================================================================
  mode_e      cov_mode;
  curve_e     cov_curve;
  status_e    cov_code;
  logic       cov_ctx;
  ctx_state_e cov_state;
  xfer_e      cov_xfer;
  logic [1:0] cov_resp;
  claim_outcome_e     cov_claim;
  logic       cov_select;
  logic [2:0] cov_position;
  logic [3:0] cov_cause;
  int unsigned cov_stall;
  logic       cov_stall_both;
  int unsigned stall_run;
  logic [1:0] cov_wrap;
  logic [1:0] cov_busy;
  logic [1:0] cov_compute;
  int unsigned cov_bases;
  logic       cov_wait;
  logic       cov_to_key;
  prefix_len_e cov_prefix;
  logic       cov_empty;
  logic       cov_full_blocks;
  cancel_e    cov_cancel;
  int unsigned cov_shape;
  logic       cov_commit;
  logic       cov_r_key;
  logic       cov_u;
  int unsigned cov_len_mod3;
  int unsigned cov_len_mod8;
  pallas_job_e cov_pallas;
  logic       cov_pallas_identity;

  // ==========================================================================
  // Covergroups
  // ==========================================================================
  covergroup cg_mode_curve;
    cp_mode: coverpoint cov_mode {
      bins commit2 = {MODE_COMMIT2};
      bins commitn = {MODE_COMMITN};
      bins varmul = {MODE_VARMUL};
      bins build = {MODE_BUILD};
      bins reduce = {MODE_REDUCE};
      bins validate = {MODE_VALIDATE};
      bins batch = {MODE_BATCH};
      bins hash = {MODE_HASH};
      bins pedhash = {MODE_PEDHASH};
    }
    cp_curve: coverpoint cov_curve {
      bins ed25519 = {CURVE_ED25519};
      bins jubjub = {CURVE_JUBJUB};
    }
    x_mode_curve: cross cp_mode, cp_curve;
  endgroup

  covergroup cg_status_code;
    cp_code: coverpoint cov_code {
      bins ok = {ST_OK};
      bins invalid = {ST_INVALID};
      bins bad_desc = {ST_BAD_DESC};
      bins slot = {ST_SLOT};
      bins busy = {ST_BUSY};
      bins key = {ST_KEY};
      bins bus_err = {ST_BUS_ERR};
      bins fault = {ST_FAULT};
      bins aborted = {ST_ABORTED};
      bins mismatch = {ST_MISMATCH};
    }
    cp_ctx: coverpoint cov_ctx {
      bins ctx0 = {1'b0};
      bins ctx1 = {1'b1};
    }
    x_ctx_code: cross cp_ctx, cp_code;
  endgroup

  covergroup cg_abort_state;
    cp_state: coverpoint cov_state {
      bins idle = {CTX_IDLE};
      bins desc_fetch = {CTX_DESC_FETCH};
      bins opnd_read = {CTX_OPND_READ};
      bins compute = {CTX_COMPUTE};
      bins result_write = {CTX_RESULT_WRITE};
      bins status_write = {CTX_STATUS_WRITE};
    }
    cp_ctx: coverpoint cov_ctx {
      bins ctx0 = {1'b0};
      bins ctx1 = {1'b1};
    }
    x_ctx_state: cross cp_ctx, cp_state;
  endgroup

  covergroup cg_bus_error;
    cp_resp: coverpoint cov_resp {
      bins slverr = {AXI_RESP_SLVERR};
      bins decerr = {AXI_RESP_DECERR};
    }
    cp_xfer: coverpoint cov_xfer {
      bins desc = {XFER_DESC};
      bins opnd = {XFER_OPND};
      bins result = {XFER_RESULT};
      bins status = {XFER_STATUS};
    }
    x_resp_xfer: cross cp_resp, cp_xfer;
  endgroup

  covergroup cg_slot_claim;
    cp_claim: coverpoint cov_claim {
      bins ok = {OUTCOME_OK};
      bins slot = {OUTCOME_SLOT};
      bins busy = {OUTCOME_BUSY};
    }
  endgroup

  covergroup cg_key_select;
    cp_select: coverpoint cov_select {
      bins select0 = {1'b0};
      bins select1 = {1'b1};
    }
    cp_position: coverpoint cov_position {
      bins position[] = {[0 : 7]};
    }
    x_select_position: cross cp_select, cp_position;
  endgroup

  // Bit 0 of cov_wrap is the ring entry wrap, bit 1 the 16-bit index wrap
  covergroup cg_ring_wrap;
    cp_wrap: coverpoint cov_wrap {
      bins entry_wrap = {2'b01};
      bins index_wrap = {2'b10};
    }
    cp_ctx: coverpoint cov_ctx {
      bins ctx0 = {1'b0};
      bins ctx1 = {1'b1};
    }
    x_ctx_wrap: cross cp_ctx, cp_wrap;
  endgroup

  covergroup cg_both_busy;
    cp_busy: coverpoint cov_busy {
      bins both_busy = {2'b11};
    }
    cp_compute: coverpoint cov_compute {
      bins both_computing = {2'b11};
    }
  endgroup

  // Cause bits of the ALARM register, from bit 4 up
  covergroup cg_fault_cause;
    cp_cause: coverpoint cov_cause {
      bins ctx0 = {4'd0};
      bins ctx1 = {4'd1};
      bins table_ram = {4'd2};
      bins other = {4'd3};
      bins ring0 = {4'd4};
      bins ring1 = {4'd5};
      bins axi_manager = {4'd6};
      bins register_port = {4'd7};
      bins mask_parity = {4'd8};
    }
  endgroup

  // Blinded and masked jobs that end with OK
  covergroup cg_hardened;
    cp_mode: coverpoint cov_mode {
      bins commit2 = {MODE_COMMIT2};
      bins commitn = {MODE_COMMITN};
      bins varmul = {MODE_VARMUL};
      bins build = {MODE_BUILD};
    }
    cp_curve: coverpoint cov_curve {
      bins ed25519 = {CURVE_ED25519};
      bins jubjub = {CURVE_JUBJUB};
    }
    x_mode_curve: cross cp_mode, cp_curve;
  endgroup

  // Cycles a context asked for entropy and got none, while a job held it
  covergroup cg_entropy_stall;
    cp_stall: coverpoint cov_stall {
      bins short_stall = {[1 : 15]};
      bins long_stall = {[16 : 32'hffff_ffff]};
    }
    cp_both: coverpoint cov_stall_both {
      bins one_context = {1'b0};
      bins both_contexts = {1'b1};
    }
  endgroup

  // Batches that computed: the verdict on each curve, one and 64 bases, and
  // a batch accepted while the other context held a batch
  covergroup cg_batch;
    cp_code: coverpoint cov_code {
      bins ok = {ST_OK};
      bins mismatch = {ST_MISMATCH};
      bins invalid = {ST_INVALID};
    }
    cp_curve: coverpoint cov_curve {
      bins ed25519 = {CURVE_ED25519};
      bins jubjub = {CURVE_JUBJUB};
    }
    x_code_curve: cross cp_code, cp_curve;
    cp_bases: coverpoint cov_bases {
      bins one = {1};
      bins full = {BATCH_MAX};
    }
    cp_wait: coverpoint cov_wait {
      bins waited = {1'b1};
    }
  endgroup

  // HASH jobs that end with OK: curve, output kind, prefix length, the
  // empty message and a message of whole blocks
  covergroup cg_hash;
    cp_curve: coverpoint cov_curve {
      bins ed25519 = {CURVE_ED25519};
      bins jubjub = {CURVE_JUBJUB};
    }
    cp_kind: coverpoint cov_to_key {
      bins scalar = {1'b0};
      bins key_slot = {1'b1};
    }
    x_curve_kind: cross cp_curve, cp_kind;
    cp_prefix: coverpoint cov_prefix {
      bins none = {PREFIX_LEN_NONE};
      bins bytes32 = {PREFIX_LEN_32};
      bins bytes64 = {PREFIX_LEN_64};
    }
    cp_empty: coverpoint cov_empty {
      bins empty = {1'b1};
    }
    cp_full_blocks: coverpoint cov_full_blocks {
      bins whole_blocks = {1'b1};
    }
  endgroup

  // Events that cancelled a HASH reservation, sampled when the job ends
  // with KEY after its schedule, and a HASH that met a reservation
  covergroup cg_hash_cancel;
    cp_cancel: coverpoint cov_cancel {
      bins host_word = {CANCEL_HOST_WORD};
      bins clear_dest = {CANCEL_CLEAR_DEST};
      bins clear_prefix = {CANCEL_CLEAR_PREFIX};
      bins alarm = {CANCEL_ALARM};
    }
  endgroup

  covergroup cg_hash_busy;
    cp_busy: coverpoint cov_code {
      bins busy = {ST_BUSY};
    }
  endgroup

  // PEDHASH jobs that end with OK: segments and commitment on each curve,
  // the source of r, the output kind and the length's residues
  covergroup cg_pedhash;
    cp_curve: coverpoint cov_curve {
      bins ed25519 = {CURVE_ED25519};
      bins jubjub = {CURVE_JUBJUB};
    }
    // Segment count S, plus 16 for a commitment
    cp_shape: coverpoint cov_shape {
      bins hash[] = {[1 : PED_SEG_MAX]};
      bins commitment[] = {[17 : 16 + PED_SEG_MAX - 1]};
    }
    x_curve_shape: cross cp_curve, cp_shape;
    cp_r_source: coverpoint cov_r_key iff (cov_commit) {
      bins memory = {1'b0};
      bins key_slot = {1'b1};
    }
    x_curve_r_source: cross cp_curve, cp_r_source;
    cp_output: coverpoint cov_u {
      bins encoding = {1'b0};
      bins u = {1'b1};
    }
    x_curve_output: cross cp_curve, cp_output;
    cp_len_mod3: coverpoint cov_len_mod3 {
      bins residue[] = {[0 : 2]};
    }
    cp_len_mod8: coverpoint cov_len_mod8 {
      bins residue[] = {[0 : 7]};
    }
  endgroup

  // Pallas jobs in each context: REDUCE, HASH, COMMIT2, COMMITN and both
  // PEDHASH outputs that end with OK, both VALIDATE and BUILD verdicts, a
  // result that is the identity, a slot of another curve, and a refused
  // Pallas descriptor
  covergroup cg_pallas;
    cp_job: coverpoint cov_pallas {
      bins reduce = {PALLAS_REDUCE};
      bins hash = {PALLAS_HASH};
      bins validate_ok = {PALLAS_VALID};
      bins validate_invalid = {PALLAS_INVALID};
      bins refused = {PALLAS_REFUSED};
      bins build_ok = {PALLAS_BUILD_OK};
      bins build_invalid = {PALLAS_BUILD_INVALID};
      bins commit2 = {PALLAS_COMMIT2};
      bins commitn = {PALLAS_COMMITN};
      bins pedhash = {PALLAS_PEDHASH};
      bins pedhash_u = {PALLAS_PEDHASH_U};
      bins identity = {PALLAS_IDENTITY};
      bins slot = {PALLAS_SLOT};
    }
    cp_ctx: coverpoint cov_ctx {
      bins ctx0 = {1'b0};
      bins ctx1 = {1'b1};
    }
    x_ctx_job: cross cp_ctx, cp_job;
  endgroup

  // Pallas VARMUL in each context: OK with a point and with the identity,
  // and INVALID for x at or above p, x = 0 with and without bit 255 and a
  // non-square x^3 + 5
  covergroup cg_pallas_varmul;
    cp_outcome: coverpoint cov_pallas_varmul {
      bins ok = {PALLAS_VARMUL_OK};
      bins identity = {PALLAS_VARMUL_IDENTITY};
      bins x_range = {PALLAS_VARMUL_X_RANGE};
      bins x_zero = {PALLAS_VARMUL_X_ZERO};
      bins x_zero_sign = {PALLAS_VARMUL_X_ZERO_SIGN};
      bins non_square = {PALLAS_VARMUL_NON_SQUARE};
    }
    cp_ctx: coverpoint cov_ctx {
      bins ctx0 = {1'b0};
      bins ctx1 = {1'b1};
    }
    x_ctx_outcome: cross cp_ctx, cp_outcome;
  endgroup

  // Pallas BATCH outcomes in each context, a sum written as the identity
  // and a batch accepted while the other context held a batch
  covergroup cg_pallas_batch;
    cp_code: coverpoint cov_code {
      bins ok = {ST_OK};
      bins mismatch = {ST_MISMATCH};
      bins invalid = {ST_INVALID};
    }
    cp_ctx: coverpoint cov_ctx {
      bins ctx0 = {1'b0};
      bins ctx1 = {1'b1};
    }
    x_ctx_code: cross cp_ctx, cp_code;
    cp_identity: coverpoint cov_pallas_identity {
      bins identity = {1'b1};
    }
    cp_wait: coverpoint cov_wait {
      bins waited = {1'b1};
    }
  endgroup

  cg_mode_curve  mode_curve_cov = new;
  cg_status_code status_code_cov = new;
  cg_abort_state abort_state_cov = new;
  cg_bus_error   bus_error_cov = new;
  cg_slot_claim  slot_claim_cov = new;
  cg_key_select  key_select_cov = new;
  cg_ring_wrap   ring_wrap_cov = new;
  cg_both_busy   both_busy_cov = new;
  cg_fault_cause fault_cause_cov = new;
  cg_hardened    hardened_cov = new;
  cg_entropy_stall entropy_stall_cov = new;
  cg_batch       batch_cov = new;
  cg_hash        hash_cov = new;
  cg_hash_cancel hash_cancel_cov = new;
  cg_hash_busy   hash_busy_cov = new;
  cg_pedhash     pedhash_cov = new;
  cg_pallas      pallas_cov = new;
  cg_pallas_varmul pallas_varmul_cov = new;
  cg_pallas_batch pallas_batch_cov = new;

  // ==========================================================================
  // Sampling
  // ==========================================================================
  function automatic pallas_job_e pallas_job(input mode_e mode, input status_e code,
                                             input logic u_out);
    if (code == ST_BAD_DESC) begin
      return (mode == MODE_BATCH) ? PALLAS_REFUSED : PALLAS_OTHER;
    end
    if (code == ST_SLOT) return PALLAS_SLOT;
    if (code == ST_OK && mode == MODE_REDUCE) return PALLAS_REDUCE;
    if (code == ST_OK && mode == MODE_HASH) return PALLAS_HASH;
    if (code == ST_OK && mode == MODE_VALIDATE) return PALLAS_VALID;
    if (code == ST_INVALID && mode == MODE_VALIDATE) return PALLAS_INVALID;
    if (code == ST_OK && mode == MODE_BUILD) return PALLAS_BUILD_OK;
    if (code == ST_INVALID && mode == MODE_BUILD) return PALLAS_BUILD_INVALID;
    if (code == ST_OK && mode == MODE_COMMIT2) return PALLAS_COMMIT2;
    if (code == ST_OK && mode == MODE_COMMITN) return PALLAS_COMMITN;
    if (code == ST_OK && mode == MODE_PEDHASH) return u_out ? PALLAS_PEDHASH_U : PALLAS_PEDHASH;
    return PALLAS_OTHER;
  endfunction

  // The point operand of a Pallas VARMUL of context k decides the reason of
  // an INVALID, since x below p with x = 0 or a non-square are the others
  function automatic pallas_varmul_e pallas_varmul_outcome(input int k, input status_e code);
    fe_t x = {1'b0, opnd_point[k][254:0]};
    if (code == ST_OK) return result_zero[k] ? PALLAS_VARMUL_IDENTITY : PALLAS_VARMUL_OK;
    if (code != ST_INVALID) return PALLAS_VARMUL_OTHER;
    if (x >= PallasP) return PALLAS_VARMUL_X_RANGE;
    if (x == '0) return opnd_point[k][255] ? PALLAS_VARMUL_X_ZERO_SIGN : PALLAS_VARMUL_X_ZERO;
    return PALLAS_VARMUL_NON_SQUARE;
  endfunction

  task automatic job_done(input int k, input status_e code);
    desc_raw_t raw = desc_raw[k];
    mode_e mode = mode_e'(raw[7:0]);
    int unsigned bases = (mode inside {MODE_COMMIT2, MODE_COMMITN}) ? int'(raw[23:16]) : 1;

    cov_ctx  = 1'(k);
    cov_code = code;
    status_code_cov.sample();
    if (raw[15:8] == 8'(CURVE_PALLAS)) begin
      cov_pallas = pallas_job(mode, code, raw[184]);
      if (cov_pallas != PALLAS_OTHER) pallas_cov.sample();
      if (code == ST_OK && mode inside {MODE_COMMIT2, MODE_COMMITN, MODE_PEDHASH} &&
          result_zero[k]) begin
        cov_pallas = PALLAS_IDENTITY;
        pallas_cov.sample();
      end
      if (mode == MODE_HASH) hash_cancels[k] = '0;
      if (mode == MODE_VARMUL) begin
        cov_pallas_varmul = pallas_varmul_outcome(k, code);
        if (cov_pallas_varmul != PALLAS_VARMUL_OTHER) pallas_varmul_cov.sample();
      end
      if (mode == MODE_BATCH && code inside {ST_OK, ST_MISMATCH, ST_INVALID}) begin
        cov_pallas_identity = code == ST_OK && result_zero[k];
        cov_wait = batch_waited[k];
        pallas_batch_cov.sample();
      end
    end
    if (code == ST_BAD_DESC || raw[15:8] > 8'd1) return;

    cov_mode  = mode;
    cov_curve = curve_e'(raw[8]);
    if (code == ST_OK) mode_curve_cov.sample();
    if (code == ST_OK && mode inside {MODE_COMMIT2, MODE_COMMITN, MODE_VARMUL, MODE_BUILD}) begin
      hardened_cov.sample();
    end
    if (mode == MODE_BATCH && code inside {ST_OK, ST_MISMATCH, ST_INVALID}) begin
      cov_bases = int'(raw[23:16]);
      cov_wait  = batch_waited[k];
      batch_cov.sample();
    end

    if (mode == MODE_HASH) begin
      cov_to_key      = raw[151];
      cov_prefix      = !raw[135] ? PREFIX_LEN_NONE : raw[136] ? PREFIX_LEN_64 : PREFIX_LEN_32;
      cov_empty       = raw[175:160] == '0;
      cov_full_blocks = raw[175:160] != '0 && raw[166:160] == '0;
      if (code == ST_OK) hash_cov.sample();
      if (code == ST_BUSY) hash_busy_cov.sample();
      if (code == ST_KEY && status_data[k][63:32] != '0) begin
        for (int c = 0; c < 4; c++) begin
          if (hash_cancels[k][c]) begin
            cov_cancel = cancel_e'(c);
            hash_cancel_cov.sample();
          end
        end
      end
      hash_cancels[k] = '0;
      return;
    end

    if (mode == MODE_PEDHASH && code == ST_OK) begin
      cov_commit   = raw[176];
      cov_shape    = int'(ped_segments(ped_len_t'(raw[175:160]))) + (cov_commit ? 16 : 0);
      cov_r_key    = raw[135];
      cov_u        = raw[184];
      cov_len_mod3 = int'(raw[175:160]) % 3;
      cov_len_mod8 = int'(raw[162:160]);
      pedhash_cov.sample();
    end

    if (mode inside {MODE_COMMIT2, MODE_COMMITN, MODE_PEDHASH, MODE_BUILD} && code != ST_KEY) begin
      cov_claim = (code == ST_SLOT) ? OUTCOME_SLOT : (code == ST_BUSY) ? OUTCOME_BUSY : OUTCOME_OK;
      slot_claim_cov.sample();
    end

    for (int s = 0; s < 2; s++) begin
      if (raw[128+16*s+7] && int'(raw[136+16*s+:8]) < bases) begin
        cov_select   = 1'(s);
        cov_position = raw[136+16*s+:3];
        key_select_cov.sample();
      end
    end
  endtask

  // Bytes 0 to 31 of the operands, placed by the address of the beat
  task automatic opnd_beat(input logic ctx, input logic [63:0] addr, input logic [63:0] data);
    logic [63:0] offset = addr - desc_raw[ctx][192+:64];
    if (offset < 64'd32) opnd_point[ctx][64*int'(offset[4:3])+:64] = data;
  endtask

  task automatic bus_error(input xfer_e kind, input logic [1:0] resp);
    if (resp == AXI_RESP_SLVERR || resp == AXI_RESP_DECERR) begin
      cov_xfer = kind;
      cov_resp = resp;
      bus_error_cov.sample();
    end
  endtask

  // A HASH of context k that holds a destination
  function automatic logic hash_reserving(input int k);
    return job_active[k] && desc_raw[k][7:0] == MODE_HASH && desc_raw[k][151];
  endfunction

  task automatic register_write(input logic [11:0] offset, input logic [31:0] data,
                                input logic [3:0] strb);
    int k;
    logic [11:0] reg_offset;
    for (int c = 0; c < 2; c++) begin
      if (!hash_reserving(c) || strb != 4'hf) continue;
      if (offset >= REG_KEY_BASE && offset[11:6] == REG_KEY_BASE[11:6] + 6'(desc_raw[c][146:144])) begin
        hash_cancels[c][CANCEL_HOST_WORD] = 1'b1;
      end
      if (offset == REG_KEY_CLEAR && data[desc_raw[c][146:144]]) begin
        hash_cancels[c][CANCEL_CLEAR_DEST] = 1'b1;
      end
      if (offset == REG_KEY_CLEAR && desc_raw[c][135] && data[desc_raw[c][130:128]]) begin
        hash_cancels[c][CANCEL_CLEAR_PREFIX] = 1'b1;
      end
    end
    if (offset >= REG_CTX_BASE && offset < REG_CTX_BASE + 2 * REG_CTX_STRIDE) begin
      k = int'(offset[6]);
      reg_offset = offset & 12'h03f;
      if (reg_offset == CTX_CTRL && strb == 4'hf) begin
        if (data[1]) begin
          cov_ctx   = 1'(k);
          cov_state = ctx_state(k);
          abort_state_cov.sample();
          if (desc_pending[k]) desc_dropped[k] = 1'b1;
        end
        ring_run[k] = data[0];
      end else if (!ring_run[k] && !job_active[k] && !desc_pending[k]) begin
        if (reg_offset == CTX_RING_LO) ring_base[k][31:0] = {data[31:6], 6'd0};
        if (reg_offset == CTX_RING_HI) ring_base[k][63:32] = data;
        if (reg_offset == CTX_RING_SIZE) ring_log2[k] = (data[3:0] > 4'd12) ? 4'd12 : data[3:0];
        if (reg_offset == CTX_CONS) begin
          if (strb[0]) cons_count[k][7:0] = data[7:0];
          if (strb[1]) cons_count[k][15:8] = data[15:8];
        end
      end
    end
  endtask

  task automatic clear_state();
    for (int k = 0; k < 2; k++) begin
      ring_base[k]     = '0;
      ring_log2[k]     = '0;
      ring_run[k]      = 1'b0;
      job_active[k]    = 1'b0;
      desc_pending[k]  = 1'b0;
      desc_dropped[k]  = 1'b0;
      desc_raw[k]      = '0;
      last_desc[k]     = '1;
      opnd_expected[k] = 0;
      opnd_limit[k]    = 0;
      opnd_seen[k]     = 0;
      result_open[k]   = 1'b0;
      status_open[k]   = 1'b0;
      cons_count[k]    = '0;
      batch_waited[k]  = 1'b0;
      hash_cancels[k]  = '0;
      result_zero[k]   = 1'b0;
    end
    alarm_q = 1'b0;
    for (int id = 0; id < 16; id++) begin
      rd_tags[id].delete();
      rd_addr[id].delete();
      wr_tags[id].delete();
      rd_beat[id]  = 0;
      rd_error[id] = AXI_RESP_OKAY;
    end
    w_order.delete();
    aw_taken = 1'b0;
    w_taken  = 1'b0;
    stall_run = 0;
  endtask

  initial clear_state();

  always @(posedge clk_i) begin
    tag_t t;
    logic [63:0] entries;
    if (!rst_ni) begin
      clear_state();
    end else begin
      // Register port
      if (axil_req_i.awvalid && axil_rsp_i.awready) begin
        aw_taken  = 1'b1;
        aw_offset = axil_req_i.awaddr[11:0];
      end
      if (axil_req_i.wvalid && axil_rsp_i.wready) begin
        w_taken = 1'b1;
        w_data  = axil_req_i.wdata;
        w_strb  = axil_req_i.wstrb;
      end
      if (aw_taken && w_taken) begin
        register_write(aw_offset, w_data, w_strb);
        aw_taken = 1'b0;
        w_taken  = 1'b0;
      end
      if (axil_req_i.arvalid && axil_rsp_i.arready) ar_offset = axil_req_i.araddr[11:0];
      if (axil_rsp_i.rvalid && axil_req_i.rready && ar_offset == REG_ALARM) begin
        for (int c = 0; c < FAULT_W; c++) begin
          if (axil_rsp_i.rdata[4+c]) begin
            cov_cause = 4'(c);
            fault_cause_cov.sample();
          end
        end
      end

      // Offers, for the state of each context
      if (axi_req_i.aw_valid) begin
        t = classify_write(axi_req_i.aw.addr);
        if (t.kind == XFER_STATUS) status_open[t.ctx] = 1'b1;
        if (t.kind == XFER_RESULT) result_open[t.ctx] = 1'b1;
      end
      if (axi_req_i.ar_valid) begin
        t = classify_read(axi_req_i.ar.addr);
        if (t.kind == XFER_DESC && !job_active[t.ctx]) desc_pending[t.ctx] = 1'b1;
      end

      // Read requests and data
      if (axi_req_i.ar_valid && axi_rsp_i.ar_ready) begin
        t = classify_read(axi_req_i.ar.addr);
        rd_tags[axi_req_i.ar.id].push_back(t);
        rd_addr[axi_req_i.ar.id].push_back(axi_req_i.ar.addr);
        if (t.kind == XFER_DESC) begin
          entries = 64'(1) << ring_log2[t.ctx];
          if (axi_req_i.ar.addr == ring_base[t.ctx] &&
              last_desc[t.ctx] == ring_base[t.ctx] + 64'(DESC_BYTES) * (entries - 64'd1)) begin
            cov_ctx  = t.ctx;
            cov_wrap = 2'b01;
            ring_wrap_cov.sample();
          end
          last_desc[t.ctx] = axi_req_i.ar.addr;
        end
      end
      if (axi_rsp_i.r_valid && axi_req_i.r_ready && rd_tags[axi_rsp_i.r_id].size() != 0) begin
        t = rd_tags[axi_rsp_i.r_id][0];
        if (axi_rsp_i.r_resp != AXI_RESP_OKAY) rd_error[axi_rsp_i.r_id] = axi_rsp_i.r_resp;
        if (t.kind == XFER_DESC && rd_beat[axi_rsp_i.r_id] < DESC_BEATS) begin
          desc_raw[t.ctx][64*rd_beat[axi_rsp_i.r_id]+:64] = axi_rsp_i.r_data;
        end
        if (t.kind == XFER_OPND) begin
          opnd_seen[t.ctx]++;
          opnd_beat(t.ctx, rd_addr[axi_rsp_i.r_id][0] + 64'(8 * rd_beat[axi_rsp_i.r_id]),
                    axi_rsp_i.r_data);
        end
        rd_beat[axi_rsp_i.r_id]++;
        if (axi_rsp_i.r_last) begin
          bus_error(t.kind, rd_error[axi_rsp_i.r_id]);
          if (t.kind == XFER_DESC) begin
            desc_pending[t.ctx] = 1'b0;
            if (rd_error[axi_rsp_i.r_id] == AXI_RESP_OKAY && !desc_dropped[t.ctx]) begin
              job_active[t.ctx]    = 1'b1;
              opnd_seen[t.ctx]     = 0;
              opnd_expected[t.ctx] = int'(opnd_beats(mode_e'(desc_raw[t.ctx][7:0]),
                                                     desc_raw[t.ctx][22:16]));
              if (desc_raw[t.ctx][7:0] == MODE_HASH) begin
                opnd_expected[t.ctx] = (int'(desc_raw[t.ctx][175:160]) + 7) / 8;
              end
              opnd_limit[t.ctx] = opnd_expected[t.ctx];
              // A PEDHASH reads r only from memory, and its message from beat 4
              if (desc_raw[t.ctx][7:0] == MODE_PEDHASH) begin
                opnd_limit[t.ctx] = int'(PED_MSG_BEAT) + (int'(desc_raw[t.ctx][175:160]) + 63) / 64;
                opnd_expected[t.ctx] = opnd_limit[t.ctx] -
                    ((desc_raw[t.ctx][176] && !desc_raw[t.ctx][135]) ? 0 : int'(PED_MSG_BEAT));
              end
              hash_cancels[t.ctx]  = '0;
              batch_waited[t.ctx]  = desc_raw[t.ctx][7:0] == MODE_BATCH &&
                  job_active[1-t.ctx] && desc_raw[1-t.ctx][7:0] == MODE_BATCH;
            end
          end
          if (t.kind == XFER_DESC) desc_dropped[t.ctx] = 1'b0;
          void'(rd_tags[axi_rsp_i.r_id].pop_front());
          void'(rd_addr[axi_rsp_i.r_id].pop_front());
          rd_beat[axi_rsp_i.r_id]  = 0;
          rd_error[axi_rsp_i.r_id] = AXI_RESP_OKAY;
        end
      end

      // Write requests, data and responses
      if (axi_req_i.aw_valid && axi_rsp_i.aw_ready) begin
        t = classify_write(axi_req_i.aw.addr);
        wr_tags[axi_req_i.aw.id].push_back(t);
        w_order.push_back(t);
        if (t.kind == XFER_RESULT) result_zero[t.ctx] = 1'b1;
      end
      if (axi_req_i.w_valid && axi_rsp_i.w_ready && w_order.size() != 0) begin
        t = w_order[0];
        if (t.kind == XFER_STATUS) status_data[t.ctx] = axi_req_i.w_data;
        if (t.kind == XFER_RESULT && axi_req_i.w_data != '0) result_zero[t.ctx] = 1'b0;
        if (axi_req_i.w_last) void'(w_order.pop_front());
      end
      if (axi_rsp_i.b_valid && axi_req_i.b_ready && wr_tags[axi_rsp_i.b_id].size() != 0) begin
        t = wr_tags[axi_rsp_i.b_id].pop_front();
        bus_error(t.kind, axi_rsp_i.b_resp);
        if (t.kind == XFER_RESULT) result_open[t.ctx] = 1'b0;
        if (t.kind == XFER_STATUS) begin
          status_open[t.ctx] = 1'b0;
          job_active[t.ctx]  = 1'b0;
          if (axi_rsp_i.b_resp == AXI_RESP_OKAY) begin
            job_done(int'(t.ctx), status_e'(status_data[t.ctx][7:0]));
            cons_count[t.ctx] = cons_count[t.ctx] + 16'd1;
            if (cons_count[t.ctx] == 16'd0) begin
              cov_ctx  = t.ctx;
              cov_wrap = 2'b10;
              ring_wrap_cov.sample();
            end
          end
        end
      end

      // The alarm rising while a HASH holds a destination
      if (alarm_i && !alarm_q) begin
        for (int c = 0; c < 2; c++) if (hash_reserving(c)) hash_cancels[c][CANCEL_ALARM] = 1'b1;
      end
      alarm_q = alarm_i;

      // Both contexts at work
      for (int k = 0; k < 2; k++) begin
        cov_busy[k]    = job_active[k] || desc_pending[k];
        cov_compute[k] = ctx_state(k) == CTX_COMPUTE;
      end
      if (cov_busy != 2'b00) both_busy_cov.sample();

      // Entropy stalls, sampled when the word comes
      if (entropy_ready_i && !entropy_valid_i && (job_active[0] || job_active[1])) begin
        stall_run++;
      end else if (entropy_ready_i && entropy_valid_i && stall_run != 0) begin
        cov_stall      = stall_run;
        cov_stall_both = job_active[0] && job_active[1];
        entropy_stall_cov.sample();
        stall_run = 0;
      end
    end
  end

endmodule
