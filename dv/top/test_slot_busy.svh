// ============================================================================
// test_slot_busy.svh : slot claims of one context met by the other
// ============================================================================

  static task automatic busy_expect_slot(input int slot, input slot_state_e state, input int owner);
    logic [31:0] value;
    reg_read(REG_SLOT_STATE, value);
    if (value[4*slot+:2] != state || (state == SLOT_BUILDING && value[4*slot+3] != owner)) begin
      fail($sformatf("slot %0d reads %h, expected state %0d owner %0d", slot, value[4*slot+:4],
                     state, owner));
    end
  endtask

  // The job must end at once with code, with nothing read but its descriptor
  static task automatic busy_expect_code(inout job_t j, input status_e code);
    j.custom_expect = 1'b1;
    j.exp = '{code: code, has_result: 1'b0, result: '0};
    run_job(j);
    if (logged(j.desc.opnd_addr, j.desc.opnd_addr + 256, 1'b0)) begin
      fail($sformatf("context %0d read operands of a job that ended with %s", j.ctx, code.name()));
    end
  endtask

  // Context k meets slots claimed or being built by context owner
  static task automatic busy_case(input int k, input curve_e curve, input int first);
    int owner = 1 - k;
    job_t claim, build, j;
    fe_t [7:0] s;
    longint unsigned last_accept;

    s = '0;
    s[0] = rand_fe();
    s[1] = rand_fe();

    // BUILD on a slot that a running COMMIT2 of the other context holds
    last_accept = desc_accept[owner];
    claim = job_commit(owner, curve, 2, slot_list(first, first + 1), s);
    submit(claim);
    wait_accept(owner, last_accept);
    repeat (1000) @(posedge clk);
    j = job_build(k, curve, first + 1, compress(rand_point(curve)));
    busy_expect_code(j, ST_BUSY);
    busy_expect_slot(first + 1, SLOT_READY, 0);
    wait_status(claim);
    check_job(claim);

    // BUILD and COMMIT2 on a slot that the other context is building
    last_accept = desc_accept[owner];
    build = job_build(owner, curve, first + 2, compress(rand_point(curve)));
    submit(build);
    wait_accept(owner, last_accept);
    repeat (1000) @(posedge clk);
    busy_expect_slot(first + 2, SLOT_BUILDING, owner);
    j = job_build(k, curve, first + 2, compress(rand_point(curve)));
    busy_expect_code(j, ST_BUSY);
    j = job_commit(k, curve, 2, slot_list(first, first + 2), s);
    busy_expect_code(j, ST_SLOT);
    busy_expect_slot(first + 2, SLOT_BUILDING, owner);
    wait_status(build);
    check_job(build);
    busy_expect_slot(first + 2, SLOT_READY, 0);

    // The slot is free again for both
    j = job_commit(k, curve, 2, slot_list(first + 2, first), s);
    run_job(j);
    j = job_build(k, curve, first + 1, compress(rand_point(curve)));
    run_job(j);
    if (j.sw.code != ST_OK) fail($sformatf("rebuild of slot %0d ended %s", first + 1,
                                           j.sw.code.name()));
  endtask

  static task automatic test_slot_busy();
    share_add(CURVE_JUBJUB, 0, 2);
    share_add(CURVE_ED25519, 4, 2);
    share_build();
    busy_case(0, CURVE_JUBJUB, 0);
    busy_case(1, CURVE_ED25519, 4);
  endtask
