// ============================================================================
// test_pallas_commit.svh : Pallas BUILD, COMMIT2 and COMMITN
// ============================================================================

  localparam longint PallasCommit2Target = 15000;

  // --------------------------------------------------------------------------
  // Jobs
  // --------------------------------------------------------------------------
  static function automatic job_t pallas_commit2(input int k, input int g, input int h,
                                                 input fe_t v, input fe_t r);
    fe_t [7:0] s = '0;
    s[0] = v;
    s[1] = r;
    return job_commit(k, CURVE_PALLAS, 2, slot_list(g, h), s);
  endfunction

  // n bases alternating over the Pallas slots 4 and 5 from 4 + first on,
  // random scalars
  static function automatic job_t pallas_commitn_rand(input int k, input int n, input int first);
    fe_t [7:0] s;
    logic [7:0][2:0] bases;
    for (int i = 0; i < MAX_BASES; i++) begin
      s[i] = rand_fe();
      bases[i] = 3'(4 + (first + i) % 2);
    end
    return job_commitn(k, CURVE_PALLAS, n, bases, s);
  endfunction

  // --------------------------------------------------------------------------
  // Steps
  // --------------------------------------------------------------------------
  // COMMIT2 and COMMITN with random and corner scalars, key-slot scalars and
  // identity results in both contexts, and a sum of two commitments
  static task automatic pallas_commit_jobs();
    fe_t corners[5] = '{'0, PALLAS_Q - fe_t'(1), PALLAS_Q, '1, fe_t'(1)};
    fe_t [7:0] s;
    fe_t a;
    fe_t b;
    fe_t c;
    fe_t d;
    pallas_pt_t sum[3];
    int identities[2];
    string keys[$];
    job_t j;

    key_write(0, '1);
    key_write(1, rand_wide());
    clear_queues();

    // commit(a, b) and commit(a + c, b + d) in context 0, commit(c, d) in 1
    a = rand_fe();
    b = rand_fe();
    c = pallas_rand_scalar();
    d = pallas_rand_scalar();
    queue_jobs[0].push_back(pallas_commit2(0, 5, 4, a, b));
    queue_jobs[1].push_back(pallas_commit2(1, 5, 4, c, d));
    queue_jobs[0].push_back(pallas_commit2(0, 5, 4, pallas_s_add(a, c), pallas_s_add(b, d)));

    for (int k = 0; k < 2; k++) begin
      // Corner scalars, 0, q - 1, q and 2^256 - 1, as v and as r
      queue_jobs[k].push_back(pallas_commit2(k, 4 + k, 5 - k, corners[k], corners[k+2]));
      queue_jobs[k].push_back(pallas_commit2(k, 5 - k, 5 - k, corners[3-k], corners[1-k]));

      // v = r = 0 gives the identity, so do a and q - a on one slot named
      // twice, whose join adds P and -P, and v = 1 on G gives G
      queue_jobs[k].push_back(pallas_commit2(k, 4 + k, 4 + k, '0, '0));
      a = pallas_rand_scalar();
      queue_jobs[k].push_back(pallas_commit2(k, 5 - k, 5 - k, a, PALLAS_Q - a));
      queue_jobs[k].push_back(pallas_commit2(k, 4, 5, fe_t'(1), '0));

      // The all-ones key as v in one context and as r in the other, with a
      // random key as the other scalar
      j = pallas_commit2(k, 4, 5, rand_fe(), rand_fe());
      j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd1, scalar: 3'(1 - k)};
      j.desc.key_sel[1] = '{en: 1'b1, slot: 3'd0, scalar: 3'(k)};
      queue_jobs[k].push_back(j);

      // COMMITN of one base: random, a corner, and the all-ones key through
      // select k
      queue_jobs[k].push_back(pallas_commitn_rand(k, 1, k));
      s = '0;
      s[0] = corners[2*k];
      queue_jobs[k].push_back(job_commitn(k, CURVE_PALLAS, 1, slot_list(5 - k), s));
      j = pallas_commitn_rand(k, 1, 1);
      j.desc.key_sel[k] = '{en: 1'b1, slot: 3'd0, scalar: 3'd0};
      queue_jobs[k].push_back(j);

      // Two bases: distinct slots, and a and q - a on one slot named twice
      queue_jobs[k].push_back(pallas_commitn_rand(k, 2, k));
      a = pallas_rand_scalar();
      s = '0;
      s[0] = a;
      s[1] = PALLAS_Q - a;
      queue_jobs[k].push_back(job_commitn(k, CURVE_PALLAS, 2, slot_list(4 + k, 4 + k), s));

      // Eight bases with the corners and both keys among random scalars,
      // over both slots in context 0 and on one slot in context 1
      for (int i = 0; i < MAX_BASES; i++) s[i] = (i < 5) ? corners[(i + k) % 5] : rand_fe();
      j = job_commitn(k, CURVE_PALLAS, 8, (k == 0) ? slot_list(4, 5, 4, 5, 5, 4, 4, 5) :
                                                     slot_list(5, 5, 5, 5, 5, 5, 5, 5), s);
      j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd0, scalar: 3'(5 + k)};
      j.desc.key_sel[1] = '{en: 1'b1, slot: 3'd1, scalar: 3'd7};
      queue_jobs[k].push_back(j);
    end
    pallas_run_words();
    pallas_check_points();

    // The identity results, and v = 1 on G
    for (int k = 0; k < 2; k++) begin
      identities[k] = 0;
      foreach (queue_jobs[k][i]) begin
        j = queue_jobs[k][i];
        if (j.exp.has_result && j.exp.result == '0 && j.result == '0) identities[k]++;
        if (j.desc.mode == MODE_COMMIT2 && j.opnd[255:0] == fe_t'(1) && j.opnd[511:256] == '0 &&
            j.desc.slots[0] == 3'd4 && j.result != pallas_encode(pallas_generator())) begin
          fail($sformatf("context %0d COMMIT2 of 1 on G wrote %h", k, j.result));
        end
      end
      if (identities[k] < 3) fail($sformatf("context %0d wrote %0d identities", k, identities[k]));
    end

    // commit(a, b) + commit(c, d) = commit(a + c, b + d)
    pallas_result_point(queue_jobs[0][0], sum[0]);
    pallas_result_point(queue_jobs[1][0], sum[1]);
    pallas_result_point(queue_jobs[0][1], sum[2]);
    if (!pallas_equal(pallas_add(sum[0], sum[1]), sum[2])) begin
      fail($sformatf("COMMIT2 results %h + %h are not %h", queue_jobs[0][0].result,
                     queue_jobs[1][0].result, queue_jobs[0][1].result));
    end

    keys.push_back(cycle_key(pallas_commit2(0, 4, 5, '0, '0)));
    keys.push_back(cycle_key(pallas_commitn_rand(0, 1, 0)));
    keys.push_back(cycle_key(pallas_commitn_rand(0, 2, 0)));
    keys.push_back(cycle_key(pallas_commitn_rand(0, 8, 0)));
    pallas_both_contexts(keys);
    $display("INFO %0d and %0d Pallas commitments matched in contexts 0 and 1",
             queue_jobs[0].size(), queue_jobs[1].size());
    clear_queues();
  endtask

  // Slots of another curve on either side, and EMPTY slots, with jobs that
  // run among them
  static task automatic pallas_cross_slots();
    fe_t [7:0] s;
    for (int i = 0; i < MAX_BASES; i++) s[i] = rand_fe();
    clear_queues();
    for (int k = 0; k < 2; k++) begin
      queue_jobs[k].push_back(job_commit(k, CURVE_PALLAS, 2, slot_list(k, 4), s));
      queue_jobs[k].push_back(job_commitn(k, CURVE_PALLAS, 1, slot_list(3), s));
      queue_jobs[k].push_back(job_commitn(k, CURVE_PALLAS, 8, slot_list(4, 5, 4, 5, 4, 5, 4, 1 - k),
                                          s));
      queue_jobs[k].push_back(job_commit(k, CURVE_ED25519, 2, slot_list(0, 4 + k), s));
      queue_jobs[k].push_back(job_commitn(k, CURVE_ED25519, 1, slot_list(5 - k), s));
      queue_jobs[k].push_back(job_commitn(k, CURVE_JUBJUB, 2, slot_list(4, 6), s));
      queue_jobs[k].push_back(job_commitn(k, CURVE_ED25519, 1, slot_list(k), s));
      queue_jobs[k].push_back(job_commitn(k, CURVE_PALLAS, 1, slot_list(4 + k), s));
    end
    run_queued();
    for (int k = 0; k < 2; k++) begin
      foreach (queue_jobs[k][i]) begin
        if ((i < 6) != (queue_jobs[k][i].sw.code == ST_SLOT)) begin
          fail($sformatf("context %0d %s on slots %h ended with %s", k,
                         cycle_key(queue_jobs[k][i]), queue_jobs[k][i].desc.slots,
                         queue_jobs[k][i].sw.code.name()));
        end
      end
    end
    check_slot_curves();
    clear_queues();
  endtask

  // --------------------------------------------------------------------------
  // pallas_commit
  // --------------------------------------------------------------------------
  static task automatic test_pallas_commit();
    job_t j;
    job_t probe;
    longint span_ref;
    longint span_max;
    int n[3] = '{1, 2, 8};

    check_pallas_constants();

    // Ed25519 in slots 0 and 1 for the background load, Pallas in slot 4
    // from G and in slots 5 and 3 from random points, then the identity
    // encoding into the READY slot 3, under backpressure
    u_mem.set_stalls(25, 25, 25, 25, 25);
    clear_queues();
    queue_jobs[0].push_back(job_build(0, CURVE_ED25519, 0, compress(rand_point(CURVE_ED25519))));
    queue_jobs[0].push_back(job_build(0, CURVE_PALLAS, 4, pallas_encode(pallas_generator())));
    queue_jobs[0].push_back(job_build(0, CURVE_PALLAS, 3, '0));
    queue_jobs[1].push_back(job_build(1, CURVE_PALLAS, 3, pallas_encode(pallas_rand_point())));
    queue_jobs[1].push_back(job_build(1, CURVE_ED25519, 1, compress(rand_point(CURVE_ED25519))));
    queue_jobs[1].push_back(job_build(1, CURVE_PALLAS, 5,
                                      pallas_encode(pallas_neg(pallas_rand_point()))));
    pallas_build_queued();
    if (!pallas_equal(pallas_base(4), pallas_generator())) fail("slot 4 does not hold G");
    check_slot_state(3, SLOT_EMPTY);
    probe = job_build(0, CURVE_PALLAS, 0, '0);
    measured("build_pallas_cycles", longint'(ref_cycles[cycle_key(probe)]));

    // Commitments under backpressure
    pallas_commit_jobs();
    pallas_cross_slots();

    // The idle COMMIT2 span, and one count of one and two bases, each with
    // its own word count
    u_mem.set_stalls(0, 0, 0, 0, 0);
    u_entropy.set_max_gap(0);
    j = pallas_commit2(0, 4, 5, rand_fe(), rand_fe());
    pallas_run_counted(j);
    span_ref = j.span;
    measured("commit2_pallas_span_idle", span_ref);
    u_entropy.set_max_gap(8);
    for (int i = 0; i < 2; i++) begin
      j = pallas_commitn_rand(1, n[i], i);
      pallas_run_counted(j);
    end
    probe = pallas_commit2(0, 4, 5, '0, '0);
    measured("commit2_pallas_cycles", longint'(ref_cycles[cycle_key(probe)]));
    foreach (n[i]) begin
      probe = pallas_commitn_rand(0, n[i], 0);
      measured($sformatf("commitn_pallas_%0d_cycles", n[i]), longint'(ref_cycles[cycle_key(probe)]));
    end
    if (span_ref > PallasCommit2Target) begin
      target_missed($sformatf("COMMIT2 Pallas idle span %0d", span_ref));
    end

    // COMMIT2 span beside a loaded context 1 under random backpressure,
    // with COMMITN counts beside the load
    u_mem.set_stalls(30, 30, 30, 30, 30);
    span_max = 0;
    background_start(CURVE_ED25519);
    for (int i = 0; i < 3; i++) begin
      j = pallas_commit2(0, 4 + i % 2, 5 - i / 2, rand_fe(), rand_fe());
      run_job(j);
      background_note(j);
      if (j.span > span_max) span_max = j.span;
      if (i < 2) begin
        j = pallas_commitn_rand(0, n[i], i);
        run_job(j);
      end
    end
    background_stop("commit2_pallas_stalled");
    measured("commit2_pallas_span_stalled", span_max);
    if (span_max > PallasCommit2Target) begin
      target_missed($sformatf("COMMIT2 Pallas stalled span %0d", span_max));
    end
    u_mem.set_stalls(0, 0, 0, 0, 0);
    check_slot_curves();
    expect_alarm(1'b0);
    reg_expect(REG_ALARM, 32'd0);
    key_clear(8'h03);
    fail_missed_targets();
  endtask
