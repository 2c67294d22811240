// ============================================================================
// test_batch_faults.svh : BATCH parity faults, record bus errors, page ends
// ============================================================================

  // --------------------------------------------------------------------------
  // Steps
  // --------------------------------------------------------------------------
  // A batch of context k with a bit of row offset of base flipped after the
  // row's given write, while the other context's batch waits for the area:
  // FAULT, the context's cause bit alone, key slots cleared, and the waiting
  // batch then runs
  static task automatic batch_parity_fault(input int k, input curve_e curve, input int n,
                                           input int base, input int offset, input int writes);
    job_t j;
    job_t waiting;
    longint unsigned start;
    longint unsigned at;
    logic [31:0] slot_state;
    int unsigned bit_index = $urandom_range(0, 259);

    for (int i = 0; i < NUM_KEYS; i++) key_write(i, rand_wide());
    reg_read(REG_SLOT_STATE, slot_state);
    j = job_batch(k, curve, n);
    batch_fill_random(j);
    j.custom_expect = 1'b1;
    j.exp = '{code: ST_FAULT, has_result: 1'b0, result: '0};
    batch_flip_arm(k, batch_rec_row(base, offset), bit_index, writes);
    start = cycle;
    submit(j);
    wait_record_read(k, start, at);
    batch_queue_waiting(waiting, 1 - k, curve);
    batch_wait(j);
    if (batch_flip_armed || batch_flip_cycle == 0) begin
      fail($sformatf("row %0d of base %0d was not written %0d times", offset, base, writes));
    end
    check_job(j);
    expect_alarm(1'b1);
    reg_expect(REG_ALARM, 32'h1 | (32'h10 << k));
    for (int i = 0; i < NUM_KEYS; i++) begin
      key_valid[i] = 1'b0;
      keys[i] = '0;
    end
    check_keys_intact(8'd0);
    reg_expect(REG_SLOT_STATE, slot_state);

    // The waiting batch was accepted before the fault, so it still runs
    batch_finish(waiting);
    expect_code(waiting, ST_OK, "the batch behind a faulted one");
    clear_alarm();
    expect_alarm(1'b0);
    reg_write(REG_IRQ_STATUS, 32'h1f);
  endtask

  // --------------------------------------------------------------------------
  // batch_faults
  // --------------------------------------------------------------------------
  static task automatic test_batch_faults();
    job_t j;
    job_t next;
    logic [63:0] lo;
    logic [63:0] page_end[2];
    int unsigned count;
    logic [31:0] value;

    // An encoding row after the intake wrote it, and a scalar row after the
    // reduction wrote it back
    batch_parity_fault(0, CURVE_ED25519, 4, 2, BATCH_ENC, 1);
    batch_parity_fault(1, CURVE_JUBJUB, 6, 5, BATCH_SCALAR, 2);

    // SLVERR on the first record, DECERR on the last, each with the other
    // context's batch waiting
    for (int k = 0; k < 2; k++) begin
      j = job_batch(k, curve_e'(k), (k == 0) ? 4 : 16);
      batch_fill_random(j);
      j.custom_expect = 1'b1;
      j.exp = '{code: ST_BUS_ERR, has_result: 1'b0, result: '0};
      lo = batch_opnd_addr(k, prod[k]) + 64'((k == 0) ? 0 : 64 * 15);
      u_mem.add_error(1'b0, lo, lo + 63, (k == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR, 1'b0);
      submit(j);
      batch_queue_waiting(next, 1 - k, curve_e'(k));
      batch_wait(j);
      check_job(j);
      reg_read(ctx_reg(k, CTX_STATUS), value);
      if (value[1]) fail("ring halted on a record read error");
      batch_finish(next);
      expect_code(next, ST_OK, "the batch behind a record read error");
    end
    u_mem.clear_errors();

    // Records across a 4 KiB boundary, one inside a record and one between
    // records, under random stalls
    u_mem.set_stalls(30, 30, 30, 30, 30);
    page_end[0] = BatchArea + 64'h1000 - 64'h48;
    page_end[1] = BatchArea + BatchStride + 64'h3000 - 64'hc0;
    clear_queues();
    for (int k = 0; k < 2; k++) begin
      j = job_batch(k, curve_e'(1 - k), (k == 0) ? 8 : 5);
      batch_fill_random(j);
      j.fixed_addr = 1'b1;
      j.desc.opnd_addr = page_end[k];
      j.desc.result_addr = default_result_addr(k, prod[k]);
      j.desc.status_addr = default_status_addr(k, prod[k]);
      queue_jobs[k].push_back(j);
    end
    run_queued();
    for (int k = 0; k < 2; k++) begin
      j = queue_jobs[k][0];
      batch_result_checks(j);
      for (int w = 0; w < RECORD_BEATS * int'(j.desc.num_bases); w++) begin
        u_mem.get_read_count(page_end[k] + 64'(8 * w), count);
        if (count != 1) fail($sformatf("record word %0d at %h read %0d times", w,
                                       page_end[k] + 64'(8 * w), count));
      end
      u_mem.get_read_count(page_end[k] - 64'd8, count);
      if (count != 0) fail("the word before the records was read");
      u_mem.get_read_count(page_end[k] + 64'(64 * int'(j.desc.num_bases)), count);
      if (count != 0) fail("the word after the records was read");
    end
    u_mem.set_stalls(0, 0, 0, 0, 0);
    clear_queues();
    expect_alarm(1'b0);
    fail_missed_targets();
  endtask
