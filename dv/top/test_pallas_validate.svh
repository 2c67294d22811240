// ============================================================================
// test_pallas_validate.svh : Pallas VALIDATE and refused descriptors
// ============================================================================

  // --------------------------------------------------------------------------
  // Jobs
  // --------------------------------------------------------------------------
  static function automatic job_t pallas_validate_job(input int k, input fe_t enc);
    return job_point(k, MODE_VALIDATE, CURVE_PALLAS, enc);
  endfunction

  // Jobs of Ed25519 and Jubjub that run beside Pallas jobs
  static task automatic pallas_edwards_load(input int k);
    queue_jobs[k].push_back(job_point(k, MODE_VARMUL, CURVE_ED25519,
                                      compress(rand_point(CURVE_ED25519)), rand_fe()));
    queue_jobs[k].push_back(job_point(k, MODE_VALIDATE, CURVE_JUBJUB,
                                      compress(rand_point(CURVE_JUBJUB))));
    queue_jobs[k].push_back(job_reduce(k, CURVE_JUBJUB, rand_wide()));
    queue_jobs[k].push_back(job_hash(k, CURVE_ED25519, 1000, rand_person()));
    queue_jobs[k].push_back(job_point(k, MODE_VALIDATE, CURVE_ED25519,
                                      compress(order8_point(CURVE_ED25519))));
  endtask

  // --------------------------------------------------------------------------
  // Refused descriptors
  // --------------------------------------------------------------------------
  // A Pallas BATCH of 65 bases, curve 3 and curve bytes past it, in both
  // contexts, among jobs that run. The Pallas COMMIT2, COMMITN
  // and PEDHASH name EMPTY slots and end with SLOT, and the Pallas BUILD
  // runs.
  static task automatic pallas_refused();
    logic [7:0] raw_curves[3] = '{8'h04, 8'h80, 8'hff};
    int ar_from = ar_log.size();
    int aw_from = aw_log.size();
    fe_t [7:0] s;
    pallas_pt_t pt = pallas_rand_point();
    int refused = 0;
    job_t j;

    clear_queues();
    for (int k = 0; k < 2; k++) begin
      s = '0;
      s[0] = rand_fe();
      s[1] = rand_fe();
      queue_jobs[k].push_back(job_commit(k, CURVE_PALLAS, 2, slot_list(0, 1), s));
      queue_jobs[k].push_back(job_commitn(k, CURVE_PALLAS, 1, slot_list(0), s));
      queue_jobs[k].push_back(pallas_validate_job(k, pallas_encode(pt)));
      queue_jobs[k].push_back(job_commitn(k, CURVE_PALLAS, 8, slot_list(0, 1, 2, 3, 4, 5, 6, 7),
                                          s));
      queue_jobs[k].push_back(job_build(k, CURVE_PALLAS, 5 + k, pallas_encode(pt)));
      queue_jobs[k].push_back(job_reduce(k, CURVE_PALLAS, rand_wide()));
      j = job_batch(k, CURVE_PALLAS, BATCH_MAX + 1);
      for (int i = 0; i < 4; i++) batch_set(j, i, pallas_encode(pallas_rand_point()), rand_fe());
      queue_jobs[k].push_back(j);
      j = job_ped(k, CURVE_PALLAS, PED_SEG_BITS, 1'b0, 1'b0, slot_list(0));
      ped_fill(j);
      queue_jobs[k].push_back(j);
      queue_jobs[k].push_back(job_reduce(k, CURVE_ED25519, rand_wide()));

      // Curve 3, and bytes that the curve field cannot hold
      queue_jobs[k].push_back(job_reduce(k, curve_e'(3), rand_wide()));
      queue_jobs[k].push_back(job_point(k, MODE_VALIDATE, curve_e'(3), pallas_encode(pt)));
      queue_jobs[k].push_back(job_hash(k, curve_e'(3), 100, rand_person()));
      queue_jobs[k].push_back(job_commit(k, curve_e'(3), 2, slot_list(0, 1), s));
      queue_jobs[k].push_back(pallas_validate_job(k, pallas_encode(pallas_neg(pt))));
      foreach (raw_curves[i]) begin
        unique case (i)
          0:       j = job_reduce(k, CURVE_ED25519, rand_wide());
          1:       j = job_point(k, MODE_VALIDATE, CURVE_JUBJUB, compress(rand_point(CURVE_JUBJUB)));
          default: j = job_hash(k, CURVE_ED25519, 100, rand_person());
        endcase
        pallas_raw_curve(j, raw_curves[i] ^ 8'(k));
        queue_jobs[k].push_back(j);
      end
      queue_jobs[k].push_back(job_point(k, MODE_VALIDATE, CURVE_JUBJUB,
                                        compress(rand_point(CURVE_JUBJUB))));
    end
    run_queued();
    for (int k = 0; k < 2; k++) begin
      foreach (queue_jobs[k][i]) begin
        pallas_check_refused(queue_jobs[k][i], ar_from, aw_from);
        if (queue_jobs[k][i].sw.code == ST_BAD_DESC) refused++;
      end
    end
    if (refused != 2 * 8) fail($sformatf("%0d descriptors refused, expected 16", refused));
    for (int k = 0; k < 2; k++) begin
      foreach (queue_jobs[k][i]) begin
        if (queue_jobs[k][i].desc.curve == CURVE_PALLAS &&
            queue_jobs[k][i].desc.mode inside {MODE_COMMIT2, MODE_COMMITN, MODE_PEDHASH} &&
            queue_jobs[k][i].sw.code != ST_SLOT) begin
          fail($sformatf("context %0d Pallas %s on EMPTY slots ended with %s", k,
                         queue_jobs[k][i].desc.mode.name(), queue_jobs[k][i].sw.code.name()));
        end
      end
    end
    check_slot_state(5, SLOT_READY);
    check_slot_state(6, SLOT_READY);
    check_slot_curves();
    clear_queues();
  endtask

  // --------------------------------------------------------------------------
  // pallas_validate
  // --------------------------------------------------------------------------
  static task automatic test_pallas_validate();
    fe_t high = fe_t'(1) << 255;
    fe_t edges[7] = '{PALLAS_P, PALLAS_P | high, PALLAS_P + fe_t'(1), high - fe_t'(1), '1, '0, high};
    pallas_dec_e edge_reasons[7] = '{PALLAS_DEC_X_RANGE, PALLAS_DEC_X_RANGE, PALLAS_DEC_X_RANGE,
                                     PALLAS_DEC_X_RANGE, PALLAS_DEC_X_RANGE, PALLAS_DEC_IDENTITY,
                                     PALLAS_DEC_NON_SQUARE};
    fe_t valid[$];
    fe_t invalid[$];
    pallas_dec_e reason[$];
    pallas_dec_e verdict;
    string lines[$];
    wide_t value;
    pallas_pt_t pt;
    fe_t enc;
    int count;
    job_t probe;

    check_pallas_constants();
    u_mem.set_stalls(25, 25, 25, 25, 25);

    // Valid: G and -G, random points and their negations, and every third
    // valid record of the vector file
    pt = pallas_generator();
    valid.push_back(pallas_encode(pt));
    valid.push_back(pallas_encode(pallas_neg(pt)));
    for (int i = 0; i < 3; i++) begin
      pt = pallas_rand_point();
      valid.push_back(pallas_encode(pt));
      valid.push_back(pallas_encode(pallas_neg(pt)));
    end
    pallas_lines("valid", lines);
    foreach (lines[i]) begin
      if (i % 3 != 0) continue;
      pallas_field(lines[i], 1, 64, 1'b1, value);
      valid.push_back(fe_t'(value));
    end
    foreach (valid[i]) begin
      if (pallas_decode(valid[i]).verdict != PALLAS_DEC_OK) begin
        fail($sformatf("model rejects valid encoding %h", valid[i]));
      end
    end

    // Edge encodings: x at p, above p and at 2^255 - 1 with both values of
    // bit 255, x = 0 with bit 255 and without it (the identity), and
    // non-squares with both signs
    foreach (edges[i]) begin
      invalid.push_back(edges[i]);
      reason.push_back(edge_reasons[i]);
    end
    for (int i = 0; i < 2; i++) begin
      enc = pallas_non_square_enc();
      invalid.push_back(enc & ~high);
      reason.push_back(PALLAS_DEC_NON_SQUARE);
      invalid.push_back(enc | high);
      reason.push_back(PALLAS_DEC_NON_SQUARE);
    end
    pallas_lines("invalid", lines);
    foreach (lines[i]) begin
      pallas_field(lines[i], 1, 64, 1'b1, value);
      invalid.push_back(fe_t'(value));
      reason.push_back(pallas_decode(fe_t'(value)).verdict);
    end
    foreach (invalid[i]) begin
      verdict = pallas_decode(invalid[i]).verdict;
      if (verdict != reason[i] || verdict == PALLAS_DEC_OK) begin
        fail($sformatf("model gives encoding %h verdict %s", invalid[i], verdict.name()));
      end
    end

    // Both contexts at once, valid and invalid interleaved
    clear_queues();
    count = 0;
    for (int i = 0; i < valid.size() || i < invalid.size(); i++) begin
      if (i < valid.size()) begin
        queue_jobs[count%2].push_back(pallas_validate_job(count % 2, valid[i]));
        count++;
      end
      if (i < invalid.size()) begin
        queue_jobs[count%2].push_back(pallas_validate_job(count % 2, invalid[i]));
        count++;
      end
    end
    run_queued();
    $display("INFO %0d valid and %0d invalid Pallas encodings judged", valid.size(),
             invalid.size());

    // Pallas in one context while the other runs Ed25519 and Jubjub jobs
    for (int k = 0; k < 2; k++) begin
      clear_queues();
      for (int i = 0; i < 8; i++) begin
        enc = (i % 2 == 0) ? valid[$urandom_range(0, valid.size() - 1)] :
            invalid[$urandom_range(0, invalid.size() - 1)];
        queue_jobs[k].push_back(pallas_validate_job(k, enc));
      end
      pallas_edwards_load(1 - k);
      run_queued();
    end

    // Each context alone, with no stalls
    u_mem.set_stalls(0, 0, 0, 0, 0);
    for (int k = 0; k < 2; k++) begin
      probe = pallas_validate_job(k, valid[$urandom_range(0, valid.size() - 1)]);
      pallas_run_alone(probe);
      probe = pallas_validate_job(k, invalid[$urandom_range(0, invalid.size() - 1)]);
      pallas_run_alone(probe);
    end
    probe = pallas_validate_job(0, '0);
    if (!ref_cycles.exists(cycle_key(probe))) fail("no Pallas VALIDATE ran");
    measured("validate_pallas_cycles", longint'(ref_cycles[cycle_key(probe)]));

    // Refused descriptors under backpressure
    u_mem.set_stalls(25, 25, 25, 25, 25);
    pallas_refused();
    u_mem.set_stalls(0, 0, 0, 0, 0);
    expect_alarm(1'b0);
    reg_expect(REG_ALARM, 32'd0);
  endtask
