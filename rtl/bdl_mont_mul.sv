// ============================================================================
// bdl_mont_mul.sv : interleaved Montgomery multiplier, four products in flight
// ============================================================================

module bdl_mont_mul
  import bdl_pkg::*;
#(
    parameter bdl_cfg_t Cfg = bdl_pkg::BDL_CFG_DEFAULT
) (
    input  logic               clk_i,
    // The assertions' disable iff reads the reset as a plain signal.
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  bdl_mul_req_t       req_i,
    input  logic         [1:0] kill_i,
    output bdl_mul_rsp_t       rsp_o
);

  // --------------------------------------------------------------------------
  // Widths and constants
  // --------------------------------------------------------------------------
  localparam int unsigned Chunks = FE_W / WORD_W;
  localparam int unsigned TopW = 2;
  localparam int unsigned SumW = FE_W + TopW;
  localparam int unsigned ProdW = FE_W + WORD_W + 1;
  localparam int unsigned AccW = ProdW + 1;
  localparam int unsigned PpRows = WORD_W + 2;
  localparam int unsigned QuotRows = 2 * WORD_W;
  localparam int unsigned AccRows = 4;
  localparam int unsigned CurveW = $bits(curve_e);

  typedef logic [SumW-1:0] sum_t;
  typedef logic [Chunks-1:0] carries_t;
  typedef logic [ProdW-1:0] prod_t;
  typedef logic [AccW-1:0] acc_t;
  typedef logic [1:0] pass_t;
  typedef logic [WORD_W:0] chunk_sum_t;

  localparam pass_t LastPass = pass_t'(Chunks - 1);

  // One bit per modulus, [order][curve]. A select of a curve beyond
  // NUM_CURVES sets no bit, so every table below reads zero for it.
  typedef logic [NUM_ORDERS-1:0][NUM_CURVES-1:0] mod_hot_t;

  typedef fe_t [NUM_ORDERS-1:0][NUM_CURVES-1:0] modulus_table_t;
  typedef word_t [NUM_ORDERS-1:0][NUM_CURVES-1:0] ninv_table_t;
  typedef sum_t [NUM_ORDERS-1:0][NUM_CURVES-1:0] neg_modulus_table_t;

  function automatic mod_sel_t sel_of(input logic order, input logic [CurveW-1:0] curve);
    return {order, curve};
  endfunction

  function automatic mod_hot_t mod_hot_of(input mod_sel_t sel);
    mod_hot_t hot;
    for (int unsigned o = 0; o < NUM_ORDERS; o++) begin
      for (int unsigned c = 0; c < NUM_CURVES; c++) begin
        hot[o][c] = sel == sel_of(o[0], c[CurveW-1:0]);
      end
    end
    return hot;
  endfunction

  // Constant tables
  function automatic modulus_table_t modulus_table();
    modulus_table_t entries;
    for (int unsigned o = 0; o < NUM_ORDERS; o++) begin
      for (int unsigned c = 0; c < NUM_CURVES; c++) begin
        entries[o][c] = cfg_mod(Cfg, sel_of(o[0], c[CurveW-1:0])).modulus;
      end
    end
    return entries;
  endfunction

  function automatic ninv_table_t ninv_table();
    ninv_table_t entries;
    for (int unsigned o = 0; o < NUM_ORDERS; o++) begin
      for (int unsigned c = 0; c < NUM_CURVES; c++) begin
        entries[o][c] = cfg_mod(Cfg, sel_of(o[0], c[CurveW-1:0])).ninv;
      end
    end
    return entries;
  endfunction

  function automatic neg_modulus_table_t neg_modulus_table();
    neg_modulus_table_t entries;
    for (int unsigned o = 0; o < NUM_ORDERS; o++) begin
      for (int unsigned c = 0; c < NUM_CURVES; c++) begin
        entries[o][c] = sum_t'(0) - sum_t'(cfg_mod(Cfg, sel_of(o[0], c[CurveW-1:0])).modulus);
      end
    end
    return entries;
  endfunction

  localparam modulus_table_t Modulus = modulus_table();
  localparam ninv_table_t Ninv = ninv_table();
  localparam neg_modulus_table_t NegModulus = neg_modulus_table();

  // Table reads by the one-hot select, so only an AND-OR sits in the datapath
  function automatic fe_t modulus_of(input mod_hot_t hot);
    fe_t picked;
    picked = '0;
    for (int unsigned o = 0; o < NUM_ORDERS; o++) begin
      for (int unsigned c = 0; c < NUM_CURVES; c++) begin
        picked |= Modulus[o][c] & {FE_W{hot[o][c]}};
      end
    end
    return picked;
  endfunction

  function automatic word_t ninv_of(input mod_hot_t hot);
    word_t picked;
    picked = '0;
    for (int unsigned o = 0; o < NUM_ORDERS; o++) begin
      for (int unsigned c = 0; c < NUM_CURVES; c++) begin
        picked |= Ninv[o][c] & {WORD_W{hot[o][c]}};
      end
    end
    return picked;
  endfunction

  function automatic sum_t neg_modulus_of(input mod_hot_t hot);
    sum_t picked;
    picked = '0;
    for (int unsigned o = 0; o < NUM_ORDERS; o++) begin
      for (int unsigned c = 0; c < NUM_CURVES; c++) begin
        picked |= NegModulus[o][c] & {SumW{hot[o][c]}};
      end
    end
    return picked;
  endfunction

  // --------------------------------------------------------------------------
  // Stage registers
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic     valid;
    pass_t    pass;
    mod_hot_t mod_hot;
    mul_tag_t tag;
    fe_t      a;
    fe_t      b;
  } slot_t;

  // Loop entry: a new product or the running sum of the last pass
  typedef struct packed {
    slot_t    slot;
    sum_t     chunks;
    carries_t carries;
  } entry_t;

  // Stage 1: S + a*b_i in carry-save form
  typedef struct packed {
    slot_t slot;
    word_t ninv;
    prod_t sum_row;
    prod_t carry_row;
  } partial_t;

  // Stage 2: quotient word in carry-save form
  typedef struct packed {
    slot_t slot;
    prod_t sum_row;
    prod_t carry_row;
    word_t quot_sum;
    word_t quot_carry;
  } quotient_t;

  // Stage 3: S + a*b_i + q*M compressed to four rows
  typedef struct packed {
    slot_t                        slot;
    logic [AccRows-1:0][AccW-1:0] acc_rows;
  } reduced_t;

  // Stage 4: 64-bit chunk sums and boundary carries of S and of S - M
  typedef struct packed {
    slot_t    slot;
    sum_t     chunks;
    carries_t carries;
    sum_t     diff_chunks;
    carries_t diff_carries;
  } settled_t;

  slot_t operand_d, operand_q;
  partial_t partial_d, partial_q;
  quotient_t quotient_d, quotient_q;
  reduced_t reduced_d, reduced_q;
  settled_t settled_d, settled_q;
  bdl_mul_rsp_t rsp_d, rsp_q;

  function automatic logic live(input logic valid, input logic ctx, input logic [1:0] kill);
    return valid && !kill[ctx];
  endfunction

  // --------------------------------------------------------------------------
  // Operand register
  // --------------------------------------------------------------------------
  // The select is decoded before the register, beside the kill gate, so the
  // loop stages read their tables through an AND-OR of register bits.
  always_comb begin
    operand_d = '0;
    if (req_i.valid && !kill_i[req_i.tag.ctx]) begin
      operand_d.valid   = 1'b1;
      operand_d.mod_hot = mod_hot_of(req_i.mod_sel);
      operand_d.tag     = req_i.tag;
      operand_d.a       = req_i.a;
      operand_d.b       = req_i.b;
    end
  end

  // --------------------------------------------------------------------------
  // Loop entry
  // --------------------------------------------------------------------------
  entry_t entry;
  logic   feedback;

  assign feedback = settled_q.slot.valid && (settled_q.slot.pass != LastPass);

  // The slot rule keeps a new product and a returning one apart. Operands
  // are ORed rather than selected, to keep the select off the partial-product
  // path, because a finished product leaves a and b zero.
  always_comb begin
    entry        = '0;
    entry.slot.a = operand_q.a | settled_q.slot.a;
    entry.slot.b = operand_q.b | settled_q.slot.b;
    if (operand_q.valid) begin
      entry.slot.valid   = 1'b1;
      entry.slot.mod_hot = operand_q.mod_hot;
      entry.slot.tag     = operand_q.tag;
    end else if (feedback) begin
      entry.slot.valid   = 1'b1;
      entry.slot.pass    = settled_q.slot.pass + pass_t'(1);
      entry.slot.mod_hot = settled_q.slot.mod_hot;
      entry.slot.tag     = settled_q.slot.tag;
      entry.chunks       = settled_q.chunks;
      entry.carries      = settled_q.carries;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: S + a*b_i
  // --------------------------------------------------------------------------
  logic [PpRows-1:0][ProdW-1:0] product_rows;
  logic [       1:0][ProdW-1:0] product_out;

  always_comb begin
    product_rows[0] = prod_t'(entry.chunks);
    product_rows[1] = '0;
    for (int unsigned k = 0; k < Chunks; k++) begin
      product_rows[1][(k+1)*WORD_W] = entry.carries[k];
    end
    for (int unsigned j = 0; j < WORD_W; j++) begin
      product_rows[2+j] = (prod_t'(entry.slot.a) & {ProdW{entry.slot.b[j]}}) << j;
    end
  end

  bdl_csa_tree #(
      .Rows   (PpRows),
      .OutRows(2),
      .Width  (ProdW)
  ) u_product_tree (
      .rows_i(product_rows),
      .rows_o(product_out)
  );

  always_comb begin
    partial_d = '0;
    if (live(entry.slot.valid, entry.slot.tag.ctx, kill_i)) begin
      partial_d.slot   = entry.slot;
      partial_d.slot.b = entry.slot.b >> WORD_W;
      if (entry.slot.pass == LastPass) begin
        partial_d.slot.a = '0;
      end
      partial_d.ninv      = ninv_of(entry.slot.mod_hot);
      partial_d.sum_row   = product_out[0];
      partial_d.carry_row = product_out[1];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: q = (S + a*b_i) * ninv mod 2^64
  // --------------------------------------------------------------------------
  // The low word enters in carry-save form and q leaves in it, so this stage
  // holds no carry-propagate adder at all.
  logic [QuotRows-1:0][WORD_W-1:0] quot_rows;
  logic [         1:0][WORD_W-1:0] quot_out;

  always_comb begin
    for (int unsigned j = 0; j < WORD_W; j++) begin
      quot_rows[2*j]   = (partial_q.sum_row[WORD_W-1:0] << j) & {WORD_W{partial_q.ninv[j]}};
      quot_rows[2*j+1] = (partial_q.carry_row[WORD_W-1:0] << j) & {WORD_W{partial_q.ninv[j]}};
    end
  end

  bdl_csa_tree #(
      .Rows   (QuotRows),
      .OutRows(2),
      .Width  (WORD_W)
  ) u_quot_tree (
      .rows_i(quot_rows),
      .rows_o(quot_out)
  );

  always_comb begin
    quotient_d = '0;
    if (live(partial_q.slot.valid, partial_q.slot.tag.ctx, kill_i)) begin
      quotient_d.slot       = partial_q.slot;
      quotient_d.sum_row    = partial_q.sum_row;
      quotient_d.carry_row  = partial_q.carry_row;
      quotient_d.quot_sum   = quot_out[0];
      quotient_d.quot_carry = quot_out[1];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: S + a*b_i + q*M down to four rows
  // --------------------------------------------------------------------------
  logic  [ PpRows-1:0][AccW-1:0] reduce_rows;
  logic  [AccRows-1:0][AccW-1:0] reduce_out;
  word_t                         quot;
  fe_t                           modulus;

  assign quot    = quotient_q.quot_sum + quotient_q.quot_carry;
  assign modulus = modulus_of(quotient_q.slot.mod_hot);

  always_comb begin
    reduce_rows[0] = acc_t'(quotient_q.sum_row);
    reduce_rows[1] = acc_t'(quotient_q.carry_row);
    for (int unsigned j = 0; j < WORD_W; j++) begin
      reduce_rows[2+j] = (acc_t'(modulus) & {AccW{quot[j]}}) << j;
    end
  end

  bdl_csa_tree #(
      .Rows   (PpRows),
      .OutRows(AccRows),
      .Width  (AccW)
  ) u_reduce_tree (
      .rows_i(reduce_rows),
      .rows_o(reduce_out)
  );

  always_comb begin
    reduced_d = '0;
    if (live(quotient_q.slot.valid, quotient_q.slot.tag.ctx, kill_i)) begin
      reduced_d.slot     = quotient_q.slot;
      reduced_d.acc_rows = reduce_out;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: shift by 64, chunk sums of S, and of S - M on the last pass
  // --------------------------------------------------------------------------
  logic     [1:0][AccW-1:0] settle_out;
  logic                     last_pass;
  logic                     low_carry;
  sum_t                     shifted_sum;
  sum_t                     shifted_carry;
  sum_t                     chunks;
  carries_t                 carries;
  sum_t                     neg_modulus;
  sum_t                     diff_sum;
  sum_t                     diff_carry;
  sum_t                     diff_chunks;
  carries_t                 diff_carries;

  bdl_csa_tree #(
      .Rows   (AccRows),
      .OutRows(2),
      .Width  (AccW)
  ) u_settle_tree (
      .rows_i(reduced_q.acc_rows),
      .rows_o(settle_out)
  );

  // The low words of the two rows add up to 0 or 2^64. The carry into bit 64
  // is therefore set exactly when the low word of the first row is nonzero.
  assign low_carry     = |settle_out[0][WORD_W-1:0];
  assign shifted_sum   = settle_out[0][AccW-1:WORD_W];
  assign shifted_carry = settle_out[1][AccW-1:WORD_W];
  assign last_pass     = reduced_q.slot.pass == LastPass;

  always_comb begin
    for (int unsigned k = 0; k < Chunks; k++) begin
      {carries[k], chunks[k*WORD_W+:WORD_W]} =
          chunk_sum_t'(shifted_sum[k*WORD_W+:WORD_W])
          + chunk_sum_t'(shifted_carry[k*WORD_W+:WORD_W])
          + ((k == 0) ? chunk_sum_t'(low_carry) : chunk_sum_t'(0));
    end
    chunks[SumW-1-:TopW] = shifted_sum[SumW-1-:TopW] + shifted_carry[SumW-1-:TopW];
  end

  // S - M is taken mod 2^258, where bit 257 is its sign.
  assign neg_modulus = neg_modulus_of(reduced_q.slot.mod_hot);

  always_comb begin
    diff_sum   = '0;
    diff_carry = '0;
    if (last_pass) begin
      diff_sum = shifted_sum ^ shifted_carry ^ neg_modulus;
      diff_carry = (shifted_sum & shifted_carry)
                 | (shifted_sum & neg_modulus)
                 | (shifted_carry & neg_modulus);
      diff_carry = {diff_carry[SumW-2:0], low_carry};
    end
    for (int unsigned k = 0; k < Chunks; k++) begin
      {diff_carries[k], diff_chunks[k*WORD_W+:WORD_W]} =
          chunk_sum_t'(diff_sum[k*WORD_W+:WORD_W]) + chunk_sum_t'(diff_carry[k*WORD_W+:WORD_W]);
    end
    diff_chunks[SumW-1-:TopW] = diff_sum[SumW-1-:TopW] + diff_carry[SumW-1-:TopW];
  end

  always_comb begin
    settled_d = '0;
    if (live(reduced_q.slot.valid, reduced_q.slot.tag.ctx, kill_i)) begin
      settled_d.slot    = reduced_q.slot;
      settled_d.chunks  = chunks;
      settled_d.carries = carries;
      if (last_pass) begin
        settled_d.diff_chunks  = diff_chunks;
        settled_d.diff_carries = diff_carries;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Carry resolution and final subtraction
  // --------------------------------------------------------------------------
  // Stage 4 of the last pass has already formed the chunk sums of S and of
  // S - M. Only the carries between chunks and the choice of result are left
  // for the response register, which keeps the latency at L_MUL.
  sum_t total;
  sum_t diff;
  fe_t  result;
  logic finish;

  bdl_mont_resolve #(
      .ChunkW(WORD_W),
      .Chunks(Chunks),
      .TopW  (TopW)
  ) u_resolve_total (
      .chunks_i (settled_q.chunks),
      .carries_i(settled_q.carries),
      .sum_o    (total)
  );

  bdl_mont_resolve #(
      .ChunkW(WORD_W),
      .Chunks(Chunks),
      .TopW  (TopW)
  ) u_resolve_diff (
      .chunks_i (settled_q.diff_chunks),
      .carries_i(settled_q.diff_carries),
      .sum_o    (diff)
  );

  assign finish = live(
      settled_q.slot.valid, settled_q.slot.tag.ctx, kill_i
  ) && (settled_q.slot.pass == LastPass);
  assign result = diff[SumW-1] ? total[FE_W-1:0] : diff[FE_W-1:0];

  always_comb begin
    rsp_d = '0;
    if (finish) begin
      rsp_d.valid = 1'b1;
      rsp_d.res   = result;
      rsp_d.tag   = settled_q.slot.tag;
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  // Data registers are reset and loaded with zero when their slot is empty,
  // so no operand or partial result stays behind in an idle stage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_q  <= '0;
      partial_q  <= '0;
      quotient_q <= '0;
      reduced_q  <= '0;
      settled_q  <= '0;
      rsp_q      <= '0;
    end else begin
      operand_q  <= operand_d;
      partial_q  <= partial_d;
      quotient_q <= quotient_d;
      reduced_q  <= reduced_d;
      settled_q  <= settled_d;
      rsp_q      <= rsp_d;
    end
  end

  assign rsp_o = rsp_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int unsigned SlotCycles = MUL_SLOT - 4;

  typedef struct packed {
    logic     valid;
    mul_tag_t tag;
  } shadow_t;

  shadow_t  [SlotCycles-1:0] issued_q;
  shadow_t  [     L_MUL-1:0] shadow_q;
  logic                      taken;
  logic                      slot_busy;
  mod_hot_t                  req_mod_hot;
  fe_t                       req_modulus;
  fe_t                       settled_modulus;
  logic                      operand_one_hot;
  logic                      settled_one_hot;

  assign taken           = req_i.valid && !kill_i[req_i.tag.ctx];
  assign req_mod_hot     = mod_hot_of(req_i.mod_sel);
  assign req_modulus     = modulus_of(req_mod_hot);
  assign settled_modulus = modulus_of(settled_q.slot.mod_hot);
  assign operand_one_hot = $onehot(operand_q.mod_hot);
  assign settled_one_hot = $onehot(settled_q.slot.mod_hot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      shadow_q <= '0;
    end else begin
      issued_q[0] <= '{valid: taken, tag: req_i.tag};
      shadow_q[0] <= '{valid: taken, tag: req_i.tag};
      for (int unsigned i = 1; i < SlotCycles; i++) begin
        issued_q[i]       <= issued_q[i-1];
        issued_q[i].valid <= issued_q[i-1].valid && !kill_i[issued_q[i-1].tag.ctx];
      end
      for (int unsigned i = 1; i < L_MUL; i++) begin
        shadow_q[i]       <= shadow_q[i-1];
        shadow_q[i].valid <= shadow_q[i-1].valid && !kill_i[shadow_q[i-1].tag.ctx];
      end
    end
  end

  // Products taken 4, 8 or 12 cycles ago and not killed since
  always_comb begin
    slot_busy = 1'b0;
    for (int unsigned i = 3; i < SlotCycles; i += 4) begin
      slot_busy |= issued_q[i].valid && !kill_i[issued_q[i].tag.ctx];
    end
  end

  a_slot_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.valid |-> !slot_busy)
  else $error("request in a busy loop slot");

  a_mod_sel_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.valid |-> (req_mod_hot != '0))
  else $error("request with an unused modulus select");

  a_b_below_modulus :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.valid |-> (req_i.b < req_modulus))
  else $error("operand b not below the modulus");

  a_entry_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(operand_q.valid && feedback))
  else $error("new and returning product meet at the loop entry");

  a_finished_operands_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (settled_q.slot.valid && (settled_q.slot.pass == LastPass))
    |-> (settled_q.slot.a == '0) && (settled_q.slot.b == '0))
  else $error("finished product left operands in the loop");

  a_rsp_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_o.valid == shadow_q[L_MUL-1].valid)
  else $error("response not exactly L_MUL cycles after its request");

  a_rsp_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_o.valid |-> (rsp_o.tag == shadow_q[L_MUL-1].tag))
  else $error("response tag differs from its request");

  a_rsp_idle_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rsp_o.valid |-> (rsp_o == '0))
  else $error("response data while not valid");

  a_stages_idle_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (operand_q.valid || (operand_q == '0))
    && (partial_q.slot.valid || (partial_q == '0))
    && (quotient_q.slot.valid || (quotient_q == '0))
    && (reduced_q.slot.valid || (reduced_q == '0))
    && (settled_q.slot.valid || (settled_q == '0)))
  else $error("idle stage register holds data");

  a_one_modulus :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!operand_q.valid || operand_one_hot) && (!settled_q.slot.valid || settled_one_hot))
  else $error("product in flight without exactly one modulus");

  a_sum_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    finish |-> (total < (sum_t'(settled_modulus) << 1))
               && (diff[SumW-1] == diff[SumW-2]))
  else $error("sum before subtraction not below 2M");

  a_known_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_i.valid, kill_i, rsp_o.valid}
  ))
  else $error("unknown control signal");

  a_known_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.valid |-> !$isunknown(
      {req_i.mod_sel, req_i.tag}
  ))
  else $error("unknown request fields");
`endif

endmodule
