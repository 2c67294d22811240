// ============================================================================
// test_pallas_varmul.svh : Pallas VARMUL results, rows and spans
// ============================================================================

  localparam longint PallasVarmulTarget = 46000;

  typedef fe_t pallas_enc_q_t[$];

  // --------------------------------------------------------------------------
  // Jobs
  // --------------------------------------------------------------------------
  static function automatic job_t pv_job(input int k, input fe_t enc, input fe_t scalar);
    return job_point(k, MODE_VARMUL, CURVE_PALLAS, enc, scalar);
  endfunction

  // k from key slot slot, beside a decoy k in memory
  static function automatic job_t pv_key_job(input int k, input fe_t enc, input int slot);
    job_t j = pv_job(k, enc, rand_fe());
    j.desc.key_sel[0] = '{en: 1'b1, slot: 3'(slot), scalar: 3'd0};
    return j;
  endfunction

  static function automatic fe_t pv_rand_enc();
    return pallas_encode(pallas_rand_point());
  endfunction

  // Encodings that decoding rejects: x at p, above p and at 2^255 - 1 with
  // either bit 255, x = 0 with bit 255 and without it (the identity), and
  // non-squares of both signs
  static function automatic pallas_enc_q_t pv_invalid_encodings();
    fe_t high = fe_t'(1) << 255;
    fe_t enc = pallas_non_square_enc();
    pallas_enc_q_t list;
    list.push_back(PALLAS_P);
    list.push_back(PALLAS_P | high);
    list.push_back(PALLAS_P + fe_t'(1));
    list.push_back(high - fe_t'(1));
    list.push_back('0);
    list.push_back(high);
    list.push_back(enc & ~high);
    list.push_back(enc | high);
    return list;
  endfunction

  static function automatic bit pv_listed(input fe_t enc, input pallas_enc_q_t list);
    foreach (list[i]) if (list[i] == enc) return 1'b1;
    return 1'b0;
  endfunction

  // A job of the queues that ended OK with a result other than want
  static task automatic pv_expect_result(input job_t j, input fe_t want, input string what);
    if (j.sw.code != ST_OK || j.result != want) begin
      fail($sformatf("context %0d VARMUL of %s ended with %s and %h, expected OK and %h", j.ctx,
                     what, j.sw.code.name(), j.result, want));
    end
  endtask

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  // Random and corner scalars, key-slot scalars, G, negated points and the
  // rejected encodings, in both contexts under 25 % stalls. The points P of
  // the corner scalars pass VALIDATE first.
  static task automatic pv_results();
    fe_t high = fe_t'(1) << 255;
    fe_t corners[5] = '{'0, fe_t'(1), PALLAS_Q - fe_t'(1), PALLAS_Q, '1};
    pallas_enc_q_t invalid = pv_invalid_encodings();
    fe_t enc[2];
    int first_corner[2];

    key_write(0, '1);
    key_write(1, rand_wide());
    clear_queues();
    for (int k = 0; k < 2; k++) begin
      enc[k] = pv_rand_enc();
      queue_jobs[k].push_back(job_point(k, MODE_VALIDATE, CURVE_PALLAS, enc[k]));
    end
    pallas_run_words();
    for (int k = 0; k < 2; k++) begin
      if (queue_jobs[k][0].sw.code != ST_OK) fail($sformatf("context %0d: P not valid", k));
    end

    clear_queues();
    for (int k = 0; k < 2; k++) begin
      queue_jobs[k].push_back(pv_job(k, pv_rand_enc(), rand_fe()));
      queue_jobs[k].push_back(pv_job(k, pallas_encode(pallas_generator()), rand_fe()));
      queue_jobs[k].push_back(pv_job(k, pallas_encode(pallas_neg(pallas_rand_point())),
                                     pallas_rand_scalar()));
      first_corner[k] = queue_jobs[k].size();
      foreach (corners[i]) queue_jobs[k].push_back(pv_job(k, enc[k], corners[i]));
      queue_jobs[k].push_back(pv_key_job(k, enc[k], 0));
      queue_jobs[k].push_back(pv_key_job(k, pv_rand_enc(), 1));
      foreach (invalid[i]) begin
        if (i % 2 == k) queue_jobs[k].push_back(pv_job(k, invalid[i], rand_fe()));
      end
    end
    pallas_run_words();
    pallas_check_points();
    pallas_both_contexts('{cycle_key(pv_job(0, '0, '0))});

    // k = 0 and q give 32 zero bytes, k = 1 gives P and q - 1 gives -P
    for (int k = 0; k < 2; k++) begin
      pv_expect_result(queue_jobs[k][first_corner[k]], '0, "k = 0");
      pv_expect_result(queue_jobs[k][first_corner[k]+1], enc[k], "k = 1");
      pv_expect_result(queue_jobs[k][first_corner[k]+2], enc[k] ^ high, "k = q - 1");
      pv_expect_result(queue_jobs[k][first_corner[k]+3], '0, "k = q");
      foreach (queue_jobs[k][i]) begin
        if (pv_listed(queue_jobs[k][i].opnd[255:0], invalid) &&
            queue_jobs[k][i].sw.code != ST_INVALID) begin
          fail($sformatf("context %0d VARMUL of %h ended with %s", k,
                         queue_jobs[k][i].opnd[255:0], queue_jobs[k][i].sw.code.name()));
        end
      end
    end
    check_keys_intact(8'h03);
    clear_queues();
  endtask

  // Pallas VARMUL in one context while the other runs Edwards jobs: the
  // counts of both contexts equal those of the queues above. Each context
  // also takes the x = 0 encoding that it did not take there.
  static task automatic pv_beside_edwards();
    for (int k = 0; k < 2; k++) begin
      clear_queues();
      queue_jobs[k].push_back(pv_job(k, pv_rand_enc(), rand_fe()));
      queue_jobs[k].push_back(pv_job(k, (k == 0) ? fe_t'(1) << 255 : '0, rand_fe()));
      pallas_edwards_load(1 - k);
      run_queued();
    end
    clear_queues();
  endtask

  // --------------------------------------------------------------------------
  // pallas_varmul
  // --------------------------------------------------------------------------
  static task automatic test_pallas_varmul();
    job_t probe;
    check_pallas_constants();
    u_mem.set_stalls(25, 25, 25, 25, 25);
    pv_results();
    pv_beside_edwards();
    u_mem.set_stalls(0, 0, 0, 0, 0);
    probe = pv_job(0, '0, '0);
    measured("varmul_pallas_cycles", longint'(ref_cycles[cycle_key(probe)]));
    expect_alarm(1'b0);
    reg_expect(REG_ALARM, 32'd0);
  endtask

  // --------------------------------------------------------------------------
  // pallas_varmul_rows
  // --------------------------------------------------------------------------
  // Every job runs alone, with no stalls and entropy always offered, so its
  // span is the idle span of its context. The k-table walk runs in context 1
  // under masks 0, 3 and 5, and the other masks in alternate contexts.
  static task automatic test_pallas_varmul_rows();
    logic [2:0] masks[5] = '{3'd1, 3'd2, 3'd4, 3'd6, 3'd7};
    longint spans[2][$];
    longint span_max = 0;
    row_list_t rows;
    job_t j;

    check_pallas_constants();
    key_write(3, rand_wide());
    u_mem.set_stalls(0, 0, 0, 0, 0);
    u_entropy.set_max_gap(0);

    run_walk(pv_job(1, pv_rand_enc(), rand_fe()));
    foreach (masks[m]) begin
      j = (m == 2) ? pv_key_job(m % 2, pv_rand_enc(), 3) : pv_job(m % 2, pv_rand_enc(), rand_fe());
      run_rows(j, job_script(j, $urandom(), ($urandom() & 32'hffff_fff8) | 32'(masks[m])), rows);
      if (j.sw.code != ST_OK) fail($sformatf("VARMUL with mask %0d ended with %s", masks[m],
                                             j.sw.code.name()));
      spans[j.ctx].push_back(j.span);
    end
    j = pv_job(1, pv_rand_enc(), rand_fe());
    run_rows(j, job_script(j, 32'h0, 32'h0), rows);
    spans[1].push_back(j.span);
    j = pv_job(0, pv_rand_enc(), rand_fe());
    run_rows(j, job_script(j, '1, '1), rows);
    spans[0].push_back(j.span);

    // Idle spans: equal within a context, and within the budget
    for (int k = 0; k < 2; k++) begin
      foreach (spans[k][i]) begin
        if (spans[k][i] != spans[k][0]) begin
          fail($sformatf("context %0d Pallas VARMUL span %0d, earlier %0d", k, spans[k][i],
                         spans[k][0]));
        end
      end
      measured($sformatf("varmul_pallas_span_idle_ctx%0d", k), spans[k][0]);
      if (spans[k][0] > span_max) span_max = spans[k][0];
    end
    measured("varmul_pallas_cycles", longint'(ref_cycles[cycle_key(j)]));
    if (span_max > PallasVarmulTarget) begin
      fail($sformatf("Pallas VARMUL span %0d, at most %0d", span_max, PallasVarmulTarget));
    end
    expect_alarm(1'b0);
  endtask
