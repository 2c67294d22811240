// ============================================================================
// bdl_comb.sv : table RAM, port phasing, slot claims, batch area
// ============================================================================

module bdl_comb
  import bdl_pkg::*;
#(
    parameter bdl_cfg_t Cfg = bdl_pkg::BDL_CFG_DEFAULT
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Only the parity of the frame phase is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  phase_t                                        phase_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bdl_ram_req_t   [  NUM_CTX-1:0]                req_i,
    output bdl_ram_rsp_t   [  NUM_CTX-1:0]                rsp_o,
    input  bdl_claim_req_t [  NUM_CTX-1:0]                claim_i,
    output claim_e         [  NUM_CTX-1:0]                claim_o,
    input  bdl_release_t   [  NUM_CTX-1:0]                release_i,
    input  logic           [  NUM_CTX-1:0][MAX_SLOTS-1:0] drop_i,
    output slot_info_t     [MAX_SLOTS-1:0]                slot_info_o,
    output table_mask_t    [MAX_SLOTS-1:0]                slot_masks_o,
    input  logic           [  NUM_CTX-1:0]                batch_req_i,
    output logic           [  NUM_CTX-1:0]                batch_grant_o,
    output logic                                          fault_o
);

  localparam int unsigned RamRows = ram_rows(Cfg);
  localparam int unsigned RamAddrW = $clog2(RamRows);
  localparam int unsigned RamW = FE_W + RAM_PARITY_W;
  localparam int unsigned ParityLane = FE_W / RAM_PARITY_W;
  localparam logic [MAX_SLOTS-1:0] SlotExists = MAX_SLOTS'((1 << Cfg.num_slots) - 1);

  typedef logic [MAX_SLOTS-1:0] slot_mask_t;

  function automatic logic [RAM_PARITY_W-1:0] parity(input fe_t data);
    logic [RAM_PARITY_W-1:0] bits;
    for (int unsigned lane = 0; lane < RAM_PARITY_W; lane++) begin
      bits[lane] = ^data[lane*ParityLane+:ParityLane];
    end
    return bits;
  endfunction

  function automatic table_mask_t with_parity(input logic [COMB_TABLES-1:0][MASK_W-1:0] masks);
    table_mask_t stored;
    stored.mask = masks;
    for (int unsigned table_idx = 0; table_idx < COMB_TABLES; table_idx++) begin
      stored.parity[table_idx] = ^masks[table_idx];
    end
    return stored;
  endfunction

  // ==========================================================================
  // Table RAM port
  // ==========================================================================
  logic                        owner;
  bdl_ram_req_t                port_req;
  logic                        ram_req;
  logic                        ram_we;
  logic         [RamAddrW-1:0] ram_addr;
  logic         [    RamW-1:0] ram_wdata;
  logic         [    RamW-1:0] ram_rdata;

  assign owner     = phase_i[0];
  assign port_req  = req_i[owner];
  // No request is gated with the reset, which would put the reset net into
  // the enable path. Every request comes from reset registers of the
  // memory-op units instead, so the RAM takes no access in reset.
  assign ram_req   = port_req.valid;
  assign ram_we    = port_req.we;
  assign ram_addr  = port_req.row[RamAddrW-1:0];
  assign ram_wdata = {parity(port_req.wdata), port_req.wdata};

  bdl_sram_sp #(
      .Depth(RamRows),
      .Width(RamW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Read pipeline: RAM in the request cycle, register in the next. The
  // stored parity is registered beside the data and checked after the
  // register, because the RAM's access time leaves no room for the check.
  logic                            read_q;
  logic                            read_ctx_q;
  bdl_ram_rsp_t                    rsp_q;
  logic         [RAM_PARITY_W-1:0] rsp_parity_q;
  bdl_ram_rsp_t                    rsp_checked;
  logic                            rsp_ctx_q;
  row_t                            read_row_q;
  row_t                            rsp_row_q;
  fe_t                             read_data;

  assign read_data = ram_rdata[FE_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q       <= 1'b0;
      read_ctx_q   <= 1'b0;
      rsp_q        <= '0;
      rsp_parity_q <= '0;
      rsp_ctx_q    <= 1'b0;
      read_row_q   <= '0;
      rsp_row_q    <= '0;
    end else begin
      read_q       <= ram_req && !ram_we;
      read_ctx_q   <= ram_req && !ram_we && owner;
      rsp_q        <= read_q ? '{valid: 1'b1, rdata: read_data, perr: 1'b0} : '0;
      rsp_parity_q <= read_q ? ram_rdata[RamW-1-:RAM_PARITY_W] : '0;
      rsp_ctx_q    <= read_q && read_ctx_q;
      read_row_q   <= (ram_req && !ram_we) ? port_req.row : '0;
      rsp_row_q    <= read_q ? read_row_q : '0;
    end
  end

  // An idle response holds zero data and zero parity, which agree
  always_comb begin
    rsp_checked      = rsp_q;
    rsp_checked.perr = parity(rsp_q.rdata) != rsp_parity_q;
  end

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_rsp
    assign rsp_o[ctx] = (rsp_ctx_q == 1'(ctx)) ? rsp_checked : '0;
  end

  // ==========================================================================
  // Slot states and claims
  // ==========================================================================
  slot_info_t  [MAX_SLOTS-1:0] slot_q;
  slot_info_t  [MAX_SLOTS-1:0] slot_d;
  table_mask_t [MAX_SLOTS-1:0] mask_q;
  table_mask_t [MAX_SLOTS-1:0] mask_d;
  slot_mask_t  [  NUM_CTX-1:0] held_q;
  slot_mask_t  [  NUM_CTX-1:0] held_d;
  slot_mask_t                  illegal;
  slot_mask_t                  parity_lost;
  slot_mask_t                  lost;
  claim_e      [  NUM_CTX-1:0] verdict;

  function automatic claim_e judge(input bdl_claim_req_t claim,
                                   input slot_info_t [MAX_SLOTS-1:0] slots,
                                   input slot_mask_t other_held);
    slot_mask_t usable;
    claim_e     result;
    for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
      usable[slot] = SlotExists[slot] && slots[slot].state == SLOT_READY &&
                     slots[slot].curve == claim.curve;
    end
    if (!claim.valid) begin
      result = CLAIM_OK;
    end else if (claim.build && !SlotExists[claim.build_slot]) begin
      result = CLAIM_SLOT;
    end else if (claim.build && (other_held[claim.build_slot] ||
                                 slots[claim.build_slot].state == SLOT_BUILDING)) begin
      result = CLAIM_BUSY;
    end else if (claim.build || (claim.use_mask & ~usable) == '0) begin
      result = CLAIM_OK;
    end else begin
      result = CLAIM_SLOT;
    end
    return result;
  endfunction

  // Slot of a read that failed parity, from the constant row ranges. Scratch
  // and batch rows lie above the last slot and belong to none.
  always_comb begin
    for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
      parity_lost[slot] = rsp_checked.perr && SlotExists[slot] && rsp_row_q >= slot_row(3'(slot)) &&
          32'(rsp_row_q) < 32'(slot_row(3'(slot))) + SLOT_ROWS;
    end
  end

  always_comb begin
    lost = parity_lost;
    for (int unsigned ctx = 0; ctx < NUM_CTX; ctx++) begin
      lost = lost | drop_i[ctx];
    end
  end

  // Dropped slots and slots that failed parity turn EMPTY before the claims
  // are judged, so that no claim of this cycle takes them. A slot lost while
  // BUILDING stays held by its builder until the build ends, so that the
  // other context cannot start a build into rows that are still written.
  // Context 0 is judged first and context 1 sees its outcome. A release takes
  // effect after both claims, so a claim never sees a same-cycle release.
  always_comb begin
    slot_d = slot_q;
    held_d = held_q;
    mask_d = mask_q;

    for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
      if (lost[slot]) begin
        if (slot_q[slot].state == SLOT_BUILDING) begin
          held_d[slot_q[slot].owner][slot] = 1'b1;
        end
        slot_d[slot] = '0;
      end
    end

    for (int unsigned ctx = 0; ctx < NUM_CTX; ctx++) begin
      verdict[ctx] = judge(claim_i[ctx], slot_d, held_d[ctx^1]);
      if (claim_i[ctx].valid && verdict[ctx] == CLAIM_OK) begin
        if (claim_i[ctx].build) begin
          slot_d[claim_i[ctx].build_slot] = '{
              state: SLOT_BUILDING,
              curve: claim_i[ctx].curve,
              owner: 1'(ctx)
          };
        end else begin
          held_d[ctx] = held_d[ctx] | claim_i[ctx].use_mask;
        end
      end
    end

    for (int unsigned ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (release_i[ctx].valid) begin
        held_d[ctx] = '0;
        for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
          if (slot_d[slot].state == SLOT_BUILDING && slot_d[slot].owner == 1'(ctx)) begin
            if (release_i[ctx].built_ok) begin
              slot_d[slot].state = SLOT_READY;
              mask_d[slot]       = with_parity(release_i[ctx].masks);
            end else begin
              slot_d[slot] = '0;
            end
          end
        end
      end
    end

    // Illegal encodings fall back to EMPTY and raise a fault. A claim on the
    // slot stays until its job releases it, so that no BUILD can rewrite the
    // table under a running job.
    for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
      illegal[slot] = !(slot_q[slot].state inside {SLOT_EMPTY, SLOT_BUILDING, SLOT_READY}) ||
          !(slot_q[slot].curve inside {CURVE_ED25519, CURVE_JUBJUB, CURVE_PALLAS});
      if (illegal[slot] || !SlotExists[slot]) begin
        slot_d[slot] = '0;
      end
      if (!SlotExists[slot]) begin
        for (int unsigned ctx = 0; ctx < NUM_CTX; ctx++) begin
          held_d[ctx][slot] = 1'b0;
        end
      end
    end

    // Masks live only as long as the slot is READY
    for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
      if (slot_d[slot].state != SLOT_READY) begin
        mask_d[slot] = '0;
      end
    end
  end

  assign claim_o = verdict;

  assign slot_info_o = slot_q;
  assign slot_masks_o = mask_q;

  // ==========================================================================
  // Batch area ownership
  // ==========================================================================
  // The owner codes have even weight, so that a single flipped bit gives an
  // illegal code. An illegal code frees the area with a fault, as an illegal
  // slot state empties the slot.
  typedef enum logic [2:0] {
    BATCH_FREE = 3'b000,
    BATCH_CTX0 = 3'b011,
    BATCH_CTX1 = 3'b101
  } batch_owner_e;

  batch_owner_e batch_owner_q;
  batch_owner_e batch_owner_d;
  logic         batch_prio_q;
  logic         batch_prio_d;
  logic         batch_illegal;
  logic         batch_pick;

  // Context that takes a free area, the priority context when both ask
  assign batch_pick = (&batch_req_i) ? batch_prio_q : batch_req_i[1];

  always_comb begin
    batch_owner_d = batch_owner_q;
    batch_prio_d  = batch_prio_q;
    batch_illegal = 1'b0;

    // Plain case so that synthesis keeps the default branch for illegal codes
    case (batch_owner_q)
      BATCH_FREE: begin
        if (|batch_req_i) begin
          batch_owner_d = batch_pick ? BATCH_CTX1 : BATCH_CTX0;
          batch_prio_d  = !batch_pick;
        end
      end
      BATCH_CTX0: begin
        if (!batch_req_i[0]) begin
          batch_owner_d = BATCH_FREE;
        end
      end
      BATCH_CTX1: begin
        if (!batch_req_i[1]) begin
          batch_owner_d = BATCH_FREE;
        end
      end
      default: begin
        batch_owner_d = BATCH_FREE;
        batch_illegal = 1'b1;
      end
    endcase
  end

  assign batch_grant_o[0] = batch_owner_q == BATCH_CTX0;
  assign batch_grant_o[1] = batch_owner_q == BATCH_CTX1;

  // ==========================================================================
  // State registers
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q        <= '0;
      mask_q        <= '0;
      held_q        <= '0;
      batch_owner_q <= BATCH_FREE;
      batch_prio_q  <= 1'b0;
      fault_o       <= 1'b0;
    end else begin
      slot_q        <= slot_d;
      mask_q        <= mask_d;
      held_q        <= held_d;
      batch_owner_q <= batch_owner_d;
      batch_prio_q  <= batch_prio_d;
      fault_o       <= |illegal || batch_illegal;
    end
  end

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // Lint takes the reset in disable iff for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_assert_ctx
    a_request_in_own_cycle :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      req_i[ctx].valid |-> phase_i[0] == 1'(ctx)
    );

    a_row_in_range :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      req_i[ctx].valid |-> 32'(req_i[ctx].row) < RamRows
    );

    a_no_claim_and_release :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      !(claim_i[ctx].valid && release_i[ctx].valid)
    );

    // A held slot is READY, or EMPTY after an illegal state, never BUILDING
    a_held_slots_not_building :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      (held_q[ctx] & slot_states_building()) == '0
    );

    a_rsp_latency :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      req_i[ctx].valid && !req_i[ctx].we && phase_i[0] == 1'(ctx)
      |-> ##RAM_RD_LAT rsp_o[ctx].valid
    );

    a_rsp_zero_when_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !rsp_o[ctx].valid |-> rsp_o[ctx] == '0);

    a_no_request_in_reset :
    assert property (@(posedge clk_i) !rst_ni |-> !req_i[ctx].valid);
  end

  function automatic slot_mask_t slot_states_building();
    slot_mask_t building;
    for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
      building[slot] = slot_q[slot].state == SLOT_BUILDING;
    end
    return building;
  endfunction

  a_absent_slots_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) absent_slots_zero());

  function automatic logic absent_slots_zero();
    logic zero;
    zero = 1'b1;
    for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
      if (!SlotExists[slot] && (slot_q[slot] != '0 || mask_q[slot] != '0)) begin
        zero = 1'b0;
      end
    end
    return zero;
  endfunction

  for (genvar slot = 0; slot < MAX_SLOTS; slot++) begin : g_assert_slot
    a_masks_only_ready :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      slot_q[slot].state inside {SLOT_EMPTY, SLOT_BUILDING} |-> mask_q[slot] == '0
    );

    a_masks_stored_at_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
        slot_q[slot].state == SLOT_READY
    ) |-> mask_q[slot] == with_parity(
        mask_q[slot].mask
    ));

    a_lost_slot_not_ready :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      lost[slot] |=> slot_q[slot].state != SLOT_READY
    );
  end

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_assert_drop
    // A context drops only slots that its job holds
    a_drop_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (drop_i[ctx] & ~held_q[ctx]) == '0);
  end

  localparam int unsigned SlotRowsEnd = Cfg.num_slots * SLOT_ROWS;
  localparam row_t BatchRow = batch_row(Cfg);

  // A parity error above the slot rows never empties a slot
  a_no_loss_above_slots :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    32'(rsp_row_q) >= SlotRowsEnd |-> parity_lost == '0
  );

  // Batch area
  logic batch_last_q;

  // Context of the latest grant, context 1 after reset so that context 0
  // wins the first tie
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      batch_last_q <= 1'b1;
    end else if (batch_grant_o[0]) begin
      batch_last_q <= 1'b0;
    end else if (batch_grant_o[1]) begin
      batch_last_q <= 1'b1;
    end
  end

  a_batch_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&batch_grant_o));

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_assert_batch
    a_batch_grant_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni) batch_grant_o[ctx] |-> $past(
        batch_req_i[ctx]
    ));

    a_batch_owner_kept :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      batch_grant_o[ctx] && batch_req_i[ctx] |=> batch_grant_o[ctx]
    );

    a_batch_drop_frees :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      batch_grant_o[ctx] && !batch_req_i[ctx] |=> batch_grant_o == '0
    );

    a_batch_waiter_granted :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      batch_owner_q == BATCH_FREE && batch_req_i[ctx] && !batch_req_i[1-ctx]
      |=> batch_grant_o[ctx]
    );

    a_batch_alternate :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      batch_owner_q == BATCH_FREE && (&batch_req_i) && batch_last_q != 1'(ctx)
      |=> batch_grant_o[ctx]
    );

    // Only the owner writes batch rows, so that no job overwrites the
    // records of another
    a_batch_write_owned :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      req_i[ctx].valid && req_i[ctx].we && req_i[ctx].row >= BatchRow |-> batch_grant_o[ctx]
    );
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
