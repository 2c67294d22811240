// ============================================================================
// bdl_batch_own_chk.sv : batch-area ownership checker
// ============================================================================

// Watches the batch requests and grants of bdl_comb. The checks compare each
// grant with the requests and grants of the cycle before, so the same
// conditions serve the proof and the simulation. The lemmas tie the counts of
// the checker to the owner and priority registers of the comb, so that the
// proof closes by induction.
module bdl_batch_own_chk
  import bdl_pkg::*;
#(
    parameter int unsigned CountW = 20
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [NUM_CTX-1:0] req_i,
    input logic [NUM_CTX-1:0] grant_i,

    // Comb registers, read by the lemmas only
    input logic [2:0] owner_i,
    input logic       prio_i
);

  localparam int unsigned Top = (1 << CountW) - 1;

  typedef logic [CountW-1:0] count_t;

  // Owner codes of bdl_comb. A change there breaks the lemmas, so the proof
  // fails rather than passes.
  localparam logic [2:0] OwnerFree = 3'b000;
  localparam logic [2:0] OwnerCtx0 = 3'b011;
  localparam logic [2:0] OwnerCtx1 = 3'b101;

  // --------------------------------------------------------------------------
  // Previous cycle
  // --------------------------------------------------------------------------
  // The latest grant starts at context 1, so that context 0 wins the first
  // tie after reset.
  logic [NUM_CTX-1:0] req_q;
  logic [NUM_CTX-1:0] grant_q;
  logic               last_q;
  logic               free;
  logic               free_q;

  assign free   = grant_i == '0;
  assign free_q = grant_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q   <= '0;
      grant_q <= '0;
      last_q  <= 1'b1;
    end else begin
      req_q   <= req_i;
      grant_q <= grant_i;
      if (grant_i[0]) begin
        last_q <= 1'b0;
      end else if (grant_i[1]) begin
        last_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Waits and request runs
  // --------------------------------------------------------------------------
  // A wait is a run of cycles in which a context requests without the grant.
  // The other context can hold the area through its longest request run in
  // the wait, and the hand-off takes two cycles more. The counts stop at Top,
  // and a wait beside a run of Top - 2 cycles or more is not judged.
  count_t [NUM_CTX-1:0] run_q;
  count_t [NUM_CTX-1:0] run_now;
  count_t [NUM_CTX-1:0] wait_q;
  count_t [NUM_CTX-1:0] wait_now;
  count_t [NUM_CTX-1:0] longest_q;
  count_t [NUM_CTX-1:0] longest_now;
  logic   [NUM_CTX-1:0] waiting;

  function automatic count_t step(input count_t count);
    return (count == count_t'(Top)) ? count : count + 1'b1;
  endfunction

  always_comb begin
    for (int unsigned ctx = 0; ctx < NUM_CTX; ctx++) begin
      run_now[ctx] = req_i[ctx] ? step(run_q[ctx]) : '0;
    end

    for (int unsigned ctx = 0; ctx < NUM_CTX; ctx++) begin
      waiting[ctx]     = req_i[ctx] && !grant_i[ctx];
      wait_now[ctx]    = waiting[ctx] ? step(wait_q[ctx]) : '0;
      longest_now[ctx] = '0;
      if (waiting[ctx]) begin
        longest_now[ctx] = (run_now[ctx^1] > longest_q[ctx]) ? run_now[ctx^1] : longest_q[ctx];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q     <= '0;
      wait_q    <= '0;
      longest_q <= '0;
    end else begin
      run_q     <= run_now;
      wait_q    <= wait_now;
      longest_q <= longest_now;
    end
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  logic                     ok_one_owner;
  logic [NUM_CTX-1:0]       ok_requested;
  logic [NUM_CTX-1:0]       ok_kept;
  logic [NUM_CTX-1:0]       ok_alone;
  logic [NUM_CTX-1:0]       ok_alternate;
  logic [NUM_CTX-1:0]       ok_served;
  logic [NUM_CTX-1:0]       judged;
  logic [NUM_CTX-1:0][31:0] limit;

  assign ok_one_owner = !(&grant_i);

  always_comb begin
    for (int unsigned ctx = 0; ctx < NUM_CTX; ctx++) begin
      judged[ctx]       = 32'(longest_now[ctx]) < Top - 2;
      limit[ctx]        = 32'(longest_now[ctx]) + 2;
      ok_requested[ctx] = !grant_i[ctx] || req_q[ctx];
      ok_kept[ctx]      = !(grant_q[ctx] && req_q[ctx]) || grant_i[ctx];
      ok_alone[ctx]     = !(free_q && req_q[ctx] && !req_q[ctx^1]) || grant_i[ctx];
      ok_alternate[ctx] = !(free_q && (&req_q) && last_q != 1'(ctx)) || grant_i[ctx];
      ok_served[ctx]    = !(waiting[ctx] && judged[ctx]) || (32'(wait_now[ctx]) <= limit[ctx]);
    end
  end

  // --------------------------------------------------------------------------
  // Lemmas
  // --------------------------------------------------------------------------
  // A context that waited in the last cycle and now sees the area free was
  // waiting for the other context, which just released it.
  logic               inv_state;
  logic               inv_prio;
  logic [NUM_CTX-1:0] inv_wait;

  assign inv_state = owner_i inside {OwnerFree, OwnerCtx0, OwnerCtx1};
  assign inv_prio  = prio_i == (free ? !last_q : grant_i[0]);

  always_comb begin
    for (int unsigned ctx = 0; ctx < NUM_CTX; ctx++) begin
      inv_wait[ctx] = (wait_q[ctx] == '0) || ((longest_q[ctx] >= run_q[ctx^1]) &&
          (!grant_i[ctx^1] || (wait_q[ctx] <= run_q[ctx^1])) &&
          (!free || ((last_q != 1'(ctx)) && (32'(wait_q[ctx]) <= 32'(longest_q[ctx]) + 1))));
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (ok_one_owner);
      assert (&ok_requested);
      assert (&ok_kept);
      assert (&ok_alone);
      assert (&ok_alternate);
      assert (&ok_served);
      assert (inv_state);
      assert (inv_prio);
      assert (&inv_wait);
    end
  end
`else
  // A test may force an illegal owner code, which no run reaches and which
  // frees the area. Nothing is checked from that code until the next reset.
  // The proof shows that every code stays legal.
  logic upset_q;
  logic upset;

  assign upset = upset_q || !inv_state;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upset_q <= 1'b0;
    end else if (upset) begin
      upset_q <= 1'b1;
    end
  end

  // The assertions sample the reset that the flops use asynchronously
  /* verilator lint_off SYNCASYNCNET */
  one_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || upset) ok_one_owner);
  requested_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || upset) &ok_requested);
  kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || upset) &ok_kept);
  alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || upset) &ok_alone);
  alternate_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || upset) &ok_alternate);
  served_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || upset) &ok_served);
  inv_prio_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || upset) inv_prio);
  inv_wait_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || upset) &inv_wait);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
