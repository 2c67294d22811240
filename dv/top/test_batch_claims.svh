// ============================================================================
// test_batch_claims.svh : batch-area ownership between the contexts
// ============================================================================

  // --------------------------------------------------------------------------
  // batch_claims
  // --------------------------------------------------------------------------
  static task automatic test_batch_claims();
    job_t queued[2][2];
    job_t j;
    job_t waiting;
    job_t commit;
    job_t varmul;
    job_t big;
    fe_t [7:0] s;
    int_list_t owners;
    int_list_t area;
    longint unsigned start;
    longint unsigned at;
    longint unsigned last_accept;
    longint unsigned last_read;
    longint unsigned other_done;
    longint span_max;
    string name;
    curve_e curve;

    share_common_slots();

    // Two batches queued in each context at once: the intakes alternate and
    // the batch-area accesses of one job are never broken by the other context
    ram_log_start();
    start = cycle;
    for (int i = 0; i < 2; i++) begin
      for (int k = 0; k < 2; k++) begin
        queued[k][i] = job_batch(k, CURVE_ED25519, 4);
        batch_fill_random(queued[k][i]);
        stage(queued[k][i]);
      end
    end
    ring_doorbell(0);
    ring_doorbell(1);
    for (int i = 0; i < 2; i++) begin
      for (int k = 0; k < 2; k++) batch_finish(queued[k][i]);
    end
    ram_log_on = 1'b0;
    owners = record_read_owners(start);
    area = batch_area_owners();
    if (owners.size() != 4 || owners[0] == owners[1] || owners[1] == owners[2] ||
        owners[2] == owners[3]) begin
      fail($sformatf("record reads by context in runs %s, expected four alternating",
                     list_text(owners)));
    end
    if (list_text(area) != list_text(owners)) begin
      fail($sformatf("batch-area accesses by context in runs %s, intakes %s", list_text(area),
                     list_text(owners)));
    end
    batch_measure(queued[0][0]);

    // Abort of a batch that waits for the area
    for (int k = 0; k < 2; k++) begin
      j = job_batch(k, CURVE_ED25519, 4);
      batch_fill_random(j);
      start = cycle;
      submit(j);
      wait_record_read(k, start, at);
      waiting = job_batch(1 - k, CURVE_ED25519, 4);
      batch_fill_random(waiting);
      last_accept = desc_accept[1-k];
      submit(waiting);
      wait_accept(1 - k, last_accept);
      last_accept = desc_accept[1-k];
      repeat ($urandom_range(20, 400)) @(posedge clk);
      abort_checked(waiting, $sformatf("batch_waiting_ctx%0d", 1 - k));
      batch_finish(j);
      if (first_record_read(1 - k, last_accept) != 0) fail("an aborted waiting batch read records");
    end

    // COMMIT2 and VARMUL keep their counts beside a batch in either context
    s = '0;
    s[0] = rand_fe();
    s[1] = rand_fe();
    commit = job_commit(0, CURVE_ED25519, 2, slot_list(0, 1), s);
    run_job(commit);
    varmul = job_point(0, MODE_VARMUL, CURVE_ED25519, compress(rand_point(CURVE_ED25519)),
                       rand_fe());
    run_job(varmul);
    for (int k = 0; k < 2; k++) begin
      j = job_batch(k, CURVE_ED25519, 4);
      batch_fill_random(j);
      start = cycle;
      submit(j);
      wait_record_read(k, start, at);
      commit = job_commit(1 - k, CURVE_ED25519, 2, slot_list(1, 0), s);
      varmul = job_point(1 - k, MODE_VARMUL, CURVE_ED25519, compress(rand_point(CURVE_ED25519)),
                         rand_fe());
      stage(commit);
      stage(varmul);
      ring_doorbell(1 - k);
      wait_status(commit);
      check_job(commit);
      other_done = status_done[1-k];
      wait_status(varmul);
      check_job(varmul);
      batch_finish(j);
      if (other_done - longint'(commit.span) > status_done[k] ||
          status_done[k] - longint'(j.span) > other_done) begin
        fail("the batch did not overlap the other context's COMMIT2");
      end
    end

    // COMMIT2 span beside a 64-record intake under random backpressure. The
    // batch is aborted once the COMMIT2 has ended, with the stalls off so
    // that the status write meets the abort bound.
    for (int ci = 0; ci < 2; ci++) begin
      curve = curve_e'(ci);
      name = curve_label(curve);
      span_max = 0;
      for (int round = 0; round < 3; round++) begin
        u_mem.set_stalls(30, 30, 30, 30, 30);
        big = job_batch(1, curve, 64);
        batch_fill_multiples(big);
        s[0] = rand_fe();
        s[1] = rand_fe();
        commit = job_commit(0, curve, 2, slot_list(2 * ci, 2 * ci + 1), s);
        stage(big);
        stage(commit);
        start = cycle;
        ring_doorbell(1);
        wait_record_read(1, start, at);
        repeat (round * 150) @(posedge clk);
        ring_doorbell(0);
        wait_status(commit);
        check_job(commit);
        last_read = 0;
        foreach (record_reads[i]) begin
          if (record_reads[i].ctx == 1 && record_reads[i].cycle > at) last_read = record_reads[i].cycle;
        end
        if (status_done[0] - longint'(commit.span) >= last_read) begin
          fail($sformatf("COMMIT2 accepted at %0d, after the last record read at %0d",
                         status_done[0] - longint'(commit.span), last_read));
        end
        if (commit.span > span_max) span_max = commit.span;
        u_mem.set_stalls(0, 0, 0, 0, 0);
        abort_checked(big, $sformatf("batch_%s_beside_commit2_%0d", name, round));
      end
      measured({"commit2_", name, "_span_batch_intake"}, span_max);
      if (span_max > Commit2Target) begin
        target_missed($sformatf("COMMIT2 %s span beside a batch intake %0d", name, span_max));
      end
    end
    fail_missed_targets();
    expect_alarm(1'b0);
  endtask
