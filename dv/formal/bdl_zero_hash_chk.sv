// ============================================================================
// bdl_zero_hash_chk.sv : cleared hash unit holds only zeros
// ============================================================================

// From the cycle after a clear until the next start, the block buffers with
// the prefix copy, the chaining value, the working vector, the message words,
// the byte counts and the digest output are zero, and the unit neither works
// nor offers a digest. Its control state is idle, or halted after an illegal
// count, which a claim past the free space can cause and which wipes the unit.
module bdl_zero_hash_chk (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       clear_i,
    input logic       start_i,
    input logic [3:0] state_i,
    input logic       work_i,
    input logic       done_i,
    input logic       buffer_zero_i,
    input logic       chain_zero_i,
    input logic       vector_zero_i,
    input logic       count_zero_i,
    input logic       digest_zero_i
);

  // State codes of bdl_hash
  localparam logic [3:0] StateIdle = 4'b0000;
  localparam logic [3:0] StateHalt = 4'b1100;

  logic clean_q;
  logic all_zero;
  logic stopped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_q <= 1'b1;
    end else if (start_i) begin
      clean_q <= 1'b0;
    end else if (clear_i) begin
      clean_q <= 1'b1;
    end
  end

  assign all_zero = buffer_zero_i && chain_zero_i && vector_zero_i && count_zero_i && digest_zero_i;
  assign stopped = ((state_i == StateIdle) || (state_i == StateHalt)) && !work_i && !done_i;

`ifdef FORMAL
  always_comb begin
    if (rst_ni && clean_q) begin
      assert (all_zero);
      assert (stopped);
    end
  end
`else
  /* verilator lint_off SYNCASYNCNET */
  cleared_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clean_q |-> all_zero);
  cleared_stopped_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clean_q |-> stopped);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
