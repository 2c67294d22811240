// ============================================================================
// test_build_norm_parity.svh : parity error in BUILD's own normalization
// ============================================================================

  // --------------------------------------------------------------------------
  // Shared steps
  // --------------------------------------------------------------------------
  // Index of the first access to a row by context k at or after log entry
  // first, or -1
  static function automatic int next_row_access(input int k, input int unsigned row, input int first);
    for (int i = first; i < ram_log[k].size(); i++) begin
      if (ram_log[k][i].row == row) return i;
    end
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // build_norm_parity
  // --------------------------------------------------------------------------
  static task automatic test_build_norm_parity();
    job_t j;
    fe_t [7:0] s;
    logic [31:0] value;
    longint unsigned start;
    longint unsigned flip_cycle;
    int k = 1;
    int cause = FAULT_CTX1;
    int slot, table_index, position, coord, bit_index;
    int unsigned row;
    int seen, read_index;

    for (int i = 0; i < NUM_KEYS; i++) key_write(i, rand_wide());

    // A parity bit is flipped, so that only the parity check can see it. A
    // flipped data bit could also fail the curve check of the backward pass.
    slot        = $urandom_range(0, NumSlots - 1);
    table_index = $urandom_range(0, COMB_TABLES - 1);
    position    = $urandom_range(0, 31);
    coord       = $urandom_range(0, ENTRY_ROWS - 1);
    bit_index   = 256 + $urandom_range(0, RAM_PARITY_W - 1);
    row = SLOT_ROWS * slot + ENTRY_ROWS * (32 * table_index + position) + coord;

    // First BUILD of the run, on context 1 with context 0 idle
    j = job_build(k, CURVE_ED25519, slot, compress(rand_point(CURVE_ED25519)));
    j.custom_expect = 1'b1;
    j.exp = '{code: ST_FAULT, has_result: 1'b0, result: '0};
    ram_log_start();
    submit(j);

    // The first access to the row must be the walk's write
    start = cycle;
    seen = 0;
    forever begin
      @(posedge clk);
      seen = next_row_access(k, row, seen);
      if (seen >= 0) begin
        if (!ram_log[k][seen].write) fail($sformatf("BUILD read row %0d before writing it", row));
        break;
      end
      seen = ram_log[k].size();
      if (cycle - start > 200_000) fail($sformatf("BUILD wrote no row %0d", row));
    end
    @(negedge clk);
    dut.u_comb.u_ram.flip_bit(row, bit_index);
    flip_cycle = cycle;
    $display("INFO slot %0d table %0d position %0d row %0d bit %0d flipped at cycle %0d",
             slot, table_index, position, row, bit_index, flip_cycle);

    wait_status(j);
    ram_log_on = 1'b0;
    check_job(j);

    // The next access to the row was the normalization's read
    read_index = next_row_access(k, row, seen + 1);
    if (read_index < 0) fail($sformatf("BUILD did not read row %0d back", row));
    if (ram_log[k][read_index].write) begin
      fail($sformatf("BUILD wrote row %0d again before reading it", row));
    end
    if (ram_log[k][read_index].cycle <= flip_cycle) fail("the row was read before the flip");
    $display("INFO row %0d written at cycle %0d and read back at cycle %0d", row,
             ram_log[k][seen].cycle, ram_log[k][read_index].cycle);

    // Alarm with the cause of the context alone, keys cleared, slot EMPTY
    expect_alarm(1'b1);
    reg_read(REG_ALARM, value);
    if (!value[0] || value[4+:FAULT_W] != FAULT_W'(1 << cause)) begin
      fail($sformatf("ALARM reads %h, expected the cause of context %0d alone", value, k));
    end
    reg_expect(REG_IRQ_STATUS, 32'h10 | 32'(1 << (2 + k)), 32'h1c);
    for (int i = 0; i < NUM_KEYS; i++) begin
      key_valid[i] = 1'b0;
      keys[i] = '0;
    end
    check_keys_intact(8'd0);
    check_slot_state(slot, SLOT_EMPTY);
    reg_expect(REG_SLOT_STATE, 32'd0);

    // After the clear, a job naming the slot ends with SLOT and no alarm
    s = '0;
    s[0] = rand_fe();
    j = job_commitn(0, CURVE_ED25519, 1, slot_list(slot), s);
    check_slot_after_fault(j);
  endtask
