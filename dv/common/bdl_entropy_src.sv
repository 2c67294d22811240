// ============================================================================
// bdl_entropy_src.sv : entropy word source with random gaps
// ============================================================================

`timescale 1ns / 1ps

module bdl_entropy_src (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        valid_o,
    output logic [31:0] data_o,
    input  logic        ready_i
);

  // Gap after each word, drawn from 0 .. max_gap cycles
  int unsigned max_gap = 8;
  int unsigned words_taken = 0;
  int unsigned gap_count;

  // Words still to be offered, negative for no limit
  int          words_left = -1;

  task automatic set_max_gap(input int unsigned cycles);
    max_gap = cycles;
  endtask

  // A word already offered stays offered until it is taken
  task automatic set_word_limit(input int words);
    words_left = words;
  endtask

  function automatic int unsigned draw_gap();
    return (max_gap == 0) ? 0 : $urandom_range(0, max_gap);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      data_o  <= '0;
      gap_count = 0;
    end else if (valid_o && ready_i) begin
      words_taken++;
      if (words_left > 0) words_left--;
      gap_count = draw_gap();
      valid_o <= (gap_count == 0) && (words_left != 0);
      data_o  <= $urandom();
    end else if (!valid_o) begin
      if (gap_count == 0) begin
        valid_o <= (words_left != 0);
        data_o  <= $urandom();
      end else begin
        gap_count--;
      end
    end
  end

  // Source rules
  a_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && !ready_i |=> valid_o && $stable(
      data_o
  ));

  // From a random start the block's synchronized reset can be low with no
  // falling edge, so its flops take reset only at the first clock edge,
  // which is skipped.
  logic first_edge_seen = 1'b0;

  always @(posedge clk_i) first_edge_seen <= 1'b1;

  a_ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni && first_edge_seen |-> !ready_i);

endmodule
