// ============================================================================
// test_varmul_mask_fault.svh : VARMUL mask copy flipped during the job
// ============================================================================

  // --------------------------------------------------------------------------
  // Shared steps
  // --------------------------------------------------------------------------
`ifdef TB_TOP_MODULE_ITEMS
  logic [VAR_MASK_W-1:0] forced_var_mask;
  logic                  forced_var_parity;

  function automatic logic [VAR_MASK_W:0] var_mask_copy(input int k);
    if (k == 0) begin
      return {dut.u_ctx0.u_engine.u_scalar.var_parity_q, dut.u_ctx0.u_engine.u_scalar.var_mask_q};
    end
    return {dut.u_ctx1.u_engine.u_scalar.var_parity_q, dut.u_ctx1.u_engine.u_scalar.var_mask_q};
  endfunction

  // Bit b < VAR_MASK_W inverts mask bit b and bit VAR_MASK_W the parity bit.
  // The force ends before the next edge, and the flop keeps the value
  // because it is written only at the mask load and the clear.
  task automatic apply_flip_var_mask_bit(input int k, input int bit_index);
    logic [VAR_MASK_W:0] flipped;
    @(negedge clk);
    flipped = var_mask_copy(k);
    flipped[bit_index] = ~flipped[bit_index];
    {forced_var_parity, forced_var_mask} = flipped;
    if (bit_index < VAR_MASK_W) begin
      if (k == 0) force dut.u_ctx0.u_engine.u_scalar.var_mask_q = forced_var_mask;
      else force dut.u_ctx1.u_engine.u_scalar.var_mask_q = forced_var_mask;
      #1;
      if (k == 0) release dut.u_ctx0.u_engine.u_scalar.var_mask_q;
      else release dut.u_ctx1.u_engine.u_scalar.var_mask_q;
    end else begin
      if (k == 0) force dut.u_ctx0.u_engine.u_scalar.var_parity_q = forced_var_parity;
      else force dut.u_ctx1.u_engine.u_scalar.var_parity_q = forced_var_parity;
      #1;
      if (k == 0) release dut.u_ctx0.u_engine.u_scalar.var_parity_q;
      else release dut.u_ctx1.u_engine.u_scalar.var_parity_q;
    end
    @(posedge clk);
    if (var_mask_copy(k) !== flipped) begin
      fail($sformatf("VARMUL mask copy of context %0d not flipped", k));
    end
  endtask
`else
  static task automatic flip_var_mask_bit(input int k, input int bit_index);
    force_request(FORCE_VAR_MASK_BIT, k, bit_index);
  endtask

  // k-table accesses of one direction by context k in the RAM log
  static function automatic int unsigned k_table_accesses(input int k, input bit write);
    int unsigned lo = int'(scratch_row(TbCfg, 1'(k)));
    return logged_rows(k, lo, lo + 32, write).size();
  endfunction

  static task automatic wait_k_table(input int k, input bit write, input int unsigned count);
    int unsigned lo = int'(scratch_row(TbCfg, 1'(k)));
    int unsigned seen = 0;
    int next = 0;
    longint unsigned start = cycle;
    forever begin
      for (; next < ram_log[k].size(); next++) begin
        if (ram_log[k][next].write == write && ram_log[k][next].row >= lo &&
            ram_log[k][next].row < lo + 32) begin
          seen++;
        end
      end
      if (seen >= count) break;
      @(posedge clk);
      if (cycle - start > 100_000) begin
        fail($sformatf("context %0d made %0d of %0d k-table %s", k, seen, count,
                       write ? "writes" : "reads"));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // varmul_mask_fault
  // --------------------------------------------------------------------------
  static task automatic test_varmul_mask_fault();
    job_t j, other, tail[2];
    curve_e curve;
    logic [31:0] value;
    longint unsigned last_accept;
    int other_ctx;
    int bit_index;

    for (int k = 0; k < 2; k++) begin
      other_ctx = 1 - k;
      curve = curve_e'(k);
      for (int i = 0; i < NUM_KEYS; i++) key_write(i, rand_wide());

      // The other context runs a VARMUL on a key slot, its key copied at
      // its start, with a REDUCE behind it
      last_accept = desc_accept[other_ctx];
      other = job_point(other_ctx, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe());
      other.desc.key_sel[0] = '{en: 1'b1, slot: 3'd2, scalar: 3'd0};
      other.custom_expect = 1'b1;
      other.exp = expect_job(other.desc, other.opnd, key_array(), key_valid, slot_array(),
                             NumSlots);
      tail[other_ctx] = job_reduce(other_ctx, curve, rand_wide());
      stage(other);
      stage(tail[other_ctx]);
      ring_doorbell(other_ctx);
      wait_accept(other_ctx, last_accept);

      // VARMUL of context k, flipped in its k-table walk (context 1, parity
      // bit) or among the first k-chain lookups (context 0, a mask bit)
      j = job_point(k, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe());
      j.custom_expect = 1'b1;
      j.exp = '{code: ST_FAULT, has_result: 1'b0, result: '0};
      tail[k] = job_reduce(k, curve, rand_wide());
      ram_log_start();
      stage(j);
      stage(tail[k]);
      ring_doorbell(k);
      if (k == 0) begin
        wait_k_table(k, 1'b0, $urandom_range(1, 24));
        bit_index = $urandom_range(0, VAR_MASK_W - 1);
      end else begin
        wait_k_table(k, 1'b1, 1);
        bit_index = VAR_MASK_W;
      end
      flip_var_mask_bit(k, bit_index);
      $display("INFO context %0d: VARMUL mask copy bit %0d flipped after %0d k-table reads", k,
               bit_index, k_table_accesses(k, 1'b0));
      wait_status(j);
      ram_log_on = 1'b0;
      check_job(j);

      // Alarm with the table-mask cause alone, the error event of context k
      expect_alarm(1'b1);
      reg_read(REG_ALARM, value);
      if (!value[0] || value[4+:FAULT_W] != FAULT_W'(1 << FAULT_MASK)) begin
        fail($sformatf("ALARM reads %h, expected the table-mask cause alone", value));
      end
      reg_expect(REG_IRQ_STATUS, 32'h10 | 32'(1 << (2 + k)), 32'h1c);
      for (int i = 0; i < NUM_KEYS; i++) begin
        key_valid[i] = 1'b0;
        keys[i] = '0;
      end
      check_keys_intact(8'd0);

      // The other context's job completes with its own key, then both rings
      // wait for the alarm to clear
      wait_status(other);
      check_job(other);
      expect_no_status(tail[k], 1000);
      expect_no_status(tail[other_ctx], 0);
      expect_alarm(1'b1);

      clear_alarm();
      expect_alarm(1'b0);
      reg_expect(REG_ALARM, 32'd0);
      reg_write(REG_IRQ_STATUS, 32'h1f);
      wait_status(tail[0]);
      check_job(tail[0]);
      wait_status(tail[1]);
      check_job(tail[1]);

      // The cleared key slot gives KEY, with no second alarm
      j = job_point(k, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe());
      j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd2, scalar: 3'd0};
      run_job(j);
      if (j.sw.code != ST_KEY) fail($sformatf("VARMUL on a cleared key ended with %s",
                                               j.sw.code.name()));
      expect_alarm(1'b0);
      reg_expect(REG_ALARM, 32'd0);
      reg_expect(REG_IRQ_STATUS, 32'h00, 32'h1c);
    end
  endtask
`endif
