// ============================================================================
// test_done_fault.svh : a context fault while the job ends
// ============================================================================

  // --------------------------------------------------------------------------
  // done_fault
  // --------------------------------------------------------------------------
`ifdef TB_TOP_MODULE_ITEMS
  localparam logic [3:0] CtxZero = 4'b1010;
  localparam logic [3:0] CtxDone = 4'b1100;
  localparam logic [4:0] RingIllegal = 5'b00111;

  // Ring state forced while its context holds the done, so the done is not
  // taken in that cycle
  bit done_fault_hold;

  function automatic logic [3:0] ctx_state(input int k);
    return (k == 0) ? dut.u_ctx0.state_q : dut.u_ctx1.state_q;
  endfunction

  function automatic logic ctx_zero_last(input int k);
    logic [1:0] count;
    count = (k == 0) ? dut.u_ctx0.zero_count_q : dut.u_ctx1.zero_count_q;
    return (ctx_state(k) == CtxZero) && (count == 2'd3);
  endfunction

  // Waits for the first cycle of the done state and raises the sequencer's
  // fault flag for its last half. With done_fault_hold the ring of the
  // context takes an illegal code in the same half cycle.
  task automatic apply_done_fault(input int k);
    do @(negedge clk); while (!ctx_zero_last(k));
    @(negedge clk);
    if (ctx_state(k) != CtxDone) fail($sformatf("context %0d not in its done state", k));
    if (k == 0) force dut.u_ctx0.u_engine.u_pseq.fault_q = 1'b1;
    else force dut.u_ctx1.u_engine.u_pseq.fault_q = 1'b1;
    if (done_fault_hold) begin
      if (k == 0) force dut.u_bus.g_ring[0].u_ring.state_q = RingIllegal;
      else force dut.u_bus.g_ring[1].u_ring.state_q = RingIllegal;
    end
    #1;
    if (k == 0) release dut.u_ctx0.u_engine.u_pseq.fault_q;
    else release dut.u_ctx1.u_engine.u_pseq.fault_q;
    if (done_fault_hold) begin
      if (k == 0) release dut.u_bus.g_ring[0].u_ring.state_q;
      else release dut.u_bus.g_ring[1].u_ring.state_q;
    end

    // The fault meets the job in its done state
    @(posedge clk);
    #1;
    if (done_fault_hold && (ctx_state(k) != CtxDone)) begin
      fail($sformatf("context %0d left its done state under the fault", k));
    end
  endtask
`else
  static task automatic done_fault(input int k, input bit hold);
    done_fault_hold = hold;
    force_request(FORCE_DONE_FAULT, k);
  endtask

  static task automatic check_done_alarm(input int k, input logic [FAULT_W-1:0] causes);
    logic [31:0] value;
    expect_alarm(1'b1);
    reg_read(REG_ALARM, value);
    $display("INFO context %0d: ALARM reads %h", k, value);
    if (!value[0] || value[4+:FAULT_W] != causes) begin
      fail($sformatf("context %0d: ALARM reads %h, causes %h expected", k, value, causes));
    end
    for (int i = 0; i < NUM_KEYS; i++) begin
      key_valid[i] = 1'b0;
      keys[i] = '0;
    end
    check_keys_intact(8'd0);
  endtask

  static task automatic test_done_fault();
    job_t j;
    job_t other;
    longint unsigned last_accept;
    longint unsigned other_accept;
    logic [31:0] value;

    for (int k = 0; k < 2; k++) begin
      // The ring holds the done off in the fault cycle: the ring's illegal
      // state aborts the job, nothing is written and the job runs again
      // after a restart. Both causes are recorded.
      for (int i = 0; i < NUM_KEYS; i++) key_write(i, rand_wide());
      last_accept = desc_accept[k];
      j = job_reduce(k, CURVE_ED25519, rand_wide());
      other = job_reduce(1 - k, CURVE_JUBJUB, rand_wide());
      other_accept = desc_accept[1-k];
      submit(j);
      submit(other);
      wait_accept(k, last_accept);
      wait_accept(1 - k, other_accept);
      done_fault(k, 1'b1);
      repeat (4) @(posedge clk);
      check_done_alarm(k, FAULT_W'((1 << (FAULT_CTX0 + k)) | (1 << (FAULT_RING0 + k))));
      repeat (200) @(posedge clk);
      expect_halted(k, ST_FAULT, j.idx);
      check_unwritten(j, 0, "held done");
      wait_status(other);
      check_job(other);
      clear_alarm();
      expect_alarm(1'b0);
      reg_write(REG_IRQ_STATUS, 32'h1f);
      ring_restart(k);
      wait_status(j);
      check_job(j);

      // The done is taken in the fault cycle: the job has ended, and the
      // status and result that the ring writes are those of the job
      last_accept = desc_accept[k];
      j = job_reduce(k, CURVE_JUBJUB, rand_wide());
      submit(j);
      wait_accept(k, last_accept);
      done_fault(k, 1'b0);
      repeat (4) @(posedge clk);
      check_done_alarm(k, FAULT_W'(1 << (FAULT_CTX0 + k)));
      wait_status(j);
      check_job(j);
      reg_read(ctx_reg(k, CTX_STATUS), value);
      if (value[1]) fail($sformatf("ring %0d halted by a fault after its job", k));
      clear_alarm();
      expect_alarm(1'b0);
      reg_write(REG_IRQ_STATUS, 32'h1f);
    end
  endtask
`endif
