// ============================================================================
// test_mask_fault.svh : slot mask and table-RAM parity faults
// ============================================================================

  // --------------------------------------------------------------------------
  // Shared steps
  // --------------------------------------------------------------------------
`ifdef TB_TOP_MODULE_ITEMS
  table_mask_t forced_mask;

  // One bit of a slot's masks (bit 5t + b of mask t, bit 20 + t of its
  // parity) is inverted by a force that ends before the next edge
  task automatic apply_flip_mask_bit(input int slot, input int bit_index);
    @(negedge clk);
    forced_mask = dut.u_comb.mask_q[slot];
    forced_mask[bit_index] = ~forced_mask[bit_index];
    unique case (slot)
      0: force dut.u_comb.mask_q[0] = forced_mask;
      1: force dut.u_comb.mask_q[1] = forced_mask;
      2: force dut.u_comb.mask_q[2] = forced_mask;
      3: force dut.u_comb.mask_q[3] = forced_mask;
      4: force dut.u_comb.mask_q[4] = forced_mask;
      5: force dut.u_comb.mask_q[5] = forced_mask;
      6: force dut.u_comb.mask_q[6] = forced_mask;
      default: force dut.u_comb.mask_q[7] = forced_mask;
    endcase
    #1;
    unique case (slot)
      0: release dut.u_comb.mask_q[0];
      1: release dut.u_comb.mask_q[1];
      2: release dut.u_comb.mask_q[2];
      3: release dut.u_comb.mask_q[3];
      4: release dut.u_comb.mask_q[4];
      5: release dut.u_comb.mask_q[5];
      6: release dut.u_comb.mask_q[6];
      default: release dut.u_comb.mask_q[7];
    endcase
    @(posedge clk);
    if (dut.u_comb.mask_q[slot] !== forced_mask) fail($sformatf("mask of slot %0d not flipped", slot));
  endtask
`else
  static task automatic flip_mask_bit(input int slot, input int bit_index);
    force_request(FORCE_MASK_BIT, slot, bit_index);
  endtask

  // Fault outcome: FAULT without result (checked by the job), the alarm with
  // exactly the given cause, the error event of the context, key slots
  // cleared, the bad slot EMPTY and the good one READY
  static task automatic check_fault_outcome(input int k, input int cause, input int bad_slot,
                                     input int good_slot);
    logic [31:0] value;
    expect_alarm(1'b1);
    reg_read(REG_ALARM, value);
    if (!value[0] || value[4+:FAULT_W] != FAULT_W'(1 << cause)) begin
      fail($sformatf("ALARM reads %h, expected cause %0d alone", value, cause));
    end
    reg_expect(REG_IRQ_STATUS, 32'h10 | 32'(1 << (2 + k)), 32'h1c);
    for (int i = 0; i < NUM_KEYS; i++) begin
      key_valid[i] = 1'b0;
      keys[i] = '0;
    end
    check_keys_intact(8'd0);
    check_slot_state(bad_slot, SLOT_EMPTY);
    check_slot_state(good_slot, SLOT_READY);
    slots[bad_slot] = '0;
  endtask

  // After the alarm is cleared, a job naming the slot ends with SLOT and
  // raises no second alarm
  static task automatic check_slot_after_fault(input job_t j);
    job_t next = j;
    clear_alarm();
    expect_alarm(1'b0);
    reg_write(REG_IRQ_STATUS, 32'h1f);
    next.custom_expect = 1'b0;
    run_job(next);
    if (next.sw.code != ST_SLOT) fail($sformatf("job on the dropped slot ended with %s",
                                                 next.sw.code.name()));
    repeat (20) @(posedge clk);
    expect_alarm(1'b0);
    reg_expect(REG_ALARM, 32'd0);
    reg_expect(REG_IRQ_STATUS, 32'h00, 32'h1c);
  endtask

  // --------------------------------------------------------------------------
  // mask_fault
  // --------------------------------------------------------------------------
  static task automatic test_mask_fault();
    job_t j, other;
    fe_t [7:0] s;
    int t;
    int bit_index;

    for (int i = 0; i < NUM_KEYS; i++) key_write(i, rand_wide());
    share_common_slots();
    for (int i = 0; i < 8; i++) s[i] = rand_fe();

    // A mask bit of slot 1 under a COMMIT2 of context 0, context 1 running
    other = job_point(1, MODE_VARMUL, CURVE_JUBJUB, compress(rand_point(CURVE_JUBJUB)), rand_fe());
    submit(other);
    t = $urandom_range(0, 3);
    bit_index = 5 * t + $urandom_range(0, 4);
    flip_mask_bit(1, bit_index);
    j = job_commit(0, CURVE_ED25519, 2, slot_list(0, 1), s);
    j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd4, scalar: 3'd1};
    j.custom_expect = 1'b1;
    j.exp = '{code: ST_FAULT, has_result: 1'b0, result: '0};
    run_job(j);
    check_fault_outcome(0, FAULT_MASK, 1, 0);
    wait_status(other);
    check_job(other);
    j.desc.key_sel[0] = '0;
    check_slot_after_fault(j);

    // A parity bit of slot 3, named twice by a COMMITN of context 1
    t = $urandom_range(0, 3);
    flip_mask_bit(3, 20 + t);
    j = job_commitn(1, CURVE_JUBJUB, 3, slot_list(3, 2, 3), s);
    j.custom_expect = 1'b1;
    j.exp = '{code: ST_FAULT, has_result: 1'b0, result: '0};
    run_job(j);
    check_fault_outcome(1, FAULT_MASK, 3, 2);
    check_slot_after_fault(j);

    // The good slots still serve, and a rebuilt slot gets fresh masks
    build_masked(0, CURVE_ED25519, 1, rand_point(CURVE_ED25519), $urandom());
    j = job_commit(1, CURVE_ED25519, 2, slot_list(1, 0), s);
    run_job(j);
    j = job_commitn(0, CURVE_JUBJUB, 1, slot_list(2), s);
    run_job(j);
  endtask

  // --------------------------------------------------------------------------
  // mask_failed_start
  // --------------------------------------------------------------------------
  // A job that ends at its start reads nothing but its descriptor, and leaves
  // no alarm, no error event, the keys and the named bad slot as they were
  static task automatic start_fail_case(inout job_t j, input int bad_slot);
    logic [7:0] keys_before = key_valid;
    ar_log.delete();
    run_job(j);
    if (!(j.sw.code inside {ST_SLOT, ST_KEY})) begin
      fail($sformatf("context %0d job beside the bad slot ended with %s", j.ctx,
                     j.sw.code.name()));
    end
    if (logged(j.desc.opnd_addr, j.desc.opnd_addr + 256, 1'b0)) begin
      fail($sformatf("context %0d read operands of a job that ended with %s", j.ctx,
                     j.sw.code.name()));
    end
    repeat (20) @(posedge clk);
    expect_alarm(1'b0);
    reg_expect(REG_ALARM, 32'd0);
    reg_expect(REG_IRQ_STATUS, 32'h00, 32'h1c);
    check_keys_intact(keys_before);
    check_slot_state(bad_slot, SLOT_READY);
  endtask

  static task automatic test_mask_failed_start();
    job_t j, build;
    fe_t [7:0] s;
    longint unsigned last_accept;

    for (int i = 0; i < NUM_KEYS; i++) key_write(i, rand_wide());
    share_common_slots();
    for (int i = 0; i < 8; i++) s[i] = rand_fe();
    check_slot_state(5, SLOT_EMPTY);
    if (slots[5].ready) fail("slot 5 is READY in the model");

    // A mask bit of slot 1 flipped, and every start naming it fails
    flip_mask_bit(1, 5 * $urandom_range(0, 3) + $urandom_range(0, 4));

    // EMPTY slot 5 beside it, in both contexts and with the bad slot twice
    j = job_commit(0, CURVE_ED25519, 2, slot_list(1, 5), s);
    start_fail_case(j, 1);
    j = job_commitn(1, CURVE_ED25519, 3, slot_list(5, 1, 1), s);
    start_fail_case(j, 1);

    // A Jubjub job naming it, and a key select of a cleared key slot
    j = job_commitn(0, CURVE_JUBJUB, 2, slot_list(2, 1), s);
    start_fail_case(j, 1);
    key_clear(8'h40);
    j = job_commit(1, CURVE_ED25519, 2, slot_list(0, 1), s);
    j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd6, scalar: 3'd0};
    start_fail_case(j, 1);

    // Slot 5 BUILDING by context 1 beside it in context 0
    last_accept = desc_accept[1];
    build = job_build(1, CURVE_ED25519, 5, compress(rand_point(CURVE_ED25519)));
    submit(build);
    wait_accept(1, last_accept);
    repeat (1000) @(posedge clk);
    check_slot_state(5, SLOT_BUILDING);
    j = job_commit(0, CURVE_ED25519, 2, slot_list(5, 1), s);
    start_fail_case(j, 1);
    wait_status(build);
    check_job(build);
    check_slot_state(5, SLOT_READY);

    // The bad slot with a READY one faults
    j = job_commit(0, CURVE_ED25519, 2, slot_list(0, 1), s);
    j.custom_expect = 1'b1;
    j.exp = '{code: ST_FAULT, has_result: 1'b0, result: '0};
    run_job(j);
    check_fault_outcome(0, FAULT_MASK, 1, 0);
    check_slot_after_fault(j);
  endtask

  // --------------------------------------------------------------------------
  // slot_parity
  // --------------------------------------------------------------------------
  static task automatic test_slot_parity();
    job_t j;
    fe_t [7:0] s;
    int t, coord, bit_index;

    for (int i = 0; i < NUM_KEYS; i++) key_write(i, rand_wide());
    share_common_slots();
    for (int i = 0; i < 8; i++) s[i] = rand_fe();

    // A parity bit in table t of slot 1 under a COMMIT2 of context 0
    t = $urandom_range(0, 3);
    coord = $urandom_range(0, 2);
    bit_index = 256 + $urandom_range(0, 3);
    flip_table_column(1, t, coord, bit_index);
    j = job_commit(0, CURVE_ED25519, 2, slot_list(0, 1), s);
    j.custom_expect = 1'b1;
    j.exp = '{code: ST_FAULT, has_result: 1'b0, result: '0};
    run_job(j);
    check_fault_outcome(0, FAULT_CTX0, 1, 0);
    flip_table_column(1, t, coord, bit_index);
    check_slot_after_fault(j);

    // A data bit in slot 3 under a COMMITN of context 1
    t = $urandom_range(0, 3);
    coord = $urandom_range(0, 2);
    bit_index = $urandom_range(0, 255);
    flip_table_column(3, t, coord, bit_index);
    j = job_commitn(1, CURVE_JUBJUB, 2, slot_list(2, 3), s);
    j.custom_expect = 1'b1;
    j.exp = '{code: ST_FAULT, has_result: 1'b0, result: '0};
    run_job(j);
    check_fault_outcome(1, FAULT_CTX1, 3, 2);
    flip_table_column(3, t, coord, bit_index);
    check_slot_after_fault(j);

    // The good slots still serve
    j = job_commit(1, CURVE_ED25519, 2, slot_list(0, 0), s);
    run_job(j);
    j = job_commitn(0, CURVE_JUBJUB, 1, slot_list(2), s);
    run_job(j);
  endtask
`endif
