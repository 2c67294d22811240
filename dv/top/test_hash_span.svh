// ============================================================================
// test_hash_span.svh : HASH spans and the COMMIT2 span beside a stream
// ============================================================================

  // --------------------------------------------------------------------------
  // hash_span
  // --------------------------------------------------------------------------
  localparam int unsigned SpanLatency = 32;

  static task automatic span_hash_idle(inout job_t j, input string name);
    longint limit;
    run_hash(j);
    limit = longint'(j.sw.cycles) + HashSpanMargin;
    measured({name, "_cycles"}, longint'(j.sw.cycles));
    measured({name, "_span"}, j.span);
    if (j.span > limit) begin
      target_missed($sformatf("%s span %0d, compute count %0d plus %0d", name, j.span, j.sw.cycles,
                              HashSpanMargin));
    end
  endtask

  // 8 KiB to a scalar in both contexts, the message 32 bytes off a line, at
  // read latencies 8, 16 and 32
  static task automatic span_hash_line(input int unsigned latencies[3]);
    job_t j;
    for (int ci = 0; ci < 2; ci++) begin
      foreach (latencies[i]) begin
        u_mem.set_latency(latencies[i]);
        j = job_hash(1 - ci, curve_e'(ci), 8192, rand_person());
        j.msg_offset = 64'd32;
        span_hash_idle(j, $sformatf("hash_span_%s_ctx%0d_scalar_64_latency%0d",
                                    curve_label(curve_e'(ci)), 1 - ci, latencies[i]));
      end
    end
    u_mem.set_latency(0);
    u_entropy.set_max_gap(8);
    fail_missed_targets();
    expect_alarm(1'b0);
  endtask

  static task automatic test_hash_span();
    job_t j;
    job_t big;
    job_t commit;
    fe_t [7:0] s;
    curve_e curve;
    string name;
    longint span_max;
    longint unsigned start;
    int unsigned latencies[3] = '{8, 16, SpanLatency};
    int line_case;

    // +span_case=1 runs only the messages that start 32 bytes off a line
    line_case = 0;
    void'($value$plusargs("span_case=%d", line_case));

    // A 32-byte prefix shifts every block across three 64-byte lines. The
    // other context is idle, the memory never stalls and answers every read
    // after 32 cycles, and entropy is always offered.
    u_mem.set_stalls(0, 0, 0, 0, 0);
    u_entropy.set_max_gap(0);
    u_mem.set_latency(SpanLatency);
    if (line_case != 0) begin
      span_hash_line(latencies);
      return;
    end
    key_write(KeysPrefix, rand_wide());
    j = job_hash(0, CURVE_ED25519, HashMaxLen, rand_person());
    j.msg_offset = '0;
    hash_set_prefix(j, KeysPrefix, 32);
    hash_set_dest(j, KeysDest);
    span_hash_idle(j, "hash_span_prefix32_key_512");
    u_mem.set_latency(0);
    u_entropy.set_max_gap(8);

    // COMMIT2 in context 0 while context 1 streams a 65,535-byte message,
    // under random backpressure
    share_common_slots();
    hash_probe_setup(CURVE_ED25519, 0);
    hash_slot_check(1, KeysDest, "digest of the 65,535-byte message with a prefix");
    for (int ci = 0; ci < 2; ci++) begin
      curve = curve_e'(ci);
      name = curve_label(curve);
      span_max = 0;
      u_mem.set_stalls(30, 30, 30, 30, 30);
      big = job_hash(1, curve, HashMaxLen, rand_person());
      start = cycle;
      submit(big);
      while (hash_reads_between(1, start, cycle) < 4) begin
        @(posedge clk);
        if (cycle - start > 50_000) fail("context 1 streamed no message");
      end
      for (int i = 0; i < 2; i++) begin
        s = '0;
        s[0] = rand_fe();
        s[1] = rand_fe();
        commit = job_commit(0, curve, 2, slot_list(2 * ci, 2 * ci + 1), s);
        run_job(commit);
        repeat (200) @(posedge clk);
        if (hash_reads_between(1, status_done[0] - longint'(commit.span), status_done[0]) == 0 ||
            hash_last_read(1) <= status_done[0]) begin
          fail($sformatf("COMMIT2 %0d on %s did not lie inside the message stream", i, name));
        end
        if (commit.span > span_max) span_max = commit.span;
      end
      measured({"commit2_", name, "_span_hash_stream"}, span_max);
      if (span_max > Commit2Target) begin
        target_missed($sformatf("COMMIT2 %s span beside a HASH stream %0d", name, span_max));
      end
      finish_hash(big);
      u_mem.set_stalls(0, 0, 0, 0, 0);
    end
    fail_missed_targets();
    expect_alarm(1'b0);
  endtask
