// ============================================================================
// test_illegal_state.svh : forced illegal states of the host-side units
// ============================================================================

  // --------------------------------------------------------------------------
  // illegal_state
  // --------------------------------------------------------------------------
`ifdef TB_TOP_MODULE_ITEMS
  typedef enum int {
    TARGET_RING0,
    TARGET_RING1,
    TARGET_AXI,
    TARGET_CSR
  } illegal_target_e;

  localparam int unsigned IllegalTargets = 4;

  // Forced state registers, one entry per unit. Each code has odd weight, and
  // the force lasts for exactly one clock edge.
  task automatic apply_force_illegal(input illegal_target_e target);
    @(negedge clk);
    unique case (target)
      TARGET_RING0: begin
        force dut.u_bus.g_ring[0].u_ring.state_q = 5'b00111;
        #1 release dut.u_bus.g_ring[0].u_ring.state_q;
      end
      TARGET_RING1: begin
        force dut.u_bus.g_ring[1].u_ring.state_q = 5'b11100;
        #1 release dut.u_bus.g_ring[1].u_ring.state_q;
      end
      TARGET_AXI: begin
        force dut.u_bus.u_axi_mgr.burst_state_q = 3'b110;
        #1 release dut.u_bus.u_axi_mgr.burst_state_q;
      end
      default: begin
        force dut.u_csr.write_state_q = 4'b0111;
        #1 release dut.u_csr.write_state_q;
      end
    endcase
  endtask
`else
  static task automatic force_illegal(input illegal_target_e target);
    force_request(FORCE_ILLEGAL_STATE, int'(target));
  endtask

  static function automatic int unsigned target_cause(input illegal_target_e target);
    unique case (target)
      TARGET_RING0: return FAULT_RING0;
      TARGET_RING1: return FAULT_RING1;
      TARGET_AXI:   return FAULT_AXI;
      default:      return FAULT_CSR;
    endcase
  endfunction

  // Alarm, its one cause and the cleared key slots
  static task automatic check_illegal_alarm(input illegal_target_e target);
    logic [31:0] value;
    repeat (4) @(posedge clk);
    expect_alarm(1'b1);
    reg_read(REG_ALARM, value);
    if (!value[0] || value[11:4] != FAULT_W'(1 << target_cause(target))) begin
      fail($sformatf("%s: ALARM reads %h", target.name(), value));
    end
    reg_expect(REG_IRQ_STATUS, 32'h10, 32'h10);
    for (int i = 0; i < NUM_KEYS; i++) begin
      key_valid[i] = 1'b0;
      keys[i] = '0;
    end
    check_keys_intact(8'd0);
  endtask

  // Neither ring reads a new descriptor while the alarm is set
  static task automatic check_rings_wait(inout job_t next[2]);
    for (int k = 0; k < 2; k++) begin
      next[k] = job_reduce(k, CURVE_JUBJUB, rand_wide());
      submit(next[k]);
    end
    repeat (1500) @(posedge clk);
    for (int k = 0; k < 2; k++) begin
      check_unwritten(next[k], 0, "queued job");
      if (logged(ring_addr(k, next[k].idx), ring_addr(k, next[k].idx) + 64, 1'b0)) begin
        fail($sformatf("ring %0d fetched a descriptor under the alarm", k));
      end
    end
    expect_alarm(1'b1);
  endtask

  static task automatic check_unwritten(input job_t j, input int first_word, input string what);
    status_word_t sw;
    fe_t value;
    read_status(j, sw);
    if (sw.code != ST_NONE) fail($sformatf("%s: status %s written", what, sw.code.name()));
    read_result(j.desc.result_addr, value);
    for (int w = first_word; w < 4; w++) begin
      if (value[64*w+:64] != Poison) fail($sformatf("%s: result word %0d written", what, w));
    end
  endtask

  static task automatic test_illegal_state();
    job_t j, next[2];
    illegal_target_e target;
    logic [31:0] value;
    longint unsigned last_accept;
    status_word_t sw;
    fe_t result;
    int k;

    for (int t = 0; t < IllegalTargets; t++) begin
      target = illegal_target_e'(t);
      for (int i = 0; i < NUM_KEYS; i++) key_write(i, rand_wide());
      check_keys_intact(8'hff);

      unique case (target)
        // A ring while its context computes: halted with FAULT, nothing written
        TARGET_RING0, TARGET_RING1: begin
          k = (target == TARGET_RING0) ? 0 : 1;
          last_accept = desc_accept[k];
          j = job_reduce(k, CURVE_ED25519, rand_wide());
          submit(j);
          wait_accept(k, last_accept);
          repeat (20) @(posedge clk);
          force_illegal(target);
          check_illegal_alarm(target);
          repeat (200) @(posedge clk);
          expect_halted(k, ST_FAULT, j.idx);
          reg_expect(REG_IRQ_STATUS, 32'(1 << (2 + k)), 32'(1 << (2 + k)));
          check_unwritten(j, 0, target.name());
          reg_read(ctx_reg(k, CTX_CONS), value);
          if (value[15:0] != j.idx) fail($sformatf("%s: CONS advanced", target.name()));
          check_rings_wait(next);
          check_unwritten(j, 0, target.name());
          clear_alarm();
          expect_alarm(1'b0);
          reg_write(REG_IRQ_STATUS, 32'h1f);
          wait_status(next[1 - k]);
          check_job(next[1 - k]);

          // The faulted ring waits for its restart
          repeat (200) @(posedge clk);
          check_unwritten(j, 0, target.name());
          check_unwritten(next[k], 0, target.name());
          reg_read(ctx_reg(k, CTX_CONS), value);
          if (value[15:0] != j.idx) fail($sformatf("%s: ring ran before its restart", target.name()));
          ring_restart(k);
          wait_status(j);
          check_job(j);
          wait_status(next[k]);
          check_job(next[k]);
        end

        // The manager in a result burst held on W: the rest of the burst is
        // flushed and the job ends with BUS_ERR
        TARGET_AXI: begin
          last_accept = desc_accept[0];
          j = job_reduce(0, CURVE_ED25519, rand_wide());
          j.custom_expect = 1'b1;
          j.exp = '{code: ST_BUS_ERR, has_result: 1'b0, result: '0};
          u_mem.set_holds(1'b0, 1'b0, 1'b1, 1'b0, 1'b0);
          submit(j);
          wait_accept(0, last_accept);
          while (!(axi_req.aw_valid && axi_req.aw.addr == j.desc.result_addr)) @(posedge clk);
          repeat (4) @(posedge clk);
          force_illegal(target);
          check_illegal_alarm(target);
          u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
          wait_status(j);
          read_result(j.desc.result_addr, result);
          for (int w = 1; w < 4; w++) begin
            if (result[64*w+:64] != Poison) fail($sformatf("flushed result word %0d written", w));
          end

          // The beat offered before the fault is written as offered
          if (result[63:0] != Poison) u_mem.write_word(j.desc.result_addr, Poison);
          j.result = {4{Poison}};
          check_job(j);
          check_rings_wait(next);
          clear_alarm();
          expect_alarm(1'b0);
          reg_write(REG_IRQ_STATUS, 32'h1f);
          for (int c = 0; c < 2; c++) begin
            wait_status(next[c]);
            check_job(next[c]);
          end
        end

        // The register port between accesses: a running job finishes, no new
        // descriptor is read
        default: begin
          last_accept = desc_accept[1];
          j = job_reduce(1, CURVE_ED25519, rand_wide());
          submit(j);
          wait_accept(1, last_accept);
          force_illegal(target);
          check_illegal_alarm(target);
          wait_status(j);
          check_job(j);
          check_rings_wait(next);
          clear_alarm();
          expect_alarm(1'b0);
          reg_write(REG_IRQ_STATUS, 32'h1f);
          for (int c = 0; c < 2; c++) begin
            wait_status(next[c]);
            check_job(next[c]);
          end
        end
      endcase
      for (int c = 0; c < 2; c++) begin
        reg_read(ctx_reg(c, CTX_STATUS), value);
        if (value[1]) fail($sformatf("%s: ring %0d still halted", target.name(), c));
      end
      read_status(j, sw);
      if (sw.code == ST_NONE) fail($sformatf("%s: job left without status", target.name()));
    end
  endtask
`endif
