// ============================================================================
// test_abort_states.svh : abort in each state seen at the ports
// ============================================================================

  typedef enum int {
    ABORT_IDLE,
    ABORT_DESC_FETCH,
    ABORT_OPND_READ,
    ABORT_COMPUTE,
    ABORT_RESULT_WRITE,
    ABORT_STATUS_WRITE
  } abort_point_e;

  static task automatic abort_wait_read(input logic [63:0] lo, input logic [63:0] hi, input int first,
                                 input string what);
    longint unsigned start = cycle;
    bit seen = 1'b0;
    while (!seen) begin
      @(posedge clk);
      for (int i = first; i < ar_log.size(); i++) if (ar_log[i] >= lo && ar_log[i] < hi) seen = 1'b1;
      if (cycle - start > 20_000) fail($sformatf("no %s read", what));
    end
  endtask

  // Holds end with the abort, so that the context can be idle within the
  // specification's bound whatever it waited for
  static task automatic abort_and_release(input int k, input string name);
    logic [31:0] value;
    abort_ctx(k);
    u_mem.set_holds(0, 0, 0, 0, 0);
    do begin
      reg_read(ctx_reg(k, CTX_STATUS), value);
      if (cycle - abort_cycle[k] > 10 * AbortTarget) fail($sformatf("context %0d still busy", k));
    end while (value[0]);
    measured($sformatf("abort_%s_ctx%0d_to_idle", name, k), longint'(cycle - abort_cycle[k]));
    if (cycle - abort_cycle[k] > AbortTarget) begin
      fail($sformatf("context %0d busy %0d cycles after the abort", k, cycle - abort_cycle[k]));
    end
  endtask

  // Nothing of context k after the abort: no status, CONS held, ring halted
  static task automatic abort_expect_nothing(input int k, input logic [15:0] cons_before,
                                      input int first_aw);
    xfer_t x;
    repeat (300) @(posedge clk);
    for (int i = first_aw; i < aw_log.size(); i++) begin
      x = classify(aw_log[i], 1'b1);
      if (x.ctx == k) fail($sformatf("context %0d wrote %h after an abort with no job", k, aw_log[i]));
    end
    reg_expect(ctx_reg(k, CTX_CONS), 32'(cons_before), 32'h0000_ffff);
    expect_halted(k, 8'h00, '0);
  endtask

  static task automatic abort_at(input int k, input abort_point_e point);
    job_t j, other;
    curve_e curve = curve_e'($urandom_range(0, 1));
    longint unsigned last_accept = desc_accept[k];
    int first_aw = aw_log.size();
    int first_ar = ar_log.size();
    int unsigned writes;
    logic [15:0] cons_before = prod[k];

    // The other context runs all along and must not notice
    other = job_point(1 - k, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe());
    submit(other);

    unique case (point)
      ABORT_IDLE: begin
        repeat ($urandom_range(20, 200)) @(posedge clk);
        abort_and_release(k, "idle");
        abort_expect_nothing(k, cons_before, first_aw);
        j = job_reduce(k, curve, rand_wide());
        submit(j);
        expect_no_status(j, 300);
        ring_restart(k);
        wait_status(j);
        check_job(j);
      end

      ABORT_DESC_FETCH: begin
        // The descriptor's data is dropped, and the restart fetches it again
        u_mem.set_holds(0, 0, 0, 1, 0);
        j = job_reduce(k, curve, rand_wide());
        submit(j);
        abort_wait_read(ring_addr(k, j.idx), ring_addr(k, j.idx) + 64, first_ar, "descriptor");
        abort_and_release(k, "desc_fetch");
        abort_expect_nothing(k, cons_before, first_aw);
        if (logged(j.desc.opnd_addr, j.desc.opnd_addr + 64, 1'b0)) begin
          fail("operands read for a descriptor fetched before the abort");
        end
        ring_restart(k);
        wait_status(j);
        check_job(j);
      end

      ABORT_OPND_READ: begin
        u_mem.set_holds(0, 0, 0, 1, 0);
        j = job_point(k, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe());
        submit(j);
        abort_wait_read(ring_addr(k, j.idx), ring_addr(k, j.idx) + 64, first_ar, "descriptor");
        u_mem.set_holds(0, 0, 0, 0, 0);
        while (desc_accept[k] <= last_accept) @(posedge clk);
        u_mem.set_holds(0, 0, 0, 1, 0);
        abort_wait_read(j.desc.opnd_addr, j.desc.opnd_addr + 64, first_ar, "operand");
        abort_and_release(k, "opnd_read");
        j.custom_expect = 1'b1;
        j.exp = '{code: ST_ABORTED, has_result: 1'b0, result: '0};
        wait_status(j);
        check_job(j);
        expect_halted(k, 8'h00, '0);
        ring_restart(k);
      end

      ABORT_COMPUTE: begin
        j = job_point(k, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe());
        submit(j);
        wait_accept(k, last_accept);
        repeat ($urandom_range(500, 5000)) @(posedge clk);
        abort_and_release(k, "compute");
        j.custom_expect = 1'b1;
        j.exp = '{code: ST_ABORTED, has_result: 1'b0, result: '0};
        wait_status(j);
        check_job(j);
        expect_halted(k, 8'h00, '0);
        ring_restart(k);
      end

      ABORT_RESULT_WRITE: begin
        // A beat offered before the abort lands as offered, so only the
        // three later beats must keep the poison
        u_mem.set_holds(0, 0, 1, 0, 0);
        j = job_reduce(k, curve, rand_wide());
        submit(j);
        while (!logged(j.desc.result_addr, j.desc.result_addr + 32, 1'b1)) @(posedge clk);
        abort_and_release(k, "result_write");
        j.custom_expect = 1'b1;
        j.exp = '{code: ST_ABORTED, has_result: 1'b0, result: '0};
        wait_status(j);
        if (j.result[255:64] != {3{Poison}}) begin
          fail($sformatf("beats after the abort reached memory: %h", j.result));
        end
        j.result[63:0] = Poison;
        check_job(j);
        expect_halted(k, 8'h00, '0);
        ring_restart(k);
      end

      default: begin
        j = job_reduce(k, curve, rand_wide());
        writes = result_responses[k];
        submit(j);
        while (result_responses[k] == writes) @(posedge clk);
        u_mem.set_holds(0, 0, 0, 0, 1);
        writes = status_writes[k];
        while (status_writes[k] == writes) @(posedge clk);
        abort_and_release(k, "status_write");
        wait_status(j);
        check_job(j);
        repeat (100) @(posedge clk);
        if (status_writes[k] != writes + 1) fail("second status word after a late abort");
        reg_expect(ctx_reg(k, CTX_CONS), 32'(j.idx + 16'd1), 32'h0000_ffff);
        expect_halted(k, 8'h00, '0);
        ring_restart(k);
      end
    endcase

    // Both contexts carry on
    j = job_reduce(k, curve, rand_wide());
    run_job(j);
    wait_status(other);
    check_job(other);
    reg_expect(ctx_reg(1 - k, CTX_STATUS), 32'd0, 32'h0000_0003);
  endtask

  static task automatic test_abort_states();
    for (int k = 0; k < 2; k++) begin
      for (int p = 0; p <= int'(ABORT_STATUS_WRITE); p++) abort_at(k, abort_point_e'(p));
    end
  endtask
