// ============================================================================
// test_pallas_abort.svh : Pallas aborts, a slot parity fault and a reset
// ============================================================================

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------
  localparam int PaEdSlot = 0;
  localparam int PaJubjubSlot = 2;
  localparam int PaFirstSlot = 4;
  localparam int PaSecondSlot = 5;
  localparam int PaBuildSlot = 6;

  // Phases after the last entropy word, from a reference run with the
  // table-RAM log: the first and the last slot lookup, their count and the
  // compute count
  typedef struct {
    longint unsigned first_lookup;
    longint unsigned last_lookup;
    int unsigned     lookups;
    longint unsigned compute;
  } pa_phases_t;

  // --------------------------------------------------------------------------
  // Jobs
  // --------------------------------------------------------------------------
  static function automatic job_t pa_commit2(input int k, input int g, input int h);
    fe_t [7:0] s = '0;
    s[0] = rand_fe();
    s[1] = rand_fe();
    return job_commit(k, CURVE_PALLAS, 2, slot_list(g, h), s);
  endfunction

  // A COMMIT2 of the other context on Ed25519 for context 0's aborts and on
  // Jubjub for context 1's
  static function automatic job_t pa_other(input int k);
    fe_t [7:0] s = '0;
    s[0] = rand_fe();
    s[1] = rand_fe();
    if (k == 0) return job_commit(1, CURVE_ED25519, 2, slot_list(PaEdSlot, PaEdSlot), s);
    return job_commit(0, CURVE_JUBJUB, 2, slot_list(PaJubjubSlot, PaJubjubSlot), s);
  endfunction

  // One segment and a commitment, over both Pallas slots
  static function automatic job_t pa_pedhash(input int k);
    job_t j = job_ped(k, CURVE_PALLAS, 150, 1'b1, 1'b0,
                      slot_list(PaFirstSlot, PaSecondSlot, PaFirstSlot, PaSecondSlot, PaFirstSlot,
                                PaSecondSlot, PaFirstSlot, PaSecondSlot));
    ped_fill(j);
    return j;
  endfunction

  // Two jobs of the other context, staged behind one doorbell, so that it
  // runs through the abort of a late phase
  static task automatic pa_start_others(input int k, output job_t others[2]);
    for (int i = 0; i < 2; i++) begin
      others[i] = pa_other(k);
      stage(others[i]);
    end
    ring_doorbell(1 - k);
  endtask

  static task automatic pa_check_others(inout job_t others[2]);
    for (int i = 0; i < 2; i++) begin
      wait_status(others[i]);
      check_job(others[i]);
      if (others[i].sw.code != ST_OK) begin
        fail($sformatf("context %0d %s beside the abort ended with %s", others[i].ctx,
                       cycle_key(others[i]), others[i].sw.code.name()));
      end
    end
  endtask

  // The next job of the context after the restart, with fresh operands,
  // started at once and checked once it ends
  static task automatic pa_next_start(input job_t j, output job_t next);
    next = j;
    next.custom_expect = 1'b0;
    next.desc.tag = 16'($urandom());
    if (next.desc.mode == MODE_PEDHASH) begin
      ped_fill(next);
    end else begin
      for (int i = 0; i < 2; i++) next.opnd[256*i+:256] = rand_fe();
    end
    submit(next);
  endtask

  static task automatic pa_next_finish(inout job_t next);
    wait_status(next);
    check_job(next);
    if (next.sw.code != ST_OK) begin
      fail($sformatf("context %0d %s after the abort ended with %s", next.ctx, cycle_key(next),
                     next.sw.code.name()));
    end
  endtask

  static task automatic pa_next_right(input job_t j);
    job_t next;
    pa_next_start(j, next);
    pa_next_finish(next);
  endtask

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------
  static task automatic pa_reference(inout job_t j, output pa_phases_t ph);
    longint unsigned last_word;
    ram_log_start();
    start_held(j, 200, last_word);
    wait_status(j);
    check_job(j);
    ram_log_on = 1'b0;
    if (j.sw.code != ST_OK) fail($sformatf("reference %s ended with %s", cycle_key(j),
                                           j.sw.code.name()));
    ph.first_lookup = first_slot_access(j.ctx, last_word);
    ph.last_lookup  = ped_last_slot_read(j.ctx);
    ph.lookups      = ped_slot_reads(j.ctx, cycle);
    ph.compute      = longint'(j.sw.cycles);
    if (ph.first_lookup == 0 || ph.lookups == 0) fail($sformatf("%s made no lookup", cycle_key(j)));
    ph.first_lookup -= last_word;
    ph.last_lookup  -= last_word;
    $display("INFO context %0d %s: first lookup %0d, last lookup %0d, %0d lookups, count %0d",
             j.ctx, cycle_key(j), ph.first_lookup, ph.last_lookup, ph.lookups, ph.compute);
    if (ph.last_lookup + 1000 > ph.compute) fail($sformatf("%s tail too short", cycle_key(j)));
  endtask

  // Operand read with the read data held, the other context running
  static task automatic pa_abort_opnd_read(input int k);
    job_t j, other;
    longint unsigned last_accept = desc_accept[k];
    int first_ar = ar_log.size();
    other = pa_other(k);
    ped_start_other(other);
    u_mem.set_holds(0, 0, 0, 1, 0);
    j = pa_commit2(k, PaFirstSlot, PaSecondSlot);
    submit(j);
    abort_wait_read(ring_addr(k, j.idx), ring_addr(k, j.idx) + 64, first_ar, "descriptor");
    u_mem.set_holds(0, 0, 0, 0, 0);
    while (desc_accept[k] <= last_accept) @(posedge clk);
    u_mem.set_holds(0, 0, 0, 1, 0);
    abort_wait_read(j.desc.opnd_addr, j.desc.opnd_addr + 64, first_ar, "operand");
    abort_and_release(k, "pallas_opnd_read");
    aborted_job_checks(j, 1'b1);
    ring_restart(k);
    wait_status(other);
    check_job(other);
    pa_next_right(j);
  endtask

  // Entropy held after the Z word, the other context running
  static task automatic pa_abort_entropy(input int k);
    job_t j, other;
    longint unsigned last_accept = desc_accept[k];
    other = pa_other(k);
    ped_start_other(other);
    j = pa_commit2(k, PaSecondSlot, PaFirstSlot);
    @(negedge clk);
    u_entropy.set_word_limit(1);
    submit(j);
    wait_accept(k, last_accept);
    repeat ($urandom_range(100, 400)) @(posedge clk);
    abort_and_release(k, "pallas_entropy");
    @(negedge clk);
    u_entropy.set_word_limit(-1);
    aborted_job_checks(j, 1'b1);
    ring_restart(k);
    wait_status(other);
    check_job(other);
    pa_next_right(j);
  endtask

  // An abort at offset cycles after the last entropy word, with the other
  // context's two jobs started at that word, and the next job of the
  // context beside them. Returns the lookups before the abort.
  static task automatic pa_abort_after_word(inout job_t j, input longint unsigned offset,
                                           input string name, output int unsigned seen);
    job_t others[2];
    job_t next;
    longint unsigned last_word;
    ram_log_start();
    start_held(j, 200, last_word);
    pa_start_others(j.ctx, others);
    while (cycle < last_word + offset) @(posedge clk);
    abort_checked(j, name);
    ram_log_on = 1'b0;
    seen = ped_slot_reads(j.ctx, abort_cycle[j.ctx]);
    $display("INFO %s: abort %0d cycles after the last entropy word, after %0d lookups", name,
             abort_cycle[j.ctx] - last_word, seen);
    pa_next_start(j, next);
    pa_check_others(others);
    pa_next_finish(next);
  endtask

  // The phases of the reference run hold for both contexts, because the
  // count is a constant per mode and curve
  static task automatic pa_commit2_phases(input int k, input pa_phases_t ph,
                                          input longint unsigned first_end,
                                          input longint unsigned second_end);
    longint unsigned before_end[2] = '{first_end, second_end};
    job_t j;
    int unsigned seen;

    pa_abort_opnd_read(k);
    pa_abort_entropy(k);

    // Blinding, the first half of the window before the first lookup
    j = pa_commit2(k, PaFirstSlot, PaSecondSlot);
    pa_abort_after_word(j, ph.first_lookup / 2, $sformatf("pallas_blinding_ctx%0d", k), seen);
    if (seen != 0) fail($sformatf("abort in the blinding came after %0d lookups", seen));

    // Comb, halfway between the first and the last lookup
    j = pa_commit2(k, PaSecondSlot, PaFirstSlot);
    pa_abort_after_word(j, (ph.first_lookup + ph.last_lookup) / 2,
                        $sformatf("pallas_comb_ctx%0d", k), seen);
    if (seen == 0 || seen >= ph.lookups) begin
      fail($sformatf("abort in the comb came after %0d of %0d lookups", seen, ph.lookups));
    end

    // Final inversion, a number of cycles before the end of the count
    foreach (before_end[p]) begin
      j = pa_commit2(k, PaFirstSlot, PaSecondSlot);
      pa_abort_after_word(j, ph.compute - before_end[p],
                          $sformatf("pallas_inversion_%0d_ctx%0d", before_end[p], k), seen);
      if (seen != ph.lookups) begin
        fail($sformatf("abort in the inversion came after %0d of %0d lookups", seen, ph.lookups));
      end
    end
  endtask

  // BUILD of context k aborted at half its count, the other context running
  static task automatic pa_abort_build(input int k);
    job_t j, others[2];
    longint unsigned last_accept = desc_accept[k];
    int half = 30_000;
    fe_t [7:0] s = '0;

    ram_log_start();
    j = job_build(k, CURVE_PALLAS, PaBuildSlot, pallas_encode(pallas_rand_point()));
    submit(j);
    wait_accept(k, last_accept);
    repeat (half - 15_000) @(posedge clk);
    pa_start_others(k, others);
    repeat (15_000) @(posedge clk);
    check_slot_state(PaBuildSlot, SLOT_BUILDING);
    abort_checked(j, $sformatf("pallas_build_ctx%0d", k));
    ram_log_on = 1'b0;
    $display("INFO Pallas BUILD aborted %0d cycles after its descriptor, %0d slot rows written",
             abort_cycle[k] - desc_accept[k], ram_slot_writes[k]);
    check_slot_state(PaBuildSlot, SLOT_EMPTY);
    slots[PaBuildSlot] = '0;
    check_slot_curves();
    pa_check_others(others);

    // A job naming the slot ends with SLOT, and the next job runs
    s[0] = rand_fe();
    s[1] = rand_fe();
    j = job_commit(k, CURVE_PALLAS, 2, slot_list(PaBuildSlot, PaFirstSlot), s);
    run_job(j);
    if (j.sw.code != ST_SLOT) fail($sformatf("job on an aborted BUILD's slot ended with %s",
                                             j.sw.code.name()));
    pa_next_right(pa_commit2(k, PaSecondSlot, PaFirstSlot));
  endtask

  // PEDHASH of each context aborted in its comb
  static task automatic pa_abort_pedhash();
    pa_phases_t ph;
    job_t j;
    int unsigned seen;
    j = pa_pedhash(0);
    pa_reference(j, ph);
    for (int k = 0; k < 2; k++) begin
      j = pa_pedhash(k);
      pa_abort_after_word(j, (ph.first_lookup + ph.last_lookup) / 2,
                          $sformatf("pallas_pedhash_comb_ctx%0d", k), seen);
      if (seen == 0 || seen >= ph.lookups) begin
        fail($sformatf("abort in the PEDHASH comb came after %0d of %0d lookups", seen,
                       ph.lookups));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Parity fault
  // --------------------------------------------------------------------------
  // A COMMIT2 run twice with the same entropy reads the same rows, so one
  // bit of a row that the first run read is flipped before the second
  static task automatic pa_parity_fault(input int k);
    job_t j, faulted;
    word_list_t none;
    word_list_t words;
    word_list_t again;
    row_list_t rows;
    int unsigned row;
    int bit_index;
    int read_index;
    int cause = (k == 0) ? FAULT_CTX0 : FAULT_CTX1;

    for (int i = 0; i < NUM_KEYS; i++) key_write(i, rand_wide());
    j = pa_commit2(k, PaFirstSlot, PaSecondSlot);
    faulted = j;
    ram_log_start();
    run_job_words(j, words, none);
    ram_log_on = 1'b0;
    if (j.sw.code != ST_OK) fail($sformatf("reference COMMIT2 ended with %s", j.sw.code.name()));
    rows = logged_rows(k, SLOT_ROWS * PaFirstSlot, SLOT_ROWS * (PaFirstSlot + 1), 1'b0);
    if (rows.size() == 0) fail("reference COMMIT2 read no row of the slot");
    row = rows[$urandom_range(0, rows.size() - 1)];
    bit_index = $urandom_range(0, 256 + RAM_PARITY_W - 1);
    dut.u_comb.u_ram.flip_bit(row, bit_index);
    $display("INFO context %0d: row %0d of slot %0d, bit %0d flipped", k, row, PaFirstSlot,
             bit_index);

    faulted.desc.tag = 16'($urandom());
    faulted.custom_expect = 1'b1;
    faulted.exp = '{code: ST_FAULT, has_result: 1'b0, result: '0};
    ram_log_start();
    run_job_words(faulted, again, words);
    ram_log_on = 1'b0;
    read_index = next_row_access(k, row, 0);
    if (read_index < 0 || ram_log[k][read_index].write) begin
      fail($sformatf("the faulted COMMIT2 did not read row %0d", row));
    end

    // Alarm of the context, keys cleared, the slot EMPTY and its curve 0
    check_fault_outcome(k, cause, PaFirstSlot, PaSecondSlot);
    check_slot_curves();
    check_slot_after_fault(faulted);
    check_slot_curves();

    // Rebuilt, the slot serves a COMMIT2 again
    j = job_build(k, CURVE_PALLAS, PaFirstSlot, pallas_encode(pallas_rand_point()));
    run_job(j);
    if (j.sw.code != ST_OK) fail($sformatf("rebuild ended with %s", j.sw.code.name()));
    check_slot_state(PaFirstSlot, SLOT_READY);
    check_slot_curves();
    pa_next_right(pa_commit2(k, PaFirstSlot, PaSecondSlot));
    expect_alarm(1'b0);
  endtask

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // Both contexts compute Pallas COMMIT2 jobs under backpressure when the
  // reset comes, asynchronously
  static task automatic pa_reset();
    job_t cut[2];
    job_t j;
    logic [31:0] value;
    longint unsigned last_accept[2];

    key_write(3, rand_wide());
    u_mem.set_stalls(20, 20, 20, 20, 20);
    for (int k = 0; k < 2; k++) begin
      last_accept[k] = desc_accept[k];
      cut[k] = pa_commit2(k, PaFirstSlot + k, PaSecondSlot - k);
      submit(cut[k]);
    end
    for (int k = 0; k < 2; k++) wait_accept(k, last_accept[k]);
    repeat ($urandom_range(200, 6000)) @(posedge clk);
    for (int k = 0; k < 2; k++) begin
      reg_read(ctx_reg(k, CTX_STATUS), value);
      if (!value[0]) fail($sformatf("context %0d idle before the reset", k));
    end
    $display("INFO reset %0d and %0d cycles after the descriptors of contexts 0 and 1",
             cycle - desc_accept[0], cycle - desc_accept[1]);
    #($urandom_range(1, 11));
    rst_n = 1'b0;
    repeat ($urandom_range(1, 6)) @(posedge clk);
    #($urandom_range(1, 11));
    rst_n = 1'b1;
    model_reset();
    u_mem.set_stalls(0, 0, 0, 0, 0);

    // Access at once, every register at its reset value
    reg_read(REG_ID, value);
    if (value != BDL_ID_VALUE) fail($sformatf("ID reads %h right after reset", value));
    check_reset_values();
    expect_alarm(1'b0);
    repeat (300) @(posedge clk);
    for (int k = 0; k < 2; k++) begin
      read_status(cut[k], cut[k].sw);
      if (cut[k].sw.code != ST_NONE) begin
        fail($sformatf("context %0d wrote status %s for a job cut by reset", k,
                       cut[k].sw.code.name()));
      end
    end

    // Pallas jobs after the reset: the slots are gone, REDUCE and VALIDATE
    // run in both contexts
    ring_setup(0);
    ring_setup(1);
    for (int k = 0; k < 2; k++) begin
      j = pa_commit2(k, PaFirstSlot, PaSecondSlot);
      run_job(j);
      if (j.sw.code != ST_SLOT) fail($sformatf("context %0d: slot kept across reset", k));
    end
    clear_queues();
    for (int k = 0; k < 2; k++) begin
      queue_jobs[k].push_back(job_reduce(k, CURVE_PALLAS, rand_wide()));
      queue_jobs[k].push_back(job_point(k, MODE_VALIDATE, CURVE_PALLAS,
                                        pallas_encode(pallas_rand_point())));
    end
    run_queued();
    for (int k = 0; k < 2; k++) begin
      foreach (queue_jobs[k][i]) begin
        if (queue_jobs[k][i].sw.code != ST_OK) begin
          fail($sformatf("context %0d %s after reset ended with %s", k,
                         cycle_key(queue_jobs[k][i]), queue_jobs[k][i].sw.code.name()));
        end
      end
    end
    clear_queues();
    check_slot_curves();
    expect_alarm(1'b0);
  endtask

  // --------------------------------------------------------------------------
  // pallas_abort
  // --------------------------------------------------------------------------
  static task automatic test_pallas_abort();
    pa_phases_t ph;
    job_t j;

    // Pallas in slots 4 and 5, Ed25519 in slot 0 and Jubjub in slot 2 for
    // the other context's jobs, under backpressure
    u_mem.set_stalls(25, 25, 25, 25, 25);
    clear_queues();
    queue_jobs[0].push_back(job_build(0, CURVE_PALLAS, PaFirstSlot,
                                      pallas_encode(pallas_rand_point())));
    queue_jobs[0].push_back(job_build(0, CURVE_ED25519, PaEdSlot,
                                      compress(rand_point(CURVE_ED25519))));
    queue_jobs[1].push_back(job_build(1, CURVE_PALLAS, PaSecondSlot,
                                      pallas_encode(pallas_rand_point())));
    queue_jobs[1].push_back(job_build(1, CURVE_JUBJUB, PaJubjubSlot,
                                      compress(rand_point(CURVE_JUBJUB))));
    pallas_build_queued();

    // Timed aborts, no backpressure, as in the other abort tests
    u_mem.set_stalls(0, 0, 0, 0, 0);
    j = pa_commit2(0, PaFirstSlot, PaSecondSlot);
    pa_reference(j, ph);
    pa_commit2_phases(0, ph, 4400, 1500);
    pa_commit2_phases(1, ph, 3000, 300);
    pa_abort_build(1);
    pa_abort_pedhash();
    expect_alarm(1'b0);

    u_mem.set_stalls(25, 25, 25, 25, 25);
    pa_parity_fault($urandom_range(0, 1));
    pa_reset();
    u_mem.set_stalls(0, 0, 0, 0, 0);
  endtask
