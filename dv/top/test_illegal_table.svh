// ============================================================================
// test_illegal_table.svh : forced illegal state of a table slot
// ============================================================================

  // --------------------------------------------------------------------------
  // illegal_table
  // --------------------------------------------------------------------------
`ifdef TB_TOP_MODULE_ITEMS
  localparam logic [1:0] SlotStateIllegal = 2'b11;

  slot_info_t [MAX_SLOTS-1:0] forced_slots;

  // The whole slot vector is forced, with one state code changed, for less
  // than one clock period. The register keeps the code until the next edge.
  task automatic apply_force_slot_illegal(input int slot);
    @(negedge clk);
    forced_slots = dut.u_comb.slot_q;
    forced_slots[slot].state = slot_state_e'(SlotStateIllegal);
    force dut.u_comb.slot_q = forced_slots;
    #1 release dut.u_comb.slot_q;
  endtask
`else
  static task automatic force_slot_illegal(input int slot);
    force_request(FORCE_SLOT_ILLEGAL, slot);
  endtask

  // Alarm, cause bit 6 alone, cleared key slots and the slot left EMPTY
  static task automatic check_table_alarm(input int slot);
    logic [31:0] value;
    repeat (4) @(posedge clk);
    expect_alarm(1'b1);
    reg_read(REG_ALARM, value);
    if (!value[0] || value[11:4] != FAULT_W'(1 << FAULT_COMB)) begin
      fail($sformatf("slot %0d: ALARM reads %h", slot, value));
    end
    reg_expect(REG_IRQ_STATUS, 32'h10, 32'h1c);
    for (int i = 0; i < NUM_KEYS; i++) begin
      key_valid[i] = 1'b0;
      keys[i] = '0;
    end
    check_keys_intact(8'd0);
    check_slot_state(slot, SLOT_EMPTY);
    slots[slot] = '0;
  endtask

  // Neither ring reads the descriptors staged for it while the alarm is set
  static task automatic check_not_fetched(input job_t queued[2]);
    for (int k = 0; k < 2; k++) begin
      if (logged(ring_addr(k, queued[k].idx), ring_addr(k, queued[k].idx) + 64, 1'b0)) begin
        fail($sformatf("ring %0d fetched a descriptor under the alarm", k));
      end
      expect_no_status(queued[k], 0);
    end
    expect_alarm(1'b1);
  endtask

  static task automatic test_illegal_table();
    job_t running, queued[2];
    fe_t [7:0] s;
    longint unsigned last_accept;

    for (int i = 0; i < NUM_KEYS; i++) key_write(i, rand_wide());
    check_keys_intact(8'hff);
    share_slots(CURVE_JUBJUB, 0, 3);
    for (int slot = 0; slot < 3; slot++) check_slot_state(slot, SLOT_READY);

    // A READY slot that no job holds, while context 0 runs on slots 0 and 2
    s = '0;
    s[0] = rand_scalar(CURVE_JUBJUB);
    s[1] = rand_scalar(CURVE_JUBJUB);
    last_accept = desc_accept[0];
    running = job_commit(0, CURVE_JUBJUB, 2, slot_list(0, 2), s);
    submit(running);
    wait_accept(0, last_accept);
    repeat (200) @(posedge clk);
    force_slot_illegal(1);
    check_table_alarm(1);
    check_slot_state(0, SLOT_READY);
    check_slot_state(2, SLOT_READY);

    // Queued jobs wait for the clear, the running job ends with its result
    queued[0] = job_reduce(0, CURVE_JUBJUB, rand_wide());
    queued[1] = job_commitn(1, CURVE_JUBJUB, 1, slot_list(1), scalar_list(rand_fe(), 1));
    submit(queued[0]);
    submit(queued[1]);
    wait_status(running);
    check_job(running);
    repeat (1000) @(posedge clk);
    check_not_fetched(queued);
    clear_alarm();
    expect_alarm(1'b0);
    reg_write(REG_IRQ_STATUS, 32'h1f);
    for (int k = 0; k < 2; k++) begin
      wait_status(queued[k]);
      check_job(queued[k]);
    end
    if (queued[1].sw.code != ST_SLOT) fail("a job on the emptied slot did not end with SLOT");

    // A slot that a running job of context 1 holds. The job ends on the
    // table rows as they stand, which the fault leaves intact.
    for (int i = 0; i < NUM_KEYS; i++) key_write(i, rand_wide());
    s[0] = rand_scalar(CURVE_JUBJUB);
    last_accept = desc_accept[1];
    running = job_commitn(1, CURVE_JUBJUB, 1, slot_list(2), s);
    running.exp = expect_job(running.desc, running.opnd, key_array(), key_valid, slot_array(),
                             NumSlots);
    running.custom_expect = 1'b1;
    submit(running);
    wait_accept(1, last_accept);
    repeat (200) @(posedge clk);
    force_slot_illegal(2);
    check_table_alarm(2);
    check_slot_state(0, SLOT_READY);
    queued[0] = job_commitn(0, CURVE_JUBJUB, 1, slot_list(2), scalar_list(rand_fe(), 1));
    queued[1] = job_reduce(1, CURVE_JUBJUB, rand_wide());
    submit(queued[0]);
    submit(queued[1]);
    wait_status(running);
    check_job(running);
    repeat (1000) @(posedge clk);
    check_not_fetched(queued);
    clear_alarm();
    expect_alarm(1'b0);
    reg_write(REG_IRQ_STATUS, 32'h1f);
    for (int k = 0; k < 2; k++) begin
      wait_status(queued[k]);
      check_job(queued[k]);
    end
    if (queued[0].sw.code != ST_SLOT) fail("a job on the emptied slot did not end with SLOT");
    check_slot_state(2, SLOT_EMPTY);
  endtask

  // --------------------------------------------------------------------------
  // illegal_rebuild
  // --------------------------------------------------------------------------
  // A job of context 1 holds slot 1 and waits for entropy when the slot state
  // is lost. The alarm is cleared at once. The claim outlives the lost state,
  // so a BUILD of the slot by context 0 ends with BUSY while the job runs, the
  // job ends with the result of the table it claimed, and only then can the
  // slot be built again.
  static task automatic test_illegal_rebuild();
    job_t running, build, soak;
    fe_t [7:0] s;
    longint unsigned last_accept;

    share_slots(CURVE_ED25519, 0, 2);
    u_entropy.set_word_limit(0);
    repeat (4) @(posedge clk);
    if (entropy_valid) begin
      soak = job_reduce(0, CURVE_ED25519, rand_wide());
      run_job(soak);
    end

    s = '0;
    s[0] = rand_scalar(CURVE_ED25519);
    s[1] = rand_scalar(CURVE_ED25519);
    last_accept = desc_accept[1];
    running = job_commit(1, CURVE_ED25519, 2, slot_list(0, 1), s);
    running.exp = expect_job(running.desc, running.opnd, key_array(), key_valid, slot_array(),
                             NumSlots);
    running.custom_expect = 1'b1;
    submit(running);
    wait_accept(1, last_accept);
    repeat (200) @(posedge clk);
    force_slot_illegal(1);
    check_table_alarm(1);
    clear_alarm();
    expect_alarm(1'b0);
    reg_write(REG_IRQ_STATUS, 32'h1f);

    // Refused while the slot is claimed (interface sections 7.3 and 10)
    build = job_build(0, CURVE_ED25519, 1, compress(rand_point(CURVE_ED25519)));
    build.exp = '{code: ST_BUSY, has_result: 1'b0, result: '0};
    build.custom_expect = 1'b1;
    run_job(build);

    u_entropy.set_word_limit(-1);
    wait_status(running);
    check_job(running);

    // Released, the slot builds again
    check_slot_state(1, SLOT_EMPTY);
    build = job_build(0, CURVE_ED25519, 1, compress(rand_point(CURVE_ED25519)));
    run_job(build);
    check_slot_state(1, SLOT_READY);
  endtask
`endif
