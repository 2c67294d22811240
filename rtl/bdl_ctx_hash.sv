// ============================================================================
// bdl_ctx_hash.sv : HASH job control of a context
// ============================================================================

module bdl_ctx_hash
  import bdl_pkg::*;
#(
    localparam int unsigned KeySelects = 2
) (
    input  logic                              clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Job
    input  logic                              desc_take_i,
    input  logic          [   HASH_LEN_W-1:0] desc_msg_len_i,
    input  logic          [HASH_PERSON_W-1:0] desc_person_i,
    input  logic                              hash_i,
    input  key_sel_t      [   KeySelects-1:0] key_sel_i,
    input  logic                              start_i,
    input  logic                              start_go_i,
    input  logic                              opnd_in_i,
    input  logic                              complete_i,
    input  logic                              zero_first_i,
    input  logic                              ending_i,
    input  logic                              abort_i,
    input  logic                              eng_tick_i,
    output logic                              busy_o,
    output logic                              ready_o,
    output logic                              lost_o,
    output logic          [             31:0] cycles_o,
    output logic                              fault_o,
    // Key-slot reservation
    output bdl_key_res_t                      key_res_o,
    input  logic                              key_busy_i,
    output logic                              key_end_o,
    output logic                              key_write_o,
    input  logic                              key_intact_i,
    input  logic                              key_written_i,
    input  logic                              key_fault_i,
    // Hash unit
    output logic                              hash_start_o,
    output bdl_hash_job_t                     hash_job_o,
    output logic                              hash_clear_o,
    input  logic                              hash_work_i,
    input  logic                              hash_done_i,
    input  logic                              hash_fault_i
);

  localparam int unsigned CountW = 16;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  logic    [   HASH_LEN_W-1:0] msg_len_q;
  logic    [HASH_PERSON_W-1:0] person_q;
  logic    [       CountW-1:0] count_q;
  logic                        reserved_q;
  logic                        wrote_q;
  logic                        undone_q;
  logic                        write_q;
  logic                        check_q;
  logic                        end_q;
  logic                        fault_q;

  // --------------------------------------------------------------------------
  // Start
  // --------------------------------------------------------------------------
  logic                        dest;
  logic                        ask;
  prefix_e                     prefix;

  assign dest   = hash_i & key_sel_i[1].en;
  assign ask    = start_i & start_go_i & dest;
  assign prefix = !key_sel_i[0].en ? PREFIX_NONE : key_sel_i[0].scalar[0] ? PREFIX_64 : PREFIX_32;

  always_comb begin
    key_res_o           = '0;
    key_res_o.valid     = ask;
    key_res_o.dest      = key_sel_i[1].slot;
    key_res_o.prefix_en = key_sel_i[0].en;
    key_res_o.prefix    = key_sel_i[0].slot;
  end

  assign busy_o = ask & key_busy_i;

  // The unit takes its job in the start cycle, before the checks of that
  // cycle are known, so that the prefix copy never waits for them. A job
  // that ends at its start clears the unit again in its first clearing cycle.
  assign hash_start_o = start_i & hash_i;

  always_comb begin
    hash_job_o         = '0;
    hash_job_o.person  = person_q;
    hash_job_o.msg_len = msg_len_q;
    hash_job_o.prefix  = prefix;
  end

  assign hash_clear_o = zero_first_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_len_q <= '0;
      person_q  <= '0;
    end else if (desc_take_i) begin
      msg_len_q <= desc_msg_len_i;
      person_q  <= desc_person_i;
    end
  end

  // --------------------------------------------------------------------------
  // Compute count
  // --------------------------------------------------------------------------
  // The count goes on through the REDUCE routine, in the cycles that the
  // engine counts, so the job's count needs no adder at its end.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (desc_take_i) begin
      count_q <= '0;
    end else if (hash_i && (hash_work_i || eng_tick_i)) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign cycles_o = 32'(count_q);
  assign ready_o  = hash_i & hash_done_i & opnd_in_i;

  // --------------------------------------------------------------------------
  // Digest write and reservation end
  // --------------------------------------------------------------------------
  // The write leaves in the cycle after the context's decision, so that no
  // input of the context reaches the key slots without a register. Its
  // outcome comes back one cycle later still and can turn OK into KEY.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= 1'b0;
      wrote_q    <= 1'b0;
      undone_q   <= 1'b0;
      write_q    <= 1'b0;
      check_q    <= 1'b0;
      end_q      <= 1'b0;
    end else begin
      write_q <= complete_i & dest;
      check_q <= write_q;
      end_q   <= 1'b0;

      if (desc_take_i) begin
        wrote_q  <= 1'b0;
        undone_q <= 1'b0;
      end

      if (ask && !key_busy_i) begin
        reserved_q <= 1'b1;
      end else if (complete_i) begin
        reserved_q <= 1'b0;
        wrote_q    <= dest;
      end else if (zero_first_i && reserved_q) begin
        reserved_q <= 1'b0;
        end_q      <= 1'b1;
      end

      // An abort that meets the written digest before the job's done is
      // taken takes the digest back
      if (abort_i && ending_i && wrote_q && !undone_q) begin
        undone_q <= 1'b1;
        end_q    <= 1'b1;
      end
    end
  end

  assign key_write_o = write_q;
  assign key_end_o   = end_q;
  assign lost_o      = check_q & ~key_written_i;
  assign fault_o     = fault_q;

  // Registered, so that the unit faults reach no output of the context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= 1'b0;
    end else begin
      fault_q <= hash_fault_i | key_fault_i;
    end
  end

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  a_ask_in_hash :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_res_o.valid |-> hash_i && start_i);

  a_write_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_write_o |-> wrote_q && !reserved_q);

  // Each block costs the same number of cycles
  a_count_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete_i |-> (32'(count_q) % HASH_BLOCK_CYCLES) == 0 && count_q != '0);

  a_written_intact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_written_i |-> $past(
      key_intact_i
  ) && $past(
      key_write_o
  ));

  // Register invariants of the digest write
  a_check_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_q == $past(write_q));

  a_undone_wrote :
  assert property (@(posedge clk_i) disable iff (!rst_ni) undone_q |-> wrote_q);

  a_end_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_q |-> $past(reserved_q || wrote_q));

  a_done_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hash_done_i |-> !hash_work_i);
`endif

endmodule
