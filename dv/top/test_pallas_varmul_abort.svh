// ============================================================================
// test_pallas_varmul_abort.svh : Pallas VARMUL aborts, reset and DR29
// ============================================================================

  // --------------------------------------------------------------------------
  // Shared steps
  // --------------------------------------------------------------------------
  // The result buffer is part of the context, so it reads zero once the
  // aborted context is idle
  static task automatic pva_buffer_clear(input int k, input string name);
    if (engine_result(k) != '0) begin
      fail($sformatf("%s: result buffer of context %0d holds %h after the abort", name, k,
                     engine_result(k)));
    end
  endtask

  static task automatic pva_aborted(inout job_t j, input string name);
    abort_checked(j, name);
    pva_buffer_clear(j.ctx, name);
  endtask

  // Descriptor read or operand read held on its read data, a Pallas VARMUL
  // of the other context running
  static task automatic pva_abort_read(input int k, input bit operands);
    string name = $sformatf("pallas_varmul_%s", operands ? "operands" : "fetch");
    longint unsigned last_accept = desc_accept[k];
    int first_ar = ar_log.size();
    job_t j, other;

    other = pv_job(1 - k, pv_rand_enc(), rand_fe());
    ped_start_other(other);
    j = pv_job(k, pv_rand_enc(), rand_fe());
    u_mem.set_holds(0, 0, 0, 1, 0);
    submit(j);
    abort_wait_read(ring_addr(k, j.idx), ring_addr(k, j.idx) + 64, first_ar, "descriptor");
    if (operands) begin
      u_mem.set_holds(0, 0, 0, 0, 0);
      while (desc_accept[k] <= last_accept) @(posedge clk);
      u_mem.set_holds(0, 0, 0, 1, 0);
      abort_wait_read(j.desc.opnd_addr, j.desc.opnd_addr + 64, first_ar, "operand");
    end
    abort_and_release(k, name);
    if (operands) aborted_job_checks(j, 1'b1);
    else expect_halted(k, 8'h00, '0);
    pva_buffer_clear(k, name);
    ring_restart(k);
    wait_status(other);
    check_job(other);

    // A descriptor aborted in its fetch is fetched again after the restart
    if (!operands) begin
      wait_status(j);
      check_job(j);
    end
  endtask

  // An abort offset cycles after the last entropy word, with a Pallas
  // VARMUL of the other context submitted at that word
  static task automatic pva_abort_after_word(input int k, input longint unsigned offset,
                                             input string name);
    longint unsigned last_word;
    job_t j, other;
    j = pv_job(k, pv_rand_enc(), rand_fe());
    start_held(j, 200, last_word);
    other = pv_job(1 - k, pv_rand_enc(), rand_fe());
    submit(other);
    while (cycle < last_word + offset) @(posedge clk);
    pva_aborted(j, name);
    $display("INFO %s: abort %0d cycles after the last entropy word", name,
             abort_cycle[k] - last_word);
    wait_status(other);
    check_job(other);
  endtask

  // The result burst held on WREADY when the abort comes. The beat already
  // offered lands as offered, and the later beats carry no strobe.
  static task automatic pva_abort_result(input int k);
    string name = "pallas_varmul_result";
    job_t j = pv_job(k, pv_rand_enc(), rand_fe());
    u_mem.set_holds(0, 0, 1, 0, 0);
    submit(j);
    while (!logged(j.desc.result_addr, j.desc.result_addr + 32, 1'b1)) @(posedge clk);
    abort_and_release(k, name);
    pva_buffer_clear(k, name);
    j.custom_expect = 1'b1;
    j.exp = '{code: ST_ABORTED, has_result: 1'b0, result: '0};
    wait_status(j);
    if (j.result[255:64] != {3{Poison}}) begin
      fail($sformatf("%s: beats after the abort reached memory: %h", name, j.result));
    end
    j.result[63:0] = Poison;
    check_job(j);
    expect_halted(k, 8'h00, '0);
    ring_restart(k);
  endtask

  // Both contexts compute Pallas VARMUL jobs under backpressure when the
  // reset comes, asynchronously; afterwards a VARMUL runs in each
  static task automatic pva_reset();
    longint unsigned last_accept[2];
    logic [31:0] value;
    job_t cut[2];

    key_write(2, rand_wide());
    u_mem.set_stalls(20, 20, 20, 20, 20);
    for (int k = 0; k < 2; k++) begin
      last_accept[k] = desc_accept[k];
      cut[k] = pv_key_job(k, pv_rand_enc(), 2);
      submit(cut[k]);
    end
    for (int k = 0; k < 2; k++) wait_accept(k, last_accept[k]);
    repeat ($urandom_range(200, 30_000)) @(posedge clk);
    for (int k = 0; k < 2; k++) begin
      reg_read(ctx_reg(k, CTX_STATUS), value);
      if (!value[0]) fail($sformatf("context %0d idle before the reset", k));
    end
    $display("INFO reset %0d and %0d cycles after the descriptors of contexts 0 and 1",
             cycle - desc_accept[0], cycle - desc_accept[1]);
    #($urandom_range(1, 11));
    rst_n = 1'b0;
    repeat ($urandom_range(1, 6)) @(posedge clk);
    #($urandom_range(1, 11));
    rst_n = 1'b1;
    model_reset();
    u_mem.set_stalls(0, 0, 0, 0, 0);

    reg_read(REG_ID, value);
    if (value != BDL_ID_VALUE) fail($sformatf("ID reads %h right after reset", value));
    check_reset_values();
    expect_alarm(1'b0);
    repeat (300) @(posedge clk);
    for (int k = 0; k < 2; k++) begin
      read_status(cut[k], cut[k].sw);
      if (cut[k].sw.code != ST_NONE) begin
        fail($sformatf("context %0d wrote status %s for a job cut by reset", k,
                       cut[k].sw.code.name()));
      end
    end

    // The key is gone with the reset, and the next jobs run
    ring_setup(0);
    ring_setup(1);
    clear_queues();
    for (int k = 0; k < 2; k++) begin
      queue_jobs[k].push_back(pv_key_job(k, pv_rand_enc(), 2));
      queue_jobs[k].push_back(pv_job(k, pv_rand_enc(), rand_fe()));
    end
    run_queued();
    for (int k = 0; k < 2; k++) begin
      if (queue_jobs[k][0].sw.code != ST_KEY || queue_jobs[k][1].sw.code != ST_OK) begin
        fail($sformatf("context %0d after reset: %s and %s", k, queue_jobs[k][0].sw.code.name(),
                       queue_jobs[k][1].sw.code.name()));
      end
    end
    clear_queues();
    expect_alarm(1'b0);
  endtask

  // --------------------------------------------------------------------------
  // pallas_varmul_abort
  // --------------------------------------------------------------------------
  static task automatic test_pallas_varmul_abort();
    int unsigned before_end[2] = '{2500, 900};
    longint unsigned compute;
    job_t j;

    check_pallas_constants();
    u_mem.set_stalls(0, 0, 0, 0, 0);
    j = pv_job(0, pv_rand_enc(), rand_fe());
    run_job(j);
    if (j.sw.code != ST_OK) fail($sformatf("reference VARMUL ended with %s", j.sw.code.name()));
    compute = j.sw.cycles;

    for (int k = 0; k < 2; k++) begin
      pva_abort_read(k, 1'b0);
      pva_abort_read(k, 1'b1);

      // Blinding and the k-table walk, early in the compute phase
      pva_abort_after_word(k, 30, $sformatf("pallas_varmul_blinding_ctx%0d", k));
      pva_abort_after_word(k, 1500, $sformatf("pallas_varmul_table_ctx%0d", k));

      // Final inversion, the other context computing
      pva_abort_after_word(k, compute - before_end[k],
                           $sformatf("pallas_varmul_inversion_%0d_ctx%0d", before_end[k], k));
    end
    pva_abort_result(1);

    // Each context runs a full VARMUL with the reference count
    clear_queues();
    for (int k = 0; k < 2; k++) queue_jobs[k].push_back(pv_job(k, pv_rand_enc(), rand_fe()));
    run_queued();
    for (int k = 0; k < 2; k++) begin
      if (queue_jobs[k][0].sw.code != ST_OK) begin
        fail($sformatf("context %0d VARMUL after the aborts ended with %s", k,
                       queue_jobs[k][0].sw.code.name()));
      end
    end
    clear_queues();
    expect_alarm(1'b0);

    pva_reset();
  endtask

  // --------------------------------------------------------------------------
  // pallas_varmul_fault
  // --------------------------------------------------------------------------
  // DR29 in VARMUL: a product of the final inversion of a Pallas VARMUL in
  // context 0 zeroed, with a Jubjub VARMUL of context 1 running across it
  static task automatic test_pallas_varmul_fault();
    longint unsigned times[$];
    longint unsigned accept;
    longint unsigned done;
    int unsigned index;
    job_t j;

    check_pallas_constants();
    u_mem.set_stalls(0, 0, 0, 0, 0);
    product_log_start(0);
    j = pv_job(0, pv_rand_enc(), rand_fe());
    run_job(j);
    product_log_on = 1'b0;
    if (j.sw.code != ST_OK) fail($sformatf("clean VARMUL ended with %s", j.sw.code.name()));
    times = product_cycles;
    accept = desc_accept[0];
    done = status_done[0];
    if (times.size() == 0) fail("no context 0 product in the clean run");
    $display("INFO clean Pallas VARMUL: %0d cycles, %0d products from %0d to %0d cycles %s",
             j.sw.cycles, times.size(), times[0] - accept, times[$] - accept, "after the accept");
    $display("INFO clean Pallas VARMUL: status %0d cycles after the accept", done - accept);

    index = pick_product(times, done, 1'b1, ZeroTailFirst, ZeroTailLast);
    if (index == 0) fail("no product in the inversion window of the clean run");
    pallas_zero_job(pv_job(0, pv_rand_enc(), rand_fe()),
                    job_point(1, MODE_VARMUL, CURVE_JUBJUB, compress(rand_point(CURVE_JUBJUB)),
                              rand_fe()),
                    index, longint'(times[index-1] - accept), "varmul_inversion");
  endtask
