// ============================================================================
// bdl_slot_iso.sv : slot isolation miter of the slot scheduler
// ============================================================================

// Two schedulers see the same context-0 words and different context-1 words.
// Context 0 must issue in exactly the same cycles in both.
module bdl_slot_iso
  import bdl_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input bdl_sb_req_t       sb_own_i,
    input bdl_sb_req_t       sb_left_i,
    input bdl_sb_req_t       sb_right_i,
    input logic              flush_own_i,
    input logic        [1:0] flush_other_i,
    input logic              eb_busy_own_i,
    input logic        [1:0] eb_busy_other_i,
    input logic              ram_busy_own_i,
    input logic        [1:0] ram_busy_other_i
);

  // Operands only carry the context tag that the engines would give them
  bdl_mul_req_t [1:0] operands;

  assign operands[0] = '{valid: 1'b0, mod_sel: '0, a: '0, b: '0, tag: '{ctx: 1'b0, dst: '0}};
  assign operands[1] = '{valid: 1'b0, mod_sel: '0, a: '0, b: '0, tag: '{ctx: 1'b1, dst: '0}};

  logic   [1:0] issue_left;
  logic   [1:0] issue_right;
  phase_t       phase_left;
  phase_t       phase_right;

  bdl_slot_sched u_left (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .phase_o   (phase_left),
      .flush_i   ({flush_other_i[0], flush_own_i}),
      .sb_i      ({sb_left_i, sb_own_i}),
      .eb_busy_i ({eb_busy_other_i[0], eb_busy_own_i}),
      .ram_busy_i({ram_busy_other_i[0], ram_busy_own_i}),
      .issue_o   (issue_left),
      .ctx_mul_i (operands),
      .mul_req_o (),
      .mul_rsp_i ('0),
      .ctx_rsp_o ()
  );

  bdl_slot_sched u_right (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .phase_o   (phase_right),
      .flush_i   ({flush_other_i[1], flush_own_i}),
      .sb_i      ({sb_right_i, sb_own_i}),
      .eb_busy_i ({eb_busy_other_i[1], eb_busy_own_i}),
      .ram_busy_i({ram_busy_other_i[1], ram_busy_own_i}),
      .issue_o   (issue_right),
      .ctx_mul_i (operands),
      .mul_req_o (),
      .mul_rsp_i ('0),
      .ctx_rsp_o ()
  );

`ifdef FORMAL
  // Start from reset
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end
`endif

  // Isolation
  logic same_state;

  // Context 0 keeps the same hazard counters and loop-slot history in both
  // schedulers, which makes the isolation inductive.
  assign same_state = (u_left.hold_q[0] == u_right.hold_q[0]) &&
      (u_left.hist_q[0] == u_right.hist_q[0]);

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (issue_left[0] == issue_right[0]);
      assert (phase_left == phase_right);
      assert (same_state);
    end
  end

`ifndef FORMAL
  isolation_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_left[0] == issue_right[0]);
  same_state_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) same_state);
`endif

endmodule
