// ============================================================================
// tb_comb.sv : table RAM port, slot claim and batch area testbench
// ============================================================================

module tb_comb;
  import bdl_pkg::*;

  localparam int unsigned Insts = 2;
  localparam bdl_cfg_t CfgWide = BDL_CFG_DEFAULT;
  localparam bdl_cfg_t CfgSmall = BDL_CFG_PNR;
  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned RowPool = 48;
  localparam int unsigned RowKey = 8192;

  function automatic int unsigned rows_of(input int inst);
    return (inst == 0) ? ram_rows(CfgWide) : ram_rows(CfgSmall);
  endfunction

  function automatic int unsigned slots_of(input int inst);
    return (inst == 0) ? int'(CfgWide.num_slots) : int'(CfgSmall.num_slots);
  endfunction

  function automatic row_t batch_base_of(input int inst);
    return (inst == 0) ? batch_row(CfgWide) : batch_row(CfgSmall);
  endfunction

  // ==========================================================================
  // Clock, reset, phase and units
  // ==========================================================================
  logic   clk;
  logic   rst_raw_n;
  logic   rst_n;
  phase_t phase;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  bdl_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_raw_n),
      .rst_no(rst_n)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  bdl_ram_req_t   [  NUM_CTX-1:0]                req        [Insts];
  bdl_ram_rsp_t   [  NUM_CTX-1:0]                rsp        [Insts];
  bdl_claim_req_t [  NUM_CTX-1:0]                claim      [Insts];
  claim_e         [  NUM_CTX-1:0]                verdict    [Insts];
  bdl_release_t   [  NUM_CTX-1:0]                release_req[Insts];
  slot_info_t     [MAX_SLOTS-1:0]                info       [Insts];
  table_mask_t    [MAX_SLOTS-1:0]                masks      [Insts];
  logic           [  NUM_CTX-1:0][MAX_SLOTS-1:0] drop       [Insts];
  logic                                          fault      [Insts];
  bdl_ram_req_t   [  NUM_CTX-1:0]                req_in     [Insts];
  logic           [  NUM_CTX-1:0]                batch_req  [Insts];
  logic           [  NUM_CTX-1:0]                batch_in   [Insts];
  logic           [  NUM_CTX-1:0]                batch_grant[Insts];

  // The request sources of the design are reset registers, so a request
  // offered by the stimulus while the reset is low never reaches the port.
  for (genvar inst = 0; inst < Insts; inst++) begin : g_req_in
    assign req_in[inst]   = rst_n ? req[inst] : '0;
    assign batch_in[inst] = rst_n ? batch_req[inst] : '0;
  end

  bdl_comb #(
      .Cfg(CfgWide)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .phase_i      (phase),
      .req_i        (req_in[0]),
      .rsp_o        (rsp[0]),
      .claim_i      (claim[0]),
      .claim_o      (verdict[0]),
      .release_i    (release_req[0]),
      .drop_i       (drop[0]),
      .slot_info_o  (info[0]),
      .slot_masks_o (masks[0]),
      .batch_req_i  (batch_in[0]),
      .batch_grant_o(batch_grant[0]),
      .fault_o      (fault[0])
  );

  bdl_comb #(
      .Cfg(CfgSmall)
  ) u_dut_small (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .phase_i      (phase),
      .req_i        (req_in[1]),
      .rsp_o        (rsp[1]),
      .claim_i      (claim[1]),
      .claim_o      (verdict[1]),
      .release_i    (release_req[1]),
      .drop_i       (drop[1]),
      .slot_info_o  (info[1]),
      .slot_masks_o (masks[1]),
      .batch_req_i  (batch_in[1]),
      .batch_grant_o(batch_grant[1]),
      .fault_o      (fault[1])
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================
  int unsigned errors;
  int unsigned cycle;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR at %0t: %s", $time, what);
    end
  endtask

  function automatic logic [3:0] parity_of(input fe_t data);
    logic [3:0] bits;
    for (int lane = 0; lane < 4; lane++) bits[lane] = ^data[64*lane+:64];
    return bits;
  endfunction

  function automatic table_mask_t mask_of(input logic [3:0][4:0] bits);
    table_mask_t stored;
    stored.mask = bits;
    for (int t = 0; t < 4; t++) stored.parity[t] = ^bits[t];
    return stored;
  endfunction

  // Stored rows, parity included, keyed by instance and row
  logic         [259:0] m_row         [int unsigned];
  slot_info_t           m_slot        [Insts]        [MAX_SLOTS];
  logic         [  7:0] m_held        [Insts]        [  NUM_CTX];
  logic                 m_active      [Insts]        [  NUM_CTX];
  table_mask_t          m_mask        [Insts]        [MAX_SLOTS];

  // Row of the read behind each expected response
  row_t                 row_next      [Insts]        [  NUM_CTX];
  bit                   read_next     [Insts]        [  NUM_CTX];
  row_t                 row_now       [Insts]        [  NUM_CTX];
  bit                   read_now      [Insts]        [  NUM_CTX];
  int unsigned          slots_lost;

  // Expected responses one and two cycles ahead
  bdl_ram_rsp_t         expect_next   [Insts]        [  NUM_CTX];
  bit                   known_next    [Insts]        [  NUM_CTX];
  bdl_ram_rsp_t         expect_now    [Insts]        [  NUM_CTX];
  bit                   known_now     [Insts]        [  NUM_CTX];
  bdl_ram_rsp_t         last_rsp      [Insts]        [  NUM_CTX];
  claim_e               last_verdict  [Insts]        [  NUM_CTX];
  int unsigned          perr_seen;
  int unsigned          fault_seen    [Insts];
  bit                   fault_allowed;

  // Batch area owner (BatchFree, a context, or BatchBroken for one cycle of
  // a forced illegal code) and the context of the latest grant
  localparam int BatchFree = -1;
  localparam int BatchBroken = -2;

  int                   m_owner       [Insts];
  int                   m_last        [Insts];
  int unsigned          grants_seen;
  int unsigned          ties_seen;

  task automatic model_reset();
    for (int inst = 0; inst < Insts; inst++) begin
      m_owner[inst] = BatchFree;
      m_last[inst]  = 1;
      for (int slot = 0; slot < MAX_SLOTS; slot++) begin
        m_slot[inst][slot] = '0;
        m_mask[inst][slot] = '0;
      end
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        read_next[inst][ctx]   = 1'b0;
        read_now[inst][ctx]    = 1'b0;
        m_held[inst][ctx]      = '0;
        m_active[inst][ctx]    = 1'b0;
        expect_next[inst][ctx] = '0;
        expect_now[inst][ctx]  = '0;
        known_next[inst][ctx]  = 1'b1;
        known_now[inst][ctx]   = 1'b1;
      end
    end
  endtask

  // Slot whose rows hold a row, or -1 for the scratch rows
  function automatic int slot_of_row(input int inst, input row_t row);
    if (32'(row) < 32'(slots_of(inst)) * SLOT_ROWS) return int'(32'(row) / SLOT_ROWS);
    return -1;
  endfunction

  // A slot made EMPTY by a drop or a parity error stays held by its builder
  function automatic void model_lose(input int inst, input int slot);
    if (m_slot[inst][slot].state == SLOT_BUILDING)
      m_held[inst][m_slot[inst][slot].owner][slot] = 1'b1;
    m_slot[inst][slot] = '0;
    m_mask[inst][slot] = '0;
    slots_lost++;
  endfunction

  function automatic claim_e model_verdict(input int inst, input int ctx,
                                           input bdl_claim_req_t request);
    int slots;
    slots = slots_of(inst);
    if (request.build) begin
      if (int'(request.build_slot) >= slots) return CLAIM_SLOT;
      if (m_held[inst][1-ctx][request.build_slot]) return CLAIM_BUSY;
      if (m_slot[inst][request.build_slot].state == SLOT_BUILDING) return CLAIM_BUSY;
      return CLAIM_OK;
    end
    for (int slot = 0; slot < MAX_SLOTS; slot++) begin
      if (request.use_mask[slot]) begin
        if (slot >= slots) return CLAIM_SLOT;
        if (m_slot[inst][slot].state != SLOT_READY) return CLAIM_SLOT;
        if (m_slot[inst][slot].curve != request.curve) return CLAIM_SLOT;
      end
    end
    return CLAIM_OK;
  endfunction

  // ==========================================================================
  // Stimulus requests from the tests
  // ==========================================================================
  bit                             ram_random;
  bit                             claim_random;
  bit                             ram_pending     [Insts] [NUM_CTX];
  bdl_ram_req_t                   ram_directed    [Insts] [NUM_CTX];
  bit                             claim_pending   [Insts];
  bdl_claim_req_t                 claim_directed  [Insts] [NUM_CTX];
  bdl_release_t                   release_directed[Insts] [NUM_CTX];
  logic           [MAX_SLOTS-1:0] drop_directed   [Insts] [NUM_CTX];
  row_t                           pool            [Insts] [RowPool];
  bit                             batch_random;
  logic           [  NUM_CTX-1:0] batch_drive     [Insts];

  function automatic fe_t random_fe();
    fe_t value;
    for (int word = 0; word < 8; word++) value[32*word+:32] = $urandom;
    return value;
  endfunction

  function automatic bdl_claim_req_t random_claim(input int inst);
    bdl_claim_req_t request;
    int             slots;
    slots = slots_of(inst);
    request = '0;
    request.valid = 1'b1;
    request.build = ($urandom_range(0, 2) == 0);
    request.curve = curve_e'($urandom_range(0, 2));
    request.build_slot =
        3'($urandom_range(0, (slots > 4 || $urandom_range(0, 7) == 0) ? 7 : slots - 1));
    for (int pick = 0; pick < $urandom_range(0, 3); pick++) begin
      request.use_mask[$urandom_range(0, ($urandom_range(0, 7)==0)?7 : slots-1)] = 1'b1;
    end
    return request;
  endfunction

  // ==========================================================================
  // Monitor and stimulus, one process so that their order is fixed
  // ==========================================================================
  always @(posedge clk) begin
    logic owner;
    logic next_owner;
    bit perr_read[NUM_CTX];
    row_t perr_row[NUM_CTX];

    // Check the cycle that ends at this edge. Flops start to hold their reset
    // values only from the first clock edge when the reset was already low at
    // time zero, so the checks in reset skip that edge.
    for (int inst = 0; inst < Insts; inst++) begin
      if (!rst_n) begin
        for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
          if (cycle != 0 && rsp[inst][ctx] !== '0) fail("response in reset");
          expect_next[inst][ctx] = '0;
          expect_now[inst][ctx]  = '0;
          known_next[inst][ctx]  = 1'b1;
          known_now[inst][ctx]   = 1'b1;
          m_held[inst][ctx]      = '0;
          m_active[inst][ctx]    = 1'b0;
          read_next[inst][ctx]   = 1'b0;
          read_now[inst][ctx]    = 1'b0;
        end
        for (int slot = 0; slot < MAX_SLOTS; slot++) begin
          m_slot[inst][slot] = '0;
          m_mask[inst][slot] = '0;
          if (cycle != 0 && info[inst][slot] !== '0) fail("slot state in reset");
          if (cycle != 0 && masks[inst][slot] !== '0) fail("slot masks in reset");
        end
        if (cycle != 0 && batch_grant[inst] !== '0) fail("batch grant in reset");
        m_owner[inst] = BatchFree;
        m_last[inst]  = 1;
        continue;
      end

      // Responses
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (known_now[inst][ctx]) begin
          if (rsp[inst][ctx] !== expect_now[inst][ctx]) begin
            fail($sformatf(
                 "inst %0d ctx %0d: response v%b p%b, expected v%b p%b",
                 inst,
                 ctx,
                 rsp[inst][ctx].valid,
                 rsp[inst][ctx].perr,
                 expect_now[inst][ctx].valid,
                 expect_now[inst][ctx].perr
                 ));
          end
        end else if (rsp[inst][ctx].valid !== 1'b1) begin
          fail($sformatf("inst %0d ctx %0d: response missing", inst, ctx));
        end
        if (rsp[inst][ctx].valid) begin
          last_rsp[inst][ctx] = rsp[inst][ctx];
          if (rsp[inst][ctx].perr) perr_seen++;
        end
        if (!read_now[inst][ctx] && rsp[inst][ctx].valid) fail("response without a read");
        perr_read[ctx]         = read_now[inst][ctx] && rsp[inst][ctx].perr;
        perr_row[ctx]          = row_now[inst][ctx];
        read_now[inst][ctx]    = read_next[inst][ctx];
        row_now[inst][ctx]     = row_next[inst][ctx];
        read_next[inst][ctx]   = 1'b0;
        expect_now[inst][ctx]  = expect_next[inst][ctx];
        known_now[inst][ctx]   = known_next[inst][ctx];
        expect_next[inst][ctx] = '0;
        known_next[inst][ctx]  = 1'b1;
      end

      // Requests, from the owner only
      owner = phase[0];
      if (req[inst][owner].valid) begin
        int unsigned key;
        key = RowKey * inst + 32'(req[inst][owner].row);
        if (req[inst][owner].we) begin
          m_row[key] = {parity_of(req[inst][owner].wdata), req[inst][owner].wdata};
        end else begin
          read_next[inst][owner] = 1'b1;
          row_next[inst][owner]  = req[inst][owner].row;
          if (m_row.exists(key)) begin
            expect_next[inst][owner] = '{
                valid: 1'b1,
                rdata: m_row[key][255:0],
                perr: parity_of(m_row[key][255:0]) != m_row[key][259:256]
            };
          end else begin
            known_next[inst][owner] = 1'b0;
          end
        end
      end

      // Slot states and claims
      for (int slot = 0; slot < MAX_SLOTS; slot++) begin
        if (info[inst][slot] !== m_slot[inst][slot]) begin
          fail($sformatf(
               "inst %0d slot %0d: state %0h, expected %0h",
               inst,
               slot,
               info[inst][slot],
               m_slot[inst][slot]
               ));
        end
      end
      for (int slot = 0; slot < MAX_SLOTS; slot++) begin
        if (masks[inst][slot] !== m_mask[inst][slot]) begin
          fail($sformatf(
               "inst %0d slot %0d: masks %0h, expected %0h",
               inst,
               slot,
               masks[inst][slot],
               m_mask[inst][slot]
               ));
        end
      end

      // Losses act before the claims of the same cycle
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (perr_read[ctx]) begin
          int slot;
          slot = slot_of_row(inst, perr_row[ctx]);
          if (slot >= 0) model_lose(inst, slot);
        end
      end
      for (int slot = 0; slot < slots_of(inst); slot++) begin
        bit dropped;
        dropped = 1'b0;
        for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
          if (drop[inst][ctx][slot]) begin
            dropped = 1'b1;
            if (!m_held[inst][ctx][slot]) fail($sformatf("inst %0d: drop of an unheld slot", inst));
          end
        end
        if (dropped) model_lose(inst, slot);
      end

      if (fault[inst]) begin
        fault_seen[inst]++;
        if (!fault_allowed) fail($sformatf("inst %0d: unexpected fault", inst));
      end
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (claim[inst][ctx].valid) begin
          claim_e want;
          want = model_verdict(inst, ctx, claim[inst][ctx]);
          last_verdict[inst][ctx] = verdict[inst][ctx];
          if (verdict[inst][ctx] !== want) begin
            fail($sformatf(
                 "inst %0d ctx %0d: claim %0d, expected %0d", inst, ctx, verdict[inst][ctx], want));
          end
          if (want == CLAIM_OK) begin
            m_active[inst][ctx] = 1'b1;
            if (claim[inst][ctx].build) begin
              m_slot[inst][claim[inst][ctx].build_slot] = '{
                  state: SLOT_BUILDING,
                  curve: claim[inst][ctx].curve,
                  owner: 1'(ctx)
              };
            end else begin
              m_held[inst][ctx] |= claim[inst][ctx].use_mask;
            end
          end
        end
      end
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (release_req[inst][ctx].valid) begin
          m_held[inst][ctx]   = '0;
          m_active[inst][ctx] = 1'b0;
          for (int slot = 0; slot < MAX_SLOTS; slot++) begin
            if (m_slot[inst][slot].state == SLOT_BUILDING && m_slot[inst][slot].owner == 1'(ctx)) begin
              if (release_req[inst][ctx].built_ok) begin
                m_slot[inst][slot].state = SLOT_READY;
                m_mask[inst][slot]       = mask_of(release_req[inst][ctx].masks);
              end else begin
                m_slot[inst][slot] = '0;
              end
            end
          end
        end
      end
      for (int slot = 0; slot < MAX_SLOTS; slot++) begin
        if (m_slot[inst][slot].state != SLOT_READY) m_mask[inst][slot] = '0;
      end

      // Batch area: grant of this cycle, then the owner of the next
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (batch_grant[inst][ctx] !== (m_owner[inst] == ctx)) begin
          fail($sformatf("inst %0d ctx %0d: batch grant %b, owner %0d", inst, ctx,
                         batch_grant[inst][ctx], m_owner[inst]));
        end
      end
      if (m_owner[inst] == BatchBroken) begin
        m_owner[inst] = BatchFree;
      end else if (m_owner[inst] == BatchFree) begin
        if (batch_in[inst] != '0) begin
          if (batch_in[inst] == 2'b11) begin
            m_owner[inst] = 1 - m_last[inst];
            ties_seen++;
          end else begin
            m_owner[inst] = batch_in[inst][1] ? 1 : 0;
          end
          m_last[inst] = m_owner[inst];
          grants_seen++;
        end
      end else if (!batch_in[inst][m_owner[inst]]) begin
        m_owner[inst] = BatchFree;
      end
    end

    // Drive the next cycle
    next_owner = rst_n ? !phase[0] : 1'b0;
    for (int inst = 0; inst < Insts; inst++) begin
      bdl_ram_req_t   [NUM_CTX-1:0]                next_req;
      bdl_claim_req_t [NUM_CTX-1:0]                next_claim;
      bdl_release_t   [NUM_CTX-1:0]                next_release;
      logic           [NUM_CTX-1:0][MAX_SLOTS-1:0] next_drop;
      next_req     = '0;
      next_claim   = '0;
      next_release = '0;
      next_drop    = '0;

      if (ram_pending[inst][next_owner]) begin
        next_req[next_owner]          = ram_directed[inst][next_owner];
        ram_pending[inst][next_owner] = 1'b0;
      end else if (ram_random && $urandom_range(0, 3) != 0) begin
        row_t row;
        row = pool[inst][$urandom_range(0, RowPool-1)];
        next_req[next_owner].valid = 1'b1;
        next_req[next_owner].row = row;
        // Only the owner of the batch area writes its rows
        if ($urandom_range(0, 2) == 0 &&
            (row < batch_base_of(inst) || m_owner[inst] == int'(next_owner))) begin
          next_req[next_owner].we    = 1'b1;
          next_req[next_owner].wdata = random_fe();
        end
      end

      if (claim_pending[inst]) begin
        next_claim          = {claim_directed[inst][1], claim_directed[inst][0]};
        next_release        = {release_directed[inst][1], release_directed[inst][0]};
        next_drop           = {drop_directed[inst][1], drop_directed[inst][0]};
        claim_pending[inst] = 1'b0;
      end else if (claim_random) begin
        for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
          if (m_active[inst][ctx]) begin
            if (m_held[inst][ctx] != '0 && $urandom_range(0, 15) == 0) begin
              next_drop[ctx][$urandom_range(0, 7)] = 1'b1;
              next_drop[ctx] &= m_held[inst][ctx];
            end
            if ($urandom_range(0, 5) == 0) begin
              next_release[ctx] = '{
                  valid: 1'b1,
                  built_ok: 1'($urandom_range(0, 3) != 0),
                  masks: 20'($urandom)
              };
            end
          end else if ($urandom_range(0, 3) == 0) begin
            next_claim[ctx] = random_claim(inst);
          end else if ($urandom_range(0, 15) == 0) begin
            next_release[ctx] = '{valid: 1'b1, built_ok: 1'($urandom), masks: 20'($urandom)};
          end
        end
      end

      // A random request is held for a while, as a job holds it
      if (batch_random) begin
        for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
          if ($urandom_range(0, batch_drive[inst][ctx] ? 11 : 3) == 0) begin
            batch_drive[inst][ctx] = !batch_drive[inst][ctx];
          end
        end
      end

      req[inst]         <= next_req;
      batch_req[inst]   <= batch_drive[inst];
      claim[inst]       <= next_claim;
      release_req[inst] <= next_release;
      drop[inst]        <= next_drop;
    end

    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_comb: watchdog after %0d cycles, %0d errors", cycle, errors + 1);
      $fatal(1);
    end
  end

  // ==========================================================================
  // Test helpers
  // ==========================================================================
  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // A write to a batch row takes the area for its context first, unless the
  // context owns it already
  task automatic ram_op(input int inst, input int ctx, input logic write, input row_t row,
                        input fe_t data, output bdl_ram_rsp_t result);
    bit borrow;
    borrow = write && row >= batch_base_of(inst) && m_owner[inst] != ctx;
    if (borrow) begin
      batch_drive[inst][ctx] = 1'b1;
      wait (m_owner[inst] == ctx);
    end
    ram_directed[inst][ctx] = '{valid: 1'b1, we: write, row: row, wdata: data};
    last_rsp[inst][ctx]     = '0;
    ram_pending[inst][ctx]  = 1'b1;
    wait (!ram_pending[inst][ctx]);
    idle(4);
    result = last_rsp[inst][ctx];
    if (borrow) begin
      batch_drive[inst][ctx] = 1'b0;
      idle(2);
    end
  endtask

  task automatic claim_op(input int inst, input bdl_claim_req_t first, input bdl_claim_req_t second,
                          input bdl_release_t first_release, input bdl_release_t second_release,
                          input claim_e want_first, input claim_e want_second);
    claim_drop_op(inst, first, second, first_release, second_release, '0, '0, want_first,
                  want_second);
  endtask

  task automatic claim_drop_op(
      input int inst, input bdl_claim_req_t first, input bdl_claim_req_t second,
      input bdl_release_t first_release, input bdl_release_t second_release,
      input logic [MAX_SLOTS-1:0] first_drop, input logic [MAX_SLOTS-1:0] second_drop,
      input claim_e want_first, input claim_e want_second);
    drop_directed[inst][0]    = first_drop;
    drop_directed[inst][1]    = second_drop;
    claim_directed[inst][0]   = first;
    claim_directed[inst][1]   = second;
    release_directed[inst][0] = first_release;
    release_directed[inst][1] = second_release;
    claim_pending[inst]       = 1'b1;
    wait (!claim_pending[inst]);
    idle(2);
    if (first.valid && last_verdict[inst][0] !== want_first) begin
      fail($sformatf(
           "inst %0d: context 0 claim %0d, expected %0d", inst, last_verdict[inst][0], want_first));
    end
    if (second.valid && last_verdict[inst][1] !== want_second) begin
      fail($sformatf(
           "inst %0d: context 1 claim %0d, expected %0d", inst, last_verdict[inst][1], want_second
           ));
    end
  endtask

  function automatic bdl_claim_req_t job(input curve_e curve, input logic [7:0] use_mask);
    return '{valid: 1'b1, build: 1'b0, curve: curve, use_mask: use_mask, build_slot: 3'd0};
  endfunction

  function automatic bdl_claim_req_t build(input curve_e curve, input int slot);
    return '{valid: 1'b1, build: 1'b1, curve: curve, use_mask: 8'h00, build_slot: 3'(slot)};
  endfunction

  localparam bdl_claim_req_t NoClaim = '0;
  localparam bdl_release_t NoRelease = '0;
  localparam bdl_release_t Built = '{valid: 1'b1, built_ok: 1'b1, masks: 20'hA5C3E};
  localparam bdl_release_t Failed = '{valid: 1'b1, built_ok: 1'b0, masks: 20'h5A3C1};

  function automatic bdl_release_t built_with(input logic [19:0] bits);
    return '{valid: 1'b1, built_ok: 1'b1, masks: bits};
  endfunction

  task automatic check_slot(input int inst, input int slot, input slot_state_e state,
                            input curve_e curve, input logic owner);
    if (info[inst][slot].state !== state ||
        (state != SLOT_EMPTY && (info[inst][slot].curve !== curve ||
                                 (state == SLOT_BUILDING && info[inst][slot].owner !== owner)))) begin
      fail($sformatf("inst %0d slot %0d: %0h", inst, slot, info[inst][slot]));
    end
  endtask

  function automatic row_t random_row(input int inst);
    return row_t'($urandom_range(0, rows_of(inst) - 1));
  endfunction

  // The edges of the slot, scratch and batch rows, and rows 4095 and 4096
  // where the parity bits of the 8-slot build change nibble
  task automatic fill_pool();
    for (int inst = 0; inst < Insts; inst++) begin
      pool[inst][0] = '0;
      pool[inst][1] = row_t'(rows_of(inst) - 1);
      pool[inst][2] = row_t'(slots_of(inst) * SLOT_ROWS - 1);
      pool[inst][3] = row_t'(slots_of(inst) * SLOT_ROWS);
      pool[inst][4] = batch_base_of(inst) - 1'b1;
      pool[inst][5] = batch_base_of(inst);
      pool[inst][6] = row_t'(4095 % rows_of(inst));
      pool[inst][7] = row_t'(4096 % rows_of(inst));
      for (int index = 8; index < RowPool; index++) pool[inst][index] = random_row(inst);
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_port(input int unsigned cycles);
    fill_pool();
    for (int inst = 0; inst < Insts; inst++) begin
      for (int index = 0; index < RowPool; index++) begin
        bdl_ram_rsp_t unused;
        ram_op(inst, index % 2, 1'b1, pool[inst][index], random_fe(), unused);
      end
    end
    ram_random = 1'b1;
    idle(cycles);
    ram_random = 1'b0;
    idle(4);
  endtask

  task automatic test_latency();
    bdl_ram_rsp_t result;
    fe_t          value;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      value = random_fe();
      ram_op(0, ctx, 1'b1, row_t'(100 + ctx), value, result);
      ram_op(0, ctx, 1'b0, row_t'(100 + ctx), '0, result);
      if (!result.valid || result.rdata !== value || result.perr) begin
        fail($sformatf("context %0d read back wrong", ctx));
      end
    end
  endtask

  task automatic test_parity();
    bdl_ram_rsp_t result;
    fe_t          value;
    for (int round = 0; round < 24; round++) begin
      int          inst;
      int          ctx;
      row_t        row;
      int unsigned flip;
      inst  = round % 2;
      ctx   = (round / 2) % 2;
      row   = random_row(inst);
      value = random_fe();
      flip  = (round % 3 == 0) ? $urandom_range(256, 259) : $urandom_range(0, 255);
      ram_op(inst, ctx, 1'b1, row, value, result);
      if (inst == 0) u_dut.u_ram.flip_bit(32'(row), flip);
      else u_dut_small.u_ram.flip_bit(32'(row), flip);
      m_row[RowKey*inst+32'(row)][flip] = ~m_row[RowKey*inst+32'(row)][flip];
      ram_op(inst, ctx, 1'b0, row, '0, result);
      if (!result.valid || !result.perr) fail($sformatf("flip of bit %0d not seen", flip));
      if (flip < 256 && result.rdata !== (value ^ (fe_t'(1) << flip))) fail("flipped data wrong");
      if (flip >= 256 && result.rdata !== value) fail("parity flip changed data");

      // A second flip in the same lane restores even parity
      if (flip < 256) begin
        int unsigned other;
        other = (flip & ~32'd63) | ((flip + 1) & 32'd63);
        if (inst == 0) u_dut.u_ram.flip_bit(32'(row), other);
        else u_dut_small.u_ram.flip_bit(32'(row), other);
        m_row[RowKey*inst+32'(row)][other] = ~m_row[RowKey*inst+32'(row)][other];
        ram_op(inst, ctx, 1'b0, row, '0, result);
        if (!result.valid || result.perr) fail("double flip in one lane flagged");
      end

      ram_op(inst, 1 - ctx, 1'b1, row, value, result);
      ram_op(inst, ctx, 1'b0, row, '0, result);
      if (!result.valid || result.perr || result.rdata !== value) fail("rewrite not clean");
    end
  endtask

  task automatic test_power_up();
    bdl_ram_rsp_t result;
    int unsigned  flagged;
    u_dut.u_ram.randomize_contents(32'h1234_5678 + $urandom);
    u_dut_small.u_ram.randomize_contents($urandom);
    m_row.delete();
    flagged = 0;
    for (int index = 0; index < 64; index++) begin
      ram_op(0, index % 2, 1'b0, row_t'(index * 37), '0, result);
      if (!result.valid) fail("read after power-up returned nothing");
      if (result.perr) flagged++;
    end
    if (flagged == 0) fail("random contents never flagged a parity error");
    for (int index = 0; index < 64; index++) begin
      fe_t  value;
      row_t row;
      int   inst;
      inst  = index % 2;
      row   = random_row(inst);
      value = random_fe();
      ram_op(inst, index % 2, 1'b1, row, value, result);
      ram_op(inst, 1 - index % 2, 1'b0, row, '0, result);
      if (!result.valid || result.perr || result.rdata !== value) fail("written row not clean");
    end
  endtask

  task automatic test_claims();
    // Nothing is ready after reset
    claim_op(0, job(CURVE_JUBJUB, 8'h01), NoClaim, NoRelease, NoRelease, CLAIM_SLOT, CLAIM_OK);
    claim_op(0, job(CURVE_JUBJUB, 8'h00), job(CURVE_ED25519, 8'h00), NoRelease, NoRelease, CLAIM_OK,
             CLAIM_OK);
    claim_op(0, NoClaim, NoClaim, Failed, Failed, CLAIM_OK, CLAIM_OK);

    // Build, then jobs on the built slot
    claim_op(0, build(CURVE_JUBJUB, 2), NoClaim, NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
    check_slot(0, 2, SLOT_BUILDING, CURVE_JUBJUB, 1'b0);
    claim_op(0, NoClaim, job(CURVE_JUBJUB, 8'h04), NoRelease, NoRelease, CLAIM_OK, CLAIM_SLOT);
    claim_op(0, NoClaim, build(CURVE_ED25519, 2), NoRelease, NoRelease, CLAIM_OK, CLAIM_BUSY);
    claim_op(0, NoClaim, NoClaim, Built, NoRelease, CLAIM_OK, CLAIM_OK);
    check_slot(0, 2, SLOT_READY, CURVE_JUBJUB, 1'b0);
    claim_op(0, NoClaim, job(CURVE_ED25519, 8'h04), NoRelease, NoRelease, CLAIM_OK, CLAIM_SLOT);
    claim_op(0, NoClaim, job(CURVE_JUBJUB, 8'h04), NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);

    // A slot claimed by the other context cannot be rebuilt, but can be shared
    claim_op(0, build(CURVE_JUBJUB, 2), NoClaim, NoRelease, NoRelease, CLAIM_BUSY, CLAIM_OK);
    claim_op(0, job(CURVE_JUBJUB, 8'h04), NoClaim, NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
    claim_op(0, NoClaim, NoClaim, NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
    claim_op(0, NoClaim, NoClaim, NoRelease, Failed, CLAIM_OK, CLAIM_OK);
    check_slot(0, 2, SLOT_READY, CURVE_JUBJUB, 1'b0);
    claim_op(0, NoClaim, build(CURVE_ED25519, 2), NoRelease, NoRelease, CLAIM_OK, CLAIM_BUSY);
    claim_op(0, NoClaim, NoClaim, Built, NoRelease, CLAIM_OK, CLAIM_OK);
    claim_op(0, NoClaim, build(CURVE_ED25519, 2), NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
    check_slot(0, 2, SLOT_BUILDING, CURVE_ED25519, 1'b1);
    claim_op(0, NoClaim, NoClaim, NoRelease, Failed, CLAIM_OK, CLAIM_OK);
    check_slot(0, 2, SLOT_EMPTY, CURVE_ED25519, 1'b0);

    // Ready slots of both curves
    claim_op(0, build(CURVE_JUBJUB, 4), build(CURVE_ED25519, 5), NoRelease, NoRelease, CLAIM_OK,
             CLAIM_OK);
    claim_op(0, NoClaim, NoClaim, Built, Built, CLAIM_OK, CLAIM_OK);
    claim_op(0, build(CURVE_JUBJUB, 6), build(CURVE_JUBJUB, 7), NoRelease, NoRelease, CLAIM_OK,
             CLAIM_OK);
    claim_op(0, NoClaim, NoClaim, Built, Built, CLAIM_OK, CLAIM_OK);
    check_slot(0, 5, SLOT_READY, CURVE_ED25519, 1'b1);
    claim_op(0, job(CURVE_JUBJUB, 8'h30), NoClaim, NoRelease, NoRelease, CLAIM_SLOT, CLAIM_OK);
    claim_op(0, job(CURVE_JUBJUB, 8'hD0), job(CURVE_JUBJUB, 8'h50), NoRelease, NoRelease, CLAIM_OK,
             CLAIM_OK);
    claim_op(0, NoClaim, NoClaim, Failed, Failed, CLAIM_OK, CLAIM_OK);

    // Same-cycle claims: context 0 goes first
    claim_op(0, build(CURVE_JUBJUB, 3), build(CURVE_JUBJUB, 3), NoRelease, NoRelease, CLAIM_OK,
             CLAIM_BUSY);
    claim_op(0, NoClaim, NoClaim, Built, NoRelease, CLAIM_OK, CLAIM_OK);
    claim_op(0, job(CURVE_JUBJUB, 8'h08), build(CURVE_JUBJUB, 3), NoRelease, NoRelease, CLAIM_OK,
             CLAIM_BUSY);
    claim_op(0, NoClaim, NoClaim, Failed, NoRelease, CLAIM_OK, CLAIM_OK);
    claim_op(0, build(CURVE_ED25519, 3), job(CURVE_JUBJUB, 8'h08), NoRelease, NoRelease, CLAIM_OK,
             CLAIM_SLOT);

    // A claim sees the state before a same-cycle release of the other context
    claim_op(0, NoClaim, job(CURVE_ED25519, 8'h08), Built, NoRelease, CLAIM_OK, CLAIM_SLOT);
    check_slot(0, 3, SLOT_READY, CURVE_ED25519, 1'b0);
    claim_op(0, NoClaim, job(CURVE_ED25519, 8'h08), NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
    claim_op(0, build(CURVE_JUBJUB, 3), NoClaim, NoRelease, Failed, CLAIM_BUSY, CLAIM_OK);
    claim_op(0, build(CURVE_JUBJUB, 3), NoClaim, NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
    claim_op(0, NoClaim, NoClaim, Failed, NoRelease, CLAIM_OK, CLAIM_OK);
    check_slot(0, 3, SLOT_EMPTY, CURVE_JUBJUB, 1'b0);

    // Pallas slots, beside the Ed25519 slot 5
    claim_op(0, build(CURVE_PALLAS, 1), build(CURVE_PALLAS, 0), NoRelease, NoRelease, CLAIM_OK,
             CLAIM_OK);
    check_slot(0, 1, SLOT_BUILDING, CURVE_PALLAS, 1'b0);
    check_slot(0, 0, SLOT_BUILDING, CURVE_PALLAS, 1'b1);
    claim_op(0, NoClaim, NoClaim, Built, Built, CLAIM_OK, CLAIM_OK);
    check_slot(0, 1, SLOT_READY, CURVE_PALLAS, 1'b0);
    check_slot(0, 0, SLOT_READY, CURVE_PALLAS, 1'b1);
    check_slot(0, 5, SLOT_READY, CURVE_ED25519, 1'b1);

    // A Pallas slot named by a job of another curve gives the slot status
    claim_op(0, job(CURVE_ED25519, 8'h02), job(CURVE_JUBJUB, 8'h01), NoRelease, NoRelease,
             CLAIM_SLOT, CLAIM_SLOT);
    claim_op(0, job(CURVE_ED25519, 8'h21), job(CURVE_PALLAS, 8'h23), NoRelease, NoRelease,
             CLAIM_SLOT, CLAIM_SLOT);
    claim_op(0, job(CURVE_ED25519, 8'h20), job(CURVE_PALLAS, 8'h03), NoRelease, NoRelease,
             CLAIM_OK, CLAIM_OK);
    claim_op(0, NoClaim, build(CURVE_PALLAS, 5), NoRelease, NoRelease, CLAIM_OK, CLAIM_BUSY);
    claim_op(0, NoClaim, NoClaim, Failed, Failed, CLAIM_OK, CLAIM_OK);

    // A slot rebuilt for another curve serves that curve alone
    claim_op(0, NoClaim, build(CURVE_JUBJUB, 1), NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
    claim_op(0, job(CURVE_PALLAS, 8'h02), NoClaim, NoRelease, NoRelease, CLAIM_SLOT, CLAIM_OK);
    claim_op(0, NoClaim, NoClaim, NoRelease, Built, CLAIM_OK, CLAIM_OK);
    check_slot(0, 1, SLOT_READY, CURVE_JUBJUB, 1'b1);
    claim_op(0, job(CURVE_PALLAS, 8'h02), job(CURVE_JUBJUB, 8'h02), NoRelease, NoRelease,
             CLAIM_SLOT, CLAIM_OK);
    claim_op(0, NoClaim, NoClaim, Failed, Failed, CLAIM_OK, CLAIM_OK);
    claim_op(0, build(CURVE_PALLAS, 5), NoClaim, NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
    claim_op(0, NoClaim, job(CURVE_ED25519, 8'h20), Built, NoRelease, CLAIM_OK, CLAIM_SLOT);
    check_slot(0, 5, SLOT_READY, CURVE_PALLAS, 1'b0);
    claim_op(0, job(CURVE_PALLAS, 8'h21), job(CURVE_PALLAS, 8'h20), NoRelease, NoRelease, CLAIM_OK,
             CLAIM_OK);
    claim_op(0, NoClaim, NoClaim, Failed, Failed, CLAIM_OK, CLAIM_OK);
  endtask

  task automatic test_slot_limit();
    claim_op(1, build(CURVE_JUBJUB, 1), build(CURVE_JUBJUB, 2), NoRelease, NoRelease, CLAIM_OK,
             CLAIM_SLOT);
    claim_op(1, NoClaim, build(CURVE_JUBJUB, 7), Built, NoRelease, CLAIM_OK, CLAIM_SLOT);
    claim_op(1, job(CURVE_JUBJUB, 8'h02), job(CURVE_JUBJUB, 8'h06), NoRelease, NoRelease, CLAIM_OK,
             CLAIM_SLOT);
    claim_op(1, NoClaim, job(CURVE_JUBJUB, 8'h82), Failed, NoRelease, CLAIM_OK, CLAIM_SLOT);
    for (int slot = 2; slot < MAX_SLOTS; slot++)
      check_slot(1, slot, SLOT_EMPTY, CURVE_ED25519, 1'b0);
  endtask

  task automatic test_random_claims(input int unsigned cycles);
    claim_random = 1'b1;
    idle(cycles);
    claim_random = 1'b0;
    idle(2);
    claim_op(0, NoClaim, NoClaim, Failed, Failed, CLAIM_OK, CLAIM_OK);
    claim_op(1, NoClaim, NoClaim, Failed, Failed, CLAIM_OK, CLAIM_OK);
  endtask

  // A forced illegal encoding falls back to EMPTY with a fault
  task automatic test_illegal_state();
    int unsigned faults_before;
    claim_op(0, build(CURVE_JUBJUB, 6), NoClaim, NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
    claim_op(0, NoClaim, NoClaim, Built, NoRelease, CLAIM_OK, CLAIM_OK);
    faults_before = fault_seen[0];
    fault_allowed = 1'b1;
    @(negedge clk);
    m_slot[0][6] = '{state: slot_state_e'(2'd3), curve: CURVE_JUBJUB, owner: 1'b0};
    force u_dut.slot_q[6] = m_slot[0][6];
    @(negedge clk);
    release u_dut.slot_q[6];
    @(negedge clk);
    m_slot[0][6] = '0;
    idle(3);
    fault_allowed = 1'b0;
    if (fault_seen[0] == faults_before) fail("illegal slot state raised no fault");
    check_slot(0, 6, SLOT_EMPTY, CURVE_ED25519, 1'b0);

    // Curve code 3 in a READY slot
    claim_op(0, build(CURVE_PALLAS, 6), NoClaim, NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
    claim_op(0, NoClaim, NoClaim, Built, NoRelease, CLAIM_OK, CLAIM_OK);
    faults_before = fault_seen[0];
    fault_allowed = 1'b1;
    @(negedge clk);
    m_slot[0][6].curve = curve_e'(2'd3);
    force u_dut.slot_q[6] = m_slot[0][6];
    @(negedge clk);
    release u_dut.slot_q[6];
    // The masks clear at the edge that saw the illegal code
    m_mask[0][6] = '0;
    @(negedge clk);
    m_slot[0][6] = '0;
    idle(3);
    fault_allowed = 1'b0;
    if (fault_seen[0] == faults_before) fail("illegal slot curve raised no fault");
    check_slot(0, 6, SLOT_EMPTY, CURVE_ED25519, 1'b0);
    claim_op(0, job(CURVE_PALLAS, 8'h40), NoClaim, NoRelease, NoRelease, CLAIM_SLOT, CLAIM_OK);
  endtask

  task automatic test_reset_in_traffic();
    for (int round = 0; round < 12; round++) begin
      ram_random   = 1'b1;
      claim_random = 1'b1;
      batch_random = 1'b1;
      idle($urandom_range(3, 40));
      rst_raw_n <= 1'b0;
      idle($urandom_range(1, 4));
      rst_raw_n <= 1'b1;
      ram_random   = 1'b0;
      claim_random = 1'b0;
      batch_random = 1'b0;
      for (int inst = 0; inst < Insts; inst++) batch_drive[inst] = '0;
      @(posedge rst_n);

      // First cycle out of reset: context 0 owns the port
      begin
        bdl_ram_rsp_t result;
        fe_t          value;
        int unsigned  key;
        key = 32'(pool[0][round]);
        ram_op(0, 0, 1'b0, pool[0][round], '0, result);
        if (!result.valid || (m_row.exists(key) && result.rdata !== m_row[key][255:0])) begin
          fail("read in the first cycle after reset failed");
        end
        value = random_fe();
        ram_op(0, 1, 1'b1, pool[0][round], value, result);
        ram_op(0, 0, 1'b0, pool[0][round], '0, result);
        if (!result.valid || result.rdata !== value) fail("write after reset lost");
      end
      claim_op(0, build(CURVE_JUBJUB, 0), build(CURVE_JUBJUB, 0), NoRelease, NoRelease, CLAIM_OK,
               CLAIM_BUSY);
      claim_op(0, NoClaim, NoClaim, Failed, NoRelease, CLAIM_OK, CLAIM_OK);
    end
  endtask

  task automatic check_masks(input int inst, input int slot, input table_mask_t want);
    if (masks[inst][slot] !== want) begin
      fail($sformatf(
           "inst %0d slot %0d: masks %0h, expected %0h", inst, slot, masks[inst][slot], want));
    end
  endtask

  // Masks are stored with their parity at READY and cleared on every way out
  task automatic test_masks();
    logic [19:0] bits;
    for (int round = 0; round < 8; round++) begin
      bits = (round == 0) ? 20'hFFFFF : (round == 1) ? 20'h00001 : 20'($urandom);
      claim_op(0, build(CURVE_JUBJUB, 1), NoClaim, NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
      check_masks(0, 1, '0);
      claim_op(0, NoClaim, NoClaim, built_with(bits), NoRelease, CLAIM_OK, CLAIM_OK);
      check_slot(0, 1, SLOT_READY, CURVE_JUBJUB, 1'b0);
      check_masks(0, 1, mask_of(bits));
      for (int t = 0; t < 4; t++) begin
        if (masks[0][1].parity[t] !== ^bits[5*t+:5]) fail("stored mask parity wrong");
      end
      // Rebuilding by the other context clears them at the claim
      claim_op(0, NoClaim, build(CURVE_ED25519, 1), NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
      check_masks(0, 1, '0);
      if (round % 2 == 0) begin
        claim_op(0, NoClaim, NoClaim, NoRelease, Failed, CLAIM_OK, CLAIM_OK);
        check_slot(0, 1, SLOT_EMPTY, CURVE_ED25519, 1'b0);
      end else begin
        claim_op(0, NoClaim, NoClaim, NoRelease, built_with(~bits), CLAIM_OK, CLAIM_OK);
        check_masks(0, 1, mask_of(~bits));
        claim_op(0, build(CURVE_JUBJUB, 1), NoClaim, NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
        claim_op(0, NoClaim, NoClaim, Failed, NoRelease, CLAIM_OK, CLAIM_OK);
      end
      check_masks(0, 1, '0);
    end

    // Illegal state
    claim_op(0, build(CURVE_JUBJUB, 6), NoClaim, NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
    claim_op(0, NoClaim, NoClaim, built_with(20'h12345), NoRelease, CLAIM_OK, CLAIM_OK);
    check_masks(0, 6, mask_of(20'h12345));
    fault_allowed = 1'b1;
    @(negedge clk);
    m_slot[0][6] = '{state: slot_state_e'(2'd3), curve: CURVE_JUBJUB, owner: 1'b0};
    force u_dut.slot_q[6] = m_slot[0][6];
    @(negedge clk);
    release u_dut.slot_q[6];
    @(negedge clk);
    m_slot[0][6] = '0;
    idle(3);
    fault_allowed = 1'b0;
    check_masks(0, 6, '0);

    // Reset
    claim_op(1, build(CURVE_ED25519, 1), NoClaim, NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
    claim_op(1, NoClaim, NoClaim, built_with(20'hFEDCB), NoRelease, CLAIM_OK, CLAIM_OK);
    check_masks(1, 1, mask_of(20'hFEDCB));
    rst_raw_n <= 1'b0;
    idle(2);
    if (masks[1][1] !== '0) fail("masks survive reset");
    rst_raw_n <= 1'b1;
    @(posedge rst_n);
    idle(2);
  endtask

  // A drop empties a held slot at once, and the claim stays until release
  task automatic test_drop();
    claim_op(0, build(CURVE_ED25519, 4), build(CURVE_ED25519, 5), NoRelease, NoRelease, CLAIM_OK,
             CLAIM_OK);
    claim_op(0, NoClaim, NoClaim, built_with(20'h13579), built_with(20'h2468A), CLAIM_OK, CLAIM_OK);
    claim_op(0, job(CURVE_ED25519, 8'h30), NoClaim, NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
    // Same-cycle claim of the dropped slot is refused
    claim_drop_op(0, NoClaim, job(CURVE_ED25519, 8'h10), NoRelease, NoRelease, 8'h10, 8'h00,
                  CLAIM_OK, CLAIM_SLOT);
    check_slot(0, 4, SLOT_EMPTY, CURVE_ED25519, 1'b0);
    check_masks(0, 4, '0);
    check_slot(0, 5, SLOT_READY, CURVE_ED25519, 1'b1);
    check_masks(0, 5, mask_of(20'h2468A));
    claim_op(0, NoClaim, NoClaim, NoRelease, Failed, CLAIM_OK, CLAIM_OK);
    claim_op(0, NoClaim, build(CURVE_JUBJUB, 4), NoRelease, NoRelease, CLAIM_OK, CLAIM_BUSY);
    // Both contexts hold slot 5, and either may drop it
    claim_op(0, NoClaim, job(CURVE_ED25519, 8'h20), NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
    claim_drop_op(0, NoClaim, NoClaim, NoRelease, NoRelease, 8'h00, 8'h20, CLAIM_OK, CLAIM_OK);
    check_slot(0, 5, SLOT_EMPTY, CURVE_ED25519, 1'b0);
    claim_op(0, NoClaim, NoClaim, Failed, NoRelease, CLAIM_OK, CLAIM_OK);
    claim_op(0, NoClaim, build(CURVE_JUBJUB, 4), NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
    claim_op(0, build(CURVE_JUBJUB, 5), NoClaim, NoRelease, NoRelease, CLAIM_BUSY, CLAIM_OK);
    claim_op(0, NoClaim, NoClaim, NoRelease, built_with(20'h0F0F0), CLAIM_OK, CLAIM_OK);
    check_masks(0, 4, mask_of(20'h0F0F0));
    claim_op(0, build(CURVE_JUBJUB, 5), NoClaim, NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
    claim_op(0, NoClaim, NoClaim, Failed, NoRelease, CLAIM_OK, CLAIM_OK);
  endtask

  task automatic corrupt_and_read(input int inst, input int ctx, input row_t row);
    corrupt_bit_and_read(inst, ctx, row, $urandom_range(0, 259));
  endtask

  task automatic corrupt_bit_and_read(input int inst, input int ctx, input row_t row,
                                      input int unsigned flip);
    bdl_ram_rsp_t result;
    ram_op(inst, 1 - ctx, 1'b1, row, random_fe(), result);
    if (inst == 0) u_dut.u_ram.flip_bit(32'(row), flip);
    else u_dut_small.u_ram.flip_bit(32'(row), flip);
    m_row[RowKey*inst+32'(row)][flip] = ~m_row[RowKey*inst+32'(row)][flip];
    ram_op(inst, ctx, 1'b0, row, '0, result);
    if (!result.valid || !result.perr) fail("corrupted row read without a parity error");
  endtask

  // A parity error in a slot's rows empties that slot and no other
  task automatic test_parity_loss();
    int unsigned lost_before;
    for (int inst = 0; inst < Insts; inst++) begin
      int slots;
      slots = slots_of(inst);
      for (int slot = 0; slot < slots; slot++) begin
        for (int edge_row = 0; edge_row < 2; edge_row++) begin
          row_t row;
          row = row_t'(slot * SLOT_ROWS + (edge_row == 0 ? 0 : SLOT_ROWS - 1));
          for (int other = 0; other < slots; other++) begin
            claim_op(inst, build(CURVE_JUBJUB, other), NoClaim, NoRelease, NoRelease, CLAIM_OK,
                     CLAIM_OK);
            claim_op(inst, NoClaim, NoClaim, built_with(20'($urandom)), NoRelease, CLAIM_OK,
                     CLAIM_OK);
          end
          lost_before = slots_lost;
          corrupt_and_read(inst, $urandom_range(0, 1), row);
          if (slots_lost != lost_before + 1) fail("parity error did not lose one slot");
          for (int other = 0; other < slots; other++) begin
            check_slot(inst, other, (other == slot) ? SLOT_EMPTY : SLOT_READY, CURVE_JUBJUB, 1'b0);
          end
        end
      end
      // Scratch rows belong to no slot
      lost_before = slots_lost;
      corrupt_and_read(inst, 0, row_t'(slots * SLOT_ROWS));
      corrupt_and_read(inst, 1, row_t'(rows_of(inst) - 1));
      if (slots_lost != lost_before) fail("scratch parity error lost a slot");
      for (int other = 0; other < slots; other++) begin
        if (info[inst][other].state == SLOT_READY) begin
          claim_op(inst, build(CURVE_JUBJUB, other), NoClaim, NoRelease, NoRelease, CLAIM_OK,
                   CLAIM_OK);
          claim_op(inst, NoClaim, NoClaim, Failed, NoRelease, CLAIM_OK, CLAIM_OK);
        end
      end
    end

    // A slot lost while BUILDING stays with its builder
    claim_op(0, build(CURVE_ED25519, 2), NoClaim, NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
    corrupt_and_read(0, 0, row_t'(2 * SLOT_ROWS + 100));
    check_slot(0, 2, SLOT_EMPTY, CURVE_ED25519, 1'b0);
    claim_op(0, NoClaim, build(CURVE_ED25519, 2), NoRelease, NoRelease, CLAIM_OK, CLAIM_BUSY);
    claim_op(0, NoClaim, job(CURVE_ED25519, 8'h04), NoRelease, NoRelease, CLAIM_OK, CLAIM_SLOT);
    claim_op(0, NoClaim, NoClaim, Built, NoRelease, CLAIM_OK, CLAIM_OK);
    check_slot(0, 2, SLOT_EMPTY, CURVE_ED25519, 1'b0);
    check_masks(0, 2, '0);
    claim_op(0, NoClaim, build(CURVE_ED25519, 2), NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
    claim_op(0, NoClaim, NoClaim, NoRelease, Failed, CLAIM_OK, CLAIM_OK);

    // A held READY slot stays held after the loss
    claim_op(0, build(CURVE_ED25519, 3), NoClaim, NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
    claim_op(0, NoClaim, NoClaim, Built, NoRelease, CLAIM_OK, CLAIM_OK);
    claim_op(0, NoClaim, job(CURVE_ED25519, 8'h08), NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
    corrupt_and_read(0, 1, row_t'(3 * SLOT_ROWS + 7));
    check_slot(0, 3, SLOT_EMPTY, CURVE_ED25519, 1'b0);
    claim_op(0, build(CURVE_ED25519, 3), NoClaim, NoRelease, NoRelease, CLAIM_BUSY, CLAIM_OK);
    claim_op(0, NoClaim, NoClaim, NoRelease, Failed, CLAIM_OK, CLAIM_OK);
    claim_op(0, build(CURVE_ED25519, 3), NoClaim, NoRelease, NoRelease, CLAIM_OK, CLAIM_OK);
    claim_op(0, NoClaim, NoClaim, Failed, NoRelease, CLAIM_OK, CLAIM_OK);
  endtask


  // ==========================================================================
  // Batch area tests
  // ==========================================================================
  // A request set here reaches the unit after the next edge, and the grant
  // follows one edge later. Checks run just after an edge.
  task automatic step(input int unsigned cycles = 1);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic batch_set(input int inst, input logic [NUM_CTX-1:0] value);
    @(negedge clk);
    batch_drive[inst] = value;
    step();
  endtask

  task automatic check_grant(input int inst, input logic [NUM_CTX-1:0] want, input string what);
    if (batch_grant[inst] !== want) begin
      fail($sformatf("inst %0d %s: batch grant %b, expected %b", inst, what, batch_grant[inst],
                     want));
    end
  endtask

  // Grant, hold and release for one context, then a wait behind the owner
  task automatic test_batch_grant();
    for (int inst = 0; inst < Insts; inst++) begin
      batch_set(inst, 2'b01);
      check_grant(inst, 2'b00, "request cycle");
      step();
      check_grant(inst, 2'b01, "lone request");
      step(20);
      check_grant(inst, 2'b01, "held");
      batch_set(inst, 2'b00);
      check_grant(inst, 2'b01, "drop cycle");
      step();
      check_grant(inst, 2'b00, "after drop");

      batch_set(inst, 2'b10);
      step();
      check_grant(inst, 2'b10, "lone request");
      batch_set(inst, 2'b11);
      step(10);
      check_grant(inst, 2'b10, "owner kept while the other waits");
      batch_set(inst, 2'b01);
      check_grant(inst, 2'b10, "drop cycle");
      step();
      check_grant(inst, 2'b00, "freed");
      step();
      check_grant(inst, 2'b01, "waiting context");
      batch_set(inst, 2'b00);
      step(2);
      check_grant(inst, 2'b00, "all dropped");
    end
  endtask

  // An owner that asks again at once while the other waits loses the tie
  task automatic test_batch_alternate();
    for (int inst = 0; inst < Insts; inst++) begin
      int owner;
      batch_set(inst, 2'b01);
      step();
      check_grant(inst, 2'b01, "first owner");
      batch_set(inst, 2'b11);
      owner = 0;
      for (int round = 0; round < 8; round++) begin
        batch_set(inst, 2'(1 << (1 - owner)));
        batch_set(inst, 2'b11);
        check_grant(inst, 2'b00, "one free cycle");
        step();
        check_grant(inst, 2'(1 << (1 - owner)), "tie goes to the waiting context");
        owner = 1 - owner;
        step($urandom_range(0, 5));
      end

      // Both ask in the same cycle of a free area
      batch_set(inst, 2'b00);
      step();
      for (int round = 0; round < 4; round++) begin
        batch_set(inst, 2'b11);
        step();
        check_grant(inst, 2'(1 << (1 - owner)), "tie from free");
        owner = 1 - owner;
        batch_set(inst, 2'b00);
        step();
      end
    end
  endtask

  // Reset frees the area and gives the first tie to context 0 again
  task automatic test_batch_reset();
    for (int round = 0; round < 2; round++) begin
      batch_set(0, 2'b10);
      batch_set(1, 2'b11);
      step();
      check_grant(0, 2'b10, "owner before reset");
      if (round == 1) begin
        // Context 0 has the latest grant, so the next tie would go to 1
        batch_set(0, 2'b01);
        step(2);
        check_grant(0, 2'b01, "owner before reset");
      end
      batch_drive[0] = 2'b11;
      rst_raw_n <= 1'b0;
      step();
      check_grant(0, 2'b00, "reset");
      check_grant(1, 2'b00, "reset");
      step($urandom_range(0, 3));
      rst_raw_n <= 1'b1;
      @(posedge rst_n);
      step(2);
      check_grant(0, 2'b01, "first tie after reset");
      check_grant(1, 2'b01, "first tie after reset");
      batch_set(0, 2'b00);
      batch_set(1, 2'b00);
      step(2);
    end
  endtask

  // Every illegal owner code frees the area with a fault
  logic [2:0] forced_owner;

  task automatic test_batch_illegal();
    logic [2:0] codes[5] = '{3'b001, 3'b010, 3'b100, 3'b110, 3'b111};
    foreach (codes[index]) begin
      int unsigned faults_before;
      faults_before = fault_seen[0];
      fault_allowed = 1'b1;
      @(negedge clk);
      m_owner[0] = BatchBroken;
      forced_owner = codes[index];
      force u_dut.batch_owner_q = type(u_dut.batch_owner_q)'(forced_owner);
      @(negedge clk);
      release u_dut.batch_owner_q;
      m_owner[0] = BatchBroken;
      step(3);
      fault_allowed = 1'b0;
      if (fault_seen[0] == faults_before) begin
        fail($sformatf("illegal owner code %b raised no fault", codes[index]));
      end
      check_grant(0, 2'b00, "after an illegal code");
      batch_set(0, 2'(1 << (index % 2)));
      step();
      check_grant(0, 2'(1 << (index % 2)), "grant after an illegal code");
      batch_set(0, 2'b00);
      step();
    end
  endtask

  // A parity error in the batch rows reaches the reader and changes no slot
  task automatic test_batch_parity();
    for (int inst = 0; inst < Insts; inst++) begin
      int          slots;
      int unsigned lost_before;
      row_t        base;
      row_t        rows[$];
      slots = slots_of(inst);
      base  = batch_base_of(inst);
      for (int other = 0; other < slots; other++) begin
        claim_op(inst, build(CURVE_JUBJUB, other), NoClaim, NoRelease, NoRelease, CLAIM_OK,
                 CLAIM_OK);
        claim_op(inst, NoClaim, NoClaim, built_with(20'($urandom)), NoRelease, CLAIM_OK,
                 CLAIM_OK);
      end
      rows = '{base, base + row_t'(BATCH_SCALAR), base + row_t'(BATCH_ENTRY + 3 * 7 + 2),
               base + row_t'(BATCH_REC_ROWS * $urandom_range(1, BATCH_MAX - 2) +
                             $urandom_range(0, BATCH_REC_ROWS - 1)),
               row_t'(rows_of(inst) - 1)};
      if (inst == 0) begin
        rows.push_back(row_t'(4095));
        rows.push_back(row_t'(4096));
      end
      lost_before = slots_lost;
      foreach (rows[index]) begin
        int ctx;
        ctx = index % 2;
        // The context owns the area while it writes and reads, as a BATCH
        // job does
        batch_set(inst, 2'(1 << ctx));
        step();
        for (int part = 0; part < 2; part++) begin
          bdl_ram_rsp_t result;
          int unsigned  flip;
          flip = (part == 0) ? $urandom_range(0, 255) : $urandom_range(256, 259);
          ram_op(inst, ctx, 1'b1, rows[index], random_fe(), result);
          if (inst == 0) u_dut.u_ram.flip_bit(32'(rows[index]), flip);
          else u_dut_small.u_ram.flip_bit(32'(rows[index]), flip);
          m_row[RowKey*inst+32'(rows[index])][flip] = ~m_row[RowKey*inst+32'(rows[index])][flip];
          ram_op(inst, ctx, 1'b0, rows[index], '0, result);
          if (!result.valid || !result.perr) fail("batch row read without a parity error");
        end
        batch_set(inst, 2'b00);
        step();
      end
      if (slots_lost != lost_before) fail("batch row parity error lost a slot");
      for (int other = 0; other < slots; other++) begin
        check_slot(inst, other, SLOT_READY, CURVE_JUBJUB, 1'b0);
        claim_op(inst, build(CURVE_JUBJUB, other), NoClaim, NoRelease, NoRelease, CLAIM_OK,
                 CLAIM_OK);
        claim_op(inst, NoClaim, NoClaim, Failed, NoRelease, CLAIM_OK, CLAIM_OK);
      end
    end
  endtask

  task automatic test_batch_random(input int unsigned cycles);
    int unsigned ties_before;
    ties_before  = ties_seen;
    batch_random = 1'b1;
    ram_random   = 1'b1;
    idle(cycles);
    batch_random = 1'b0;
    ram_random   = 1'b0;
    for (int inst = 0; inst < Insts; inst++) batch_drive[inst] = '0;
    idle(4);
    if (ties_seen == ties_before) fail("random requests never met in a free area");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors        = 0;
    cycle         = 0;
    perr_seen     = 0;
    slots_lost    = 0;
    fault_allowed = 1'b0;
    ram_random    = 1'b0;
    claim_random  = 1'b0;
    batch_random  = 1'b0;
    grants_seen   = 0;
    ties_seen     = 0;
    for (int inst = 0; inst < Insts; inst++) begin
      fault_seen[inst]    = 0;
      batch_drive[inst]   = '0;
      batch_req[inst]     = '0;
      claim_pending[inst] = 1'b0;
      req[inst]           = '0;
      claim[inst]         = '0;
      release_req[inst]   = '0;
      drop[inst]          = '0;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        ram_pending[inst][ctx] = 1'b0;
        last_rsp[inst][ctx]    = '0;
      end
    end
    model_reset();
    // A falling edge at power-up, so that the asynchronous resets act at once
    rst_raw_n = 1'b1;
    #1 rst_raw_n = 1'b0;
    idle(3);
    rst_raw_n <= 1'b1;
    @(posedge rst_n);

    test_latency();
    test_port(2000);
    test_parity();
    test_power_up();
    test_port(1000);
    test_claims();
    test_slot_limit();
    test_random_claims(4000);
    test_illegal_state();
    test_masks();
    test_drop();
    test_parity_loss();
    test_reset_in_traffic();
    test_batch_grant();
    test_batch_alternate();
    test_batch_reset();
    test_batch_illegal();
    test_batch_parity();
    test_batch_random(4000);
    test_port(1000);
    test_random_claims(1000);

    idle(5);
    $display("%0d parity errors seen, %0d slots lost", perr_seen, slots_lost);
    $display("%0d batch grants, %0d of them ties", grants_seen, ties_seen);
    if (errors == 0) begin
      $display("PASS tb_comb");
      $finish;
    end else begin
      $display("FAIL tb_comb: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
