// ============================================================================
// test_varmul_torsion.svh : VARMUL of points with a torsion component
// ============================================================================

`ifdef TB_TOP_MODULE_ITEMS
  // --------------------------------------------------------------------------
  // Result buffer and write-beat monitor
  // --------------------------------------------------------------------------
  // W beats follow the order of the accepted write addresses, because the
  // memory model takes no beat before its address. The result buffer of a
  // context is sampled in the first cycle its status write is offered. A
  // valid job clears the buffer before its result burst, so the last nonzero
  // value it held is kept as well.
  bit          torsion_watch = 1'b0;
  xfer_t       torsion_write_order     [$];
  int unsigned torsion_result_beats    [2];
  int unsigned torsion_status_offers   [2];
  bit          torsion_status_pending  [2];
  fe_t         torsion_buffer_at_status[2];
  fe_t         torsion_buffer_last     [2];

  function automatic fe_t engine_result(input int k);
    return (k == 0) ? dut.u_ctx0.u_engine.result_q : dut.u_ctx1.u_engine.result_q;
  endfunction

  always @(posedge clk) begin
    xfer_t x;
    if (!rst_n) begin
      torsion_write_order.delete();
      torsion_status_pending = '{1'b0, 1'b0};
    end else if (torsion_watch) begin
      for (int k = 0; k < 2; k++) begin
        if (engine_result(k) != '0) torsion_buffer_last[k] = engine_result(k);
      end

      // Status write offered
      if (axi_req.aw_valid) begin
        x = classify(axi_req.aw.addr, 1'b1);
        if (x.kind == XFER_STATUS && !torsion_status_pending[x.ctx]) begin
          torsion_buffer_at_status[x.ctx] = engine_result(x.ctx);
          torsion_status_offers[x.ctx]++;
          torsion_status_pending[x.ctx] = 1'b1;
        end
        if (x.kind == XFER_STATUS && axi_rsp.aw_ready) torsion_status_pending[x.ctx] = 1'b0;
      end

      // Result beats
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        if (torsion_write_order.size() == 0) fail("write beat taken with no write address");
        x = torsion_write_order[0];
        if (x.kind == XFER_RESULT) torsion_result_beats[x.ctx]++;
        if (axi_req.w_last) void'(torsion_write_order.pop_front());
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        torsion_write_order.push_back(classify(axi_req.aw.addr, 1'b1));
      end
      if (alarm) fail("alarm raised while VARMUL ran on torsion points");
    end
  end
`else

  // --------------------------------------------------------------------------
  // Steps
  // --------------------------------------------------------------------------
  static int unsigned torsion_offers_before   [2];
  static int unsigned torsion_beats_before    [2];
  static int unsigned torsion_responses_before[2];

  static task automatic torsion_mark(input int k);
    torsion_offers_before[k]    = torsion_status_offers[k];
    torsion_beats_before[k]     = torsion_result_beats[k];
    torsion_responses_before[k] = result_responses[k];
    torsion_buffer_last[k]      = '0;
  endtask

  static task automatic torsion_job(output job_t j, input int k, input curve_e curve, input point_t pt,
                             input fe_t scalar);
    decoded_t dec = decompress(curve, compress(pt));
    if (dec.verdict != DEC_SUBGROUP) begin
      fail($sformatf("%s: model decodes the torsion point as %s", curve.name(),
                     dec.verdict.name()));
    end
    j = job_point(k, MODE_VARMUL, curve, compress(pt), scalar);
  endtask

  // Encoding of k' P, from the entropy words the job took
  static function automatic fe_t blinded_encoding(input job_t j, input word_list_t words);
    entropy_seq_t taken;
    job_entropy_t entropy;
    scalar_t s;
    foreach (words[i]) taken.push_back(words[i]);
    entropy = split_entropy(j.desc.mode, j.desc.curve, j.desc.num_bases, taken);
    s = job_blinded(j.desc, j.opnd, 0, key_array(), entropy.rho[0]);
    return compress(pt_mul_wide(j.desc.curve, wide_t'(s), decompress(j.desc.curve,
                                                                      j.opnd[255:0]).pt));
  endfunction

  // A valid job shows that the hook is the result buffer
  static task automatic torsion_valid(inout job_t j);
    torsion_mark(j.ctx);
    run_job(j);
    if (j.sw.code != ST_OK) fail($sformatf("valid VARMUL ended with %s", j.sw.code.name()));
    if (torsion_buffer_last[j.ctx] != j.result) begin
      fail($sformatf("context %0d result buffer last held %h, the job wrote %h", j.ctx,
                     torsion_buffer_last[j.ctx], j.result));
    end
  endtask

  static task automatic torsion_check(input job_t j, input int unsigned valid_cycles, input string what);
    int k = j.ctx;
    string name = $sformatf("%s %s in context %0d", j.desc.curve.name(), what, k);
    if (j.sw.code != ST_INVALID) fail($sformatf("%s ended with %s", name, j.sw.code.name()));
    if (torsion_status_offers[k] != torsion_offers_before[k] + 1) begin
      fail($sformatf("%s: %0d status writes offered, so the result buffer was not sampled", name,
                     torsion_status_offers[k] - torsion_offers_before[k]));
    end
    if (torsion_buffer_at_status[k] != '0) begin
      fail($sformatf("%s: result buffer holds %h when the status write is offered", name,
                     torsion_buffer_at_status[k]));
    end
    if (torsion_result_beats[k] != torsion_beats_before[k] ||
        result_responses[k] != torsion_responses_before[k]) begin
      fail($sformatf("%s: %0d result beats on the bus", name,
                     torsion_result_beats[k] - torsion_beats_before[k]));
    end
    if (j.sw.cycles != valid_cycles) begin
      fail($sformatf("%s took %0d compute cycles, a valid VARMUL %0d", name, j.sw.cycles,
                     valid_cycles));
    end
    expect_alarm(1'b0);
  endtask

  // Other context idle, so every entropy word taken is this job's
  static task automatic torsion_run(inout job_t j, input int unsigned valid_cycles, input string what);
    word_list_t no_script;
    word_list_t words;
    fe_t expected;
    torsion_mark(j.ctx);
    run_job_words(j, words, no_script);
    torsion_check(j, valid_cycles, what);
    expected = blinded_encoding(j, words);
    if (torsion_buffer_last[j.ctx] != expected) begin
      fail($sformatf("%s %s: result buffer last held %h, k' P encodes as %h",
                     j.desc.curve.name(), what, torsion_buffer_last[j.ctx], expected));
    end
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  static task automatic test_varmul_torsion();
    curve_e curve;
    string name;
    point_t t8;
    point_t t2;
    job_t valid;
    job_t busy[2];
    job_t j;
    status_word_t sw;
    longint unsigned last_accept;
    int unsigned valid_cycles;

    key_write(2, rand_wide());
    key_write(6, rand_wide());
    torsion_result_beats = '{0, 0};
    torsion_status_offers = '{0, 0};
    torsion_status_pending = '{1'b0, 1'b0};
    torsion_write_order.delete();
    torsion_watch = 1'b1;

    for (int ci = 0; ci < 2; ci++) begin
      curve = curve_e'(ci);
      name = (curve == CURVE_JUBJUB) ? "jubjub" : "ed25519";
      t8 = order8_point(curve);
      t2 = order2_point(curve);

      // Valid job for the reference count
      valid = job_point(0, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe());
      torsion_valid(valid);
      valid_cycles = valid.sw.cycles;
      measured({"varmul_", name, "_valid_cycles"}, longint'(valid_cycles));

      // Other context idle
      torsion_job(j, 0, curve, pt_add(curve, generator(curve), t8), rand_fe());
      torsion_run(j, valid_cycles, "G + T8");
      torsion_job(j, 0, curve, pt_add(curve, rand_point(curve), t2), rand_fe());
      torsion_run(j, valid_cycles, "P + T2");
      torsion_job(j, 0, curve, pt_add(curve, rand_point(curve), t8), rand_fe());
      j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd2, scalar: 3'd0};
      torsion_run(j, valid_cycles, "P + T8, k from key slot 2");
      torsion_job(j, 1, curve, pt_add(curve, generator(curve), t2), '1);
      torsion_run(j, valid_cycles, "G + T2");
      measured({"varmul_", name, "_torsion_cycles"}, longint'(j.sw.cycles));

      // The same key and context give a valid result afterwards
      valid = job_point(0, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe());
      valid.desc.key_sel[0] = '{en: 1'b1, slot: 3'd2, scalar: 3'd0};
      torsion_valid(valid);

      // Context 1 while context 0 runs two valid jobs back to back
      busy[0] = job_point(0, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe());
      busy[1] = job_point(0, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe());
      busy[1].desc.key_sel[0] = '{en: 1'b1, slot: 3'd6, scalar: 3'd0};
      torsion_job(j, 1, curve, pt_add(curve, rand_point(curve), (ci == 0) ? t8 : t2), rand_fe());
      last_accept = desc_accept[0];
      stage(busy[0]);
      stage(busy[1]);
      ring_doorbell(0);
      wait_accept(0, last_accept);
      repeat ($urandom_range(100, 3000)) @(posedge clk);
      torsion_mark(1);
      submit(j);
      wait_status(j);
      read_status(busy[1], sw);
      if (sw.code != ST_NONE) fail("context 0 was idle when the context 1 job ended");
      check_job(j);
      torsion_check(j, valid_cycles, (ci == 0) ? "P + T8 beside context 0" :
                                                 "P + T2 beside context 0");
      for (int i = 0; i < 2; i++) begin
        wait_status(busy[i]);
        check_job(busy[i]);
      end
    end

    torsion_watch = 1'b0;
    expect_alarm(1'b0);
    reg_expect(REG_ALARM, 32'd0, 32'h0000_1ff1);
    check_keys_intact(key_valid);
  endtask
`endif
