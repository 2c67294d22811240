// ============================================================================
// test_illegal_handoff.svh : refused mode or base count handed to a context
// ============================================================================

  // --------------------------------------------------------------------------
  // illegal_handoff
  // --------------------------------------------------------------------------
`ifdef TB_TOP_MODULE_ITEMS
  bdl_desc_t [NUM_CTX-1:0] forced_desc;
  int unsigned             handoff_errors = 0;

  // The offered descriptor is forced, with its mode or base count changed,
  // over the one edge on which the context takes it
  task automatic apply_force_handoff(input int k, input bit base_count, input logic [7:0] value);
    longint unsigned start = cycle;
    do begin
      @(negedge clk);
      if (cycle - start > 100_000) fail($sformatf("ring %0d offered no descriptor", k));
    end while (!(dut.desc_valid[k] && dut.desc_ready[k]));
    forced_desc = dut.desc;
    if (base_count) forced_desc[k].num_bases = value[3:0];
    else forced_desc[k].mode = mode_e'(value);
    force dut.desc = forced_desc;
    @(posedge clk);
    #1 release dut.desc;
  endtask

  // A refused mode on the descriptor bus of an idle context that is offered
  // no descriptor, over one edge
  task automatic apply_force_handoff_idle(input int k, input logic [7:0] value);
    longint unsigned start = cycle;
    do begin
      @(negedge clk);
      if (cycle - start > 100_000) fail($sformatf("context %0d never idle without an offer", k));
    end while (dut.desc_valid[k] || !dut.desc_ready[k]);
    forced_desc = dut.desc;
    forced_desc[k].mode = mode_e'(value);
    force dut.desc = forced_desc;
    @(posedge clk);
    #1 release dut.desc;
  endtask
`else
  static task automatic force_handoff(input int k, input bit base_count, input logic [7:0] value);
    force_request(FORCE_HANDOFF, k, int'(base_count), int'(value));
  endtask

  // Outcome checks are counted so that every case runs
  static task automatic handoff_error(input string msg);
    $display("ERROR %s", msg);
    handoff_errors++;
  endtask

  static task automatic illegal_handoff(input int k, input bit base_count, input logic [7:0] value);
    job_t j, next[2];
    logic [31:0] alarm_value;
    status_word_t sw;
    longint unsigned start;
    string name = $sformatf("context %0d %s 0x%h", k, base_count ? "base count" : "mode", value);

    for (int i = 0; i < NUM_KEYS; i++) key_write(i, rand_wide());
    check_keys_intact(8'hff);
    reg_write(REG_IRQ_STATUS, 32'h1f);
    if (base_count) begin
      j = job_commitn(k, CURVE_JUBJUB, 1, slot_list(0), scalar_list(rand_scalar(CURVE_JUBJUB), 1));
    end else begin
      j = job_reduce(k, CURVE_JUBJUB, rand_wide());
    end
    submit(j);
    force_handoff(k, base_count, value);

    // Alarm with the other cause, key slots cleared
    repeat (4) @(posedge clk);
    expect_alarm(1'b1);
    reg_read(REG_ALARM, alarm_value);
    $display("INFO %s: ALARM reads %h", name, alarm_value);
    if (!alarm_value[0] || !alarm_value[4+FAULT_OTHER]) begin
      fail($sformatf("%s: ALARM reads %h", name, alarm_value));
    end
    reg_expect(REG_IRQ_STATUS, 32'h10, 32'h10);
    for (int i = 0; i < NUM_KEYS; i++) begin
      key_valid[i] = 1'b0;
      keys[i] = '0;
    end
    check_keys_intact(8'd0);

    // The descriptor ends without a result, and no ring reads another one
    for (int c = 0; c < 2; c++) begin
      next[c] = job_reduce(c, CURVE_JUBJUB, rand_wide());
      submit(next[c]);
    end
    start = cycle;
    do begin
      @(posedge clk);
      read_status(j, sw);
    end while (sw.code == ST_NONE && cycle - start < 100_000);
    $display("INFO %s: status %s after %0d cycles", name, sw.code.name(), cycle - start);
    read_result(j.desc.result_addr, j.result);
    if (j.result != {4{Poison}}) handoff_error($sformatf("%s: result %h written", name, j.result));
    if (sw.code == ST_OK) handoff_error($sformatf("%s: status OK", name));
    repeat (1000) @(posedge clk);
    check_not_fetched(next);

    clear_alarm();
    expect_alarm(1'b0);
    reg_write(REG_IRQ_STATUS, 32'h1f);
    for (int c = 0; c < 2; c++) begin
      wait_status(next[c]);
      check_job(next[c]);
    end
  endtask

  // Only a descriptor that a context takes is checked
  static task automatic idle_handoff(input int k);
    logic [31:0] alarm_value;
    force_request(FORCE_HANDOFF_IDLE, k, 8'h2a);
    repeat (4) @(posedge clk);
    expect_alarm(1'b0);
    reg_read(REG_ALARM, alarm_value);
    if (alarm_value != '0) fail($sformatf("context %0d idle hand-off: ALARM reads %h", k, alarm_value));
  endtask

  static task automatic test_illegal_handoff();
    share_slots(CURVE_JUBJUB, 0, 1);
    idle_handoff(0);
    idle_handoff(1);
    illegal_handoff(0, 1'b0, 8'h2a);
    illegal_handoff(1, 1'b1, 8'd0);
    illegal_handoff(0, 1'b1, 8'(MAX_BASES + 4));
    if (handoff_errors != 0) fail($sformatf("%0d handoff outcome checks failed", handoff_errors));
  endtask
`endif
