// ============================================================================
// test_reset_ports.svh : port rules in reset and right after it
// ============================================================================

`ifdef TB_TOP_MODULE_ITEMS
  // Two-flop synchronizer of the datasheet, seen from the ports
  logic        [1:0] rp_sync = 2'b00;
  int unsigned       rp_port_faults = 0;
  int unsigned       rp_ready_faults = 0;
  int unsigned       rp_reset_edges = 0;
  bit                rp_reg_busy = 1'b0;
  bit                rp_read_owed = 1'b0;
  bit                rp_write_owed = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rp_sync <= 2'b00;
    else rp_sync <= {rp_sync[0], 1'b1};
  end

  // No transfer is taken at an edge while the synchronized reset is asserted.
  // Every test counts, and the reset tests print and judge the counts. The
  // first edge is skipped, because from a random start the block takes its
  // reset only there.
  always @(posedge clk) begin
    bit show;
    show = test_name inside {"reset_ports", "reset_readies"};
    if (!rp_sync[1] && cycle != 0) begin
      rp_reset_edges++;
      if (axil_rsp.awready !== 1'b0 || axil_rsp.wready !== 1'b0 || axil_rsp.arready !== 1'b0 ||
          axi_req.ar_valid !== 1'b0 || axi_req.aw_valid !== 1'b0 || axi_req.w_valid !== 1'b0 ||
          entropy_ready !== 1'b0) begin
        if (show && rp_port_faults < 8) begin
          $display("INFO reset edge at cycle %0d: AWREADY %b WREADY %b ARREADY %b, AXI4 AR %b AW %b W %b, entropy ready %b",
                   cycle, axil_rsp.awready, axil_rsp.wready, axil_rsp.arready, axi_req.ar_valid,
                   axi_req.aw_valid, axi_req.w_valid, entropy_ready);
        end
        rp_port_faults++;
      end
      if (axi_req.r_ready !== 1'b0 || axi_req.b_ready !== 1'b0) begin
        if (show && rp_ready_faults < 4) begin
          $display("INFO reset edge at cycle %0d: AXI4 RREADY %b BREADY %b", cycle,
                   axi_req.r_ready, axi_req.b_ready);
        end
        rp_ready_faults++;
      end
    end
  end

  // Register transfers taken at the port and not yet answered
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_read_owed  <= 1'b0;
      rp_write_owed <= 1'b0;
    end else begin
      if (axil_req.arvalid && axil_rsp.arready) rp_read_owed <= 1'b1;
      else if (axil_rsp.rvalid && axil_req.rready) rp_read_owed <= 1'b0;
      if ((axil_req.awvalid && axil_rsp.awready) || (axil_req.wvalid && axil_rsp.wready))
        rp_write_owed <= 1'b1;
      else if (axil_rsp.bvalid && axil_req.bready) rp_write_owed <= 1'b0;
    end
  end
`else

  // The access at the port: offered when owed is 0, taken and unanswered
  // when owed is 1
  static function automatic bit rp_access_state(input bit write, input bit owed);
    if (write) return owed ? rp_write_owed : (axil_req.awvalid || axil_req.wvalid) && !rp_write_owed;
    return owed ? rp_read_owed : axil_req.arvalid && !rp_read_owed;
  endfunction

  static function automatic int rp_writes_open();
    int count = 0;
    for (int id = 0; id < 16; id++) count += wr_tags[id].size();
    return count;
  endfunction

  // A register access that reset may cut; returns whether it completed
  static task automatic rp_access(input bit write, output bit ok);
    logic [31:0] data;
    logic [ 1:0] resp;
    reg_access_begin();
    rp_reg_busy = 1'b1;
    if (write) u_host.write({20'd0, REG_IRQ_ENABLE}, 32'h1f, 4'hf, resp, ok);
    else u_host.read({20'd0, REG_ID}, data, resp, ok);
    rp_reg_busy = 1'b0;
    reg_lock = 1'b0;
  endtask

  // Bursts of the wanted kind and the register access in flight, then reset
  // asserted between two edges
  static task automatic rp_reset_in_traffic(input bit write_burst, input bit write_access,
                                     input bit owed);
    bit ok;
    bit fired = 1'b0;
    longint unsigned start = cycle;
    int tries = 0;
    int reads_then;
    int writes_then;
    logic [4:0] host_then;

    while (!fired) begin
      do begin
        @(posedge clk);
        #1;
        if (cycle - start > 200_000) fail("no bursts in flight to reset into");
      end while (write_burst ? rp_writes_open() == 0 : reads_outstanding == 0);
      tries++;
      fork
        rp_access(write_access, ok);
        begin
          repeat ($urandom_range(0, 4)) @(posedge clk);
          #1;
          while (rp_reg_busy && !rp_access_state(write_access, owed)) begin
            @(posedge clk);
            #1;
          end
          if (rp_reg_busy && (write_burst ? rp_writes_open() != 0 : reads_outstanding != 0)) begin
            reads_then    = reads_outstanding;
            writes_then   = rp_writes_open();
            host_then     = {axil_req.awvalid, axil_req.wvalid, axil_req.bready, axil_req.arvalid,
                             axil_req.rready};
            #($urandom_range(1, 10));
            rst_n = 1'b0;
            fired = 1'b1;
          end
        end
      join
      if (fired && ok) fail("register access in flight completed across reset");
    end
    $display("INFO reset after %0d tries: %0d reads and %0d writes in flight, register %s %s, AWVALID WVALID BREADY ARVALID RREADY %b",
             tries, reads_then, writes_then, write_access ? "write" : "read",
             owed ? "taken and unanswered" : "offered", host_then);
  endtask

  // The first cycle after the synchronized reset ends
  static task automatic rp_wait_first_cycle();
    do begin
      @(posedge clk);
      #1;
    end while (!rp_sync[1]);
  endtask

  // A read and a doorbell offered at once, with the edge of each handshake
  // counted from the offer
  static task automatic rp_paired_access(input int k, input logic [31:0] prod_value, output int ar_taken,
                                  output int aw_taken);
    logic [31:0] data;
    logic [1:0] read_resp;
    logic [1:0] write_resp;
    bit read_ok;
    bit write_ok;
    int edges = 0;
    ar_taken = 0;
    aw_taken = 0;

    reg_access_begin();
    u_host.set_max_delay(0);
    fork
      u_host.read({20'd0, REG_ID}, data, read_resp, read_ok);
      u_host.write({20'd0, ctx_reg(k, CTX_PROD)}, prod_value, 4'hf, write_resp, write_ok);
      begin
        while (ar_taken == 0 || aw_taken == 0) begin
          @(posedge clk);
          edges++;
          if (axil_req.arvalid && axil_rsp.arready && ar_taken == 0) ar_taken = edges;
          if (axil_req.awvalid && axil_rsp.awready && aw_taken == 0) aw_taken = edges;
          if (edges > 64) fail("first-cycle register access never taken");
        end
      end
    join
    u_host.set_max_delay(3);
    reg_lock = 1'b0;
    if (!read_ok || !write_ok) fail("register access cut by reset");
    if (read_resp != AXI_RESP_OKAY || data != BDL_ID_VALUE) begin
      fail($sformatf("ID read: response %0d data %h", read_resp, data));
    end
    if (write_resp != AXI_RESP_OKAY) fail($sformatf("doorbell: response %0d", write_resp));
  endtask

  // Ring k set up around a PROD value that is already written
  static task automatic rp_ring_config(input int k);
    logic [63:0] base = RingArea + ContextStride * k;
    reg_write(ctx_reg(k, CTX_RING_LO), base[31:0]);
    reg_write(ctx_reg(k, CTX_RING_HI), base[63:32]);
    reg_write(ctx_reg(k, CTX_RING_SIZE), RingLog2);
    reg_write(ctx_reg(k, CTX_CTRL), 32'd1);
  endtask

  static task automatic rp_round(input int round, input bit last);
    int k = round % 2;
    bit write_burst = round[0];
    bit write_access = round[1];
    job_t first_jobs[2];
    job_t j, other;
    int ar_then;
    int aw_then;
    int first_ar, first_aw;
    int idle_ar, idle_aw;
    longint unsigned last_accept = desc_accept[k];

    // Traffic: context k computes a VARMUL while the other context streams
    // REDUCE jobs, with slow W, R and B channels to keep bursts open
    key_write(3, rand_wide());
    u_mem.set_stalls(10, 10, 60, 60, 60);
    u_host.set_max_delay(6);
    j = job_point(k, MODE_VARMUL, CURVE_JUBJUB, compress(rand_point(CURVE_JUBJUB)), rand_fe());
    stage(j);
    for (int i = 0; i < 4; i++) begin
      j = job_reduce(k, curve_e'(i % 2), rand_wide());
      stage(j);
    end
    ring_doorbell(k);
    for (int i = 0; i < 16; i++) begin
      j = job_reduce(1 - k, curve_e'(i % 2), rand_wide());
      stage(j);
    end
    j = job_point(1 - k, MODE_VALIDATE, CURVE_ED25519, compress(rand_point(CURVE_ED25519)));
    stage(j);
    ring_doorbell(1 - k);
    wait_accept(k, last_accept);
    rp_reset_in_traffic(write_burst, write_access, write_burst ^ write_access);

    // Reset alone, held for one to six edges, released between edges
    repeat ($urandom_range(1, 6)) @(posedge clk);
    #($urandom_range(1, 10));
    rst_n = 1'b1;
    model_reset();
    u_mem.set_stalls(20, 20, 20, 20, 20);
    ar_then = ar_log.size();
    aw_then = aw_log.size();

    // Jobs behind the first-cycle doorbell, placed before it rings
    first_jobs[0] = job_point(k, MODE_VARMUL, CURVE_ED25519, compress(rand_point(CURVE_ED25519)),
                              rand_fe());
    first_jobs[1] = job_reduce(k, CURVE_JUBJUB, rand_wide());
    stage(first_jobs[0]);
    stage(first_jobs[1]);
    rp_wait_first_cycle();
    rp_paired_access(k, 32'(prod[k]), first_ar, first_aw);

    // Nothing moves on AXI4 before a ring runs
    reg_expect(ctx_reg(k, CTX_PROD), 32'(prod[k]));
    reg_expect(ctx_reg(k, CTX_CONS), 32'd0);
    reg_expect(ctx_reg(1 - k, CTX_PROD), 32'd0);
    reg_expect(REG_IRQ_ENABLE, 32'd0);
    reg_expect(REG_ALARM, 32'd0);
    reg_expect(REG_SLOT_STATE, 32'd0);
    reg_expect(REG_KEY_VALID, 32'd0);
    expect_alarm(1'b0);
    if (ar_log.size() != ar_then || aw_log.size() != aw_then) begin
      fail("AXI4 transfer after reset before any ring was started");
    end

    // The doorbell's jobs run, and the other context starts normally
    rp_ring_config(k);
    ring_setup(1 - k);
    other = job_commit(1 - k, CURVE_ED25519, 2, slot_list(0, 1), scalar_list(rand_fe(), 2));
    run_job(other);
    if (other.sw.code != ST_SLOT) fail("slot kept across reset");
    for (int i = 0; i < 2; i++) begin
      wait_status(first_jobs[i]);
      check_job(first_jobs[i]);
    end
    j = job_commit(k, CURVE_JUBJUB, 2, slot_list(0, 1), scalar_list(rand_fe(), 2));
    j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd3, scalar: 3'd0};
    run_job(j);
    if (j.sw.code != ST_KEY) fail("key slot kept across reset");

    // The same pair on an idle block, for the log. The datasheet sets no
    // latency for the first cycle, so only the outcome above is checked.
    @(posedge clk);
    #1;
    rp_paired_access(k, 32'(prod[k]), idle_ar, idle_aw);
    $display("INFO read taken at edge %0d after the offer in the first cycle, %0d when idle",
             first_ar, idle_ar);
    $display("INFO doorbell taken at edge %0d after the offer in the first cycle, %0d when idle",
             first_aw, idle_aw);
    if (last) begin
      build_random(CURVE_JUBJUB, 0, 2);
      clear_queues();
      for (int c = 0; c < 2; c++) begin
        queue_jobs[c].push_back(
            job_commit(c, CURVE_JUBJUB, 2, slot_list(c, 1 - c), scalar_list(rand_fe(), 2)));
      end
      run_queued();
      clear_queues();
    end
    u_mem.set_stalls(0, 0, 0, 0, 0);
    u_host.set_max_delay(3);
  endtask

  static task automatic test_reset_ports(input int rounds);
    for (int round = 0; round < rounds; round++) rp_round(round, round == rounds - 1);
    $display("INFO %0d edges in synchronized reset checked", rp_reset_edges);
    if (rp_port_faults != 0) begin
      fail($sformatf("%0d edges in synchronized reset with a ready or request high",
                     rp_port_faults));
    end
    if (rp_ready_faults != 0) begin
      fail($sformatf("%0d edges in synchronized reset with AXI4 RREADY or BREADY high",
                     rp_ready_faults));
    end
  endtask
`endif
