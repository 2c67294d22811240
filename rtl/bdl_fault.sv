// ============================================================================
// bdl_fault.sv : sticky fault causes and alarm
// ============================================================================

module bdl_fault
  import bdl_pkg::*;
#(
    parameter int unsigned Causes = FAULT_W
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [Causes-1:0] fault_i,
    input  logic              clear_i,
    output logic              alarm_o,
    output logic [Causes-1:0] cause_o
);

  logic [Causes-1:0] cause_q;
  logic              alarm_q;

  // A fault in the clear cycle survives the clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q <= '0;
      alarm_q <= 1'b0;
    end else begin
      cause_q <= (clear_i ? '0 : cause_q) | fault_i;
      alarm_q <= (clear_i ? 1'b0 : alarm_q) | (|fault_i);
    end
  end

  assign alarm_o = alarm_q;
  assign cause_o = cause_q;

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // Lint takes the reset in disable iff for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  a_alarm_matches_causes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alarm_q == (|cause_q));

  for (genvar cause = 0; cause < Causes; cause++) begin : g_assert_cause
    a_fault_sets_cause :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      fault_i[cause] |=> cause_q[cause] && alarm_q
    );
  end

  a_no_spurious_alarm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !alarm_q && fault_i == '0 |=> !alarm_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
