// ============================================================================
// test_pallas_scalar.svh : Pallas REDUCE and HASH against the model
// ============================================================================

  // --------------------------------------------------------------------------
  // pallas_scalar
  // --------------------------------------------------------------------------
  static task automatic test_pallas_scalar();
    wide_t q = wide_t'(PALLAS_Q);
    wide_t values[$];
    string lines[$];
    wide_t x;
    wide_t s;
    int unsigned lengths[11] = '{0, 1, 127, 128, 129, 256, 300, 640, 1000, 1025, 4100};
    curve_e other;
    int k;
    job_t j;
    job_t probe[3];

    check_pallas_constants();
    u_mem.set_stalls(25, 25, 25, 25, 25);

    // REDUCE corners and random values, each in both contexts, with Ed25519
    // and Jubjub jobs among them
    values.push_back('0);
    values.push_back(q - wide_t'(1));
    values.push_back(q);
    values.push_back(q + wide_t'(1));
    values.push_back('1);
    values.push_back(wide_t'(PALLAS_P));
    values.push_back(q + q);
    values.push_back(q * q);
    values.push_back(q * q - wide_t'(1));
    values.push_back(wide_t'({256{1'b1}}));
    values.push_back(wide_t'(1) << 511);
    for (int i = 0; i < 8; i++) values.push_back(rand_wide());
    clear_queues();
    foreach (values[i]) begin
      for (k = 0; k < 2; k++) queue_jobs[k].push_back(job_reduce(k, CURVE_PALLAS, values[i]));
      if (i % 4 == 1) begin
        for (k = 0; k < 2; k++) begin
          other = curve_e'((k + i / 4) % 2);
          queue_jobs[k].push_back(job_reduce(k, other, (i == 1) ? wide_t'('1) : rand_wide()));
        end
      end
    end
    run_queued();
    for (k = 0; k < 2; k++) begin
      foreach (queue_jobs[k][i]) begin
        if (queue_jobs[k][i].desc.curve == CURVE_PALLAS && queue_jobs[k][i].result >= PALLAS_Q) begin
          fail($sformatf("REDUCE result %h is not below q", queue_jobs[k][i].result));
        end
      end
    end
    $display("INFO %0d Pallas REDUCE values matched in both contexts", values.size());

    // Reduce records of the vector file, whose values come from an
    // implementation of their own
    pallas_lines("reduce", lines);
    clear_queues();
    foreach (lines[i]) begin
      pallas_field(lines[i], 1, 128, 1'b0, x);
      pallas_field(lines[i], 2, 64, 1'b0, s);
      j = job_reduce(i % 2, CURVE_PALLAS, x);
      j.custom_expect = 1'b1;
      j.exp = '{code: ST_OK, has_result: 1'b1, result: fe_t'(s)};
      queue_jobs[i%2].push_back(j);
    end
    run_queued();
    $display("INFO %0d Pallas REDUCE records matched", lines.size());

    // One REDUCE count, the count of Ed25519 and Jubjub
    probe[0] = job_reduce(0, CURVE_PALLAS, '0);
    probe[1] = job_reduce(0, CURVE_ED25519, '0);
    probe[2] = job_reduce(0, CURVE_JUBJUB, '0);
    pallas_same_count(probe[0], probe[1]);
    pallas_same_count(probe[0], probe[2]);
    measured("reduce_pallas_cycles", longint'(ref_cycles[cycle_key(probe[0])]));

    // HASH of each length on Pallas in one context and on Ed25519 or Jubjub
    // in the other, and on Pallas in both contexts for some lengths
    clear_queues();
    foreach (lengths[i]) begin
      k = i % 2;
      other = curve_e'((i % 3 == 2) ? CURVE_JUBJUB : CURVE_ED25519);
      queue_jobs[k].push_back(job_hash(k, CURVE_PALLAS, lengths[i], rand_person()));
      queue_jobs[1-k].push_back(job_hash(1 - k, other, lengths[i], rand_person()));
      if (i % 4 == 0) begin
        queue_jobs[1-k].push_back(job_hash(1 - k, CURVE_PALLAS, lengths[i],
                                           person_text("Zcash_RedPallasH")));
      end
      if (i % 5 == 1) queue_jobs[k].push_back(job_hash(k, CURVE_JUBJUB, lengths[i], rand_person()));
    end
    hash_run_queued();
    foreach (lengths[i]) begin
      probe[0] = job_hash(0, CURVE_PALLAS, lengths[i], '0);
      probe[1] = job_hash(0, CURVE_ED25519, lengths[i], '0);
      probe[2] = job_hash(0, CURVE_JUBJUB, lengths[i], '0);
      if (ref_cycles.exists(cycle_key(probe[1]))) pallas_same_count(probe[0], probe[1]);
      if (ref_cycles.exists(cycle_key(probe[2]))) pallas_same_count(probe[0], probe[2]);
      if (!ref_cycles.exists(cycle_key(probe[1])) && !ref_cycles.exists(cycle_key(probe[2]))) begin
        fail($sformatf("no Edwards HASH of %0d bytes ran", lengths[i]));
      end
    end
    for (int c = 0; c < 2; c++) begin
      if (!hash_reduce_part.exists(curve_e'(c)) || !hash_reduce_part.exists(CURVE_PALLAS)) begin
        fail("a curve ran no HASH to a scalar");
      end
      if (hash_reduce_part[CURVE_PALLAS] != hash_reduce_part[curve_e'(c)]) begin
        fail($sformatf("HASH on Pallas takes %0d cycles past its blocks, on %s %0d",
                       hash_reduce_part[CURVE_PALLAS], curve_label(curve_e'(c)),
                       hash_reduce_part[curve_e'(c)]));
      end
    end
    measured("hash_pallas_reduce_cycles", longint'(hash_reduce_part[CURVE_PALLAS]));
    probe[0] = job_hash(0, CURVE_PALLAS, 1, '0);
    measured("hash_pallas_scalar_1_cycles", longint'(ref_cycles[cycle_key(probe[0])]));

    // A prefix into a key slot on Pallas beside one on Ed25519, and the
    // Pallas digest read back by an Ed25519 VARMUL
    key_write(0, rand_wide());
    clear_queues();
    j = job_hash(0, CURVE_PALLAS, 200, rand_person());
    hash_set_prefix(j, 0, 64);
    hash_set_dest(j, 1);
    queue_jobs[0].push_back(j);
    j = job_hash(1, CURVE_ED25519, 200, rand_person());
    hash_set_prefix(j, 0, 64);
    hash_set_dest(j, 2);
    queue_jobs[1].push_back(j);
    hash_run_queued();
    pallas_same_count(queue_jobs[0][0], queue_jobs[1][0]);
    check_keys_intact(key_valid);
    if (!key_valid[1]) fail("the Pallas HASH left its key slot not valid");
    j = job_point(0, MODE_VARMUL, CURVE_ED25519, compress(rand_point(CURVE_ED25519)), rand_fe());
    j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd1, scalar: 3'd0};
    run_job(j);

    // Each context alone
    u_mem.set_stalls(0, 0, 0, 0, 0);
    for (k = 0; k < 2; k++) begin
      j = job_reduce(k, CURVE_PALLAS, rand_wide());
      pallas_run_alone(j);
      j = job_hash(k, CURVE_PALLAS, 300, rand_person());
      pallas_run_alone(j);
    end
    expect_alarm(1'b0);
    clear_queues();
  endtask
