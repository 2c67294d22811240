// ============================================================================
// test_pallas_pedhash.svh : Pallas PEDHASH, both outputs
// ============================================================================

  // --------------------------------------------------------------------------
  // Jobs
  // --------------------------------------------------------------------------
  // S segments of a random message, bases over the Pallas slots 4 to 6 from
  // 4 + first on
  static function automatic job_t pallas_ped_job(input int k, input int segments, input logic commit,
                                                 input logic u_out, input int first);
    logic [7:0][2:0] bases;
    int unsigned bit_len = $urandom_range(int'(PED_SEG_BITS) * (segments - 1) + 1,
                                          int'(PED_SEG_BITS) * segments);
    job_t j;
    for (int i = 0; i < MAX_BASES; i++) bases[i] = 3'(4 + (first + i) % 3);
    j = job_ped(k, CURVE_PALLAS, bit_len, commit, u_out, bases);
    ped_fill(j, 1'($urandom_range(0, 1)));
    return j;
  endfunction

  // The same job with the other output, for the other context
  static function automatic job_t pallas_ped_twin(input job_t j);
    job_t twin = j;
    twin.ctx = 1 - j.ctx;
    twin.desc.ped_u = !j.desc.ped_u;
    twin.desc.tag = 16'($urandom());
    return twin;
  endfunction

  // --------------------------------------------------------------------------
  // pallas_pedhash
  // --------------------------------------------------------------------------
  static task automatic test_pallas_pedhash();
    fe_t corners[4] = '{'0, PALLAS_Q, PALLAS_Q - fe_t'(1), '1};
    fe_t [7:0] s;
    fe_t seg;
    pallas_pt_t pt;
    string key;
    string keys[$];
    job_t j;
    job_t twin;
    int twins[$];
    int identities;
    int k;
    longint limit;

    check_pallas_constants();

    // Pallas slots 4 to 6 from random points, Jubjub in slot 2, and x = p
    // into the EMPTY slot 3 (INVALID, slot left EMPTY)
    u_mem.set_stalls(25, 25, 25, 25, 25);
    clear_queues();
    queue_jobs[0].push_back(job_build(0, CURVE_PALLAS, 4, pallas_encode(pallas_rand_point())));
    queue_jobs[0].push_back(job_build(0, CURVE_JUBJUB, 2, compress(rand_point(CURVE_JUBJUB))));
    queue_jobs[1].push_back(job_build(1, CURVE_PALLAS, 5, pallas_encode(pallas_rand_point())));
    queue_jobs[1].push_back(job_build(1, CURVE_PALLAS, 3, PALLAS_P | (fe_t'(1) << 255)));
    queue_jobs[1].push_back(job_build(1, CURVE_PALLAS, 6, pallas_encode(pallas_rand_point())));
    pallas_build_queued();
    check_slot_state(3, SLOT_EMPTY);

    // Every shape with both outputs: each job in one context and its twin
    // of the other output in the other
    key_write(2, '1);
    for (int segments = 1; segments <= 3; segments++) begin
      for (int c = 0; c < 2; c++) begin
        k = (segments + c) % 2;
        j = pallas_ped_job(k, segments, 1'(c), 1'(c), segments);
        queue_jobs[k].push_back(j);
        queue_jobs[1-k].push_back(pallas_ped_twin(j));
        twins.push_back(k);
        twins.push_back(queue_jobs[k].size() - 1);
        twins.push_back(queue_jobs[1-k].size() - 1);
      end
    end

    // r at 0, q, q - 1 and 2^256 - 1 and from the all-ones key, messages of
    // ones and of zeros
    for (k = 0; k < 2; k++) begin
      for (int i = 0; i < 2; i++) begin
        j = pallas_ped_job(k, 1 + i, 1'b1, 1'(i), k);
        ped_set_r(j, corners[2*k+i]);
        queue_jobs[k].push_back(j);
      end
    end
    j = pallas_ped_job(0, 2, 1'b1, 1'b1, 1);
    ped_key_r(j, 2);
    queue_jobs[0].push_back(j);
    j = pallas_ped_job(1, 3, 1'b0, 1'b0, 2);
    ped_fill_message(j, 1'b1);
    queue_jobs[1].push_back(j);
    j = pallas_ped_job(1, 1, 1'b1, 1'b1, 0);
    ped_fill_message(j, 1'b0);
    queue_jobs[1].push_back(j);

    // The identity: R = G_0 and r = q - <M_0>, one output in each context
    for (k = 0; k < 2; k++) begin
      j = pallas_ped_job(k, 1, 1'b1, 1'(k), k);
      j.desc.slots[1] = j.desc.slots[0];
      seg = ped_segment_scalar(CURVE_PALLAS, ped_message(j.opnd, int'(j.desc.msg_len)),
                               int'(j.desc.msg_len), 0);
      ped_set_r(j, pallas_s_reduce(PALLAS_Q - seg));
      queue_jobs[k].push_back(j);
    end

    // COMMITN of one to four bases, for the counts
    for (int n = 1; n <= 4; n++) begin
      for (int i = 0; i < MAX_BASES; i++) s[i] = rand_fe();
      queue_jobs[n%2].push_back(job_commitn(n % 2, CURVE_PALLAS, n, slot_list(4, 5, 6, 4), s));
    end
    pallas_run_words();
    pallas_check_points();

    // Each encoding decodes to the x of its twin
    for (int t = 0; t < twins.size(); t += 3) begin
      k = twins[t];
      j = queue_jobs[k][twins[t+1]];
      twin = queue_jobs[1-k][twins[t+2]];
      if (j.desc.ped_u) begin
        j = twin;
        twin = queue_jobs[k][twins[t+1]];
      end
      pallas_result_point(j, pt);
      if (twin.result != pt.x) begin
        fail($sformatf("%s: encoding %h, u output %h", cycle_key(j), j.result, twin.result));
      end
    end

    // Identity results of both outputs
    identities = 0;
    for (k = 0; k < 2; k++) begin
      foreach (queue_jobs[k][i]) begin
        if (queue_jobs[k][i].desc.mode == MODE_PEDHASH && queue_jobs[k][i].sw.code == ST_OK &&
            queue_jobs[k][i].exp.result == '0 && queue_jobs[k][i].result == '0) begin
          identities++;
        end
      end
    end
    if (identities < 2) fail($sformatf("%0d PEDHASH identities written, expected 2", identities));

    // Counts: each shape in both contexts, at most COMMITN's plus 300
    for (int segments = 1; segments <= 3; segments++) begin
      for (int c = 0; c < 2; c++) begin
        keys.push_back(ped_count_key(CURVE_PALLAS, segments, 1'(c)));
        j = job_commitn(0, CURVE_PALLAS, segments + c, '0, '0);
        key = cycle_key(j);
        if (!ref_cycles.exists(key) || !ref_cycles.exists(keys[keys.size()-1])) begin
          fail($sformatf("no %s or %s ran", key, keys[keys.size()-1]));
        end
        limit = longint'(ref_cycles[key]) + 300;
        measured($sformatf("pedhash_pallas_s%0d_c%0d_cycles", segments, c),
                 longint'(ref_cycles[keys[keys.size()-1]]));
        if (longint'(ref_cycles[keys[keys.size()-1]]) > limit) begin
          fail($sformatf("%s takes %0d cycles, more than %s plus 300 (%0d)", keys[keys.size()-1],
                         ref_cycles[keys[keys.size()-1]], key, ref_cycles[key]));
        end
      end
    end
    pallas_both_contexts(keys);
    $display("INFO %0d and %0d Pallas PEDHASH and COMMITN jobs matched in contexts 0 and 1",
             queue_jobs[0].size(), queue_jobs[1].size());

    // Slots of another curve on either side, and one job alone with its
    // own word count
    clear_queues();
    for (k = 0; k < 2; k++) begin
      j = pallas_ped_job(k, 2, 1'b0, 1'(k), 0);
      j.desc.slots[k] = 3'd2;
      queue_jobs[k].push_back(j);
      j = job_ped(k, CURVE_JUBJUB, 100, 1'b1, 1'(k), slot_list(2, 4 + k));
      ped_fill(j);
      queue_jobs[k].push_back(j);
      queue_jobs[k].push_back(job_commit(k, CURVE_PALLAS, 2, slot_list(4, 2), s));
      queue_jobs[k].push_back(job_commitn(k, CURVE_JUBJUB, 1, slot_list(5 + k), s));
      j = job_ped(k, CURVE_JUBJUB, 100, 1'b0, 1'(k), slot_list(2));
      ped_fill(j);
      queue_jobs[k].push_back(j);
    end
    run_queued();
    for (k = 0; k < 2; k++) begin
      foreach (queue_jobs[k][i]) begin
        if ((queue_jobs[k][i].sw.code == ST_SLOT) != (i < 4)) begin
          fail($sformatf("context %0d %s on slots %h ended with %s", k,
                         cycle_key(queue_jobs[k][i]), queue_jobs[k][i].desc.slots,
                         queue_jobs[k][i].sw.code.name()));
        end
      end
    end
    u_mem.set_stalls(0, 0, 0, 0, 0);
    j = pallas_ped_job(1, 3, 1'b1, 1'b1, 1);
    pallas_run_counted(j);
    check_slot_curves();
    expect_alarm(1'b0);
    reg_expect(REG_ALARM, 32'd0);
    key_clear(8'h04);
    clear_queues();
  endtask
