// ============================================================================
// test_abort_requests.svh : abort while a bus request is held off
// ============================================================================

  typedef enum int {
    HELD_DESC,
    HELD_RESULT,
    HELD_STATUS
  } held_request_e;

`ifdef TB_TOP_MODULE_ITEMS
  // Cycles in which each context had an AW request on the port, by kind
  int unsigned held_aw_offers[2][5];

  always @(posedge clk) begin
    xfer_t x;
    if (rst_n && axi_req.aw_valid) begin
      x = classify(axi_req.aw.addr, 1'b1);
      if (x.ctx >= 0) held_aw_offers[x.ctx][int'(x.kind)]++;
    end
  end
`else

  static function automatic int unsigned held_offers(input int k, input xfer_e kind);
    return held_aw_offers[k][int'(kind)];
  endfunction

  // Waits until the request of context k and the given kind sits on the port
  static task automatic held_wait_offer(input bit write, input int k, input xfer_e kind,
                                 input string what);
    longint unsigned start = cycle;
    xfer_t x;
    forever begin
      @(posedge clk);
      if (write && axi_req.aw_valid) x = classify(axi_req.aw.addr, 1'b1);
      else if (!write && axi_req.ar_valid) x = classify(axi_req.ar.addr, 1'b0);
      else x.ctx = -1;
      if (x.ctx == k && x.kind == kind) break;
      if (cycle - start > 50_000) fail($sformatf("context %0d offered no %s request", k, what));
    end
  endtask

  // The request of the other context must still be on the port, untaken
  static task automatic held_expect_blocked(input bit write, input int other);
    xfer_t x;
    x.ctx = -1;
    if (write && axi_req.aw_valid) x = classify(axi_req.aw.addr, 1'b1);
    if (!write && axi_req.ar_valid) x = classify(axi_req.ar.addr, 1'b0);
    if (x.ctx != other) begin
      fail($sformatf("the held %s channel no longer carries context %0d", write ? "AW" : "AR",
                     other));
    end
  endtask

  // The AXI4 manager holds context k's request off behind a request of the
  // other context that the memory does not take, and the abort arrives there
  static task automatic held_abort(input int k, input held_request_e point);
    int other = 1 - k;
    curve_e curve = curve_e'($urandom_range(0, 1));
    job_t j, blocker, probe;
    longint unsigned last_accept;
    longint unsigned status_seen;
    longint span;
    int unsigned responses;
    int unsigned offers;
    int first_ar;
    job_expect_t exp;

    // Span of an unhindered REDUCE, to know when the job waits on AW
    probe = job_reduce(k, curve, rand_wide());
    run_job(probe);
    span = probe.span;

    blocker = job_reduce(other, curve, rand_wide());
    j = job_reduce(k, curve, rand_wide());
    last_accept = desc_accept[k];

    unique case (point)
      HELD_DESC: begin
        // The other ring's descriptor read stalls on AR, then context k
        // asks for its descriptor
        offers = held_offers(k, XFER_RESULT) + held_offers(k, XFER_STATUS);
        u_mem.set_holds(1, 0, 0, 0, 0);
        repeat (2) @(posedge clk);
        first_ar = ar_log.size();
        submit(blocker);
        held_wait_offer(1'b0, other, XFER_DESC, "descriptor");
        submit(j);
        repeat ($urandom_range(40, 120)) @(posedge clk);
        held_expect_blocked(1'b0, other);
        if (ar_log.size() != first_ar) fail("a read was taken while ARREADY was held low");
        abort_ctx(k);
        repeat ($urandom_range(4, 40)) @(posedge clk);
        u_mem.set_holds(0, 0, 0, 0, 0);

        // No job: nothing read past the descriptor, nothing written, CONS held
        wait_status(blocker);
        check_job(blocker);
        repeat (300) @(posedge clk);
        if (logged(j.desc.opnd_addr, j.desc.opnd_addr + 256, 1'b0)) begin
          fail("operands read for a descriptor whose fetch was aborted");
        end
        if (held_offers(k, XFER_RESULT) + held_offers(k, XFER_STATUS) != offers) begin
          fail($sformatf("context %0d wrote after an abort with no job", k));
        end
        expect_no_status(j, 0);
        expect_halted(k, 8'h00, '0);

        // The restart fetches the same descriptor and runs it
        ring_restart(k);
        wait_status(j);
        check_job(j);
      end

      HELD_RESULT: begin
        // The other context's result write stalls on AW, then context k
        // finishes computing and asks for its result write
        u_mem.set_holds(0, 1, 0, 0, 0);
        submit(blocker);
        held_wait_offer(1'b1, other, XFER_RESULT, "result");
        offers = held_offers(k, XFER_RESULT);
        submit(j);
        wait_accept(k, last_accept);
        repeat (span + $urandom_range(100, 300)) @(posedge clk);
        held_expect_blocked(1'b1, other);
        if (held_offers(k, XFER_RESULT) != offers) begin
          fail("the result write was offered before the abort");
        end
        abort_ctx(k);
        repeat ($urandom_range(4, 40)) @(posedge clk);
        u_mem.set_holds(0, 0, 0, 0, 0);

        // Before the commit point: ABORTED, and the poison left in place
        j.custom_expect = 1'b1;
        j.exp = '{code: ST_ABORTED, has_result: 1'b0, result: '0};
        wait_status(j);
        check_job(j);
        expect_halted(k, 8'h00, '0);
        wait_status(blocker);
        check_job(blocker);
        ring_restart(k);
      end

      default: begin
        // Context k's result is written with its response held, the other
        // context's result write then stalls on AW, and the response is let
        // through, so that context k asks for its status write
        u_mem.set_holds(0, 0, 0, 0, 1);
        responses = result_responses[k];
        submit(j);
        while (!logged(j.desc.result_addr, j.desc.result_addr + 32, 1'b1)) @(posedge clk);
        u_mem.set_holds(0, 1, 0, 0, 1);
        submit(blocker);
        held_wait_offer(1'b1, other, XFER_RESULT, "result");
        status_seen = status_offer[k];
        offers = held_offers(k, XFER_STATUS);
        u_mem.set_holds(0, 1, 0, 0, 0);
        while (result_responses[k] == responses) @(posedge clk);
        repeat ($urandom_range(30, 120)) @(posedge clk);
        held_expect_blocked(1'b1, other);
        if (held_offers(k, XFER_STATUS) != offers || status_offer[k] != status_seen) begin
          fail("the status write was offered before the abort");
        end
        abort_ctx(k);
        repeat ($urandom_range(4, 40)) @(posedge clk);
        u_mem.set_holds(0, 0, 0, 0, 0);

        // Before the commit point: ABORTED, with the result that was
        // written and acknowledged before the abort
        exp = expect_job(j.desc, j.opnd, key_array(), key_valid, slot_array(), NumSlots);
        exp.code = ST_ABORTED;
        j.custom_expect = 1'b1;
        j.exp = exp;
        wait_status(j);
        check_job(j);
        repeat (100) @(posedge clk);
        reg_expect(ctx_reg(k, CTX_CONS), 32'(j.idx + 16'd1), 32'h0000_ffff);
        expect_halted(k, 8'h00, '0);
        wait_status(blocker);
        check_job(blocker);
        ring_restart(k);
      end
    endcase

    // Both contexts carry on
    j = job_reduce(k, curve, rand_wide());
    run_job(j);
    j = job_reduce(other, curve, rand_wide());
    run_job(j);
    reg_expect(ctx_reg(other, CTX_STATUS), 32'd0, 32'h0000_0003);
  endtask

  static task automatic test_abort_requests();
    for (int k = 0; k < 2; k++) begin
      for (int p = 0; p <= int'(HELD_STATUS); p++) held_abort(k, held_request_e'(p));
    end
  endtask
`endif
