// ============================================================================
// test_fairness.svh : both contexts streaming under random stalls
// ============================================================================

  // --------------------------------------------------------------------------
  // Job mix and bounds
  // --------------------------------------------------------------------------
  localparam int unsigned FairJobs = 192;
  localparam int unsigned FairRefill = RingEntries - 16;
  localparam int unsigned FairStall = 30;

  // With equal mixes in both rings and round-robin reads, one context may
  // lead the other by the jobs finished while the other waits for the bus
  // or for its frame phase, never by a growing count.
  localparam int unsigned FairMaxLead = 4;

  static int unsigned fair_done[2];
  static int unsigned fair_pending[2];
  static int unsigned fair_max_lead = 0;
  static int unsigned fair_checks = 0;

  // Same mode sequence for both contexts, fresh operands for each job
  static function automatic job_t fair_job(input int k, input int unsigned step);
    job_t j;
    fe_t [7:0] s;
    curve_e curve = curve_e'((step % 24 == 7 || step % 24 == 18) ? (step / 24) % 2 : step % 2);
    int first = 2 * int'(curve);
    s = '0;
    s[0] = rand_fe();
    s[1] = rand_fe();
    if (step % 24 == 7) begin
      j = job_commit(k, curve, 2, slot_list(first, first + 1), s);
    end else if (step % 24 == 18) begin
      j = job_point(k, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe());
    end else begin
      j = job_reduce(k, curve, rand_wide());
    end
    return j;
  endfunction

  static task automatic fair_check_lead(input int k);
    int unsigned lead;
    if (fair_pending[0] == 0 || fair_pending[1] == 0) return;
    lead = (fair_done[0] > fair_done[1]) ? fair_done[0] - fair_done[1] :
        fair_done[1] - fair_done[0];
    fair_checks++;
    if (lead > fair_max_lead) fair_max_lead = lead;
    if (lead > FairMaxLead) begin
      fail($sformatf("context %0d finished %0d jobs while context %0d finished %0d", k,
                     fair_done[k], 1 - k, fair_done[1-k]));
    end
  endtask

  static task automatic fair_context(input int k);
    job_t pending[$];
    job_t j;
    status_word_t sw;
    longint unsigned start;
    int unsigned staged = 0;
    int unsigned staged_now;
    logic [31:0] cons;

    while (fair_done[k] < FairJobs) begin
      if (pending.size() <= FairRefill && staged < FairJobs) begin
        staged_now = 0;
        while (pending.size() < RingEntries && staged < FairJobs) begin
          j = fair_job(k, staged);
          stage(j);
          pending.push_back(j);
          staged++;
          staged_now++;
        end
        if (staged_now != 0) ring_doorbell(k);
      end
      fair_pending[k] = pending.size();

      j = pending.pop_front();
      start = cycle;
      do begin
        @(posedge clk);
        read_status(j, sw);
        if (cycle - start > 400_000) fail($sformatf("no status from context %0d index %0d", k,
                                                     j.idx));
      end while (sw.code == ST_NONE);
      j.sw = sw;
      read_result(j.desc.result_addr, j.result);
      check_job(j);
      fair_done[k]++;
      fair_check_lead(k);
      fair_pending[k] = pending.size();

      // CONS reaches every eighth job and never passes PROD
      if (fair_done[k] % 8 == 0) begin
        start = cycle;
        do begin
          reg_read(ctx_reg(k, CTX_CONS), cons);
          if (16'(cons[15:0] - j.idx) > 16'(prod[k] - j.idx)) begin
            fail($sformatf("context %0d CONS %0d outside %0d .. %0d", k, cons[15:0], j.idx,
                           prod[k]));
          end
          if (cycle - start > 100_000) fail($sformatf("CONS of context %0d stuck", k));
        end while (cons[15:0] == j.idx);
      end
    end
    reg_expect(ctx_reg(k, CTX_CONS), 32'(prod[k]), 32'h0000_ffff);
  endtask

  static task automatic test_fairness();
    longint unsigned start;
    string key;

    watchdog_limit = cycle + 3_000_000;
    share_common_slots();
    u_mem.set_stalls(FairStall, FairStall, FairStall, FairStall, FairStall);
    fair_done[0] = 0;
    fair_done[1] = 0;
    fair_pending[0] = 0;
    fair_pending[1] = 0;

    start = cycle;
    fork
      fair_context(0);
      fair_context(1);
    join
    u_mem.set_stalls(0, 0, 0, 0, 0);

    measured("fairness_cycles", longint'(cycle - start));
    measured("fairness_max_lead", longint'(fair_max_lead));
    if (fair_checks < FairJobs) fail($sformatf("only %0d lead samples", fair_checks));
    if (ref_cycles.first(key)) begin
      do measured({"fairness_", key}, longint'(ref_cycles[key])); while (ref_cycles.next(key));
    end
  endtask
