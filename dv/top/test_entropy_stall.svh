// ============================================================================
// test_entropy_stall.svh : withheld and slow entropy
// ============================================================================

  // --------------------------------------------------------------------------
  // entropy_stall
  // --------------------------------------------------------------------------
  // Runs a job alone with only given words offered until wait cycles after
  // its descriptor was accepted
  static task automatic run_withheld(inout job_t j, input int words, input int unsigned wait_cycles);
    longint unsigned last_accept = desc_accept[j.ctx];
    int unsigned first = u_entropy.taken.size();
    @(negedge clk);
    u_entropy.set_word_limit(words);
    submit(j);
    wait_accept(j.ctx, last_accept);
    repeat (wait_cycles) @(posedge clk);
    @(negedge clk);
    if (u_entropy.taken.size() - first > words) begin
      fail($sformatf("%s took %0d words with %0d offered", cycle_key(j),
                     u_entropy.taken.size() - first, words));
    end
    u_entropy.set_word_limit(-1);
    wait_status(j);
    check_job(j);
    if (u_entropy.taken.size() - first != job_entropy_words(j)) begin
      fail($sformatf("%s took %0d entropy words", cycle_key(j), u_entropy.taken.size() - first));
    end
  endtask

  static task automatic test_entropy_stall();
    curve_e curve;
    string name;
    job_t j;
    fe_t [7:0] s;
    longint span_free, span_short, span_long;
    int unsigned short_wait = 600;
    int unsigned long_wait = 1600;
    mode_e modes[3] = '{MODE_COMMIT2, MODE_COMMITN, MODE_VARMUL};

    share_common_slots();
    u_mem.set_stalls(0, 0, 0, 0, 0);
    u_entropy.set_max_gap(0);
    for (int ci = 0; ci < 2; ci++) begin
      curve = curve_e'(ci);
      name  = (curve == CURVE_JUBJUB) ? "jubjub" : "ed25519";
      for (int m = 0; m < 3; m++) begin
        for (int run = 0; run < 3; run++) begin
          for (int i = 0; i < 8; i++) s[i] = rand_fe();
          if (modes[m] == MODE_VARMUL) begin
            j = job_point(ci, MODE_VARMUL, curve, compress(rand_point(curve)), s[0]);
          end else if (modes[m] == MODE_COMMITN) begin
            j = job_commitn(ci, curve, 3, slot_list(2 * ci, 2 * ci + 1, 2 * ci), s);
          end else begin
            j = job_commit(ci, curve, 2, slot_list(2 * ci, 2 * ci + 1), s);
          end
          unique case (run)
            0: begin
              run_job(j);
              span_free = j.span;
            end
            1: begin
              run_withheld(j, 2 + ci, short_wait);
              span_short = j.span;
            end
            default: begin
              run_withheld(j, 2 + ci, long_wait);
              span_long = j.span;
            end
          endcase
        end

        // check_cycles has held every compute count equal to the free run's
        measured($sformatf("entropy_stall_%s_%s_growth", name, modes[m].name()),
                 span_long - span_free);
        if (span_long - span_short != longint'(long_wait - short_wait)) begin
          fail($sformatf("%s %s: a wait %0d cycles longer lengthened the span by %0d",
                         name, modes[m].name(), long_wait - short_wait, span_long - span_short));
        end
        if (span_short <= span_free || span_short > span_free + longint'(short_wait)) begin
          fail($sformatf("%s %s: span %0d free, %0d with entropy held %0d cycles after accept",
                         name, modes[m].name(), span_free, span_short, short_wait));
        end
      end
    end
    u_entropy.set_max_gap(8);
  endtask

  // --------------------------------------------------------------------------
  // entropy_both
  // --------------------------------------------------------------------------
  // Every mode on both contexts, started together under a slow source
  static task automatic test_entropy_both();
    job_t j;
    fe_t [7:0] s;
    int unsigned first;
    int unsigned expected_words = 0;
    curve_e curve;

    build_random(CURVE_ED25519, 0, 2);
    build_random(CURVE_JUBJUB, 2, 2);
    for (int i = 0; i < 8; i++) s[i] = rand_fe();

    // Reference counts with a fast source, one job of each kind alone
    clear_queues();
    u_entropy.set_max_gap(0);
    for (int ci = 0; ci < 2; ci++) begin
      curve = curve_e'(ci);
      queue_jobs[ci].push_back(job_commit(ci, curve, 2, slot_list(2 * ci, 2 * ci + 1), s));
      queue_jobs[ci].push_back(job_commitn(ci, curve, 8, slot_list(2 * ci, 2 * ci + 1, 2 * ci,
                                                                   2 * ci + 1, 2 * ci, 2 * ci + 1,
                                                                   2 * ci, 2 * ci + 1), s));
      queue_jobs[ci].push_back(job_point(ci, MODE_VARMUL, curve, compress(rand_point(curve)), s[2]));
      queue_jobs[ci].push_back(job_reduce(ci, curve, rand_wide()));
      queue_jobs[ci].push_back(job_point(ci, MODE_VALIDATE, curve, compress(rand_point(curve))));
      queue_jobs[ci].push_back(job_build(ci, curve, 4 + ci, compress(rand_point(curve))));
    end
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < queue_jobs[k].size(); i++) begin
        j = queue_jobs[k][i];
        run_job(j);
      end
    end

    // The same kinds on both contexts at once, the curves crossed
    clear_queues();
    for (int k = 0; k < 2; k++) begin
      for (int ci = 0; ci < 2; ci++) begin
        curve = curve_e'(ci);
        queue_jobs[k].push_back(job_commitn(k, curve, 8, slot_list(2 * ci, 2 * ci + 1, 2 * ci,
                                                                   2 * ci + 1, 2 * ci, 2 * ci + 1,
                                                                   2 * ci, 2 * ci + 1), s));
        queue_jobs[k].push_back(job_commit(k, curve, 2, slot_list(2 * ci + 1, 2 * ci), s));
        queue_jobs[k].push_back(job_point(k, MODE_VARMUL, curve, compress(rand_point(curve)),
                                          rand_fe()));
        queue_jobs[k].push_back(job_reduce(k, curve, rand_wide()));
        queue_jobs[k].push_back(job_point(k, MODE_VALIDATE, curve, compress(rand_point(curve))));
      end
      queue_jobs[k].push_back(job_build(k, curve_e'(k), 6 + k, compress(rand_point(curve_e'(k)))));
    end
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < queue_jobs[k].size(); i++) expected_words += job_entropy_words(queue_jobs[k][i]);
    end
    u_entropy.set_max_gap(60);
    first = u_entropy.taken.size();
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < queue_jobs[k].size(); i++) begin
        j = queue_jobs[k][i];
        stage(j);
        queue_jobs[k][i] = j;
      end
    end
    fork
      ring_doorbell(0);
      ring_doorbell(1);
    join
    fork
      for (int i = 0; i < queue_jobs[0].size(); i++) begin
        j = queue_jobs[0][i];
        wait_status(j, 1_000_000);
        check_job(j);
      end
      for (int i = 0; i < queue_jobs[1].size(); i++) begin
        job_t j1 = queue_jobs[1][i];
        wait_status(j1, 1_000_000);
        check_job(j1);
      end
    join
    if (u_entropy.taken.size() - first != expected_words) begin
      fail($sformatf("the jobs took %0d entropy words, expected %0d",
                     u_entropy.taken.size() - first, expected_words));
    end
    u_entropy.set_max_gap(8);
    clear_queues();
  endtask
