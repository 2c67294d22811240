// ============================================================================
// test_abort_status_req.svh : abort while a status request waits
// ============================================================================

  // --------------------------------------------------------------------------
  // Shared steps
  // --------------------------------------------------------------------------
  // Context k's job reaches its status request (or, with abort_twice, its
  // result request) while the other context's result write holds AW, which
  // the memory does not take. The job is aborted there, and with abort_twice
  // aborted again once its status request waits.
  static task automatic status_req_abort(input int k, input job_t j, input bit abort_twice);
    int other = 1 - k;
    job_t probe, blocker;
    longint unsigned last_accept;
    int unsigned status_cycles, result_cycles, writes;

    // Span of the same job unhindered
    probe = j;
    run_job(probe);

    blocker = job_reduce(other, j.desc.curve, rand_wide());
    u_mem.set_holds(0, 1, 0, 0, 0);
    submit(blocker);
    held_wait_offer(1'b1, other, XFER_RESULT, "result");

    status_cycles = held_offers(k, XFER_STATUS);
    result_cycles = held_offers(k, XFER_RESULT);
    writes = status_writes[k];
    last_accept = desc_accept[k];
    submit(j);
    wait_accept(k, last_accept);
    repeat (probe.span + $urandom_range(30, 120)) @(posedge clk);
    held_expect_blocked(1'b1, other);
    if (held_offers(k, XFER_STATUS) != status_cycles ||
        held_offers(k, XFER_RESULT) != result_cycles) begin
      fail($sformatf("context %0d offered a write before the abort", k));
    end

    abort_ctx(k);
    if (abort_twice) begin
      repeat ($urandom_range(4, 40)) @(posedge clk);
      held_expect_blocked(1'b1, other);
      abort_ctx(k);
    end
    repeat ($urandom_range(4, 40)) @(posedge clk);
    held_expect_blocked(1'b1, other);
    if (held_offers(k, XFER_STATUS) != status_cycles) begin
      fail("status write offered while AW was held");
    end
    u_mem.set_holds(0, 0, 0, 0, 0);

    // Before the commit point: ABORTED, no result, one status word, CONS
    // past the job once and the ring halted
    j.custom_expect = 1'b1;
    j.exp = '{code: ST_ABORTED, has_result: 1'b0, result: '0};
    wait_status(j);
    check_job(j);
    repeat (100) @(posedge clk);
    if (held_offers(k, XFER_RESULT) != result_cycles) fail("result write offered after the abort");
    if (status_writes[k] != writes + 1) begin
      fail($sformatf("context %0d wrote %0d status words for one job", k,
                     status_writes[k] - writes));
    end
    reg_expect(ctx_reg(k, CTX_CONS), 32'(j.idx + 16'd1), 32'h0000_ffff);
    expect_halted(k, 8'h00, '0);
    wait_status(blocker);
    check_job(blocker);

    // The restart runs the next descriptor, and the other context carries on
    ring_restart(k);
    j = job_reduce(k, j.desc.curve, rand_wide());
    run_job(j);
    j = job_reduce(other, j.desc.curve, rand_wide());
    run_job(j);
    reg_expect(ctx_reg(other, CTX_STATUS), 32'd0, 32'h0000_0003);
  endtask

  // --------------------------------------------------------------------------
  // abort_status_req
  // --------------------------------------------------------------------------
  static task automatic test_abort_status_req();
    job_t j;
    curve_e curve;
    fe_t [7:0] s;

    for (int k = 0; k < 2; k++) begin
      curve = curve_e'(k);
      s = '0;
      s[0] = rand_fe();
      s[1] = rand_fe();

      // A job that ends at its start, with SLOT (context 0) or KEY
      // (context 1) and no result
      j = job_commit(k, curve, 2, slot_list(0, 1), s);
      if (k == 1) j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd5, scalar: 3'd1};
      status_req_abort(k, j, 1'b0);

      // A REDUCE aborted while its result request waits, and again while
      // its status request waits
      j = job_reduce(k, curve, rand_wide());
      status_req_abort(k, j, 1'b1);
    end
    expect_alarm(1'b0);
  endtask
