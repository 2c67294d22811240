// ============================================================================
// test_batch_abort_area.svh : BATCH aborts around the batch-area release
// ============================================================================

`ifdef TB_TOP_MODULE_ITEMS
  // --------------------------------------------------------------------------
  // Batch-area writes outside the grant
  // --------------------------------------------------------------------------
  bit              area_watch_on = 1'b0;
  bit              area_stray    = 1'b0;
  int              area_stray_ctx;
  int unsigned     area_stray_row;
  longint unsigned area_stray_cycle;

  // The check fails half a cycle later, so that an assertion of the design
  // on the same write reports first
  always @(posedge clk) begin
    if (rst_n && area_watch_on && !area_stray && dut.u_comb.u_ram.req_i &&
        dut.u_comb.u_ram.we_i && is_area_row(int'(dut.u_comb.u_ram.addr_i)) &&
        !dut.u_comb.batch_grant_o[dut.u_comb.owner]) begin
      area_stray       = 1'b1;
      area_stray_ctx   = int'(dut.u_comb.owner);
      area_stray_row   = int'(dut.u_comb.u_ram.addr_i);
      area_stray_cycle = cycle;
    end
  end

  always @(negedge clk) begin
    if (area_stray) begin
      fail($sformatf("context %0d wrote batch row %0d without the area in cycle %0d, %0d %s",
                     area_stray_ctx, area_stray_row, area_stray_cycle,
                     longint'(area_stray_cycle - abort_cycle[area_stray_ctx]),
                     "cycles after its abort"));
    end
  end

  function automatic bit is_area_row(input int row);
    return row >= int'(batch_row(TbCfg)) && row < int'(batch_row(TbCfg)) + BATCH_ROWS;
  endfunction
`else

  // --------------------------------------------------------------------------
  // Steps
  // --------------------------------------------------------------------------
  localparam int unsigned AreaSweepBases = 48;
  localparam int unsigned AreaRandomRuns = 2;

  // Cycles from the call of abort_checked to the AW handshake of its CTRL
  // write, taken from the first abort of the sweep. The host then runs
  // without random delays, so every later abort lands on the cycle asked for.
  static longint unsigned area_lead = 0;

  static task automatic area_abort_at(input job_t victim, input longint unsigned at,
                                      input string name, input bit handover);
    job_t j = victim;
    while (cycle + area_lead < at) @(posedge clk);
    if (handover) abort_handover(j, name);
    else abort_checked(j, name);
  endtask

  // A copy of the victim of context 0, submitted and accepted
  static task automatic area_submit(input job_t template, output job_t j,
                                    output longint unsigned start,
                                    output longint unsigned accept);
    longint unsigned last_accept = desc_accept[0];
    j = template;
    j.desc.tag = 16'($urandom());
    ram_log_start();
    start = cycle;
    submit(j);
    wait_accept(0, last_accept);
    accept = desc_accept[0];
  endtask

  // Cycle of the count-th scalar-row write of context k after cycle from, or
  // 0 if there is none
  static function automatic longint unsigned reduced_write(input int k,
                                                           input longint unsigned from,
                                                           input int unsigned count);
    int unsigned seen = 0;
    int unsigned offset;
    for (int i = 0; i < ram_log[k].size(); i++) begin
      if (ram_log[k][i].cycle <= from || !ram_log[k][i].write ||
          !is_batch_row(ram_log[k][i].row)) continue;
      offset = (ram_log[k][i].row - int'(batch_row(TbCfg))) % BATCH_REC_ROWS;
      if (offset != BATCH_SCALAR) continue;
      seen++;
      if (seen == count) return ram_log[k][i].cycle;
    end
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // Sweep across the end of the intake
  // --------------------------------------------------------------------------
  // A 48-record BATCH of context 0 with a zero-wait memory is aborted once
  // in every cycle from the read of record 44 until 16 cycles after the
  // eighth reduced scalar is written back, which closes the second group of
  // the reduction. Three more runs have a 4-record batch of context 1 waiting
  // for the area, and the compute count of that batch is returned.
  static task automatic area_sweep(input curve_e curve, output longint unsigned count_4);
    string name = curve_label(curve);
    string what;
    job_t template;
    job_t j;
    job_t next;
    batch_phases_t ph;
    longint unsigned start;
    longint unsigned accept;
    longint unsigned called;
    longint unsigned at;
    longint unsigned closing;
    longint unsigned compute_from = 0;
    longint unsigned first;
    longint unsigned offset;
    longint unsigned run_start;
    longint unsigned late[$];
    longint unsigned waits[3];
    int unsigned runs = 0;

    template = job_batch(0, curve, AreaSweepBases);
    batch_fill_multiples(template);

    // First run, aborted at the read of record 44
    area_submit(template, j, start, accept);
    while (record_reads_between(0, start, cycle) < AreaSweepBases - 4) @(posedge clk);
    called = cycle;
    what = $sformatf("area_%s_first", name);
    abort_checked(j, what);
    area_lead = abort_cycle[0] - called;
    first = abort_cycle[0] - accept;

    // Every later cycle, until the window closes
    offset = first;
    forever begin
      offset++;
      runs++;
      if (runs > 1000) fail($sformatf("%s sweep did not reach the second reduction group", name));
      area_submit(template, j, start, accept);
      what = $sformatf("area_%s_%0d", name, offset);
      $display("INFO %s: abort of context 0 at %0d cycles after the accept", what, offset);
      area_abort_at(j, accept + offset, what, 1'b0);
      if (abort_cycle[0] - accept != offset) begin
        fail($sformatf("%s: abort taken %0d cycles after the accept", what, abort_cycle[0] - accept));
      end

      // The intake must take the same cycles in every run
      ph = batch_phases(0, start);
      if (ph.start != 0) begin
        if (compute_from == 0) compute_from = ph.start - accept;
        if (ph.start - accept != compute_from) begin
          fail($sformatf("%s: compute started %0d cycles after the accept, earlier runs %0d", what,
                         ph.start - accept, compute_from));
        end
        at = (abort_cycle[0] > ph.start) ? abort_cycle[0] : ph.start;
        if (reduced_write(0, at, 1) != 0) late.push_back(offset);
        closing = reduced_write(0, ph.start, 8);
        if (closing != 0 && abort_cycle[0] >= closing + 16) break;
      end
    end
    measured({"area_", name, "_window_from"}, longint'(first));
    measured({"area_", name, "_window_to"}, longint'(offset));
    measured({"area_", name, "_compute_from"}, longint'(compute_from));
    measured({"area_", name, "_late_reductions"}, longint'(late.size()));
    if (first >= compute_from) fail($sformatf("%s sweep started after the compute start", name));

    // Three runs with a batch of context 1 waiting, at the first, middle and
    // last offsets after which the context still wrote a reduced scalar, or
    // else spread over the reduction. The other context's descriptor read
    // delays the intake, so these aborts are timed from the compute start.
    if (late.size() >= 3) begin
      waits = '{late[0], late[late.size()/2], late[late.size()-1]};
    end else begin
      for (int q = 1; q <= 3; q++) waits[q-1] = compute_from + (offset - compute_from) * q / 4;
    end
    foreach (waits[q]) begin
      area_submit(template, j, start, accept);
      wait_record_read(0, start, at);
      batch_queue_waiting(next, 1, curve);
      wait_batch_start(0, start, run_start);
      what = $sformatf("area_%s_%0d_waiting", name, waits[q]);
      $display("INFO %s: abort of context 0 at %0d cycles after its compute start, context 1 waiting",
               what, waits[q] - compute_from);
      area_abort_at(j, run_start + waits[q] - compute_from, what, 1'b1);
      batch_finish(next);
      expect_code(next, ST_OK, "the batch that waited for the area");
    end
    count_4 = next.sw.cycles;
  endtask

  // --------------------------------------------------------------------------
  // Random points of the compute phase
  // --------------------------------------------------------------------------
  // The compute count grows by the same number of cycles with each group of
  // four bases, so the counts of 4 and 8 bases give the count of a longer
  // batch. Each run aborts a batch of 40 to 64 bases at a random point of its
  // compute phase, under backpressure until the abort, one run in each
  // context. The second run has a 4-record batch of the other context
  // waiting.
  static task automatic area_random(input curve_e curve, input longint unsigned count_4,
                                    output int last_ctx);
    string name = curve_label(curve);
    string what;
    job_t reference;
    job_t j;
    job_t next;
    longint unsigned count_8;
    longint unsigned estimate;
    longint unsigned start;
    longint unsigned at;
    longint unsigned run_start;
    longint unsigned point;
    int n;
    int k;

    reference = job_batch(0, curve, 8);
    batch_fill_random(reference);
    batch_close(reference);
    run_batch(reference);
    expect_code(reference, ST_OK, "a batch after the sweep");
    count_8 = reference.sw.cycles;
    if (count_8 <= count_4) fail($sformatf("%s batch counts %0d and %0d", name, count_4, count_8));

    for (int r = 0; r < AreaRandomRuns; r++) begin
      k = (int'(curve) + r) % 2;
      n = $urandom_range(40, 64);
      estimate = count_4 + longint'((n + 3) / 4 - 1) * (count_8 - count_4);
      j = job_batch(k, curve, n);
      batch_fill_multiples(j);
      ram_log_start();
      u_mem.set_stalls(25, 25, 25, 25, 25);
      start = cycle;
      submit(j);
      if (r == 1) begin
        wait_record_read(k, start, at);
        batch_queue_waiting(next, 1 - k, curve);
      end
      wait_batch_start(k, start, run_start);
      ram_log_on = 1'b0;
      point = $urandom_range(0, int'(estimate) - 200);
      what = $sformatf("area_%s_ctx%0d_%0d_at_%0d", name, k, n, point);
      $display("INFO %s: abort at compute cycle %0d of about %0d", what, point, estimate);
      while (cycle + area_lead + 20 < run_start + point) @(posedge clk);
      u_mem.set_stalls(0, 0, 0, 0, 0);
      area_abort_at(j, run_start + point, what, r == 1);
      if (r == 1) begin
        batch_finish(next);
        expect_code(next, ST_OK, "the batch that waited for the area");
      end
      last_ctx = k;
    end
  endtask

  // --------------------------------------------------------------------------
  // batch_abort_area
  // --------------------------------------------------------------------------
  static task automatic test_batch_abort_area();
    curve_e curve;
    job_t j;
    longint unsigned count_4;
    int last_ctx;

    u_host.set_max_delay(0);
    u_entropy.set_max_gap(0);
    u_mem.set_stalls(0, 0, 0, 0, 0);
    area_watch_on = 1'b1;
    for (int ci = 0; ci < 3; ci++) begin
      curve = curve_e'(ci);
      area_sweep(curve, count_4);
      area_random(curve, count_4, last_ctx);
    end

    // The context aborted last runs a batch again
    j = job_batch(last_ctx, CURVE_PALLAS, 4);
    batch_fill_random(j);
    batch_close(j);
    run_batch(j);
    expect_code(j, ST_OK, "a batch after the aborts");
    area_watch_on = 1'b0;
    ram_log_on = 1'b0;
    expect_alarm(1'b0);
    fail_missed_targets();
  endtask
`endif
