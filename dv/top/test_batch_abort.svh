// ============================================================================
// test_batch_abort.svh : BATCH aborted in each phase, then handed over
// ============================================================================

  // --------------------------------------------------------------------------
  // Steps
  // --------------------------------------------------------------------------
  // Waits for the first batch-area read of context k after the given cycle,
  // which is the first cycle of its compute phase
  static task automatic wait_batch_start(input int k, input longint unsigned after,
                                         output longint unsigned start);
    longint unsigned since = cycle;
    batch_phases_t ph = batch_phases(k, after);
    while (ph.start == 0) begin
      @(posedge clk);
      if (cycle - since > 200_000) fail($sformatf("context %0d read no batch row", k));
      ph = batch_phases(k, after);
    end
    start = ph.start;
  endtask

  // Aborts job j, then requires that the batch waiting in the other context
  // reads its first record within the abort bound. The cycle of that read is
  // left in handover_at, the job is passed by value and the caller names the
  // run in a variable, because the Verilator build crashed in a free after
  // this task, when it took a concatenated name, the job by reference and an
  // output argument.
  static longint unsigned handover_at;

  static task automatic abort_handover(input job_t victim, input string name);
    job_t j = victim;
    int k = j.ctx;
    longint unsigned handover;
    abort_checked(j, name);
    wait_record_read(1 - k, abort_cycle[k], handover);
    measured({name, "_handover"}, longint'(handover - abort_cycle[k]));
    if (handover - abort_cycle[k] > AbortTarget) begin
      fail($sformatf("%s: the waiting batch read its first record %0d cycles after the abort",
                     name, handover - abort_cycle[k]));
    end
    handover_at = handover;
  endtask

  // --------------------------------------------------------------------------
  // batch_abort
  // --------------------------------------------------------------------------
  static task automatic test_batch_abort();
    curve_e curve;
    string name;
    job_t ref_job;
    job_t victim;
    job_t next;
    batch_phases_t ph;
    longint unsigned start;
    longint unsigned at;
    longint unsigned run_start;
    longint unsigned offset[3];
    string phase_name[3] = '{"decompression", "main_loop", "finish"};
    string what;

    u_mem.set_stalls(0, 0, 0, 0, 0);
    for (int ci = 0; ci < 2; ci++) begin
      curve = curve_e'(ci);
      name  = curve_label(curve);

      // Phase cycles of a full run: decompression 500 cycles after its
      // first encoding read, the main loop and the finish at their middles
      ram_log_start();
      start = cycle;
      ref_job = job_batch(0, curve, 4);
      batch_fill_random(ref_job);
      run_batch(ref_job);
      ph = batch_phases(0, start);
      if (ph.start == 0 || ph.enc_read <= ph.start || ph.main_start <= ph.enc_read + 1000 ||
          ph.last_read <= ph.main_start || ph.start + ref_job.sw.cycles <= ph.last_read + 200) begin
        fail($sformatf("%s batch phases: start %0d, encoding read %0d, main loop %0d to %0d, end %0d",
                       name, ph.start, ph.enc_read, ph.main_start, ph.last_read,
                       ph.start + ref_job.sw.cycles));
      end
      offset[0] = ph.enc_read - ph.start + 500;
      offset[1] = (ph.main_start + ph.last_read) / 2 - ph.start;
      offset[2] = (ph.last_read + ph.start + ref_job.sw.cycles) / 2 - ph.start;
      measured({"batch_", name, "_4_main_loop_from"}, longint'(ph.main_start - ph.start));
      measured({"batch_", name, "_4_main_loop_to"}, longint'(ph.last_read - ph.start));

      // Intake: 64 records under stalled read data, aborted once the other
      // context's batch is queued behind
      u_mem.set_stalls(0, 0, 0, 50, 0);
      victim = job_batch(0, curve, 64);
      batch_fill_multiples(victim);
      start = cycle;
      submit(victim);
      wait_record_read(0, start, at);
      batch_queue_waiting(next, 1, curve);
      u_mem.set_stalls(0, 0, 0, 0, 0);
      what = {"batch_", name, "_intake"};
      abort_handover(victim, what);
      at = handover_at;
      if (record_reads_between(0, start, abort_cycle[0]) >= 64) begin
        fail("the intake ended before the abort");
      end

      // Decompression, main loop and finish, each context in turn
      for (int p = 0; p < 3; p++) begin
        victim = next;
        batch_queue_waiting(next, 1 - victim.ctx, curve);
        wait_batch_start(victim.ctx, at, run_start);
        while (cycle < run_start + offset[p]) @(posedge clk);
        what = {"batch_", name, "_", phase_name[p]};
        abort_handover(victim, what);
        at = handover_at;
        ph = batch_phases(victim.ctx, run_start - 1);
        if ((p == 0 && (ph.enc_read == 0 || ph.enc_read > abort_cycle[victim.ctx])) ||
            (p == 1 && (ph.main_start == 0 || ph.main_start > abort_cycle[victim.ctx])) ||
            (p == 2 && (ph.main_start == 0 || ph.last_read + 100 > abort_cycle[victim.ctx]))) begin
          fail($sformatf("%s: abort at compute cycle %0d is not in the %s", name,
                         abort_cycle[victim.ctx] - run_start, phase_name[p]));
        end
      end

      // The last batch runs in full with the count of the reference
      batch_finish(next);
      ram_log_on = 1'b0;
    end
    expect_alarm(1'b0);
    fail_missed_targets();
  endtask
