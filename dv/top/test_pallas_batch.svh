// ============================================================================
// test_pallas_batch.svh : Pallas BATCH results, ownership, aborts and faults
// ============================================================================

  // --------------------------------------------------------------------------
  // Scalars
  // --------------------------------------------------------------------------
  // Random scalar below 2^251 whose even radix-16 windows are zero, each with
  // the bit below it, so that every even Booth digit and the top window are 0
  static function automatic fe_t pb_zero_windows();
    fe_t k = rand_fe();
    k[255:251] = '0;
    for (int w = 0; w < 64; w += 2) begin
      k[4*w+:4] = '0;
      if (w != 0) k[4*w-1] = 1'b0;
    end
    return k;
  endfunction

  // Nonzero digits in windows 0, 31 and 62 alone
  static function automatic fe_t pb_sparse();
    fe_t k = '0;
    k[3:0] = 4'($urandom_range(1, 7));
    k[127:124] = 4'($urandom_range(1, 7));
    k[251:248] = 4'($urandom_range(1, 7));
    return k;
  endfunction

  // --------------------------------------------------------------------------
  // Rows
  // --------------------------------------------------------------------------
  // After a batch of valid bases the encoding rows hold the encodings as read
  // and the scalar rows c mod q, the padding records the generator and 0, and
  // every row of the padded records carries even parity per 64-bit word
  static task automatic pb_check_rows(input job_t j);
    int n = int'(j.desc.num_bases);
    logic [259:0] row;
    fe_t want[2];
    for (int i = 0; i < int'(batch_padded_count(n)); i++) begin
      want[BATCH_ENC] = (i < n) ? j.recs[i].enc : pallas_encode(pallas_generator());
      want[BATCH_SCALAR] = (i < n) ? pallas_s_reduce(j.recs[i].scalar) : '0;
      for (int offset = 0; offset < BATCH_REC_ROWS; offset++) begin
        row = ram_row(batch_rec_row(i, offset));
        if (offset < 2 && row[255:0] != want[offset]) begin
          fail($sformatf("%s record %0d row %0d holds %h, expected %h", cycle_key(j), i, offset,
                         row[255:0], want[offset]));
        end
        for (int w = 0; w < 4; w++) begin
          if (row[256+w] != ^row[64*w+:64]) begin
            fail($sformatf("%s record %0d row %0d has bad parity in word %0d", cycle_key(j), i,
                           offset, w));
          end
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Queued batches
  // --------------------------------------------------------------------------
  // The queued jobs of both contexts in ring order, each checked against the
  // model by its runner; then every batch's result and count checks
  static task automatic pb_run_queued();
    run_queued();
    for (int k = 0; k < 2; k++) begin
      foreach (queue_jobs[k][i]) begin
        if (queue_jobs[k][i].desc.mode == MODE_BATCH) begin
          batch_result_checks(queue_jobs[k][i]);
          batch_measure(queue_jobs[k][i]);
        end
      end
    end
  endtask

  static function automatic job_t pb_job(input int k, input int n);
    job_t j = job_batch(k, CURVE_PALLAS, n);
    batch_fill_random(j);
    return j;
  endfunction

  // The count of a padded base count, once a job of it has run
  static function automatic int unsigned pb_count(input int padded);
    curve_e curve = CURVE_PALLAS;
    string key = $sformatf("BATCH_%s_padded_%0d", curve.name(), padded);
    return ref_cycles.exists(key) ? ref_cycles[key] : 0;
  endfunction

  // --------------------------------------------------------------------------
  // pallas_batch
  // --------------------------------------------------------------------------
  // +batch_long=1 adds a 64-base batch, whose count must be at most 400,000
  static task automatic test_pallas_batch();
    int long_runs = 0;
    fe_t q = PALLAS_Q;
    fe_t corner[9];
    fe_t rejected[7];
    pallas_dec_e reason[7];
    int place[7];
    logic [16:0] seen;
    pallas_pt_t pt;
    fe_t c;
    job_t j;
    job_t refused[$];
    int unsigned counts[3];

    void'($value$plusargs("batch_long=%d", long_runs));
    check_pallas_constants();
    corner = '{'0, q - fe_t'(1), q, q + fe_t'(1), '1, pb_zero_windows(), pb_sparse(),
               booth_pattern_scalar(0), booth_pattern_scalar(16)};
    seen = booth_digits_seen(CURVE_PALLAS, corner[7]) | booth_digits_seen(CURVE_PALLAS, corner[8]);
    if (seen != '1) fail($sformatf("Booth scalars give the digits %b", seen));
    for (int w = 0; w < 64; w += 2) begin
      if (booth_digit(corner[5], w) != 0) fail($sformatf("Booth digit %0d is not zero", w));
    end
    if (booth_digit(corner[5], 63) != 0 || booth_digit(corner[6], 63) != 0) begin
      fail("a zero-window scalar has a nonzero top window");
    end
    u_mem.set_stalls(25, 25, 25, 25, 25);

    // One base: q P gives the identity, a random scalar a mismatch; four
    // bases: c P + (q - c) P with two scalars 0, and random records; both
    // contexts, under stalls
    clear_queues();
    j = job_batch(0, CURVE_PALLAS, 1);
    batch_set(j, 0, pallas_encode(pallas_rand_point()), q);
    queue_jobs[0].push_back(j);
    queue_jobs[1].push_back(pb_job(1, 1));
    pt = pallas_rand_point();
    c = rand_fe();
    j = job_batch(0, CURVE_PALLAS, 4);
    batch_set(j, 0, pallas_encode(pt), c);
    batch_set(j, 1, pallas_encode(pallas_rand_point()), '0);
    batch_set(j, 2, pallas_encode(pt), q - pallas_s_reduce(c));
    batch_set(j, 3, pallas_encode(pallas_generator()), '0);
    queue_jobs[0].push_back(j);
    queue_jobs[1].push_back(pb_job(1, 4));
    pb_run_queued();
    expect_code(queue_jobs[0][0], ST_OK, "one base times q");
    expect_code(queue_jobs[1][0], ST_MISMATCH, "one base with a random scalar");
    expect_code(queue_jobs[0][1], ST_OK, "c P + (q - c) P and two scalars 0");
    expect_code(queue_jobs[1][1], ST_MISMATCH, "four random records");
    if (queue_jobs[0][0].result != '0 || queue_jobs[0][1].result != '0) begin
      fail("an identity sum is not written as 32 zero bytes");
    end

    // All scalars 0, alone in context 1, then the rows of a batch of five
    // closed to the identity, whose padding crosses into the generator slots
    j = job_batch(1, CURVE_PALLAS, 3);
    batch_fill_random(j);
    for (int i = 0; i < 3; i++) j.recs[i].scalar = '0;
    run_batch(j);
    expect_code(j, ST_OK, "three bases with scalars 0");
    j = job_batch(0, CURVE_PALLAS, 5);
    batch_fill_random(j);
    j.recs[0].scalar = corner[5];
    j.recs[1].scalar = corner[6];
    batch_close(j);
    run_batch(j);
    expect_code(j, ST_OK, "five bases closed to the identity");
    pb_check_rows(j);

    // Five random records and eight with every corner scalar, then eight and
    // sixteen closed to the identity
    clear_queues();
    j = pb_job(1, 5);
    j.recs[4].scalar = q - fe_t'(1);
    queue_jobs[1].push_back(j);
    j = pb_job(0, 8);
    for (int i = 0; i < 8; i++) j.recs[i].scalar = corner[i+1];
    queue_jobs[0].push_back(j);
    j = pb_job(1, 8);
    for (int i = 0; i < 7; i++) j.recs[i].scalar = corner[(i+2)%9];
    batch_close(j);
    queue_jobs[1].push_back(j);
    pb_run_queued();
    expect_code(queue_jobs[1][0], ST_MISMATCH, "five random records");
    expect_code(queue_jobs[0][0], ST_MISMATCH, "eight records with corner scalars");
    expect_code(queue_jobs[1][1], ST_OK, "eight bases closed to the identity");
    j = pb_job(0, 16);
    for (int i = 0; i < 9; i++) j.recs[i+6].scalar = corner[i];
    batch_close(j);
    run_batch(j);
    batch_measure(j);
    expect_code(j, ST_OK, "sixteen bases closed to the identity");
    pb_check_rows(j);

    // Rejected bases: x = p, x above p with and without bit 255, x = 0 with
    // bit 255, the identity's encoding (x = 0 without bit 255) and a
    // non-square of either sign, each first rejected at index 0, in the
    // middle or last, with a later rejected base of another kind
    rejected = '{PALLAS_P, {1'b1, PALLAS_P[254:0] + 255'd1}, {1'b0, {255{1'b1}}}, fe_t'(1) << 255,
                 '0, pallas_non_square_enc(), pallas_non_square_enc() ^ (fe_t'(1) << 255)};
    reason = '{PALLAS_DEC_X_RANGE, PALLAS_DEC_X_RANGE, PALLAS_DEC_X_RANGE, PALLAS_DEC_NON_SQUARE,
               PALLAS_DEC_IDENTITY, PALLAS_DEC_NON_SQUARE, PALLAS_DEC_NON_SQUARE};
    place = '{0, 2, 3, 0, 1, 3, 4};
    foreach (rejected[i]) begin
      if (pallas_decode(rejected[i]).verdict != reason[i]) begin
        fail($sformatf("model decodes rejected case %0d as %s", i,
                       pallas_decode(rejected[i]).verdict.name()));
      end
    end
    clear_queues();
    foreach (rejected[i]) begin
      j = pb_job(i % 2, (i == 6) ? 5 : 4);
      j.recs[place[i]].enc = rejected[i];
      if (place[i] + 1 < int'(j.desc.num_bases)) j.recs[place[i]+1].enc = rejected[(i+3)%7];
      queue_jobs[i%2].push_back(j);
    end
    pb_run_queued();
    foreach (rejected[i]) begin
      j = queue_jobs[i%2][i/2];
      expect_code(j, ST_INVALID, $sformatf("a batch with rejected case %0d", i));
      if (j.sw.index != 8'(place[i])) fail($sformatf("rejected case %0d at %0d gives index %0d", i,
                                                    place[i], j.sw.index));
    end
    expect_alarm(1'b0);
    reg_expect(REG_ALARM, 32'd0);
    u_mem.set_stalls(0, 0, 0, 0, 0);

    // Refused descriptors: base count 0, 65 and 200, a key select, and a
    // misaligned result address; no record read and no count
    key_write(2, rand_wide());
    ar_log.delete();
    aw_log.delete();
    clear_queues();
    for (int shape = 0; shape < 5; shape++) begin
      j = pb_job(shape % 2, 4);
      unique case (shape)
        0: j.desc.num_bases = '0;
        1: j.desc.num_bases = 7'd65;
        2: begin
          j.desc.num_bases = 7'd72;
          j.raw_xor[23] = 1'b1;
        end
        3: j.desc.key_sel[1] = '{en: 1'b1, slot: 3'd2, scalar: 3'd0};
        default: begin
          j.fixed_addr = 1'b1;
          j.desc.opnd_addr = batch_opnd_addr(j.ctx, prod[j.ctx]);
          j.desc.result_addr = default_result_addr(j.ctx, prod[j.ctx]) + 64'd16;
          j.desc.status_addr = default_status_addr(j.ctx, prod[j.ctx]);
        end
      endcase
      queue_jobs[shape%2].push_back(j);
    end
    run_queued();
    for (int k = 0; k < 2; k++) begin
      foreach (queue_jobs[k][i]) begin
        expect_code(queue_jobs[k][i], ST_BAD_DESC, $sformatf("refused Pallas BATCH %0d", i));
        if (queue_jobs[k][i].sw.cycles != 0) fail("refused Pallas BATCH reports compute cycles");
        if (logged(queue_jobs[k][i].desc.opnd_addr, queue_jobs[k][i].desc.opnd_addr + 64 * 64,
                   1'b0)) begin
          fail($sformatf("refused Pallas BATCH %0d read its records", i));
        end
      end
    end
    check_keys_intact(key_valid);

    // Counts: one per padded count, growing with it
    counts = '{pb_count(4), pb_count(8), pb_count(16)};
    if (counts[0] == 0 || counts[1] <= counts[0] || counts[2] <= counts[1]) begin
      fail($sformatf("Pallas batch counts %0d, %0d and %0d for 4, 8 and 16 bases", counts[0],
                     counts[1], counts[2]));
    end

    // A full batch with every corner scalar, closed to the identity
    if (long_runs != 0) begin
      j = pb_job(1, 64);
      for (int i = 0; i < 9; i++) j.recs[7*i].scalar = corner[i];
      batch_close(j);
      run_batch(j);
      expect_code(j, ST_OK, "64 bases closed to the identity");
      batch_measure(j);
      pb_check_rows(j);
      if (j.sw.cycles > PallasBatchCycleLimit) begin
        target_missed($sformatf("a 64-base Pallas batch took %0d cycles", j.sw.cycles));
      end
    end
    expect_alarm(1'b0);
    fail_missed_targets();
  endtask

  // --------------------------------------------------------------------------
  // pallas_batch_claims
  // --------------------------------------------------------------------------
  // Ownership in turn with Pallas batches in both contexts and Edwards
  // batches beside them, a bus error on a record read and a parity fault in
  // the batch area
  static task automatic test_pallas_batch_claims();
    job_t queued[2][2];
    job_t j;
    job_t next;
    int_list_t owners;
    int_list_t area;
    longint unsigned start;
    logic [63:0] lo;
    logic [31:0] value;

    check_pallas_constants();

    // Both contexts want the area: Pallas first in each, then Ed25519 in
    // context 0 and Jubjub in context 1, all staged before one doorbell each
    ram_log_start();
    start = cycle;
    for (int k = 0; k < 2; k++) begin
      queued[k][0] = pb_job(k, 4);
      queued[k][1] = job_batch(k, curve_e'(k), 4);
      batch_fill_random(queued[k][1]);
      batch_close(queued[k][1]);
      if (k == 1) batch_close(queued[k][0]);
      for (int i = 0; i < 2; i++) stage(queued[k][i]);
    end
    ring_doorbell(0);
    ring_doorbell(1);
    for (int i = 0; i < 2; i++) begin
      for (int k = 0; k < 2; k++) begin
        batch_finish(queued[k][i]);
        batch_measure(queued[k][i]);
      end
    end
    ram_log_on = 1'b0;
    expect_code(queued[0][0], ST_MISMATCH, "a Pallas batch beside a Pallas batch");
    expect_code(queued[1][0], ST_OK, "a closed Pallas batch beside a Pallas batch");
    expect_code(queued[0][1], ST_OK, "an Ed25519 batch beside a Pallas batch");
    expect_code(queued[1][1], ST_OK, "a Jubjub batch beside a Pallas batch");
    owners = record_read_owners(start);
    area = batch_area_owners();
    if (owners.size() != 4 || owners[0] == owners[1] || owners[1] == owners[2] ||
        owners[2] == owners[3]) begin
      fail($sformatf("record reads by context in runs %s, expected four alternating",
                     list_text(owners)));
    end
    if (list_text(area) != list_text(owners)) begin
      fail($sformatf("batch-area accesses by context in runs %s, intakes %s", list_text(area),
                     list_text(owners)));
    end

    // An Ed25519 batch in context 1 accepted while context 0 runs a Pallas
    // batch, and the reverse with Jubjub
    for (int k = 0; k < 2; k++) begin
      j = pb_job(k, 5);
      start = cycle;
      submit(j);
      wait_record_read(k, start, start);
      batch_queue_waiting(next, 1 - k, curve_e'(k));
      batch_finish(j);
      batch_finish(next);
      expect_code(j, ST_MISMATCH, "a Pallas batch of five");
      expect_code(next, ST_OK, "an Edwards batch behind a Pallas batch");
      next = job_batch(1 - k, CURVE_PALLAS, 4);
      batch_fill_random(next);
      batch_close(next);
      j = job_batch(k, curve_e'(1 - k), 4);
      batch_fill_random(j);
      start = cycle;
      submit(j);
      wait_record_read(k, start, start);
      start = desc_accept[1-k];
      submit(next);
      wait_accept(1 - k, start);
      if (first_record_read(1 - k, desc_accept[1-k]) != 0) begin
        fail("a Pallas batch read records while the area was held");
      end
      batch_finish(j);
      batch_finish(next);
      expect_code(next, ST_OK, "a Pallas batch behind an Edwards batch");
    end

    // SLVERR on the first record and DECERR on a middle one, with the other
    // context's Pallas batch waiting: BUS_ERR, no count, the ring running
    for (int k = 0; k < 2; k++) begin
      j = pb_job(k, (k == 0) ? 4 : 9);
      j.custom_expect = 1'b1;
      j.exp = '{code: ST_BUS_ERR, has_result: 1'b0, result: '0};
      lo = batch_opnd_addr(k, prod[k]) + 64'((k == 0) ? 0 : 64 * 4 + 32);
      u_mem.add_error(1'b0, lo, lo + 7, (k == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR, 1'b0);
      submit(j);
      batch_queue_waiting(next, 1 - k, CURVE_PALLAS);
      batch_wait(j);
      check_job(j);
      if (j.sw.cycles != 0) fail($sformatf("a record read error reports %0d cycles", j.sw.cycles));
      reg_read(ctx_reg(k, CTX_STATUS), value);
      if (value[1]) fail("ring halted on a record read error");
      u_mem.clear_errors();
      batch_finish(next);
      expect_code(next, ST_OK, "the Pallas batch behind a record read error");
    end

    // A scalar row flipped after its reduction, and an encoding row after the
    // intake, in a Pallas batch of each context with the other's waiting
    batch_parity_fault(0, CURVE_PALLAS, 4, 3, BATCH_SCALAR, 2);
    batch_parity_fault(1, CURVE_PALLAS, 6, 4, BATCH_ENC, 1);
    expect_alarm(1'b0);
    fail_missed_targets();
  endtask

  // --------------------------------------------------------------------------
  // pallas_batch_abort
  // --------------------------------------------------------------------------
  // Aborts of a Pallas batch while it waits for the area, in the intake, the
  // decompression and the main loop with the other context's batch waiting,
  // and in the finish with the other context computing a VARMUL
  static task automatic test_pallas_batch_abort();
    job_t ref_job;
    job_t victim;
    job_t next;
    job_t holder;
    job_t other;
    batch_phases_t ph;
    longint unsigned start;
    longint unsigned at;
    longint unsigned run_start;
    longint unsigned offset[3];
    string phase_name[3] = '{"decompression", "main_loop", "finish"};
    string what;

    check_pallas_constants();
    u_mem.set_stalls(0, 0, 0, 0, 0);

    // Phase cycles of a full run: decompression 500 cycles after its first
    // encoding read, the main loop at its middle, and the finish half way
    // from the last batch-area read to the end
    ram_log_start();
    start = cycle;
    ref_job = pb_job(0, 4);
    run_batch(ref_job);
    ph = batch_phases(0, start);
    if (ph.start == 0 || ph.enc_read < ph.start || ph.main_start <= ph.enc_read + 1000 ||
        ph.last_read <= ph.main_start || ph.start + ref_job.sw.cycles <= ph.last_read + 200) begin
      fail($sformatf("Pallas batch phases: start %0d, encoding read %0d, main loop %0d to %0d, end %0d",
                     ph.start, ph.enc_read, ph.main_start, ph.last_read,
                     ph.start + ref_job.sw.cycles));
    end
    offset[0] = ph.enc_read - ph.start + 500;
    offset[1] = (ph.main_start + ph.last_read) / 2 - ph.start;
    offset[2] = (ph.last_read + ph.start + ref_job.sw.cycles) / 2 - ph.start;
    measured("batch_pallas_4_main_loop_from", longint'(ph.main_start - ph.start));
    measured("batch_pallas_4_main_loop_to", longint'(ph.last_read - ph.start));

    // Waiting for the area, in each context
    for (int k = 0; k < 2; k++) begin
      holder = pb_job(k, 4);
      start = cycle;
      submit(holder);
      wait_record_read(k, start, at);
      victim = pb_job(1 - k, 4);
      start = desc_accept[1-k];
      submit(victim);
      wait_accept(1 - k, start);
      start = desc_accept[1-k];
      repeat ($urandom_range(20, 400)) @(posedge clk);
      what = $sformatf("batch_pallas_waiting_ctx%0d", 1 - k);
      abort_checked(victim, what);
      batch_finish(holder);
      if (first_record_read(1 - k, start) != 0) fail("an aborted waiting Pallas batch read records");
    end

    // Intake: 64 records under stalled read data, aborted once the other
    // context's batch is queued behind
    u_mem.set_stalls(0, 0, 0, 50, 0);
    victim = job_batch(0, CURVE_PALLAS, 64);
    batch_fill_multiples(victim);
    start = cycle;
    submit(victim);
    wait_record_read(0, start, at);
    batch_queue_waiting(next, 1, CURVE_PALLAS);
    u_mem.set_stalls(0, 0, 0, 0, 0);
    what = "batch_pallas_intake";
    abort_handover(victim, what);
    at = handover_at;
    if (record_reads_between(0, start, abort_cycle[0]) >= 64) fail("the intake ended before the abort");

    // Decompression and main loop, each context in turn, with the handover
    for (int p = 0; p < 2; p++) begin
      victim = next;
      batch_queue_waiting(next, 1 - victim.ctx, CURVE_PALLAS);
      wait_batch_start(victim.ctx, at, run_start);
      while (cycle < run_start + offset[p]) @(posedge clk);
      what = {"batch_pallas_", phase_name[p]};
      abort_handover(victim, what);
      at = handover_at;
      ph = batch_phases(victim.ctx, run_start - 1);
      if ((p == 0 && (ph.enc_read == 0 || ph.enc_read > abort_cycle[victim.ctx])) ||
          (p == 1 && (ph.main_start == 0 || ph.main_start > abort_cycle[victim.ctx]))) begin
        fail($sformatf("abort at compute cycle %0d is not in the %s",
                       abort_cycle[victim.ctx] - run_start, phase_name[p]));
      end
    end

    // Finish: the last batch, aborted in its inversion while the other
    // context computes a VARMUL
    victim = next;
    wait_batch_start(victim.ctx, at, run_start);
    while (cycle < run_start + offset[2] - 20_000) @(posedge clk);
    other = job_point(1 - victim.ctx, MODE_VARMUL, CURVE_ED25519,
                      compress(rand_point(CURVE_ED25519)), rand_fe());
    submit(other);
    while (cycle < run_start + offset[2]) @(posedge clk);
    what = {"batch_pallas_", phase_name[2]};
    abort_checked(victim, what);
    ph = batch_phases(victim.ctx, run_start - 1);
    if (ph.main_start == 0 || ph.last_read + 100 > abort_cycle[victim.ctx]) begin
      fail($sformatf("abort at compute cycle %0d is not in the finish",
                     abort_cycle[victim.ctx] - run_start));
    end
    wait_status(other);
    check_job(other);
    if (status_done[other.ctx] - longint'(other.span) > abort_cycle[victim.ctx]) begin
      fail("the VARMUL was not accepted before the abort in the finish");
    end
    ram_log_on = 1'b0;

    // The context runs a batch again with the count of the reference
    victim = pb_job(victim.ctx, 3);
    batch_close(victim);
    run_batch(victim);
    expect_code(victim, ST_OK, "a Pallas batch after the aborts");
    expect_alarm(1'b0);
    fail_missed_targets();
  endtask
