// ============================================================================
// test_spans.svh : COMMIT2 and VARMUL spans beside a loaded context
// ============================================================================

`ifdef TB_TOP_MODULE_ITEMS
  // --------------------------------------------------------------------------
  // Background log
  // --------------------------------------------------------------------------
  // The port monitor's descriptor-accept and status-written cycles of
  // context 1, one entry per job, while the background loop runs. A change
  // may be seen one cycle late, because the monitor runs on the same edge,
  // but the cycle logged is the one the monitor recorded.
  bit              background_logging = 1'b0;
  longint unsigned background_accepts        [$];
  longint unsigned background_dones          [$];
  longint unsigned background_accept_seen;
  longint unsigned background_done_seen;

  always @(posedge clk) begin
    if (background_logging && desc_accept[1] != background_accept_seen) begin
      background_accepts.push_back(desc_accept[1]);
    end
    if (background_logging && status_done[1] != background_done_seen) begin
      background_dones.push_back(status_done[1]);
    end
    background_accept_seen = desc_accept[1];
    background_done_seen   = status_done[1];
  end
`else

  // --------------------------------------------------------------------------
  // Background load
  // --------------------------------------------------------------------------
  // Two jobs stay in the ring of context 1, so that the next descriptor is
  // fetched as soon as a status word is acknowledged.
  localparam int unsigned BackgroundDepth = 2;

  // Longest wait of context 1 between two of its jobs inside a measured
  // span. It covers the CONS update, the wait for the frame boundary and
  // the fetch of the next descriptor, which is already in the ring, under
  // 30 % stalls on every channel.
  localparam longint unsigned BackgroundGapMax = 64;

  static bit              background_run         = 1'b0;
  static bit              background_busy        = 1'b0;
  static curve_e          background_curve;
  static int unsigned     background_step        = 0;
  static int unsigned     background_checked     = 0;
  static longint unsigned measured_accepts  [$];
  static longint unsigned measured_dones    [$];

  // Key slot that the background HASH jobs write
  localparam int BackgroundKey = 7;

  // PEDHASH jobs only, for a span measured beside them
  static bit background_ped_only = 1'b0;

  // Pallas jobs between the jobs of the curve under test, on the Pallas
  // slots 4 (from G) and 5
  localparam int BackgroundPallasSlot = 4;

  static bit          background_pallas      = 1'b0;
  static int unsigned background_pallas_step = 0;
  static int unsigned background_index       = 0;
  static curve_e      background_curves [$];
  static mode_e       background_modes  [$];

  // COMMIT2, COMMITN, REDUCE, VALIDATE, HASH and PEDHASH of Pallas in turn.
  // One VALIDATE in four takes an x whose x^3 + 5 is a non-square, and
  // every other HASH goes to the key slot.
  static function automatic job_t background_pallas_job(input int unsigned step);
    job_t            j;
    fe_t  [7:0]      s;
    logic [7:0][2:0] bases;
    int              count = $urandom_range(1, MAX_BASES);

    for (int i = 0; i < MAX_BASES; i++) begin
      s[i] = rand_fe();
      bases[i] = 3'(BackgroundPallasSlot + $urandom_range(0, 1));
    end
    unique case (step % 6)
      0: j = job_commit(1, CURVE_PALLAS, 2, bases, s);
      1: j = job_commitn(1, CURVE_PALLAS, count, bases, s);
      2: j = job_reduce(1, CURVE_PALLAS, rand_wide());
      3: begin
        j = job_point(1, MODE_VALIDATE, CURVE_PALLAS,
                      (step / 6 % 4 == 3) ? pallas_non_square_enc() :
                                             pallas_encode(pallas_rand_point()));
      end
      4: begin
        j = job_hash(1, CURVE_PALLAS, $urandom_range(0, 2048), rand_person());
        if (step / 6 % 2 == 1) begin
          j.desc.key_sel[1] = '{en: 1'b1, slot: 3'(BackgroundKey), scalar: 3'd0};
        end
      end
      default: begin
        j = job_ped(1, CURVE_PALLAS, $urandom_range(int'(PED_SEG_BITS) * (count - 1) + 1,
                                                    int'(PED_SEG_BITS) * count),
                    1'(count < MAX_BASES && $urandom_range(0, 1) == 1), 1'($urandom_range(0, 1)),
                    bases);
        ped_fill(j);
        if (j.desc.ped_commit && key_valid[BackgroundKey] && $urandom_range(0, 1) == 1) begin
          ped_key_r(j, BackgroundKey);
        end
      end
    endcase
    return j;
  endfunction

  // The first job of a loop with Pallas jobs, so that a Pallas VARMUL runs
  // across the first measured span
  static function automatic job_t background_pallas_varmul();
    return job_point(1, MODE_VARMUL, CURVE_PALLAS, pallas_encode(pallas_rand_point()), rand_fe());
  endfunction

  // VARMUL, COMMIT2, COMMITN, REDUCE, HASH and PEDHASH in turn, on the two
  // slots of the curve; the HASH goes to a scalar or to a key slot, and r of
  // a PEDHASH comes from memory or from that key slot
  static function automatic job_t background_job(input int unsigned step);
    job_t            j;
    fe_t  [7:0]      s;
    logic [7:0][2:0] bases = '0;
    int              first = 2 * int'(background_curve);
    int              count = $urandom_range(1, MAX_BASES);

    for (int i = 0; i < MAX_BASES; i++) s[i] = rand_fe();
    for (int i = 0; i < count; i++) bases[i] = 3'(first + $urandom_range(0, 1));
    unique case (background_ped_only ? 5 : step % 6)
      0: begin
        j = job_point(1, MODE_VARMUL, background_curve, compress(rand_point(background_curve)),
                      s[0]);
      end
      1: j = job_commit(1, background_curve, 2, slot_list(first, first + 1), s);
      2: j = job_commitn(1, background_curve, count, bases, s);
      3: j = job_reduce(1, background_curve, rand_wide());
      4: begin
        j = new_job(1, MODE_HASH, background_curve);
        j.msg_len = $urandom_range(0, 2048);
        j.msg_seed = $urandom();
        j.person = {$urandom(), $urandom(), $urandom(), $urandom()};
        j.msg_offset = 64'(8 * $urandom_range(0, 15));
        if (step / 6 % 2 == 0) j.desc.key_sel[1] = '{en: 1'b1, slot: 3'(BackgroundKey), scalar: 3'd0};
      end
      default: begin
        for (int i = count; i < MAX_BASES; i++) bases[i] = 3'(first + $urandom_range(0, 1));
        j = job_ped(1, background_curve, $urandom_range(int'(PED_SEG_BITS) * (count - 1) + 1,
                                                        int'(PED_SEG_BITS) * count),
                    1'(count < MAX_BASES && $urandom_range(0, 1) == 1), 1'($urandom_range(0, 1)),
                    bases);
        ped_fill(j);
        if (j.desc.ped_commit && key_valid[BackgroundKey] && $urandom_range(0, 1) == 1) begin
          ped_key_r(j, BackgroundKey);
        end
      end
    endcase
    return j;
  endfunction

  static task automatic background_loop();
    job_t ring[$];
    job_t j;

    while (background_run || ring.size() != 0) begin
      if (background_run && ring.size() < BackgroundDepth) begin
        while (ring.size() < BackgroundDepth) begin
          // With the Pallas jobs on, every other job of a loop is one,
          // starting with the first
          if (background_pallas && !background_ped_only && background_index == 0) begin
            j = background_pallas_varmul();
          end else if (background_pallas && !background_ped_only && background_index % 2 == 0) begin
            j = background_pallas_job(background_pallas_step);
            background_pallas_step++;
          end else begin
            j = background_job(background_step);
            background_step++;
          end
          background_index++;
          background_curves.push_back(j.desc.curve);
          background_modes.push_back(j.desc.mode);
          stage(j);
          ring.push_back(j);
        end
        ring_doorbell(1);
      end
      j = ring.pop_front();
      wait_status(j);
      check_job(j);
      background_checked++;
    end
    background_busy = 1'b0;
  endtask

  // Starts the loop on context 1 and returns once its first job is accepted
  static task automatic background_start(input curve_e curve);
    longint unsigned start = cycle;

    if (background_busy) fail("background load started while it runs");
    background_curve   = curve;
    background_checked = 0;
    background_accepts.delete();
    background_dones.delete();
    background_curves.delete();
    background_modes.delete();
    background_index   = 0;
    measured_accepts.delete();
    measured_dones.delete();
    background_logging = 1'b1;
    background_run     = 1'b1;
    background_busy    = 1'b1;
    fork
      background_loop();
    join_none

    while (background_accepts.size() == 0) begin
      @(posedge clk);
      if (cycle - start > 100_000) fail("context 1 accepted no background job");
    end
  endtask

  // The slots of share_add, kept as share_build keeps them, and the Pallas
  // slots 4 from G and 5 from a random point, all built together. Each
  // context builds one Pallas slot, and every other build goes to the
  // context with fewer builds queued.
  static task automatic background_pallas_slots();
    logic [31:0] value;
    int          numbers[$];
    int          k;

    clear_queues();
    if (!slots[BackgroundPallasSlot].ready || slots[BackgroundPallasSlot].curve != CURVE_PALLAS ||
        !pallas_equal(pallas_base(BackgroundPallasSlot), pallas_generator())) begin
      queue_jobs[0].push_back(job_build(0, CURVE_PALLAS, BackgroundPallasSlot,
                                        pallas_encode(pallas_generator())));
    end
    if (!slots[BackgroundPallasSlot+1].ready ||
        slots[BackgroundPallasSlot+1].curve != CURVE_PALLAS) begin
      queue_jobs[1].push_back(job_build(1, CURVE_PALLAS, BackgroundPallasSlot + 1,
                                        pallas_encode(pallas_rand_point())));
    end

    reg_read(REG_SLOT_STATE, value);
    foreach (share_numbers[i]) begin
      numbers.push_back(share_numbers[i]);
      if (!slots[share_numbers[i]].ready || slots[share_numbers[i]].curve != share_curves[i]) begin
        k = (queue_jobs[0].size() > queue_jobs[1].size()) ? 1 : 0;
        queue_jobs[k].push_back(job_build(k, share_curves[i], share_numbers[i],
                                          compress(rand_point(share_curves[i]))));
      end else if (value[4*share_numbers[i]+:3] != {share_curves[i][0], SLOT_READY}) begin
        fail($sformatf("slot %0d reads %h, kept as READY on %s", share_numbers[i],
                       value[4*share_numbers[i]+:4], share_curves[i].name()));
      end
    end
    share_curves.delete();
    share_numbers.delete();

    if (queue_jobs[0].size() + queue_jobs[1].size() != 0) pallas_build_queued();
    foreach (numbers[i]) begin
      if (!slots[numbers[i]].ready) fail($sformatf("slot %0d not built", numbers[i]));
    end
    for (int i = BackgroundPallasSlot; i < BackgroundPallasSlot + 2; i++) begin
      if (!slots[i].ready || slots[i].curve != CURVE_PALLAS) begin
        fail($sformatf("slot %0d not built on Pallas", i));
      end
    end
    if (!pallas_equal(pallas_base(BackgroundPallasSlot), pallas_generator())) begin
      fail($sformatf("slot %0d does not hold G", BackgroundPallasSlot));
    end
    check_slot_curves();
  endtask

  // A measured job of context 0, after wait_status
  static task automatic background_note(input job_t j);
    measured_accepts.push_back(status_done[j.ctx] - longint'(j.span));
    measured_dones.push_back(status_done[j.ctx]);
  endtask

  // Stops the loop once its jobs in the ring have ended, then requires that
  // context 1 held a job over every noted span, apart from the gaps between
  // two of its jobs
  static task automatic background_stop(input string name);
    int unsigned     count;
    longint unsigned gap;
    longint unsigned gap_max = 0;
    int unsigned     pallas_jobs = 0;
    int unsigned     pallas_spans = 0;
    int unsigned     pallas_modes[string];
    mode_e           varmul_mode = MODE_VARMUL;
    bit              overlap;
    string           text = "";

    background_run = 1'b0;
    while (background_busy) @(posedge clk);
    background_logging = 1'b0;

    // One accept and one status write per checked job, in order
    count = background_checked;
    if (background_accepts.size() != count || background_dones.size() != count) begin
      fail($sformatf(
           "%s: %0d background jobs checked, %0d accepted, %0d status writes",
           name,
           count,
           background_accepts.size(),
           background_dones.size()
           ));
    end
    for (int i = 0; i < count; i++) begin
      if (background_dones[i] <= background_accepts[i] ||
          (i + 1 < count && background_accepts[i+1] < background_dones[i])) begin
        fail($sformatf(
             "%s: background job %0d accepted at %0d, written at %0d",
             name,
             i,
             background_accepts[i],
             background_dones[i]
             ));
      end
    end

    // Coverage of each measured span
    foreach (measured_accepts[m]) begin
      if (background_accepts[0] > measured_accepts[m]) begin
        fail($sformatf(
             "%s: measured job accepted at %0d, the first background job at %0d",
             name,
             measured_accepts[m],
             background_accepts[0]
             ));
      end
      if (background_dones[count-1] < measured_dones[m]) begin
        fail($sformatf(
             "%s: background ended at %0d, before the measured job at %0d",
             name,
             background_dones[count-1],
             measured_dones[m]
             ));
      end
      for (int i = 0; i + 1 < count; i++) begin
        if (background_dones[i] < measured_dones[m] &&
            background_accepts[i+1] > measured_accepts[m]) begin
          gap = background_accepts[i+1] - background_dones[i];
          if (gap > gap_max) gap_max = gap;
        end
      end
    end

    measured({name, "_background_gap"}, longint'(gap_max));
    $display("INFO %s: %0d background jobs beside %0d measured jobs", name, count,
             measured_accepts.size());

    // Pallas jobs that overlap a measured span, and the spans that overlap
    // one of them
    if (background_pallas) begin
      if (background_curves.size() != count || background_modes.size() != count) begin
        fail($sformatf("%s: %0d background jobs checked, %0d logged", name, count,
                       background_curves.size()));
      end
      for (int i = 0; i < count; i++) begin
        if (background_curves[i] != CURVE_PALLAS) continue;
        overlap = 1'b0;
        foreach (measured_accepts[m]) begin
          if (background_accepts[i] < measured_dones[m] &&
              background_dones[i] > measured_accepts[m]) begin
            overlap = 1'b1;
          end
        end
        if (overlap) begin
          pallas_jobs++;
          pallas_modes[background_modes[i].name()]++;
        end
      end
      foreach (measured_accepts[m]) begin
        overlap = 1'b0;
        for (int i = 0; i < count; i++) begin
          if (background_curves[i] == CURVE_PALLAS && background_accepts[i] < measured_dones[m] &&
              background_dones[i] > measured_accepts[m]) begin
            overlap = 1'b1;
          end
        end
        if (overlap) pallas_spans++;
      end
      foreach (pallas_modes[mode]) text = {text, $sformatf(" %s %0d", mode, pallas_modes[mode])};
      measured({name, "_background_pallas"}, longint'(pallas_jobs));
      $display("INFO %s: %0d Pallas background jobs inside measured spans (%s ), %0d of %0d spans",
               name, pallas_jobs, text, pallas_spans, measured_accepts.size());
      if (pallas_jobs == 0) begin
        fail($sformatf("%s: no Pallas background job inside a measured span", name));
      end
      if (!pallas_modes.exists(varmul_mode.name())) begin
        fail($sformatf("%s: no Pallas VARMUL inside a measured span", name));
      end
    end
    if (gap_max > BackgroundGapMax) begin
      fail($sformatf(
           "%s: context 1 idle for %0d cycles inside a measured span, at most %0d",
           name,
           gap_max,
           BackgroundGapMax
           ));
    end
  endtask

  // --------------------------------------------------------------------------
  // Targets
  // --------------------------------------------------------------------------
  // Every span is measured before a missed target ends the test
  static string missed_targets[$];

  static task automatic target_missed(input string what);
    $display("INFO target missed: %s", what);
    missed_targets.push_back(what);
  endtask

  static task automatic fail_missed_targets();
    if (missed_targets.size() != 0) begin
      fail($sformatf(
           "%0d spans above their targets, the first %s", missed_targets.size(), missed_targets[0]
           ));
    end
  endtask

  // --------------------------------------------------------------------------
  // timing
  // --------------------------------------------------------------------------
  static task automatic test_timing();
    curve_e                curve;
    string                 name;
    job_t                  j;
    fe_t             [7:0] s;
    longint                span_ref;
    longint                span_max;
    longint unsigned       last_word;

    share_add(CURVE_ED25519, 0, 2);
    share_add(CURVE_JUBJUB, 2, 2);
    background_pallas_slots();
    background_pallas = 1'b1;

    for (int ci = 0; ci < 2; ci++) begin
      curve = curve_e'(ci);
      name  = (curve == CURVE_JUBJUB) ? "jubjub" : "ed25519";

      // Idle other context, memory without stalls, entropy always ready
      u_mem.set_stalls(0, 0, 0, 0, 0);
      u_entropy.set_max_gap(0);
      for (int i = 0; i < 3; i++) begin
        s = '0;
        s[0] = rand_fe();
        s[1] = rand_fe();
        j = job_commit(0, curve, 2, slot_list(2 * ci, 2 * ci + 1), s);
        // rho at either extreme in the later runs
        if (i != 0) u_entropy.push_job_words(job_script(j, (i == 1) ? 32'h0 : '1, $urandom()));
        run_job(j);
        u_entropy.clear_script();
        if (i == 0) span_ref = j.span;
        else if (j.span != span_ref) begin
          fail($sformatf("COMMIT2 %s span %0d, earlier %0d", name, j.span, span_ref));
        end
      end
      measured({"commit2_", name, "_cycles"}, longint'(ref_cycles[cycle_key(j)]));
      measured({"commit2_", name, "_span_idle"}, span_ref);
      if (span_ref > Commit2Target) target_missed($sformatf("COMMIT2 %s span %0d", name, span_ref));

      // Four start phases with the other context loaded
      u_entropy.set_max_gap(8);
      u_host.set_max_delay(0);
      span_max = 0;
      background_start(curve);
      for (int ph = 0; ph < 4; ph++) begin
        s = '0;
        s[0] = rand_fe();
        s[1] = rand_fe();
        j = job_commit(0, curve, 2, slot_list(2 * ci, 2 * ci + 1), s);
        stage(j);
        repeat ($urandom_range(0, 300)) @(posedge clk);
        // The background also writes registers, and a doorbell that waits
        // for the port would leave in another phase
        while (reg_lock || cycle % 4 != 64'(ph)) @(posedge clk);
        ring_doorbell(0);
        wait_status(j);
        check_job(j);
        background_note(j);
        if (j.span > span_max) span_max = j.span;
      end
      measured({"commit2_", name, "_span_busy"}, span_max);
      if (span_max > Commit2Target) begin
        target_missed($sformatf("COMMIT2 %s busy span %0d", name, span_max));
      end
      background_stop({"commit2_", name, "_busy"});
      u_host.set_max_delay(3);

      // Random backpressure
      u_mem.set_stalls(30, 30, 30, 30, 30);
      span_max = 0;
      background_start(curve);
      for (int i = 0; i < 3; i++) begin
        s = '0;
        s[0] = rand_fe();
        s[1] = rand_fe();
        j = job_commit(0, curve, 2, slot_list(2 * ci, 2 * ci + 1), s);
        run_job(j);
        background_note(j);
        if (j.span > span_max) span_max = j.span;
      end
      measured({"commit2_", name, "_span_stalled"}, span_max);
      if (span_max > Commit2Target) begin
        target_missed($sformatf("COMMIT2 %s stalled span %0d", name, span_max));
      end
      background_stop({"commit2_", name, "_stalled"});
      u_mem.set_stalls(0, 0, 0, 0, 0);

      // Abort just after the last entropy word, while the scalars are blinded
      s[0] = rand_fe();
      s[1] = rand_fe();
      j = job_commit(0, curve, 2, slot_list(2 * ci, 2 * ci + 1), s);
      start_held(j, 400, last_word);
      repeat (20) @(posedge clk);
      abort_checked(j, {"commit2_", name, "_early"});
    end
    background_pallas = 1'b0;
    fail_missed_targets();
  endtask

  // --------------------------------------------------------------------------
  // varmul_span
  // --------------------------------------------------------------------------
  // One curve per run (+curve=ed25519 or +curve=jubjub)
  static task automatic test_varmul_span();
    curve_e curve;
    string  name;
    job_t   j;
    longint span_ref;
    longint span_max;

    name = "ed25519";
    void'($value$plusargs("curve=%s", name));
    if (name == "jubjub") curve = CURVE_JUBJUB;
    else if (name == "ed25519") curve = CURVE_ED25519;
    else fail($sformatf("unknown curve %s", name));

    // Slots of the background's COMMIT2 and COMMITN, and its Pallas slots
    share_add(curve, 2 * int'(curve), 2);
    background_pallas_slots();

    // Idle other context, memory without stalls, entropy always ready
    u_mem.set_stalls(0, 0, 0, 0, 0);
    u_entropy.set_max_gap(0);
    for (int i = 0; i < 2; i++) begin
      j = job_point(0, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe());
      if (i != 0) u_entropy.push_job_words(job_script(j, '1, '1));
      run_job(j);
      u_entropy.clear_script();
      if (i == 0) span_ref = j.span;
      else if (j.span != span_ref) begin
        fail($sformatf("VARMUL %s span %0d, earlier %0d", name, j.span, span_ref));
      end
    end
    measured({"varmul_", name, "_cycles"}, longint'(ref_cycles[cycle_key(j)]));
    measured({"varmul_", name, "_span_idle"}, span_ref);
    if (span_ref > VarmulTarget) target_missed($sformatf("VARMUL %s span %0d", name, span_ref));

    // Random backpressure, with the other context loaded
    u_entropy.set_max_gap(8);
    u_mem.set_stalls(30, 30, 30, 30, 30);
    span_max = 0;
    background_pallas = 1'b1;
    background_start(curve);
    for (int i = 0; i < 2; i++) begin
      j = job_point(0, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe());
      run_job(j);
      background_note(j);
      if (j.span > span_max) span_max = j.span;
    end
    measured({"varmul_", name, "_span_stalled"}, span_max);
    if (span_max > VarmulTarget) begin
      target_missed($sformatf("VARMUL %s stalled span %0d", name, span_max));
    end
    background_stop({"varmul_", name, "_stalled"});
    background_pallas = 1'b0;
    u_mem.set_stalls(0, 0, 0, 0, 0);
    fail_missed_targets();
  endtask
`endif
