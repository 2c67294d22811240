// ============================================================================
// bdl_ctx_job.sv : job decode, start checks and slot claims
// ============================================================================

module bdl_ctx_job
  import bdl_pkg::*;
#(
    localparam int unsigned KeySelects = 2,
    localparam int unsigned PickCopies = FE_W / WORD_W
) (
    input  logic                                            clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
    input  logic                                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Descriptor
    input  logic                                            desc_take_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the job fields only
    input  bdl_desc_t                                       desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Job
    output mode_e                                           mode_o,
    output curve_e                                          curve_o,
    output base_idx_t                                       num_bases_o,
    output logic           [           2:0]                 build_slot_o,
    output logic           [ MAX_BASES-1:0][           2:0] slots_o,
    output key_sel_t       [KeySelects-1:0]                 key_sel_o,
    output logic           [ PickCopies-1:0][MAX_BASES-1:0][KeySelects-1:0] key_pick_o,
    output mode_e                                           eng_mode_o,
    output logic                                            hash_o,
    output logic                                            has_point_o,
    output logic                                            has_result_o,
    // Start checks
    input  logic                                            start_i,
    input  logic                                            abort_i,
    input  logic           [KeySelects-1:0]                 key_valid_i,
    input  logic                                            hash_busy_i,
    output logic                                            shape_bad_o,
    output logic                                            key_bad_o,
    output logic                                            start_ok_o,
    // Slot claims and masks
    output bdl_claim_req_t                                  claim_o,
    input  claim_e                                          claim_i,
    input  table_mask_t    [ MAX_SLOTS-1:0]                 slot_masks_i,
    output logic                                            mask_load_o,
    output table_mask_t    [ MAX_BASES-1:0]                 masks_o,
    input  logic                                            claimed_i,
    input  logic           [ MAX_BASES-1:0]                 mask_bad_i,
    output logic           [ MAX_SLOTS-1:0]                 drop_o
);

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------
  typedef struct packed {
    mode_e                     mode;
    curve_e                    curve;
    base_idx_t                 num_bases;
    logic [2:0]                build_slot;
    logic [MAX_BASES-1:0][2:0] slots;
    key_sel_t [KeySelects-1:0] key_sel;
  } job_t;

  typedef logic [MAX_BASES-1:0][KeySelects-1:0] key_pick_t;

  // Key copy of each scalar, select 1 winning where both name it
  function automatic key_pick_t key_pick(input key_sel_t [KeySelects-1:0] key_sel);
    key_pick_t pick;
    pick = '0;
    for (int s = 0; s < MAX_BASES; s++) begin
      for (int k = KeySelects - 1; k >= 0; k--) begin
        if (key_sel[k].en && (key_sel[k].scalar == 3'(s)) && (pick[s] == '0)) begin
          pick[s][k] = 1'b1;
        end
      end
    end
    return pick;
  endfunction

  // The key of a PEDHASH is r, which is base n - 1. Its select names scalar 0,
  // where the intake puts the key's low half for the decoder to move. The
  // segment bases 0 to n - c - 1 read the copy of select 1, whose high half
  // the context loads with the segments' high half.
  function automatic key_pick_t job_key_pick(input mode_e mode, input base_idx_t num_bases,
                                             input logic ped_commit,
                                             input key_sel_t [KeySelects-1:0] key_sel);
    key_sel_t  [KeySelects-1:0] sel;
    key_pick_t                  pick;
    base_idx_t                  segments;
    sel = key_sel;
    if (mode == MODE_PEDHASH) begin
      sel[0].scalar = 3'(num_bases - BASES_W'(1));
    end
    pick     = key_pick(sel);
    segments = num_bases - BASES_W'(ped_commit);
    if (mode == MODE_PEDHASH) begin
      for (int s = 0; s < MAX_BASES; s++) begin
        if (BASES_W'(s) < segments) begin
          pick[s]               = '0;
          pick[s][PED_HIGH_SEL] = 1'b1;
        end
      end
    end
    return pick;
  endfunction

  // A HASH to memory runs the reduction of REDUCE on its digest, and a
  // PEDHASH with the u output a routine of its own
  function automatic mode_e engine_mode(input mode_e mode, input logic ped_u);
    mode_e routine;
    routine = mode;
    if (mode == MODE_HASH) begin
      routine = MODE_REDUCE;
    end else if ((mode == MODE_PEDHASH) && ped_u) begin
      routine = MODE_PEDHASH_U;
    end
    return routine;
  endfunction

  // --------------------------------------------------------------------------
  // Job register
  // --------------------------------------------------------------------------
  job_t      job_q;
  key_pick_t key_pick_d;
  mode_e     eng_mode_q;

  // The key copy that each scalar reads is decoded into a register as the
  // job is taken. The operand network reaches the multiplier port late in
  // the cycle, and a decode of the job in front of it missed that budget.
  // Each 64-bit word of the high halves takes its own kept copy of the
  // pick, because one register per select drove 256 multiplexer bits
  // through a chain of buffers that missed the port budget.
  (* keep *) key_pick_t [PickCopies-1:0] key_pick_copy_q;
  assign key_pick_d = job_key_pick(
      desc_i.mode, desc_i.num_bases, desc_i.ped_commit, desc_i.key_sel
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q           <= '0;
      key_pick_copy_q <= '0;
      eng_mode_q      <= MODE_COMMIT2;
    end else if (desc_take_i) begin
      job_q.mode       <= desc_i.mode;
      job_q.curve      <= desc_i.curve;
      job_q.num_bases  <= desc_i.num_bases;
      job_q.build_slot <= desc_i.build_slot;
      job_q.slots      <= desc_i.slots;
      job_q.key_sel    <= desc_i.key_sel;
      key_pick_copy_q  <= {PickCopies{key_pick_d}};
      eng_mode_q       <= engine_mode(desc_i.mode, desc_i.ped_u);
    end
  end

  assign mode_o       = job_q.mode;
  assign curve_o      = job_q.curve;
  assign num_bases_o  = job_q.num_bases;
  assign build_slot_o = job_q.build_slot;
  assign slots_o      = job_q.slots;
  assign key_sel_o    = job_q.key_sel;
  assign key_pick_o   = key_pick_copy_q;
  assign eng_mode_o   = eng_mode_q;

  // --------------------------------------------------------------------------
  // Mode decode
  // --------------------------------------------------------------------------
  logic                 hash;
  logic                 mode_has_point;
  logic                 mode_has_result;
  logic                 mode_claims;
  logic [MAX_SLOTS-1:0] use_mask;
  logic [MAX_BASES-1:0] used_bases;

  always_comb begin
    mode_has_point  = 1'b0;
    mode_has_result = 1'b0;
    mode_claims     = 1'b0;
    use_mask        = '0;
    used_bases      = '0;
    unique case (job_q.mode)
      MODE_COMMIT2: begin
        mode_has_result          = 1'b1;
        mode_claims              = 1'b1;
        use_mask[job_q.slots[0]] = 1'b1;
        use_mask[job_q.slots[1]] = 1'b1;
        used_bases[1:0]          = 2'b11;
      end
      MODE_COMMITN, MODE_PEDHASH: begin
        mode_has_result = 1'b1;
        mode_claims     = 1'b1;
        for (int b = 0; b < MAX_BASES; b++) begin
          if (BASES_W'(b) < job_q.num_bases) begin
            use_mask[job_q.slots[b]] = 1'b1;
            used_bases[b]            = 1'b1;
          end
        end
      end
      MODE_VARMUL: begin
        mode_has_point  = 1'b1;
        mode_has_result = 1'b1;
      end
      MODE_BUILD: begin
        mode_has_point = 1'b1;
        mode_claims    = 1'b1;
      end
      MODE_REDUCE: begin
        mode_has_result = 1'b1;
      end
      MODE_VALIDATE: begin
        mode_has_point = 1'b1;
      end
      MODE_BATCH: begin
        mode_has_result = 1'b1;
      end
      MODE_HASH: begin
        mode_has_result = ~job_q.key_sel[1].en;
      end
      default: begin
      end
    endcase
  end

  assign hash         = (job_q.mode == MODE_HASH);
  assign hash_o       = hash;
  assign has_point_o  = mode_has_point;
  assign has_result_o = mode_has_result;

  // --------------------------------------------------------------------------
  // Start checks
  // --------------------------------------------------------------------------
  // The key slots register the selects of the descriptor as it is taken,
  // so key_valid_i holds the job's slots in the start cycle only. Select 1
  // of a HASH names its destination, which need not be valid.
  always_comb begin
    key_bad_o = 1'b0;
    for (int k = 0; k < KeySelects; k++) begin
      if (job_q.key_sel[k].en && !(hash && (k == 1))) begin
        key_bad_o = key_bad_o | ~key_valid_i[k];
      end
    end
  end

  // A refused shape or curve raises the handoff fault in the top level, and
  // the job ends at its start so that nothing is claimed, read or computed
  logic shape_ok;
  logic curve_ok;

  assign shape_ok    = job_shape_ok(job_q.mode, job_q.num_bases);
  assign curve_ok    = curve_mode_ok(job_q.mode, job_q.curve);
  assign shape_bad_o = ~shape_ok | ~curve_ok;

  always_comb begin
    claim_o            = '0;
    claim_o.valid      = start_i & mode_claims & ~shape_bad_o & ~key_bad_o & ~abort_i;
    claim_o.build      = (job_q.mode == MODE_BUILD);
    claim_o.curve      = job_q.curve;
    claim_o.use_mask   = (job_q.mode == MODE_BUILD) ? '0 : use_mask;
    claim_o.build_slot = job_q.build_slot;
  end

  assign start_ok_o = start_i & ~abort_i & ~shape_bad_o & ~key_bad_o
                    & (~claim_o.valid | (claim_i == CLAIM_OK)) & ~hash_busy_i;

  // --------------------------------------------------------------------------
  // Slot masks
  // --------------------------------------------------------------------------
  // The scalar unit copies the masks of each base's slot in every start
  // cycle of a job that claims slots for bases, with zero masks for unused
  // bases. The claim response arrives too late for the enable, so a start
  // that fails loads them too, wipes them in its clearing cycles and never
  // has them checked.
  assign mask_load_o = start_i & mode_claims & ~claim_o.build;

  always_comb begin
    masks_o = '0;
    for (int b = 0; b < MAX_BASES; b++) begin
      if (mask_load_o && used_bases[b]) begin
        masks_o[b] = slot_masks_i[job_q.slots[b]];
      end
    end
  end

  // A base whose copy failed parity loses its slot. The claim is still held,
  // so no BUILD can take the slot before the job has ended.
  always_comb begin
    drop_o = '0;
    for (int b = 0; b < MAX_BASES; b++) begin
      if (claimed_i && used_bases[b] && mask_bad_i[b]) begin
        drop_o[job_q.slots[b]] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  logic      ped_commit_q;
  key_pick_t key_pick_job;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ped_commit_q <= 1'b0;
    end else if (desc_take_i) begin
      ped_commit_q <= desc_i.ped_commit;
    end
  end

  assign key_pick_job = job_key_pick(job_q.mode, job_q.num_bases, ped_commit_q, job_q.key_sel);

  // Decodes taken with the job
  a_key_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   key_pick_copy_q == {PickCopies{key_pick_job}});

  a_engine_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (job_q.mode == MODE_PEDHASH) == (eng_mode_q inside {MODE_PEDHASH, MODE_PEDHASH_U}));

  // Every claim of slots for bases takes the mask copies, and only a start
  // of such a job loads them
  a_mask_load_claim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    claim_o.valid && !claim_o.build |-> mask_load_o);

  a_mask_load_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mask_load_o |-> start_i && (job_q.mode inside {MODE_COMMIT2, MODE_COMMITN, MODE_PEDHASH}));

  a_masks_only_at_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mask_load_o |-> (masks_o == '0));

  a_drop_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (drop_o != '0) |-> claimed_i);
`endif

endmodule
