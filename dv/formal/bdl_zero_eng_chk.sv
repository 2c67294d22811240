// ============================================================================
// bdl_zero_eng_chk.sv : cleared engine holds only zeros
// ============================================================================

// From the cycle after a clear until the next start or the next load of the
// slot-mask copies, the register bank with its products in flight, the entry
// buffer, the ALU, the scalar unit with its blinding state and mask copies,
// the table builder, the memory-op latches and the engine result hold zero,
// and the sequencer is idle. The context loads the mask copies in its start cycle, before the
// engine starts and also for a start that fails, so the load ends the window
// as well.
module bdl_zero_eng_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic start_i,
    input logic load_i,
    input logic busy_i,
    input logic bank_zero_i,
    input logic eb_zero_i,
    input logic alu_zero_i,
    input logic scalar_zero_i,
    input logic mask_zero_i,
    input logic tbuild_zero_i,
    input logic memop_zero_i,
    input logic result_zero_i
);

  logic clean_q;
  logic all_zero;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_q <= 1'b1;
    end else if (start_i || load_i) begin
      clean_q <= 1'b0;
    end else if (clear_i) begin
      clean_q <= 1'b1;
    end
  end

  assign all_zero = bank_zero_i && eb_zero_i && alu_zero_i && scalar_zero_i && mask_zero_i &&
      tbuild_zero_i && memop_zero_i && result_zero_i;

`ifdef FORMAL
  always_comb begin
    if (rst_ni && clean_q) begin
      assert (all_zero);
      assert (!busy_i);
    end
  end
`else
  /* verilator lint_off SYNCASYNCNET */
  cleared_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clean_q |-> all_zero);
  cleared_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clean_q |-> !busy_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
