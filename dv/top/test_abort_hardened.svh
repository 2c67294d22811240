// ============================================================================
// test_abort_hardened.svh : abort during blinding and BUILD's masked walk
// ============================================================================

  // --------------------------------------------------------------------------
  // abort_hardened
  // --------------------------------------------------------------------------
  // Abort of context k, then idle and ABORTED within the bound
  static task automatic abort_checked(inout job_t j, input string name);
    logic [31:0] value;
    abort_ctx(j.ctx);
    do begin
      reg_read(ctx_reg(j.ctx, CTX_STATUS), value);
      if (cycle - abort_cycle[j.ctx] > 10 * AbortTarget) fail($sformatf("context %0d still busy", j.ctx));
    end while (value[0]);
    measured($sformatf("abort_%s_to_idle", name), longint'(cycle - abort_cycle[j.ctx]));
    if (cycle - abort_cycle[j.ctx] > AbortTarget) begin
      fail($sformatf("%s: context %0d busy %0d cycles after the abort", name, j.ctx,
                     cycle - abort_cycle[j.ctx]));
    end
    aborted_job_checks(j, 1'b1);
    ring_restart(j.ctx);
  endtask

  // Submits a job whose entropy is held after the Z word until hold cycles
  // after its descriptor was accepted, and returns when its last word is in
  static task automatic start_held(inout job_t j, input int unsigned hold,
                            output longint unsigned last_word);
    longint unsigned last_accept = desc_accept[j.ctx];
    int unsigned first = u_entropy.taken.size();
    @(negedge clk);
    u_entropy.set_word_limit(1);
    submit(j);
    wait_accept(j.ctx, last_accept);
    repeat (hold) @(posedge clk);
    @(negedge clk);
    u_entropy.set_word_limit(-1);
    while (u_entropy.taken.size() - first < job_entropy_words(j)) begin
      @(posedge clk);
      if (cycle - desc_accept[j.ctx] > 100_000) begin
        fail($sformatf("%s took %0d of its %0d entropy words", cycle_key(j),
                       u_entropy.taken.size() - first, job_entropy_words(j)));
      end
    end
    last_word = u_entropy.taken_cycle[u_entropy.taken_cycle.size()-1];
  endtask

  static function automatic longint unsigned first_slot_access(input int k, input longint unsigned after);
    for (int i = 0; i < ram_log[k].size(); i++) begin
      if (ram_log[k][i].cycle > after && ram_log[k][i].row < NumSlots * SLOT_ROWS) begin
        return ram_log[k][i].cycle;
      end
    end
    return 0;
  endfunction

  static task automatic test_abort_hardened();
    curve_e curve;
    string name;
    job_t j, other;
    fe_t [7:0] s;
    longint unsigned last_word, lookup, window, offset;
    int slot;
    int points = 6;

    build_random(CURVE_ED25519, 0, 2);
    build_random(CURVE_JUBJUB, 2, 2);
    u_mem.set_stalls(0, 0, 0, 0, 0);

    // Abort between the last entropy word and the first lookup, where the
    // scalars are reduced and blinded
    for (int ci = 0; ci < 2; ci++) begin
      curve = curve_e'(ci);
      name  = (curve == CURVE_JUBJUB) ? "jubjub" : "ed25519";
      for (int i = 0; i < 8; i++) s[i] = rand_fe();
      j = job_commitn(0, curve, 8, slot_list(2 * ci, 2 * ci + 1, 2 * ci, 2 * ci + 1, 2 * ci,
                                             2 * ci + 1, 2 * ci, 2 * ci + 1), s);
      ram_log_start();
      start_held(j, 400, last_word);
      wait_status(j);
      check_job(j);
      lookup = first_slot_access(0, last_word);
      if (lookup == 0) fail("COMMITN made no lookup");
      window = lookup - last_word;
      measured($sformatf("commitn8_%s_entropy_to_lookup", name), longint'(window));
      for (int p = 0; p < points; p++) begin
        offset = window * longint'(2 * p + 1) / longint'(2 * points);
        j = job_commitn(0, curve, 8, slot_list(2 * ci, 2 * ci + 1, 2 * ci, 2 * ci + 1, 2 * ci,
                                               2 * ci + 1, 2 * ci, 2 * ci + 1), s);
        ram_log_start();
        start_held(j, 400, last_word);
        while (cycle < last_word + offset) @(posedge clk);
        abort_checked(j, $sformatf("blinding_%s_%0d", name, p));
        if (first_slot_access(0, last_word) != 0 && first_slot_access(0, last_word) < abort_cycle[0]) begin
          fail($sformatf("the abort at offset %0d came after the first lookup", offset));
        end
      end
      ram_log_on = 1'b0;
    end

    // Abort during the masked walk of BUILD, found by its first slot write,
    // with the other context running
    for (int ci = 0; ci < 2; ci++) begin
      curve = curve_e'(ci);
      name  = (curve == CURVE_JUBJUB) ? "jubjub" : "ed25519";
      slot  = 6 + ci;
      for (int round = 0; round < 3; round++) begin
        longint unsigned start;
        other = job_point(0, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe());
        submit(other);
        ram_log_start();
        j = job_build(1, curve, slot, compress(rand_point(curve)));
        submit(j);
        start = cycle;
        while (ram_slot_writes[1] == 0) begin
          @(posedge clk);
          if (cycle - start > 200_000) fail("BUILD wrote no slot row");
        end
        repeat ((round == 0) ? 50 : (round == 1) ? 4500 : 9000) @(posedge clk);
        abort_checked(j, $sformatf("build_walk_%s_%0d", name, round));
        ram_log_on = 1'b0;
        for (int i = 0; i < ram_log[1].size(); i++) begin
          if (!ram_log[1][i].write && ram_log[1][i].row < NumSlots * SLOT_ROWS &&
              ram_log[1][i].cycle < abort_cycle[1]) begin
            fail($sformatf("BUILD %s read its slot rows before the abort, after the walk", name));
          end
        end
        check_slot_state(slot, SLOT_EMPTY);
        slots[slot] = '0;
        wait_status(other);
        check_job(other);

        // A job naming the slot ends with SLOT, and the slot builds again
        s[0] = rand_fe();
        s[1] = rand_fe();
        j = job_commit(1, curve, 2, slot_list(slot, 2 * ci), s);
        run_job(j);
        if (j.sw.code != ST_SLOT) fail($sformatf("job on an aborted BUILD's slot ended with %s",
                                                 j.sw.code.name()));
      end
      j = job_build(1, curve, slot, compress(rand_point(curve)));
      run_job(j);
      check_slot_state(slot, SLOT_READY);
      j = job_commit(0, curve, 2, slot_list(slot, 2 * ci), s);
      run_job(j);
    end
    expect_alarm(1'b0);
  endtask
