// ============================================================================
// test_pallas_fault.svh : a zeroed product under a Pallas COMMIT2
// ============================================================================

`ifdef TB_TOP_MODULE_ITEMS
  // --------------------------------------------------------------------------
  // Product log and zeroing
  // --------------------------------------------------------------------------
  // Multiplier responses to context 0 are numbered from 1 while the log is
  // on, multiplier 0 before multiplier 1 within a cycle. The response
  // numbered product_zero_at leaves its multiplier with a zero product. The
  // response port follows its driver again as soon as a force ends, so the
  // force is held across the edge that takes the response and released just
  // after it.
  bit              product_log_on  = 1'b0;
  int unsigned     product_zero_at = 0;
  int unsigned     product_count;
  longint unsigned product_cycles  [$];
  longint unsigned product_zero_cycle;
  bit              product_zeroed;
  bdl_mul_rsp_t    product_forced;

  function automatic bdl_mul_rsp_t mul_response(input int m);
    return (m == 0) ? dut.u_mul0.rsp_o : dut.u_mul1.rsp_o;
  endfunction

  task automatic apply_zero_product(input int m);
    product_forced = mul_response(m);
    product_forced.res = '0;
    if (m == 0) force dut.u_mul0.rsp_o = product_forced;
    else force dut.u_mul1.rsp_o = product_forced;
    #1;
    if (mul_response(m) !== product_forced || dut.mul_rsp[m] !== product_forced) begin
      fail($sformatf("multiplier %0d response not zeroed by the force", m));
    end
    product_zero_cycle = cycle;
    product_zeroed = 1'b1;
    @(posedge clk);
    #1;
    if (m == 0) release dut.u_mul0.rsp_o;
    else release dut.u_mul1.rsp_o;
  endtask

  always @(negedge clk) begin
    int zero_mul;
    zero_mul = -1;
    if (rst_n && product_log_on) begin
      for (int m = 0; m < 2; m++) begin
        if (mul_response(m).valid && mul_response(m).tag.ctx == 1'b0) begin
          product_count++;
          product_cycles.push_back(cycle);
          if (product_count == product_zero_at) zero_mul = m;
        end
      end
    end
    if (zero_mul >= 0) apply_zero_product(zero_mul);
  end
`else
  localparam int unsigned ZeroTailFirst = 4000;
  localparam int unsigned ZeroTailLast  = 600;
  localparam int unsigned ZeroCombFirst = 1000;
  localparam int unsigned ZeroCombLast  = 2000;
  localparam int unsigned ZeroOtherLead = 3000;

  // --------------------------------------------------------------------------
  // Shared steps
  // --------------------------------------------------------------------------
  static task automatic product_log_start(input int unsigned zero_at);
    product_count = 0;
    product_cycles.delete();
    product_zeroed = 1'b0;
    product_zero_at = zero_at;
    product_log_on = 1'b1;
  endtask

  // A random product of the clean run whose offset from the descriptor
  // accept, or its distance to the job end, lies within first..last
  static function automatic int unsigned pick_product(input longint unsigned times[$],
                                                      input longint unsigned origin,
                                                      input bit from_end,
                                                      input int unsigned first,
                                                      input int unsigned last);
    int unsigned candidates[$];
    longint distance;
    foreach (times[i]) begin
      distance = from_end ? longint'(origin) - longint'(times[i]) :
                            longint'(times[i]) - longint'(origin);
      if (from_end && distance <= first && distance >= last) candidates.push_back(i + 1);
      if (!from_end && distance >= first && distance <= last) candidates.push_back(i + 1);
    end
    if (candidates.size() == 0) return 0;
    return candidates[$urandom_range(0, candidates.size() - 1)];
  endfunction

  // A Pallas job j of context 0 whose product number index is zeroed, with
  // the job other of context 1 accepted before the product and ending after
  // it. Context 0 must end with FAULT, the alarm and the cause of context 0,
  // and no result write. Context 1 ends with the model's result, the READY
  // slots stay READY, and after the alarm is cleared j runs clean.
  static task automatic pallas_zero_job(input job_t j, input job_t other, input int unsigned index,
                                        input longint offset, input string label);
    longint unsigned last_accept[2] = '{desc_accept[0], desc_accept[1]};
    int unsigned aw_first = aw_log.size();
    job_expect_t model;
    logic [31:0] value;
    job_t clean = j;

    key_write(0, rand_wide());
    j.custom_expect = 1'b1;
    j.exp = '{code: ST_FAULT, has_result: 1'b0, result: '0};

    product_log_start(index);
    submit(j);
    wait_accept(0, last_accept[0]);
    if (offset > ZeroOtherLead) repeat (offset - ZeroOtherLead) @(posedge clk);
    submit(other);
    wait_status(j);
    product_log_on = 1'b0;
    if (!product_zeroed) fail($sformatf("%s: product %0d never seen", label, index));
    $display("INFO %s: product %0d of %0d zeroed %0d cycles after the accept, %0d before the %s",
             label, index, product_count, product_zero_cycle - desc_accept[0],
             status_done[0] - product_zero_cycle, "status");
    if (desc_accept[1] <= last_accept[1] || desc_accept[1] >= product_zero_cycle) begin
      fail($sformatf("%s: context 1 not accepted before the zeroed product", label));
    end

    // FAULT, and never a released result
    model = expect_job(j.desc, j.opnd, key_array(), key_valid, slot_array(), NumSlots);
    if (j.sw.code == ST_OK && j.result == model.result) begin
      fail($sformatf("%s: product %0d left the result as the model's, so it was not used", label,
                     index));
    end
    if (j.sw.code != ST_FAULT) begin
      fail($sformatf("%s: status %s with result %h, model result %h", label, j.sw.code.name(),
                     j.result, model.result));
    end
    check_job(j);
    for (int i = aw_first; i < aw_log.size(); i++) begin
      if (aw_log[i] >= j.desc.result_addr && aw_log[i] < j.desc.result_addr + 64'd32) begin
        fail($sformatf("%s: write burst at %h of the faulted job's result", label, aw_log[i]));
      end
    end
    expect_alarm(1'b1);
    reg_read(REG_ALARM, value);
    if (!value[0] || value[4+:FAULT_W] != FAULT_W'(1 << FAULT_CTX0)) begin
      fail($sformatf("%s: ALARM reads %h, expected the cause of context 0 alone", label, value));
    end
    reg_expect(REG_IRQ_STATUS, 32'h14, 32'h1c);
    for (int i = 0; i < NUM_KEYS; i++) begin
      key_valid[i] = 1'b0;
      keys[i] = '0;
    end
    check_keys_intact(8'd0);

    // Context 1 ran across the fault
    wait_status(other);
    check_job(other);
    if (status_done[1] <= product_zero_cycle) begin
      fail($sformatf("%s: context 1 ended before the zeroed product", label));
    end
    for (int i = 0; i < MAX_SLOTS; i++) if (slots[i].ready) check_slot_state(i, SLOT_READY);
    check_slot_curves();

    clear_alarm();
    expect_alarm(1'b0);
    reg_expect(REG_ALARM, 32'd0);
    reg_write(REG_IRQ_STATUS, 32'h1f);
    clean.desc.tag = 16'($urandom());
    run_job(clean);
    if (clean.sw.code != ST_OK) fail($sformatf("%s: clean %s ended with %s", label,
                                               clean.desc.mode.name(), clean.sw.code.name()));
    expect_alarm(1'b0);
  endtask

  // A Pallas COMMIT2 beside a Jubjub COMMIT2
  static task automatic pallas_zero_case(input int unsigned index, input longint offset,
                                         input string label);
    fe_t [7:0] s;
    for (int i = 0; i < 2; i++) s[i] = rand_fe();
    pallas_zero_job(pallas_commit2(0, 4, 5, rand_fe(), rand_fe()),
                    job_commit(1, CURVE_JUBJUB, 2, slot_list(2, 2), s), index, offset, label);
  endtask

  // --------------------------------------------------------------------------
  // pallas_fault
  // --------------------------------------------------------------------------
  static task automatic test_pallas_fault();
    longint unsigned times[$];
    longint unsigned accept;
    longint unsigned done;
    int unsigned index;
    job_t j;

    // Pallas slots 4 from G and 5 from a random point, Jubjub slot 2 for the
    // other context
    clear_queues();
    queue_jobs[0].push_back(job_build(0, CURVE_PALLAS, 4, pallas_encode(pallas_generator())));
    queue_jobs[1].push_back(job_build(1, CURVE_PALLAS, 5, pallas_encode(pallas_rand_point())));
    queue_jobs[1].push_back(job_build(1, CURVE_JUBJUB, 2, compress(rand_point(CURVE_JUBJUB))));
    pallas_build_queued();
    if (!pallas_equal(pallas_base(4), pallas_generator())) fail("slot 4 does not hold G");

    // Clean run, with the cycle of each context 0 product
    product_log_start(0);
    j = pallas_commit2(0, 4, 5, rand_fe(), rand_fe());
    run_job(j);
    product_log_on = 1'b0;
    if (j.sw.code != ST_OK) fail($sformatf("clean COMMIT2 ended with %s", j.sw.code.name()));
    times = product_cycles;
    accept = desc_accept[0];
    done = status_done[0];
    if (times.size() == 0) fail("no context 0 product in the clean run");
    $display("INFO clean Pallas COMMIT2: %0d cycles, %0d products from %0d to %0d cycles %s",
             j.sw.cycles, times.size(), times[0] - accept, times[$] - accept, "after the accept");
    $display("INFO clean Pallas COMMIT2: status %0d cycles after the accept", done - accept);

    // A product of the final inversion. Every product of the chain for
    // p - 2 feeds Z^-1, so the affine result becomes (0, 0) with Z nonzero.
    index = pick_product(times, done, 1'b1, ZeroTailFirst, ZeroTailLast);
    if (index == 0) fail("no product in the inversion window of the clean run");
    pallas_zero_case(index, longint'(times[index-1] - accept), "inversion");

    // A product of the comb, on an accumulator that is no longer the
    // starting identity. A product of the first steps can be zero anyway,
    // since the identity has X = Z = 0, and leave the result as it was.
    index = pick_product(times, accept, 1'b0, ZeroCombFirst, ZeroCombLast);
    if (index == 0) fail("no product in the comb window of the clean run");
    pallas_zero_case(index, longint'(times[index-1] - accept), "comb");
  endtask
`endif
