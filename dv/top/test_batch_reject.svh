// ============================================================================
// test_batch_reject.svh : rejected bases and refused BATCH descriptors
// ============================================================================

  // --------------------------------------------------------------------------
  // batch_reject
  // --------------------------------------------------------------------------
  static task automatic test_batch_reject();
    curve_e curve;
    fe_t p;
    fe_t bad[8];
    decode_e reason[8];
    int first[4];
    int second[4];
    int kind_first[4];
    int kind_second[4];
    logic [31:0] alarm_value;
    job_t j;
    job_t ref_job;

    for (int ci = 0; ci < 2; ci++) begin
      curve = curve_e'(ci);
      p = field_p(curve);

      // Rejected encodings, each checked against the model
      bad[0] = p;
      reason[0] = DEC_Y_RANGE;
      bad[1] = {1'b0, {255{1'b1}}};
      reason[1] = DEC_Y_RANGE;
      bad[2] = non_square_enc(curve);
      reason[2] = DEC_NON_SQUARE;
      bad[3] = {1'b1, 255'd1};
      reason[3] = DEC_ZERO_SIGN;
      bad[4] = {1'b1, p[254:0] - 255'd1};
      reason[4] = DEC_ZERO_SIGN;
      bad[5] = compress(order8_point(curve));
      reason[5] = DEC_SMALL_ORDER;
      bad[6] = fe_t'(1);
      reason[6] = DEC_SMALL_ORDER;
      bad[7] = compress(order2_point(curve));
      reason[7] = DEC_SMALL_ORDER;
      for (int i = 0; i < 8; i++) begin
        if (batch_decode(curve, bad[i]).verdict != reason[i]) begin
          fail($sformatf("model decodes rejected case %0d as %s", i,
                         batch_decode(curve, bad[i]).verdict.name()));
        end
      end

      // A valid batch of the same size for the compute count
      ref_job = job_batch(0, curve, 6);
      batch_fill_random(ref_job);
      run_batch(ref_job);

      // First rejected base at 0, in the middle of the first and second
      // group of four, and at n - 1, each kind first at least once
      first = '{0, 2, 4, 5};
      kind_first = '{0, 3, 2, 5};
      second = '{3, 5, 5, -1};
      kind_second = '{2, 5, 1, 0};
      clear_queues();
      for (int q = 0; q < 4; q++) begin
        j = job_batch(q % 2, curve, 6);
        batch_fill_random(j);
        j.recs[first[q]].enc = bad[kind_first[q]+((q == 2) ? 0 : ci)];
        if (second[q] >= 0) j.recs[second[q]].enc = bad[kind_second[q]];
        queue_jobs[q%2].push_back(j);
      end
      j = job_batch(1, curve, 3);
      batch_fill_random(j);
      j.recs[1].enc = bad[7];
      j.recs[2].enc = bad[4];
      queue_jobs[1].push_back(j);
      run_queued();

      for (int k = 0; k < 2; k++) begin
        for (int i = 0; i < queue_jobs[k].size(); i++) begin
          expect_code(queue_jobs[k][i], ST_INVALID, "a batch with a rejected base");
          if (queue_jobs[k][i].desc.num_bases == 7'd6 && queue_jobs[k][i].sw.cycles != ref_job.sw.cycles) begin
            fail($sformatf("rejected batch took %0d cycles, a valid one %0d",
                           queue_jobs[k][i].sw.cycles, ref_job.sw.cycles));
          end
        end
      end
      expect_alarm(1'b0);
      reg_read(REG_ALARM, alarm_value);
      if (alarm_value != 32'd0) fail($sformatf("ALARM reads %h after rejected bases", alarm_value));
      batch_measure(ref_job);
      clear_queues();
    end

    // Refused descriptors: base count 0, 65 and 200, a key select, and
    // misaligned operand and result addresses
    key_write(1, rand_wide());
    clear_queues();

    // The refused jobs reuse operand addresses that the batches above read
    ar_log.delete();
    aw_log.delete();
    for (int q = 0; q < 7; q++) begin
      j = job_batch(q % 2, curve_e'(q % 2), 4);
      batch_fill_random(j);
      unique case (q)
        0: j.desc.num_bases = '0;
        1: j.desc.num_bases = 7'd65;
        2: begin
          j.desc.num_bases = 7'd72;
          j.raw_xor[23] = 1'b1;
        end
        3: j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd1, scalar: 3'd0};
        4: j.desc.key_sel[1] = '{en: 1'b1, slot: 3'd1, scalar: 3'd1};
        5: begin
          j.fixed_addr = 1'b1;
          j.desc.opnd_addr = batch_opnd_addr(j.ctx, prod[j.ctx]) + 64'd4;
          j.desc.result_addr = default_result_addr(j.ctx, prod[j.ctx]);
          j.desc.status_addr = default_status_addr(j.ctx, prod[j.ctx]);
        end
        default: begin
          j.fixed_addr = 1'b1;
          j.desc.opnd_addr = batch_opnd_addr(j.ctx, prod[j.ctx]);
          j.desc.result_addr = default_result_addr(j.ctx, prod[j.ctx]) + 64'd8;
          j.desc.status_addr = default_status_addr(j.ctx, prod[j.ctx]);
        end
      endcase
      queue_jobs[q%2].push_back(j);
    end
    run_queued();
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < queue_jobs[k].size(); i++) begin
        expect_code(queue_jobs[k][i], ST_BAD_DESC, $sformatf("refused BATCH descriptor %0d", i));
        if (queue_jobs[k][i].sw.cycles != 0) fail("refused BATCH reports compute cycles");
        if (logged(queue_jobs[k][i].desc.opnd_addr & ~64'h7, queue_jobs[k][i].desc.opnd_addr + 64 * 64,
                   1'b0)) begin
          fail($sformatf("refused BATCH descriptor %0d read its records", i));
        end
      end
    end
    check_keys_intact(key_valid);
    expect_alarm(1'b0);
    fail_missed_targets();
  endtask
