// ============================================================================
// bdl_entropy_src.sv : scripted and recorded entropy word source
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
  int unsigned     max_gap = 8;
  int unsigned     words_taken = 0;
  int unsigned     gap_count;

  // Words still to be offered, negative for no limit
  int              words_left = -1;

  // Scripted words go out first, in order, then the seeded stream
  logic     [31:0] script           [$];
  logic     [31:0] stream_state = 32'h2545_f491;

  // Every word taken, with the cycle it was taken in
  logic     [31:0] taken            [$];
  longint unsigned taken_cycle      [$];
  longint unsigned cycle = 0;

  always @(posedge clk_i) cycle <= cycle + 1;

  task automatic set_max_gap(input int unsigned cycles);
    max_gap = cycles;
  endtask

  // A word already offered stays offered until it is taken
  task automatic set_word_limit(input int words);
    words_left = words;
  endtask

  task automatic set_seed(input int unsigned value);
    stream_state = (value == 0) ? 32'h2545_f491 : value;
  endtask

  task automatic clear_script();
    script.delete();
  endtask

  // Words of one job, Z first. A word already on offer will be that job's
  // Z word, so the script then starts with the word after Z.
  task automatic push_job_words(input logic [31:0] words[$]);
    for (int i = valid_o ? 1 : 0; i < words.size(); i++) script.push_back(words[i]);
  endtask

  // Words taken from index first on
  function automatic int unsigned words_since(input int unsigned first, ref logic [31:0] words[$]);
    words.delete();
    for (int unsigned i = first; i < taken.size(); i++) words.push_back(taken[i]);
    return taken.size() - first;
  endfunction

  function automatic logic [31:0] next_word();
    if (script.size() != 0) return script.pop_front();
    stream_state ^= stream_state << 13;
    stream_state ^= stream_state >> 17;
    stream_state ^= stream_state << 5;
    return stream_state;
  endfunction

  function automatic int unsigned draw_gap();
    return (max_gap == 0) ? 0 : $urandom_range(0, max_gap);
  endfunction

  function automatic bit may_offer();
    return words_left != 0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      data_o  <= '0;
      gap_count = 0;
    end else if (valid_o && ready_i) begin
      words_taken++;
      taken.push_back(data_o);
      taken_cycle.push_back(cycle);
      if (words_left > 0) words_left--;
      gap_count = draw_gap();
      if (gap_count == 0 && may_offer()) begin
        valid_o <= 1'b1;
        data_o  <= next_word();
      end else begin
        valid_o <= 1'b0;
      end
    end else if (!valid_o) begin
      if (gap_count == 0) begin
        if (may_offer()) begin
          valid_o <= 1'b1;
          data_o  <= next_word();
        end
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

  a_ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !ready_i);

endmodule
