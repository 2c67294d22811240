// ============================================================================
// test_fault_ctx1.svh : table parity fault in a context 1 job
// ============================================================================

  static task automatic test_fault_ctx1();
    job_t j, varmul, tail[2];
    fe_t k;
    logic [31:0] value;
    longint unsigned last_accept;
    int bit_index = 256 + $urandom_range(0, 3);

    for (int i = 0; i < NUM_KEYS; i++) key_write(i, rand_wide());
    share_slots(CURVE_JUBJUB, 2, 2);
    last_accept = desc_accept[0];

    // Context 0 runs while context 1 reads a bad row
    varmul = job_point(0, MODE_VARMUL, CURVE_JUBJUB, compress(rand_point(CURVE_JUBJUB)), rand_fe());
    tail[0] = job_reduce(0, CURVE_JUBJUB, rand_wide());
    stage(varmul);
    stage(tail[0]);
    ring_doorbell(0);
    wait_accept(0, last_accept);

    k = rand_scalar(CURVE_JUBJUB);
    flip_table_column(3, 1, 2, bit_index);
    j = job_commitn(1, CURVE_JUBJUB, 1, slot_list(3), scalar_list(k, 1));
    j.custom_expect = 1'b1;
    j.exp = '{code: ST_FAULT, has_result: 1'b0, result: '0};
    tail[1] = job_reduce(1, CURVE_JUBJUB, rand_wide());
    stage(j);
    stage(tail[1]);
    ring_doorbell(1);
    wait_status(j);
    check_job(j);
    expect_alarm(1'b1);

    // The fault is context 1's, so the cause of context 0 stays clear
    reg_read(REG_ALARM, value);
    $display("INFO ALARM reads %h", value);
    if (!value[0] || value[7:4] == '0 || value[4]) fail($sformatf("ALARM reads %h", value));
    reg_expect(REG_IRQ_STATUS, 32'h18, 32'h1c);
    for (int i = 0; i < NUM_KEYS; i++) begin
      key_valid[i] = 1'b0;
      keys[i] = '0;
    end
    check_keys_intact(8'd0);

    // The other context completes, then both rings wait
    wait_status(varmul);
    check_job(varmul);
    expect_no_status(tail[1], 1000);
    expect_no_status(tail[0], 0);
    expect_alarm(1'b1);

    flip_table_column(3, 1, 2, bit_index);
    check_slot_state(3, SLOT_EMPTY);
    slots[3] = '0;
    clear_alarm();
    expect_alarm(1'b0);
    reg_expect(REG_ALARM, 32'd0, 32'h0000_00f1);
    reg_write(REG_IRQ_STATUS, 32'h1f);
    wait_status(tail[0]);
    check_job(tail[0]);
    wait_status(tail[1]);
    check_job(tail[1]);
  endtask
