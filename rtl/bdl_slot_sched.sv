// ============================================================================
// bdl_slot_sched.sv : multiplier slot pattern and context scoreboards
// ============================================================================

module bdl_slot_sched
  import bdl_pkg::*;
#(
    parameter type mul_req_t = bdl_pkg::bdl_mul_req_t,
    parameter type mul_rsp_t = bdl_pkg::bdl_mul_rsp_t
) (
    input  logic                      clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output phase_t                    phase_o,
    input  logic        [NUM_CTX-1:0] flush_i,
    input  bdl_sb_req_t [NUM_CTX-1:0] sb_i,
    input  logic        [NUM_CTX-1:0] eb_busy_i,
    input  logic        [NUM_CTX-1:0] ram_busy_i,
    output logic        [NUM_CTX-1:0] issue_o,
    input  mul_req_t    [NUM_CTX-1:0] ctx_mul_i,
    output mul_req_t    [NUM_CTX-1:0] mul_req_o,
    input  mul_rsp_t    [NUM_CTX-1:0] mul_rsp_i,
    output mul_rsp_t    [NUM_CTX-1:0] ctx_rsp_o
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned NumMul = NUM_CTX;
  localparam int unsigned CountW = $clog2(L_MUL);
  localparam int unsigned HistW = MUL_SLOT - FRAME_LEN;
  localparam int unsigned LoopSlots = MUL_SLOT / FRAME_LEN;
  localparam int unsigned ResIdxW = $clog2(SB_RES);
  localparam logic [CountW-1:0] MulHold = CountW'(L_MUL - 1);
  localparam logic [CountW-1:0] AluHold = CountW'(L_ALU - 1);

  // --------------------------------------------------------------------------
  // Frame counter
  // --------------------------------------------------------------------------
  phase_t phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + phase_t'(1);
    end
  end

  assign phase_o = phase_q;

  // --------------------------------------------------------------------------
  // Scoreboards and loop-slot history
  // --------------------------------------------------------------------------
  // Each resource counts down the cycles until a new word may touch it. The
  // history holds one bit per cycle for the last 12 cycles. Cycles t-4, t-8
  // and t-12 fall in the same phase and therefore on the same multiplier.
  logic [NUM_CTX-1:0][SB_RES-1:0][CountW-1:0] hold_q;
  logic [NUM_CTX-1:0][HistW-1:0] hist_q;
  logic [NUM_CTX-1:0][SB_RES-1:0] pending;
  logic [NUM_CTX-1:0][SB_RES-1:0] touched;
  logic [NUM_CTX-1:0][SB_RES-1:0] mul_wr;
  logic [NUM_CTX-1:0] slot_busy;
  logic [NUM_CTX-1:0] mul_issue;

  for (genvar k = 0; k < NUM_CTX; k++) begin : gen_ctx
    always_comb begin
      for (int unsigned r = 0; r < SB_RES; r++) begin
        pending[k][r] = (hold_q[k][r] != '0);
        mul_wr[k][r]  = sb_i[k].mul_en && (sb_i[k].mul_dst == ResIdxW'(r));
      end
      touched[k] = sb_i[k].rd | sb_i[k].alu_wr | mul_wr[k];
    end

    always_comb begin
      slot_busy[k] = 1'b0;
      for (int unsigned j = 1; j < LoopSlots; j++) begin
        slot_busy[k] |= hist_q[k][j*FRAME_LEN-1];
      end
    end

    // Issue rule
    assign issue_o[k] = sb_i[k].valid
        && !(|(touched[k] & pending[k]))
        && !(sb_i[k].eb_rd && eb_busy_i[k])
        && !(sb_i[k].ram && ram_busy_i[k])
        && !(sb_i[k].mul_en && slot_busy[k]);

    assign mul_issue[k] = issue_o[k] && sb_i[k].mul_en;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q[k] <= '0;
        hist_q[k] <= '0;
      end else if (flush_i[k]) begin
        hold_q[k] <= '0;
        hist_q[k] <= '0;
      end else begin
        for (int unsigned r = 0; r < SB_RES; r++) begin
          if (issue_o[k] && mul_wr[k][r]) begin
            hold_q[k][r] <= MulHold;
          end else if (issue_o[k] && sb_i[k].alu_wr[r]) begin
            hold_q[k][r] <= AluHold;
          end else if (pending[k][r]) begin
            hold_q[k][r] <= hold_q[k][r] - CountW'(1);
          end
        end
        hist_q[k] <= {hist_q[k][HistW-2:0], mul_issue[k]};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Operand and response routing
  // --------------------------------------------------------------------------
  // Multiplier m serves context m ^ phase[0]. Unused request and response
  // wires are held at zero so no operand sits on them.
  logic [NumMul-1:0] owner;
  logic [NUM_CTX-1:0][NumMul-1:0] rsp_hit;

  for (genvar m = 0; m < NumMul; m++) begin : gen_mul
    assign owner[m] = slot_owner(1'(m), phase_q);

    always_comb begin
      mul_req_o[m] = '0;
      if (mul_issue[owner[m]]) begin
        mul_req_o[m] = ctx_mul_i[owner[m]];
        mul_req_o[m].valid = 1'b1;
      end
    end
  end

  for (genvar k = 0; k < NUM_CTX; k++) begin : gen_rsp
    always_comb begin
      ctx_rsp_o[k] = '0;
      for (int unsigned m = 0; m < NumMul; m++) begin
        rsp_hit[k][m] = mul_rsp_i[m].valid && (mul_rsp_i[m].tag.ctx == 1'(k));
        ctx_rsp_o[k] |= rsp_hit[k][m] ? mul_rsp_i[m] : '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar k = 0; k < NUM_CTX; k++) begin : gen_ctx_sva
    a_one_rsp :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rsp_hit[k]))
    else $error("two multiplier responses for context %0d in one cycle", k);

    a_loop_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i[k])
        mul_issue[k] |-> ##FRAME_LEN !mul_issue[k] ##FRAME_LEN !mul_issue[k]
        ##FRAME_LEN !mul_issue[k])
    else $error("context %0d multiply issued into an occupied loop slot", k);

    a_eb_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue_o[k] && sb_i[k].eb_rd |-> !eb_busy_i[k])
    else $error("context %0d read the entry buffer while it loads", k);

    a_ram_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue_o[k] && sb_i[k].ram |-> !ram_busy_i[k])
    else $error("context %0d memory op issued while the unit is busy", k);

    for (genvar r = 0; r < SB_RES; r++) begin : gen_res_sva
      a_mul_hazard :
      assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i[k])
          issue_o[k] && mul_wr[k][r] |=> (!(issue_o[k] && touched[k][r])) [* (L_MUL - 1)])
      else $error("context %0d touched resource %0d before its product landed", k, r);

      a_alu_hazard :
      assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i[k])
          issue_o[k] && sb_i[k].alu_wr[r] |=> !(issue_o[k] && touched[k][r]))
      else $error("context %0d touched resource %0d before its ALU result landed", k, r);
    end
  end

  for (genvar m = 0; m < NumMul; m++) begin : gen_mul_sva
    a_slot_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mul_req_o[m].valid |-> (mul_req_o[m].tag.ctx == slot_owner(
        1'(m), phase_q
    )))
    else $error("multiplier %0d took a product outside its owner's slot", m);
  end

  // Guarded by the past reset, because disable iff reads the current reset
  // and would start an attempt in the cycle the reset is released
  a_phase_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> (phase_q == $past(
      phase_q
  ) + phase_t'(1)))
  else $error("frame counter skipped");
`endif

endmodule
