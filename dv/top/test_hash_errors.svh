// ============================================================================
// test_hash_errors.svh : bus errors, aborts, faults and reset in HASH
// ============================================================================

  // --------------------------------------------------------------------------
  // Shared steps
  // --------------------------------------------------------------------------
  localparam int unsigned ErrorsLen = 1000;
  localparam int unsigned ErrorsLongLen = 16384;

  // A HASH to a scalar or to the destination key slot, which holds a valid
  // key before the job
  static function automatic job_t errors_job(input int k, input curve_e curve, input bit to_key,
                                             input int unsigned len);
    job_t j = job_hash(k, curve, len, rand_person());
    if (to_key) hash_set_dest(j, KeysDest);
    return j;
  endfunction

  // An ending without result or key: status, no result write, the
  // destination cleared, and the ring still running
  static task automatic errors_no_write(inout job_t j, input status_e code, input string what);
    logic [31:0] value;
    j.custom_expect = 1'b1;
    j.exp = '{code: code, has_result: 1'b0, result: '0};
    check_job(j);
    if (logged(j.desc.result_addr, j.desc.result_addr + 32, 1'b1)) begin
      fail($sformatf("%s: result written", what));
    end
    if (j.desc.key_sel[1].en) hash_slot_gone(1 - j.ctx, KeysDest, what);
  endtask

  // --------------------------------------------------------------------------
  // Illegal states
  // --------------------------------------------------------------------------
  // An illegal code of the hash unit's control and of a reservation record,
  // each in the middle of a long job of each context: FAULT, the alarm with
  // the cause of the context alone, no result or key, the record back to
  // zero and the unit's secrets cleared; once the alarm is cleared the
  // context runs a HASH to a key slot again
  static task automatic errors_illegal();
    job_t j;
    logic [31:0] value;
    string what;
    for (int t = 0; t < 2; t++) begin
      for (int k = 0; k < 2; k++) begin
        what = $sformatf("illegal %s of context %0d", pick_text(t == 0, "hash unit state",
                         "reservation record"), k);
        key_write(KeysDest, rand_wide());
        j = errors_job(k, curve_e'(k), t == 1 || k == 1, ErrorsLongLen);
        hash_start(j, 800);
        force_request((t == 0) ? FORCE_HASH_STATE : FORCE_RESERVATION, k);
        $display("INFO %s forced at cycle %0d, accept at %0d", what, cycle, desc_accept[k]);
        j.custom_expect = 1'b1;
        j.exp = '{code: ST_FAULT, has_result: 1'b0, result: '0};
        wait_status(j);
        $display("INFO %s: status offered at cycle %0d", what, status_offer[k]);
        check_job(j);
        if (logged(j.desc.result_addr, j.desc.result_addr + 32, 1'b1)) begin
          fail($sformatf("%s: result written", what));
        end
        expect_alarm(1'b1);
        reg_read(REG_ALARM, value);
        if (value[12:4] != FAULT_W'(1 << (FAULT_CTX0 + k))) begin
          fail($sformatf("%s: ALARM reads %h", what, value));
        end
        if (dut.u_keyslot.res_q[k] !== '0) begin
          fail($sformatf("%s: reservation record %h", what, dut.u_keyslot.res_q[k]));
        end
        hash_keys_cleared();
        check_keys_intact(8'd0);
        hash_secrets_zero(k, status_offer[k], $sformatf("fault_%0d", t));
        clear_alarm();
        expect_alarm(1'b0);
        reg_write(REG_IRQ_STATUS, 32'h1f);
        j = errors_job(k, curve_e'(k), 1'b1, 300);
        run_hash(j);
        reg_read(REG_KEY_VALID, value);
        if (!value[KeysDest]) fail($sformatf("%s: no digest after the alarm was cleared", what));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // hash_errors
  // --------------------------------------------------------------------------
  static task automatic test_hash_errors();
    job_t j;
    job_t calib;
    job_t other;
    logic [1:0] resp;
    logic [31:0] value;
    int unsigned beat;
    int unsigned beats = (ErrorsLen + 7) / 8;
    int first_ar;
    int ar_taken;
    int aw_taken;
    longint unsigned last_accept;
    longint unsigned tail;
    int unsigned reduce;
    longint unsigned at;
    string what;

    hash_probe_setup(CURVE_JUBJUB, 0);

    // SLVERR and DECERR on the first, a middle and the last message beat
    for (int c = 0; c < 6; c++) begin
      resp = (c % 2 == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      beat = (c < 2) ? 0 : (c < 4) ? beats / 2 : beats - 1;
      key_write(KeysDest, rand_wide());
      j = errors_job(c % 2, curve_e'(c / 3), c % 3 != 1, ErrorsLen);
      j.msg_offset = 64'(8 * $urandom_range(0, 7));
      what = $sformatf("%s on message beat %0d of context %0d", pick_text(c % 2 == 0, "SLVERR", "DECERR"),
                       beat, j.ctx);
      u_mem.add_error(1'b0, hash_msg_addr(j.ctx, prod[j.ctx]) + j.msg_offset + 64'(8 * beat),
                      hash_msg_addr(j.ctx, prod[j.ctx]) + j.msg_offset + 64'(8 * beat) + 64'd7,
                      resp, 1'b0);
      submit(j);
      wait_status(j);
      errors_no_write(j, ST_BUS_ERR, what);
      hash_secrets_zero(j.ctx, status_offer[j.ctx], "bus_error");
      reg_read(ctx_reg(j.ctx, CTX_STATUS), value);
      if (value[1]) fail($sformatf("%s: ring halted", what));
    end
    u_mem.clear_errors();

    // A job of each context runs after the errors
    for (int k = 0; k < 2; k++) begin
      j = errors_job(k, CURVE_ED25519, k, 200);
      run_hash(j);
    end

    // Abort in the stream, both output kinds and contexts
    for (int k = 0; k < 2; k++) begin
      key_write(KeysDest, rand_wide());
      j = errors_job(k, curve_e'(k), k == 0, ErrorsLongLen);
      hash_start(j, 1000 + $urandom_range(0, 400));
      if (hash_reads_between(k, desc_accept[k], cycle) == 0) fail("no message read before the abort");
      abort_checked(j, $sformatf("hash_stream_ctx%0d", k));
      at = abort_cycle[k];
      repeat (100) @(posedge clk);
      if (hash_reads_between(k, at + 8, cycle) != 0) fail("message read after the abort");
      hash_secrets_zero(k, abort_cycle[k], "abort_stream");
      if (j.desc.key_sel[1].en) hash_slot_gone(1 - k, KeysDest, "abort in the stream");
    end

    // Abort in the final block and in the REDUCE phase. A calibration run
    // gives the span to the status offer and the REDUCE cycles of the count.
    // The REDUCE phase ends with the result write, about 12 cycles before
    // the status offer.
    u_mem.set_stalls(0, 0, 0, 0, 0);
    u_entropy.set_max_gap(0);
    calib = errors_job(0, CURVE_JUBJUB, 1'b0, ErrorsLen);
    calib.msg_offset = '0;
    run_hash(calib);
    tail = status_offer[0] - desc_accept[0];
    reduce = calib.sw.cycles - HashBlockCycles * hash_job_blocks(calib);
    $display("INFO accept to status offer %0d cycles, %0d REDUCE cycles", tail, reduce);
    if (reduce < 40) fail($sformatf("only %0d cycles after the blocks to abort in", reduce));
    for (int phase = 0; phase < 2; phase++) begin
      j = errors_job(0, CURVE_JUBJUB, 1'b0, ErrorsLen);
      j.msg_offset = '0;
      last_accept = desc_accept[0];
      submit(j);
      wait_accept(0, last_accept);
      at = desc_accept[0] + tail - 12 -
          ((phase == 0) ? reduce + HashBlockCycles / 2 : reduce / 2);
      while (cycle < at) @(posedge clk);
      abort_checked(j, pick_text(phase == 0, "hash_final_block", "hash_reduce"));
      hash_secrets_zero(0, abort_cycle[0], pick_text(phase == 0, "abort_final_block", "abort_reduce"));
    end
    u_entropy.set_max_gap(8);

    // Abort after the completion cycle, while the status request waits
    // behind the other context's result write: the digest is taken back
    for (int k = 0; k < 2; k++) begin
      key_write(KeysDest, rand_wide());
      j = errors_job(k, curve_e'(k), 1'b1, 200);
      status_req_abort(k, j, 1'b0);
      hash_slot_gone(k, KeysDest, "abort between completion and commit point");
    end

    // Reset in the middle of the stream, then an access in the first cycle
    key_write(KeysDest, rand_wide());
    j = errors_job(0, CURVE_ED25519, 1'b1, ErrorsLongLen);
    other = errors_job(1, CURVE_JUBJUB, 1'b0, ErrorsLongLen);
    stage(other);
    hash_start(j, 0);
    ring_doorbell(1);
    while (hash_reads_between(1, desc_accept[0], cycle) == 0 ||
           hash_reads_between(0, desc_accept[0], cycle) < 20) begin
      @(posedge clk);
      if (cycle - desc_accept[0] > 50_000) fail("no message streamed before the reset");
    end
    #($urandom_range(1, 11));
    rst_n = 1'b0;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    #($urandom_range(1, 11));
    rst_n = 1'b1;
    model_reset();
    rp_wait_first_cycle();
    rp_paired_access(0, 32'd0, ar_taken, aw_taken);
    $display("INFO after reset: ID read taken at edge %0d, PROD write at edge %0d", ar_taken, aw_taken);
    reg_expect(REG_KEY_VALID, 32'd0);
    reg_expect(REG_ALARM, 32'd0);
    for (int k = 0; k < 2; k++) reg_expect(ctx_reg(k, CTX_STATUS), 32'd0);
    ring_setup(0);
    ring_setup(1);
    for (int k = 0; k < 2; k++) begin
      j = errors_job(k, curve_e'(k), 1'b0, 300);
      run_hash(j);
      j = errors_job(1 - k, curve_e'(k), 1'b1, 50);
      hash_set_prefix(j, KeysDest, 32);
      run_job(j);
      if (j.sw.code != ST_KEY) fail("a key slot survived the reset");
    end

    errors_illegal();
    expect_alarm(1'b0);
  endtask

