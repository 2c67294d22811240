// ============================================================================
// bdl_ctx.sv : job controller of one context
// ============================================================================

module bdl_ctx
  import bdl_pkg::*;
#(
    parameter bdl_cfg_t Cfg = bdl_pkg::BDL_CFG_DEFAULT,
    parameter logic CtxId = 1'b0,
    localparam int unsigned RomAddrW = UCODE_AW
) (
    input  logic                           clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Descriptor and operands
    input  logic                           desc_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // tag and addresses stay in the ring
    input  bdl_desc_t                      desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           desc_ready_o,
    output logic                           fetch_o,
    input  bdl_opnd_beat_t                 opnd_i,
    input  logic                           opnd_done_i,
    input  logic                           opnd_err_i,
    input  logic                           abort_i,
    input  logic                           commit_i,
    // Job end
    output logic                           done_valid_o,
    output bdl_job_done_t                  done_o,
    input  logic                           done_ready_i,
    output fe_t                            result_o,
    input  logic                           result_clear_i,
    // Key slot reads of the start cycle
    input  key_t           [          1:0] key_data_i,
    input  logic           [          1:0] key_valid_i,
    // HASH destination reservation
    output bdl_key_res_t                   key_res_o,
    input  logic                           key_busy_i,
    output logic                           key_end_o,
    output logic                           key_write_o,
    input  logic                           key_intact_i,
    input  logic                           key_written_i,
    input  logic                           key_fault_i,
    // Hash unit
    output logic                           hash_start_o,
    output bdl_hash_job_t                  hash_job_o,
    output logic                           hash_clear_o,
    input  logic                           hash_work_i,
    input  logic                           hash_done_i,
    input  key_t                           hash_digest_i,
    input  logic                           hash_fault_i,
    // Slot claims
    output bdl_claim_req_t                 claim_o,
    input  claim_e                         claim_i,
    output bdl_release_t                   release_o,
    input  table_mask_t    [MAX_SLOTS-1:0] slot_masks_i,
    output logic           [MAX_SLOTS-1:0] drop_o,
    // Batch area
    output logic                           batch_req_o,
    input  logic                           batch_grant_i,
    // Entropy
    input  logic                           entropy_valid_i,
    input  logic           [         31:0] entropy_i,
    output logic                           entropy_ready_o,
    // Frame, scheduler and multipliers
    input  phase_t                         phase_i,
    output logic                           flush_o,
    output logic                           kill_o,
    output bdl_sb_req_t                    sb_o,
    output logic                           eb_busy_o,
    output logic                           ram_busy_o,
    input  logic                           issue_i,
    output bdl_mul_req_t                   mul_o,
    input  bdl_mul_rsp_t                   mul_rsp_i,
    // Table RAM
    output bdl_ram_req_t                   ram_req_o,
    input  bdl_ram_rsp_t                   ram_rsp_i,
    // Microcode ROM
    output logic           [ RomAddrW-1:0] rom_addr_o,
    input  uop_t                           rom_word_i,
    input  bdl_sb_req_t                    rom_sb_i,
    input  logic                           rom_illegal_i,
    // Alarm
    output logic                           fault_o,
    output logic                           mask_fault_o
);

  // --------------------------------------------------------------------------
  // Types and constants
  // --------------------------------------------------------------------------
  localparam int unsigned EntropyW = 32;
  localparam int unsigned KeySelects = 2;
  localparam int unsigned ZeroCycles = 4;
  localparam int unsigned ZeroCountW = $clog2(ZeroCycles);

  // Each context starts in the phase equal to its index. Both then meet the
  // same multiplier slots and table-RAM port cycles at the same offsets from
  // their start, so their compute times are equal as well as constant.
  localparam phase_t StartPhase = phase_t'(CtxId);
  localparam int unsigned StateW = 4;

  // Even-weight codes, so any single flipped bit lands on an illegal state
  typedef enum logic [StateW-1:0] {
    CTX_IDLE  = 4'b0000,
    CTX_START = 4'b0011,
    CTX_FETCH = 4'b0101,
    CTX_ALIGN = 4'b0110,
    CTX_RUN   = 4'b1001,
    CTX_ZERO  = 4'b1010,
    CTX_DONE  = 4'b1100,
    CTX_CLAIM = 4'b1111
  } ctx_state_e;

  typedef logic [ZeroCountW-1:0] zero_count_t;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  // The state flop is a plain vector so that any code, legal or not, can be
  // held and then detected by the decode below.
  logic [StateW-1:0] state_q;
  ctx_state_e state_d;
  logic live_q;
  logic job_active_q, job_active_d;
  logic claimed_q, claimed_d;
  logic opnd_in_q, opnd_in_d;
  logic entropy_in;
  logic fetch_q;
  logic fault_q;
  logic mask_fault_q;
  logic mask_seen_q;
  logic built_ok_q, built_ok_d;
  zero_count_t zero_count_q;
  status_e code_q, code_d;
  base_idx_t index_q, index_d;
  logic [31:0] cycles_q, cycles_d;
  logic has_result_q, has_result_d;

  // Job, as taken from the descriptor
  mode_e job_mode;
  curve_e job_curve;
  base_idx_t job_num_bases;
  logic [2:0] job_build_slot;
  logic [MAX_BASES-1:0][2:0] job_slots;
  key_sel_t [KeySelects-1:0] job_key_sel;
  localparam int unsigned PickCopies = FE_W / WORD_W;

  logic [PickCopies-1:0][MAX_BASES-1:0][KeySelects-1:0] key_pick;
  mode_e eng_mode;

  // Secret registers. Those of the intake keep their register names here.
  fe_t [MAX_BASES-1:0] opl_q;
  fe_t pt_q;
  fe_t [KeySelects-1:0] key_hi_q;
  logic [EntropyW-1:0] z_q;
  rho_t [MAX_BASES-1:0] rho_q;
  logic [EntropyW-1:0] mask_word_q;
  fe_t result_q;

  // --------------------------------------------------------------------------
  // Engine
  // --------------------------------------------------------------------------
  logic eng_start;
  logic eng_clear;
  logic eng_abort;
  logic eng_busy;
  logic eng_done;
  logic eng_invalid;
  logic eng_mismatch;
  base_idx_t eng_first_index;
  logic eng_fault;
  fe_t eng_result;
  logic eng_result_we;
  logic eng_build_ok;
  logic [31:0] eng_cycles;
  logic eng_mask_fault;
  logic [MAX_BASES-1:0] eng_mask_bad;
  logic mask_load;
  table_mask_t [MAX_BASES-1:0] load_masks;
  fe_t [MAX_BASES-1:0] oph;
  fe_t z_wide;
  bdl_ram_req_t eng_ram_req;

  bdl_engine #(
      .Cfg  (Cfg),
      .CtxId(CtxId)
  ) u_engine (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (eng_start),
      .mode_i       (eng_mode),
      .curve_i      (job_curve),
      .num_bases_i  (job_num_bases),
      .slots_i      (job_slots),
      .build_slot_i (job_build_slot),
      .opl_i        (opl_q),
      .oph_i        (oph),
      .pt_i         (pt_q),
      .z_i          (z_wide),
      .rho_i        (rho_q),
      .mask_word_i  (mask_word_q),
      .mask_load_i  (mask_load),
      .masks_i      (load_masks),
      .mask_check_i (claimed_q),
      .clear_i      (eng_clear),
      .kill_i       (kill_o),
      .abort_i      (eng_abort),
      .busy_o       (eng_busy),
      .done_o       (eng_done),
      .invalid_o    (eng_invalid),
      .mismatch_o   (eng_mismatch),
      .first_index_o(eng_first_index),
      .fault_o      (eng_fault),
      .result_o     (eng_result),
      .result_we_o  (eng_result_we),
      .build_ok_o   (eng_build_ok),
      .mask_fault_o (eng_mask_fault),
      .mask_bad_o   (eng_mask_bad),
      .sb_o         (sb_o),
      .eb_busy_o    (eb_busy_o),
      .ram_busy_o   (ram_busy_o),
      .issue_i      (issue_i),
      .mul_o        (mul_o),
      .mul_rsp_i    (mul_rsp_i),
      .phase_i      (phase_i),
      .ram_req_o    (eng_ram_req),
      .ram_rsp_i    (ram_rsp_i),
      .cycles_o     (eng_cycles),
      .rom_addr_o   (rom_addr_o),
      .rom_word_i   (rom_word_i),
      .rom_sb_i     (rom_sb_i),
      .rom_illegal_i(rom_illegal_i)
  );

  // --------------------------------------------------------------------------
  // Job decode and start checks
  // --------------------------------------------------------------------------
  logic hash;
  logic mode_has_point;
  logic mode_has_result;
  logic in_start;
  logic shape_bad;
  logic key_bad;
  logic start_ok;
  logic hash_busy;

  assign in_start = (state_q == CTX_START);

  bdl_ctx_job u_job (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .desc_take_i (desc_valid_i & desc_ready_o),
      .desc_i      (desc_i),
      .mode_o      (job_mode),
      .curve_o     (job_curve),
      .num_bases_o (job_num_bases),
      .build_slot_o(job_build_slot),
      .slots_o     (job_slots),
      .key_sel_o   (job_key_sel),
      .key_pick_o  (key_pick),
      .eng_mode_o  (eng_mode),
      .hash_o      (hash),
      .has_point_o (mode_has_point),
      .has_result_o(mode_has_result),
      .start_i     (in_start),
      .abort_i     (abort_i),
      .key_valid_i (key_valid_i),
      .hash_busy_i (hash_busy),
      .shape_bad_o (shape_bad),
      .key_bad_o   (key_bad),
      .start_ok_o  (start_ok),
      .claim_o     (claim_o),
      .claim_i     (claim_i),
      .slot_masks_i(slot_masks_i),
      .mask_load_o (mask_load),
      .masks_o     (load_masks),
      .claimed_i   (claimed_q),
      .mask_bad_i  (eng_mask_bad),
      .drop_o      (drop_o)
  );

  // --------------------------------------------------------------------------
  // Key copies
  // --------------------------------------------------------------------------
  // The pick is a register of the job decode, so no decode of the job lies
  // on the operand path to the multiplier port. Word w of each high half
  // takes copy w of the pick.
  always_comb begin
    for (int s = 0; s < MAX_BASES; s++) begin
      oph[s] = '0;
      for (int w = 0; w < PickCopies; w++) begin
        for (int k = 0; k < KeySelects; k++) begin
          if (key_pick[w][s][k]) begin
            oph[s][WORD_W*w+:WORD_W] = key_hi_q[k][WORD_W*w+:WORD_W];
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Job control
  // --------------------------------------------------------------------------
  logic illegal_state;
  logic opnd_fail;
  logic run_fault;
  logic wipe;
  logic mask_wipe;
  logic zero_last;
  logic done_take;
  logic build_bad;
  logic job_fault;
  logic batch;
  logic pedhash;
  logic batch_lost;
  logic batch_lost_q;
  logic batch_lost_d;
  logic area_held_q;
  logic fault_d;
  logic claim_go;
  logic rows_in;
  logic opnd_ready;
  logic records_done;
  logic hash_ready;
  logic hash_complete;
  logic hash_fault;
  logic hash_lost;
  logic [31:0] hash_cycles;

  assign done_take = (state_q == CTX_DONE) & done_ready_i;
  assign zero_last = (state_q == CTX_ZERO) & (zero_count_q == zero_count_t'(ZeroCycles - 1));
  assign wipe = (state_q == CTX_ZERO) | illegal_state;
  assign mask_wipe = zero_last | illegal_state;
  assign opnd_fail = opnd_done_i & opnd_err_i;
  assign build_bad = (job_mode == MODE_BUILD) & ~eng_invalid & ~eng_build_ok;
  assign job_fault = eng_fault | eng_mask_fault | batch_lost | hash_fault;
  assign run_fault = job_fault | (eng_done & build_bad);

  // A batch claims the batch area before its records are read, and its
  // operands count as in once every row is written
  assign batch = (job_mode == MODE_BATCH);
  assign pedhash = (job_mode == MODE_PEDHASH);

  // The grant only falls under a requesting owner when the table unit's
  // owner register took an illegal code. The job must not go on in an area
  // that the other context may be given next. The loss is registered, so
  // that the grant input reaches no output of the context.
  assign batch_lost = batch_lost_q;
  assign claim_go = (state_q == CTX_CLAIM) & batch_grant_i & ~abort_i & ~job_fault;
  assign records_done = opnd_done_i & ~opnd_err_i;
  assign opnd_ready = batch ? rows_in : hash ? (hash_ready & ~job_key_sel[1].en) : opnd_in_q;

  // A HASH into a key slot completes as soon as its digest is in
  assign hash_complete = (state_q == CTX_FETCH) & hash_ready & entropy_in & job_key_sel[1].en
                       & ~abort_i & ~job_fault & ~opnd_fail;

  always_comb begin
    state_d       = ctx_state_e'(state_q);
    job_active_d  = job_active_q;
    claimed_d     = claimed_q;
    opnd_in_d     = opnd_in_q;
    built_ok_d    = built_ok_q;
    code_d        = code_q;
    index_d       = index_q;
    cycles_d      = cycles_q;
    has_result_d  = has_result_q;
    illegal_state = 1'b0;

    // Plain case so that synthesis keeps the default branch for illegal codes
    case (state_q)
      CTX_IDLE: begin
        if (desc_valid_i && desc_ready_o) begin
          state_d      = CTX_START;
          job_active_d = 1'b1;
          code_d       = ST_NONE;
          index_d      = '0;
          cycles_d     = '0;
          has_result_d = 1'b0;
          built_ok_d   = 1'b0;
          opnd_in_d    = 1'b0;
        end
      end

      CTX_START: begin
        state_d = CTX_ZERO;
        if (abort_i) begin
          code_d = ST_ABORTED;
        end else if (shape_bad) begin
          code_d = ST_FAULT;
        end else if (key_bad) begin
          code_d = ST_KEY;
        end else if (!start_ok) begin
          code_d = (claim_i == CLAIM_SLOT) ? ST_SLOT : ST_BUSY;
        end else begin
          state_d   = batch ? CTX_CLAIM : CTX_FETCH;
          claimed_d = claim_o.valid;
        end
      end

      CTX_CLAIM: begin
        if (abort_i) begin
          state_d = CTX_ZERO;
          code_d  = ST_ABORTED;
        end else if (job_fault) begin
          state_d = CTX_ZERO;
          code_d  = ST_FAULT;
        end else if (batch_grant_i) begin
          state_d = CTX_FETCH;
        end
      end

      CTX_FETCH: begin
        if (abort_i) begin
          state_d = CTX_ZERO;
          code_d  = ST_ABORTED;
        end else if (job_fault) begin
          state_d = CTX_ZERO;
          code_d  = ST_FAULT;
        end else if (opnd_fail) begin
          state_d = CTX_ZERO;
          code_d  = ST_BUS_ERR;
        end else begin
          if (opnd_done_i) begin
            opnd_in_d = 1'b1;
          end
          if (hash_complete) begin
            state_d  = CTX_ZERO;
            code_d   = ST_OK;
            cycles_d = hash_cycles;
          end else if (opnd_ready && entropy_in) begin
            state_d = CTX_ALIGN;
          end
        end
      end

      CTX_ALIGN: begin
        if (abort_i) begin
          state_d = CTX_ZERO;
          code_d  = ST_ABORTED;
        end else if (job_fault) begin
          state_d = CTX_ZERO;
          code_d  = ST_FAULT;
        end else if (phase_i == StartPhase) begin
          state_d = CTX_RUN;
        end
      end

      CTX_RUN: begin
        if (abort_i) begin
          state_d = CTX_ZERO;
          code_d  = ST_ABORTED;
        end else if (run_fault) begin
          state_d = CTX_ZERO;
          code_d  = ST_FAULT;
        end else if (eng_done) begin
          state_d      = CTX_ZERO;
          code_d       = eng_invalid ? ST_INVALID : (batch & eng_mismatch) ? ST_MISMATCH : ST_OK;
          index_d      = (batch & eng_invalid) ? eng_first_index : '0;
          has_result_d = mode_has_result & ~eng_invalid;
          built_ok_d   = (job_mode == MODE_BUILD) & eng_build_ok & ~eng_invalid;
        end
        if (eng_done) begin
          cycles_d = hash ? hash_cycles : eng_cycles;
        end
      end

      CTX_ZERO: begin
        if (abort_i) begin
          code_d = ST_ABORTED;
        end else if (job_fault && (code_q != ST_ABORTED)) begin
          code_d = ST_FAULT;
        end else if (hash_lost && (code_q == ST_OK)) begin
          code_d = ST_KEY;
        end
        if (zero_last) begin
          state_d   = job_active_q ? CTX_DONE : CTX_IDLE;
          claimed_d = 1'b0;
        end
      end

      CTX_DONE: begin
        if (abort_i) begin
          code_d = ST_ABORTED;
        end else if (job_fault && (code_q != ST_ABORTED)) begin
          code_d = ST_FAULT;
        end
        if (done_take) begin
          state_d      = CTX_IDLE;
          job_active_d = 1'b0;
        end
      end

      default: begin
        illegal_state = 1'b1;
        state_d       = CTX_ZERO;
        code_d        = ST_FAULT;
      end
    endcase

    // Any end other than a clean one drops the result and the build. A
    // batch sum that is not of small order still writes its result.
    if ((code_d != ST_OK) && (code_d != ST_MISMATCH)) begin
      has_result_d = 1'b0;
      built_ok_d   = 1'b0;
    end
    if (code_d != ST_INVALID) begin
      index_d = '0;
    end
  end

  // Alarm and lost grant, registered
  assign fault_d = eng_fault | batch_lost | illegal_state | hash_fault
                 | ((state_q == CTX_RUN) & eng_done & build_bad);
  assign batch_lost_d = batch & ~batch_grant_i
                      & ((state_q == CTX_FETCH) | (state_q == CTX_ALIGN) | (state_q == CTX_RUN) |
                         area_held_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= CTX_IDLE;
      live_q       <= 1'b0;
      job_active_q <= 1'b0;
      claimed_q    <= 1'b0;
      opnd_in_q    <= 1'b0;
      built_ok_q   <= 1'b0;
      code_q       <= ST_NONE;
      index_q      <= '0;
      cycles_q     <= '0;
      has_result_q <= 1'b0;
      fetch_q      <= 1'b0;
      fault_q      <= 1'b0;
      mask_fault_q <= 1'b0;
      mask_seen_q  <= 1'b0;
      batch_lost_q <= 1'b0;
      area_held_q  <= 1'b0;
    end else begin
      state_q      <= state_d;
      live_q       <= 1'b1;
      job_active_q <= job_active_d;
      claimed_q    <= claimed_d;
      opnd_in_q    <= opnd_in_d;
      built_ok_q   <= built_ok_d;
      code_q       <= code_d;
      index_q      <= index_d;
      cycles_q     <= cycles_d;
      has_result_q <= has_result_d;
      fetch_q      <= (start_ok & ~batch) | claim_go;
      fault_q      <= fault_d;
      mask_fault_q <= eng_mask_fault & ~mask_seen_q;
      mask_seen_q  <= eng_mask_fault;
      batch_lost_q <= batch_lost_d;
      area_held_q  <= batch_req_o & batch_grant_i & ~zero_last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_count_q <= '0;
    end else if (state_q == CTX_ZERO) begin
      zero_count_q <= zero_count_q + 1'b1;
    end else begin
      zero_count_q <= '0;
    end
  end

  // --------------------------------------------------------------------------
  // Operand, key and entropy intake
  // --------------------------------------------------------------------------
  bdl_ram_req_t intake_ram_req;
  logic ped_decode;
  fe_t [MAX_BASES-1:0] ped_lanes;

  // A HASH to memory copies the digest into the operand lanes in every
  // fetch cycle, so the last copy is the one of the cycle that moves to the
  // alignment. The move depends on late ports, which missed the layout's
  // setup through the 512 lane enables.
  logic digest_load;

  assign digest_load = hash & ~job_key_sel[1].en & (state_q == CTX_FETCH);

  // The key copies are taken in every start cycle, not only in one that
  // starts the job. The claim response arrives too late in the cycle for
  // their enables, and a start that fails wipes them in its clearing cycles.
  // A HASH copies no key here, its prefix goes to the hash unit.
  bdl_ctx_intake #(
      .Cfg  (Cfg),
      .CtxId(CtxId)
  ) u_intake (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mode_i         (job_mode),
      .curve_i        (job_curve),
      .num_bases_i    (job_num_bases),
      .key_sel_i      (job_key_sel),
      .point_i        (mode_has_point),
      .fetch_i        (state_q == CTX_FETCH),
      .key_load_i     (in_start & ~hash),
      .wipe_i         (wipe),
      .mask_wipe_i    (mask_wipe),
      .opnd_i         (opnd_i),
      .records_done_i (records_done),
      .key_data_i     (key_data_i),
      .digest_load_i  (digest_load),
      .digest_i       (hash_digest_i),
      .lanes_load_i   (ped_decode),
      .lanes_i        (ped_lanes),
      .phase_i        (phase_i),
      .ram_req_o      (intake_ram_req),
      .rows_in_o      (rows_in),
      .entropy_valid_i(entropy_valid_i),
      .entropy_i      (entropy_i),
      .entropy_ready_o(entropy_ready_o),
      .entropy_in_o   (entropy_in),
      .opl_o          (opl_q),
      .pt_o           (pt_q),
      .key_hi_o       (key_hi_q),
      .z_o            (z_q),
      .rho_o          (rho_q),
      .mask_word_o    (mask_word_q)
  );

  assign z_wide = FE_W'(z_q);

  // --------------------------------------------------------------------------
  // Segment decoder
  // --------------------------------------------------------------------------
  // The decoder takes the length of a PEDHASH with its descriptor, and the
  // lanes take its scalars in the cycle that ends the fetch
  assign ped_decode = pedhash & (state_q == CTX_FETCH) & (state_d == CTX_ALIGN);

  bdl_segdec u_segdec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .load_i     (desc_valid_i & desc_ready_o & (desc_i.mode == MODE_PEDHASH)),
      .bit_len_i  (desc_i.msg_len[PED_LEN_W-1:0]),
      .num_bases_i(desc_i.num_bases),
      .commit_i   (desc_i.ped_commit),
      .decode_i   (ped_decode),
      .wipe_i     (wipe),
      .lanes_i    (opl_q),
      .lanes_o    (ped_lanes)
  );

  // --------------------------------------------------------------------------
  // HASH control
  // --------------------------------------------------------------------------
  bdl_ctx_hash u_hash_ctl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .desc_take_i   (desc_valid_i & desc_ready_o),
      .desc_msg_len_i(desc_i.msg_len),
      .desc_person_i (desc_i.person),
      .hash_i        (hash),
      .key_sel_i     (job_key_sel),
      .start_i       (in_start),
      .start_go_i    (~abort_i & ~shape_bad & ~key_bad),
      .opnd_in_i     (opnd_in_q),
      .complete_i    (hash_complete),
      .zero_first_i  ((state_q == CTX_ZERO) & (zero_count_q == '0)),
      .ending_i      ((state_q == CTX_ZERO) | (state_q == CTX_DONE)),
      .abort_i       (abort_i),
      .eng_tick_i    (eng_start | (eng_busy & ~eng_done)),
      .busy_o        (hash_busy),
      .ready_o       (hash_ready),
      .lost_o        (hash_lost),
      .cycles_o      (hash_cycles),
      .fault_o       (hash_fault),
      .key_res_o     (key_res_o),
      .key_busy_i    (key_busy_i),
      .key_end_o     (key_end_o),
      .key_write_o   (key_write_o),
      .key_intact_i  (key_intact_i),
      .key_written_i (key_written_i),
      .key_fault_i   (key_fault_i),
      .hash_start_o  (hash_start_o),
      .hash_job_o    (hash_job_o),
      .hash_clear_o  (hash_clear_o),
      .hash_work_i   (hash_work_i),
      .hash_done_i   (hash_done_i),
      .hash_fault_i  (hash_fault_i)
  );

  // --------------------------------------------------------------------------
  // Table RAM port
  // --------------------------------------------------------------------------
  // The intake writes the batch rows before the engine starts, so the two
  // requests never meet
  assign ram_req_o = intake_ram_req.valid ? intake_ram_req : eng_ram_req;

  // --------------------------------------------------------------------------
  // Result buffer
  // --------------------------------------------------------------------------
  logic result_drop;

  // Cleared at once on abort, fault or a job end without a result. A fault
  // in the cycle that the ring takes the done comes after the job's end, so
  // it leaves the result that the ring is about to write.
  assign result_drop = result_clear_i | abort_i | illegal_state
                     | ((state_q == CTX_ZERO) & ~has_result_q)
                     | ((state_q == CTX_ZERO) & job_fault)
                     | ((state_q == CTX_DONE) & ~done_ready_i & job_fault);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else if (result_drop) begin
      result_q <= '0;
    end else if ((state_q == CTX_RUN) && eng_result_we) begin
      result_q <= eng_result;
    end
  end

  assign result_o = result_q;

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign desc_ready_o = (state_q == CTX_IDLE) & live_q;
  assign fetch_o = fetch_q;

  // Held from the claim to the last clearing cycle. A granted area stays
  // requested through the clearing cycles, because the memory-op unit goes on
  // with a row access under way until it is cleared in the last of them.
  assign batch_req_o = batch & ((state_q == CTX_CLAIM) | (state_q == CTX_FETCH) |
                                (state_q == CTX_ALIGN) | (state_q == CTX_RUN) | area_held_q);

  assign eng_start = (state_q == CTX_ALIGN) & (phase_i == StartPhase) & ~abort_i & ~job_fault;
  assign eng_abort = (state_q == CTX_ZERO);
  assign eng_clear = zero_last;
  assign flush_o = (state_q == CTX_ZERO);
  assign kill_o = (state_q == CTX_ZERO);

  assign release_o.valid = zero_last & claimed_q;
  assign release_o.built_ok = built_ok_q & ~abort_i & ~job_fault;
  assign release_o.masks = release_o.built_ok ? (COMB_TABLES * MASK_W)'(mask_word_q) : '0;

  assign done_valid_o = (state_q == CTX_DONE);
  assign done_o.code = code_q;
  assign done_o.cycles = cycles_q;
  assign done_o.has_result = has_result_q;
  assign done_o.index = 8'(index_q);

  assign fault_o = fault_q;
  assign mask_fault_o = mask_fault_q;

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  logic secrets_zero;
  logic operands_zero;

  // The decoder's chunk mask is nonzero exactly while it holds a length
  assign operands_zero = (opl_q == '0) && (pt_q == '0) && (key_hi_q == '0) && (z_q == '0) &&
                         (rho_q == '0) && (mask_word_q == '0) && (ped_lanes == '0) &&
                         (u_segdec.chunk_q == '0);
  assign secrets_zero = operands_zero && (result_q == '0);

  // Abort ends the job zeroized within the bound
  property p_abort_bound;
    @(posedge clk_i) disable iff (!rst_ni)
    abort_i && job_active_q && !done_take
    |-> ##[1:ZEROIZE_MAX] (done_valid_o && (done_o.code == ST_ABORTED) && secrets_zero);
  endproperty
  a_abort_bound :
  assert property (p_abort_bound);

  // Done holds until taken, except where an abort or fault rewrites it
  a_done_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && !done_ready_i && !abort_i && !job_fault
    |=> done_valid_o && $stable(
      done_o
  ));

  a_done_zeroized :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o |-> operands_zero && !claimed_q && !eng_busy && !hash_done_i && !hash_work_i);

  // HASH into a key slot: no result, and the write only after an OK end
  a_hash_no_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && hash && job_key_sel[1].en |-> !done_o.has_result);

  a_hash_write_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    key_write_o |-> hash && (state_q == CTX_ZERO) && (code_q == ST_OK));

  a_hash_busy_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hash_busy |-> in_start && hash);

  a_hash_digest_in :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_start && hash |-> hash_done_i && (opl_q[0] == hash_digest_i[FE_W-1:0]) &&
                          (opl_q[1] == hash_digest_i[KEY_W-1:FE_W]));

  a_done_no_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && !done_o.has_result |-> (result_q == '0));

  // VARMUL has its result encoded before the l·P verdict ends the job, so an
  // INVALID end must find the engine's copy and the buffer both cleared.
  a_invalid_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && (done_o.code == ST_INVALID)
    |-> !done_o.has_result && (result_q == '0) && (eng_result == '0));

  a_result_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && done_o.has_result
    |-> ((done_o.code == ST_OK) || (done_o.code == ST_MISMATCH) && batch) && mode_has_result);

  a_index_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && (done_o.index != '0) |-> (done_o.code == ST_INVALID) && batch);

  a_idle_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == CTX_IDLE) |-> operands_zero && !claimed_q && !job_active_q && !hash_done_i);

  a_desc_empty_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_valid_i && desc_ready_o |-> (result_q == '0));

  a_start_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_start |-> (phase_i == StartPhase) && opnd_ready && entropy_in);

  a_fetch_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_o |-> (state_q == CTX_FETCH) && !opnd_in_q);

  a_release_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_o.valid |-> claimed_q && (state_q == CTX_ZERO));

  a_commit_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_i |-> !claimed_q);

  a_entropy_in_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    entropy_ready_o |-> (state_q == CTX_FETCH) && !entropy_in);

  a_beat_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    opnd_i.valid && (state_q == CTX_FETCH)
    |-> (beat_count_t'(opnd_i.idx) < opnd_beats(
      job_mode, job_num_bases
  )) && !opnd_in_q);

  a_mask_fault_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_mask_fault && !abort_i && (state_q inside {CTX_FETCH, CTX_ALIGN, CTX_RUN})
    |=> (state_q == CTX_ZERO) && (code_q == ST_FAULT));

  // Mask copies of a start that claims nothing go unchecked to the clearing
  // cycles, whose last cycle clears the engine
  a_mask_load_failed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mask_load && !start_ok |=> (state_q == CTX_ZERO) && !claimed_q);

  a_mask_load_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mask_load && start_ok |=> claimed_q);

  a_mask_fault_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(eng_mask_fault) |=> mask_fault_o);

  // A built slot gets the masks that its walk used
  a_release_masks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_o.valid && release_o.built_ok
    |-> (release_o.masks == (COMB_TABLES * MASK_W)'(mask_word_q)) && (job_mode == MODE_BUILD));

  // Batch area request
  a_batch_req_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q inside {CTX_IDLE, CTX_START, CTX_DONE}) |-> !batch_req_o);

  a_batch_req_clearing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == CTX_ZERO) && batch_req_o |-> $past(batch_req_o && batch_grant_i));

  a_batch_req_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni) zero_last |=> !batch_req_o);

  a_engine_area_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_ram_req.valid && (eng_ram_req.row >= batch_row(Cfg)) |-> batch_req_o && batch_grant_i);

  a_batch_fetch_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_o && batch |-> $past(
      batch_grant_i
  ) && batch_req_o);

  a_claim_only_batch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == CTX_CLAIM) |-> batch);

  // Table RAM requests of the intake and the engine
  a_ram_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(intake_ram_req.valid && eng_ram_req.valid));

  a_intake_own_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    intake_ram_req.valid |-> (phase_i[0] == CtxId) && (state_q == CTX_FETCH));

  a_intake_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    intake_ram_req.valid |-> batch_req_o && batch_grant_i);

  a_intake_area :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    intake_ram_req.valid |-> intake_ram_req.we && (intake_ram_req.row >= batch_row(
      Cfg
  )) && (32'(intake_ram_req.row) < 32'(batch_row(
      Cfg
  )) + BATCH_ROWS));

  // PEDHASH decode, with the length taken and every operand in
  a_ped_decode_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ped_decode |-> opnd_in_q && entropy_in && (u_segdec.chunk_q != '0));

  a_ped_chunks_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (u_segdec.chunk_q != '0) |-> pedhash && job_active_q);

  // The segment bases read the high half of the copy that a PEDHASH never
  // takes from a key slot
  a_ped_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pedhash && eng_start |-> !job_key_sel[PED_HIGH_SEL].en &&
                             (key_hi_q[PED_HIGH_SEL] == curve_cfg(Cfg, job_curve).ped_high));

  a_engine_done_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_done |-> (state_q == CTX_RUN) || (state_q == CTX_ZERO));
`endif

endmodule
