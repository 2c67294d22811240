// ============================================================================
// test_ped_span.svh : PEDHASH counts, spans and budgets
// ============================================================================

  // --------------------------------------------------------------------------
  // Budgets
  // --------------------------------------------------------------------------
  localparam longint PedOverCommitn = 300;
  localparam longint PedNoteCommitTarget = 20500;
  localparam longint PedMerkleTarget = 15000;
  localparam longint PedSpanMargin = 250;
  localparam int unsigned PedSpanLatency = 32;

  // Sapling's message lengths
  localparam int unsigned NoteCommitBits = 582;
  localparam int unsigned MerkleBits = 516;

  // Key slots that hold r
  localparam int PedSpanKeys = 4;

  // --------------------------------------------------------------------------
  // Shared steps
  // --------------------------------------------------------------------------
  // Every base in one of the two slots of the curve (Ed25519 in 0 and 1,
  // Jubjub in 2 and 3)
  static function automatic logic [7:0][2:0] ped_span_slots(input curve_e curve);
    logic [7:0][2:0] list;
    for (int i = 0; i < MAX_BASES; i++) list[i] = 3'(2 * int'(curve) + $urandom_range(0, 1));
    return list;
  endfunction

  static function automatic int unsigned ped_rand_len(input int segments);
    return $urandom_range(int'(PED_SEG_BITS) * (segments - 1) + 1, int'(PED_SEG_BITS) * segments);
  endfunction

  // Operand beats read: r unless it comes from a key slot, then the message
  static function automatic int unsigned ped_beats_read(input job_t j);
    int unsigned beats = int'(ped_msg_beats(ped_len_t'(j.desc.msg_len)));
    if (j.desc.ped_commit && !j.desc.key_sel[0].en) beats += PED_MSG_BEAT;
    return beats;
  endfunction

  // --------------------------------------------------------------------------
  // Counts
  // --------------------------------------------------------------------------
  static int unsigned commitn_count[curve_e][int];

  // Two jobs of every curve, segment count and commitment, one in each
  // context, both contexts busy at once under stalls, with random N within
  // the segment count, data and output kind, and r from memory in one job and
  // from a key slot in the other. COMMITN with one to eight bases runs among
  // them. The testbench requires equal counts per curve, S and c.
  static task automatic ped_span_counts();
    job_t j;
    curve_e curve;
    int k;

    u_mem.set_stalls(20, 20, 20, 20, 20);
    clear_queues();
    for (int ci = 0; ci < 2; ci++) begin
      curve = curve_e'(ci);
      for (int s = 1; s <= int'(PED_SEG_MAX); s++) begin
        for (int c = 0; c < 2; c++) begin
          if (s + c > int'(MAX_BASES)) continue;
          for (int rep = 0; rep < 2; rep++) begin
            k = (rep + s + ci) % 2;
            j = job_ped(k, curve, ped_rand_len(s), 1'(c), 1'($urandom_range(0, 1)),
                        ped_span_slots(curve));
            ped_fill(j, 1'($urandom_range(0, 1)));
            if (c == 1 && rep == 1) ped_key_r(j, 1 + $urandom_range(0, PedSpanKeys - 1));
            queue_jobs[k].push_back(j);
          end
        end
      end
      for (int n = 1; n <= int'(MAX_BASES); n++) begin
        queue_jobs[(n + ci) % 2].push_back(job_commitn((n + ci) % 2, curve, n,
                                                       ped_span_slots(curve),
                                                       scalar_list(rand_fe(), MAX_BASES)));
      end
    end
    run_queued();
    ped_expect_ok("counts");
    for (int q = 0; q < 2; q++) begin
      foreach (queue_jobs[q][i]) begin
        j = queue_jobs[q][i];
        if (j.desc.mode == MODE_COMMITN) begin
          commitn_count[j.desc.curve][int'(j.desc.num_bases)] = j.sw.cycles;
        end
      end
    end
    clear_queues();
    u_mem.set_stalls(0, 0, 0, 0, 0);
  endtask

  // Every S and c against COMMITN with n = S + c, then the Sapling shapes
  static task automatic ped_span_budgets();
    curve_e curve;
    string label;
    string key;
    longint count;
    longint limit;

    for (int ci = 0; ci < 2; ci++) begin
      curve = curve_e'(ci);
      label = curve_label(curve);
      ped_measure(curve, 1'b1);
      for (int n = 1; n <= int'(MAX_BASES); n++) begin
        measured($sformatf("commitn_%s_%0d_cycles", label, n),
                 longint'(commitn_count[curve][n]));
      end
      for (int s = 1; s <= int'(PED_SEG_MAX); s++) begin
        for (int c = 0; c < 2; c++) begin
          if (s + c > int'(MAX_BASES)) continue;
          key = ped_count_key(curve, s, 1'(c));
          count = longint'(ref_cycles[key]);
          limit = longint'(commitn_count[curve][s+c]) + PedOverCommitn;
          measured($sformatf("pedhash_%s_s%0d_c%0d_over_commitn", label, s, c),
                   count - longint'(commitn_count[curve][s+c]));
          if (count > limit) begin
            target_missed($sformatf("PEDHASH %s S = %0d c = %0d count %0d, COMMITN of %0d bases %0d",
                                    label, s, c, count, s + c, commitn_count[curve][s+c]));
          end
        end
      end
    end

    count = longint'(ref_cycles[ped_count_key(CURVE_JUBJUB, 4, 1'b1)]);
    measured("pedhash_notecommit_jubjub_cycles", count);
    if (count > PedNoteCommitTarget) target_missed($sformatf("NoteCommit count %0d", count));
    count = longint'(ref_cycles[ped_count_key(CURVE_JUBJUB, 3, 1'b0)]);
    measured("pedhash_merklecrh_jubjub_cycles", count);
    if (count > PedMerkleTarget) target_missed($sformatf("MerkleCRH count %0d", count));
  endtask

  // --------------------------------------------------------------------------
  // Idle spans
  // --------------------------------------------------------------------------
  // A group of jobs with equal operand reads: curve, S, c, source of r,
  // beat count and offset of the operands in their 64-byte line
  typedef struct {
    string       name;
    curve_e      curve;
    int unsigned lengths[2];
    logic        commit;
    logic        key_r;
    logic        u_out[2];
    int unsigned offset;
  } ped_group_t;

  // Two jobs in context 0 that differ in N, data and output kind, then one
  // in context 1. The compute phase of context k starts in a cycle of frame
  // phase k (the datasheet, section 12), so with the operands in at one
  // phase the span of context 1 is that of context 0 plus 1 or minus 3.
  static task automatic ped_span_group(input ped_group_t g);
    job_t j;
    int k;
    int unsigned pick;
    longint span_ref = 0;
    int unsigned beats_ref = 0;
    for (int i = 0; i < 3; i++) begin
      k = (i == 2) ? 1 : 0;
      pick = (i == 0) ? 0 : 1;
      j = job_ped(k, g.curve, g.lengths[pick], g.commit, g.u_out[i%2], ped_span_slots(g.curve));
      ped_fill(j, 1'(i % 2));
      if (g.key_r) ped_key_r(j, 1 + $urandom_range(0, PedSpanKeys - 1));
      j.fixed_addr = 1'b1;
      j.desc.opnd_addr = default_opnd_addr(k, prod[k]) + 64'(g.offset);
      j.desc.result_addr = default_result_addr(k, prod[k]);
      j.desc.status_addr = default_status_addr(k, prod[k]);
      run_job(j);
      if (j.sw.code != ST_OK) fail($sformatf("%s ended with %s", g.name, j.sw.code.name()));
      if (i == 0) begin
        span_ref = j.span;
        beats_ref = ped_beats_read(j);
        measured($sformatf("pedhash_%s_beats", g.name), longint'(beats_ref));
      end else if (ped_beats_read(j) != beats_ref) begin
        fail($sformatf("%s mixes operand reads", g.name));
      end
      if (i != 1) measured($sformatf("pedhash_%s_span_idle_ctx%0d", g.name, k), j.span);
      if (i == 1 && j.span != span_ref) begin
        target_missed($sformatf("%s span %0d and %0d in context 0", g.name, span_ref, j.span));
      end
      if (i == 2 && j.span != span_ref + 1 && j.span != span_ref - 3) begin
        target_missed($sformatf("%s span %0d in context 1, %0d in context 0", g.name, j.span,
                                span_ref));
      end
      if (j.span > longint'(j.sw.cycles) + PedSpanMargin) begin
        target_missed($sformatf("%s span %0d, count %0d", g.name, j.span, j.sw.cycles));
      end
    end
  endtask

  // Other context idle, no stalls, entropy always offered, reads and writes
  // answered after 32 cycles
  static task automatic ped_span_idle();
    ped_group_t groups[5];
    groups[0] = '{name: "notecommit_jubjub_r_memory", curve: CURVE_JUBJUB,
                  lengths: '{NoteCommitBits, 600}, commit: 1'b1, key_r: 1'b0,
                  u_out: '{1'b1, 1'b1}, offset: 0};
    groups[1] = '{name: "notecommit_jubjub_r_key", curve: CURVE_JUBJUB,
                  lengths: '{NoteCommitBits, 620}, commit: 1'b1, key_r: 1'b1,
                  u_out: '{1'b1, 1'b1}, offset: 0};
    groups[2] = '{name: "merklecrh_jubjub", curve: CURVE_JUBJUB, lengths: '{MerkleBits, 560},
                  commit: 1'b0, key_r: 1'b0, u_out: '{1'b1, 1'b1}, offset: 0};
    groups[3] = '{name: "ed25519_s8_c0_offset24", curve: CURVE_ED25519, lengths: '{1512, 1480},
                  commit: 1'b0, key_r: 1'b0, u_out: '{1'b0, 1'b1}, offset: 24};
    groups[4] = '{name: "ed25519_s1_c1_offset40", curve: CURVE_ED25519, lengths: '{1, 64},
                  commit: 1'b1, key_r: 1'b0, u_out: '{1'b1, 1'b0}, offset: 40};

    u_mem.set_stalls(0, 0, 0, 0, 0);
    u_entropy.set_max_gap(0);
    u_mem.set_latency(PedSpanLatency);
    u_mem.set_write_latency(PedSpanLatency);
    foreach (groups[g]) ped_span_group(groups[g]);
    u_mem.set_latency(0);
    u_mem.set_write_latency(0);
    u_entropy.set_max_gap(8);
  endtask

  // --------------------------------------------------------------------------
  // ped_span
  // --------------------------------------------------------------------------
  static task automatic test_ped_span();
    curve_e curve;
    string name;
    job_t j;
    fe_t [7:0] s;
    longint span_max;
    longint unsigned last_word;

    share_common_slots();
    for (int i = 1; i <= PedSpanKeys; i++) key_write(i, rand_wide());

    ped_span_counts();
    ped_span_idle();
    ped_span_budgets();

    // COMMIT2 in context 0 while context 1 runs PEDHASH jobs, under random
    // backpressure
    for (int ci = 0; ci < 2; ci++) begin
      curve = curve_e'(ci);
      name = curve_label(curve);
      u_mem.set_stalls(30, 30, 30, 30, 30);
      background_ped_only = 1'b1;
      background_start(curve);
      span_max = 0;
      for (int i = 0; i < 3; i++) begin
        s = '0;
        s[0] = rand_fe();
        s[1] = rand_fe();
        j = job_commit(0, curve, 2, slot_list(2 * ci, 2 * ci + 1), s);
        run_job(j);
        background_note(j);
        if (j.span > span_max) span_max = j.span;
      end
      measured({"commit2_", name, "_span_pedhash"}, span_max);
      if (span_max > Commit2Target) begin
        target_missed($sformatf("COMMIT2 %s span beside PEDHASH jobs %0d", name, span_max));
      end
      background_stop({"commit2_", name, "_pedhash"});
      background_ped_only = 1'b0;
      u_mem.set_stalls(0, 0, 0, 0, 0);
    end

    // Abort in the middle of the comb of the longest shape
    for (int ci = 0; ci < 2; ci++) begin
      curve = curve_e'(ci);
      j = job_ped(0, curve, 1512, 1'b0, 1'b1, ped_span_slots(curve));
      ped_fill(j);
      start_held(j, 100, last_word);
      while (cycle < last_word + ref_cycles[cycle_key(j)] / 2) @(posedge clk);
      abort_checked(j, $sformatf("pedhash_%s_s8", curve_label(curve)));
    end

    fail_missed_targets();
    expect_alarm(1'b0);
  endtask
