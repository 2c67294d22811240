// ============================================================================
// bdl_glue.sv : hand-off check, entropy arbiter and fault causes
// ============================================================================

module bdl_glue
  import bdl_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic      [NUM_CTX-1:0] desc_valid_i,
    input  bdl_desc_t [NUM_CTX-1:0] desc_i,
    input  logic      [NUM_CTX-1:0] desc_ready_i,
    input  logic                    entropy_valid_i,
    input  logic      [NUM_CTX-1:0] entropy_ready_i,
    output logic      [NUM_CTX-1:0] entropy_valid_o,
    output logic                    entropy_ready_o,
    input  logic      [NUM_CTX-1:0] ctx_fault_i,
    input  logic      [NUM_CTX-1:0] mask_fault_i,
    input  logic                    comb_fault_i,
    input  logic      [NUM_CTX-1:0] ring_fault_i,
    input  logic                    axi_fault_i,
    input  logic                    csr_fault_i,
    output logic      [FAULT_W-1:0] fault_o
);

  // The clock and reset serve only the assertions. The unit holds no register.

  // --------------------------------------------------------------------------
  // Descriptor hand-off check
  // --------------------------------------------------------------------------
  // A descriptor that reaches a context with a mode, curve or base count that
  // the ring must have refused means the ring state is corrupt.
  logic handoff_fault;

  always_comb begin
    handoff_fault = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (desc_valid_i[c] && desc_ready_i[c]) begin
        handoff_fault |= !job_shape_ok(desc_i[c].mode, desc_i[c].num_bases) ||
            !curve_mode_ok(desc_i[c].mode, desc_i[c].curve);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Fault causes
  // --------------------------------------------------------------------------
  always_comb begin
    fault_o              = '0;
    fault_o[FAULT_CTX0]  = ctx_fault_i[0];
    fault_o[FAULT_CTX1]  = ctx_fault_i[1];
    fault_o[FAULT_COMB]  = comb_fault_i;
    fault_o[FAULT_OTHER] = handoff_fault;
    fault_o[FAULT_RING0] = ring_fault_i[0];
    fault_o[FAULT_RING1] = ring_fault_i[1];
    fault_o[FAULT_AXI]   = axi_fault_i;
    fault_o[FAULT_CSR]   = csr_fault_i;
    fault_o[FAULT_MASK]  = |mask_fault_i;
  end

  // --------------------------------------------------------------------------
  // Entropy arbiter
  // --------------------------------------------------------------------------
  // Fixed priority is enough because a context asks only in its operand
  // fetch, for a bounded number of words.
  assign entropy_valid_o[0] = entropy_valid_i & entropy_ready_i[0];
  assign entropy_valid_o[1] = entropy_valid_i & entropy_ready_i[1] & ~entropy_ready_i[0];
  assign entropy_ready_o    = |entropy_ready_i;

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // Lint takes the reset in disable iff for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  a_entropy_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(entropy_valid_o[0] && entropy_valid_o[1]));

  a_entropy_granted_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    entropy_valid_i && entropy_ready_o |-> (entropy_valid_o != '0));

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_assert_ctx
    a_entropy_grant_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entropy_valid_o[c] |-> entropy_valid_i && entropy_ready_i[c]);
  end

  a_handoff_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fault_o[FAULT_OTHER] |-> (desc_valid_i & desc_ready_i) != '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
