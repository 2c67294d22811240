// ============================================================================
// test_ring_index.svh : CONS writes at the top level
// ============================================================================

  // --------------------------------------------------------------------------
  // ring_index
  // --------------------------------------------------------------------------
  // Offsets swept between a CONS write and the event it meets, in cycles
  localparam int IndexLeadMin = -8;
  localparam int IndexLeadMax = 8;

  // Indices run on a ring of four entries, two more than it holds
  localparam int unsigned IndexOverrunLog2 = 2;
  localparam int unsigned IndexOverrunRuns = 6;

`ifdef TB_TOP_MODULE_ITEMS
  // Register port handshakes, by the edge at which they were seen
  longint unsigned index_bvalid_edge = 0;
  longint unsigned index_ar_edge = 0;
  logic            index_bvalid_seen = 1'b0;

  always @(posedge clk) begin
    if (axil_rsp.bvalid && !index_bvalid_seen) index_bvalid_edge = cycle;
    if (axil_req.arvalid && axil_rsp.arready) index_ar_edge = cycle;
    index_bvalid_seen = axil_rsp.bvalid;
  end
`else

  // --------------------------------------------------------------------------
  // Shared steps
  // --------------------------------------------------------------------------
  static task automatic index_write(input int k, input logic [31:0] data,
                                    input logic [3:0] strb = 4'hf);
    logic [1:0] resp;
    reg_write_resp(ctx_reg(k, CTX_CONS), data, strb, resp);
    if (resp != AXI_RESP_OKAY) begin
      fail($sformatf("CONS write %h with strobes %b to context %0d got response %0d", data, strb,
                     k, resp));
    end
  endtask

  static task automatic index_expect(input int k, input logic [15:0] value, input string what);
    logic [31:0] data;
    reg_read(ctx_reg(k, CTX_CONS), data);
    if (data != 32'(value)) begin
      fail($sformatf("%s: CONS of context %0d reads %h, expected %h", what, k, data, value));
    end
  endtask

  static function automatic int index_desc_reads(input int k, input logic [15:0] idx,
                                                 input int first);
    int count = 0;
    for (int i = first; i < ar_log.size(); i++) if (ar_log[i] == ring_addr(k, idx)) count++;
    return count;
  endfunction

  // The first descriptor read of context k after log position first
  static function automatic logic [63:0] index_first_desc(input int k, input int first);
    xfer_t x;
    for (int i = first; i < ar_log.size(); i++) begin
      x = classify(ar_log[i], 1'b0);
      if (x.kind == XFER_DESC && x.ctx == k) return ar_log[i];
    end
    return '1;
  endfunction

  static task automatic index_expect_fetch(input int k, input logic [15:0] idx, input int first,
                                           input string what);
    logic [63:0] addr = index_first_desc(k, first);
    if (addr != ring_addr(k, idx)) begin
      fail($sformatf("%s: context %0d fetched %h first, expected entry %0d at %h", what, k, addr,
                     32'(idx) % RingEntries, ring_addr(k, idx)));
    end
  endtask

  // Status word in memory, then the stopped ring idle
  static task automatic index_finish(inout job_t j);
    longint unsigned start = cycle;
    status_word_t sw;
    do begin
      @(posedge clk);
      read_status(j, sw);
      if (cycle - start > 200_000) fail($sformatf("no status from context %0d", j.ctx));
    end while (sw.code == ST_NONE);
    j.sw = sw;
    ring_stop(j.ctx);
    read_result(j.desc.result_addr, j.result);
    check_job(j);
  endtask

  static task automatic index_wait_halt(input int k);
    longint unsigned start = cycle;
    logic [31:0] value;
    do begin
      reg_read(ctx_reg(k, CTX_STATUS), value);
      if (cycle - start > 20_000) fail($sformatf("ring %0d did not halt", k));
    end while (!value[1]);
  endtask

  // Writes of context k taken at the port after log position first
  static function automatic int index_writes_since(input int k, input int first);
    int count = 0;
    xfer_t x;
    for (int i = first; i < aw_log.size(); i++) begin
      x = classify(aw_log[i], 1'b1);
      if (x.ctx == k) count++;
    end
    return count;
  endfunction

  // A request at addr taken at the port after log position first
  static function automatic bit index_taken(input bit write, input logic [63:0] addr,
                                            input int first);
    if (write) begin
      for (int i = first; i < aw_log.size(); i++) if (aw_log[i] == addr) return 1'b1;
    end else begin
      for (int i = first; i < ar_log.size(); i++) if (ar_log[i] == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  static task automatic index_wait_port(input bit write, input logic [63:0] addr, input int first,
                                        input string what);
    longint unsigned start = cycle;
    while (!index_taken(write, addr, first)) begin
      @(posedge clk);
      if (cycle - start > 20_000) fail($sformatf("%s: no request at %h", what, addr));
    end
  endtask

  // The response of the result write is let through, and the one of the
  // status write that follows it is held on B
  static task automatic index_hold_status(inout job_t j, input string what);
    int first = aw_log.size();
    int responses = result_responses[j.ctx];
    longint unsigned start = cycle;
    submit(j);
    while (result_responses[j.ctx] == responses) begin
      @(posedge clk);
      if (cycle - start > 20_000) fail($sformatf("%s: no result response", what));
    end
    u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
    index_wait_port(1'b1, j.desc.status_addr, first, what);
    repeat (10) @(posedge clk);
  endtask

  static task automatic index_wait_offer(input logic [63:0] addr, input string what);
    longint unsigned start = cycle;
    while (!(axi_req.ar_valid && axi_req.ar.addr == addr)) begin
      @(posedge clk);
      if (cycle - start > 20_000) fail($sformatf("%s: no read offered at %h", what, addr));
    end
  endtask

  // RUN written 0 while the context is busy: the CONS write is ignored with
  // OKAY, and busy still reads 1 after it, so it met a busy context
  static task automatic index_busy_write(input int k, input logic [15:0] cons,
                                         input string what);
    logic [31:0] value;
    reg_write(ctx_reg(k, CTX_CTRL), 32'd0);
    reg_read(ctx_reg(k, CTX_STATUS), value);
    if (!value[0]) fail($sformatf("%s: context %0d not busy before the CONS write", what, k));
    index_write(k, {16'h5a5a, ~cons});
    reg_read(ctx_reg(k, CTX_STATUS), value);
    if (!value[0]) fail($sformatf("%s: context %0d not busy after the CONS write", what, k));
    index_expect(k, cons, what);
  endtask

  // --------------------------------------------------------------------------
  // Stopped ring
  // --------------------------------------------------------------------------
  // Strobes, the ignored upper half and the first fetch at the written index.
  // The write before RUN rises is taken, the one after it is not.
  static task automatic index_stopped(input int k);
    logic [15:0] value = 16'($urandom());
    logic [15:0] start = 16'($urandom());
    logic [7:0] byte_value = 8'($urandom());
    job_t jobs[3];
    int first;

    ring_stop(k);
    reg_write(REG_IRQ_STATUS, 32'h1f);
    index_write(k, {16'($urandom_range(1, 16'hffff)), value});
    index_expect(k, value, "full write");
    index_write(k, {24'hffff_ff, byte_value}, 4'b0001);
    value[7:0] = byte_value;
    index_expect(k, value, "byte 0 write");
    index_write(k, {16'hffff, byte_value, 8'hff}, 4'b0010);
    value[15:8] = byte_value;
    index_expect(k, value, "byte 1 write");
    index_write(k, '1, 4'b1100);
    index_write(k, '1, 4'b0000);
    index_expect(k, value, "write of bytes 2 and 3 only");
    reg_expect(ctx_reg(k, CTX_PROD), 32'(prod[k]));
    reg_expect(ctx_reg(k, CTX_RING_SIZE), RingLog2);
    reg_expect(ctx_reg(k, CTX_CTRL), 32'd0);
    reg_expect(ctx_reg(k, CTX_STATUS), 32'd0);
    reg_expect(REG_IRQ_STATUS, 32'd0, 32'h1f);
    if (irq_done !== 1'b0 || irq_error !== 1'b0) fail("interrupt raised by a CONS write");

    index_write(k, 32'(start));
    reg_write(ctx_reg(k, CTX_PROD), 32'(start));
    prod[k] = start;
    reg_write(ctx_reg(k, CTX_CTRL), 32'd1);
    index_write(k, 32'(start + 16'h0100));
    index_expect(k, start, "CONS write after RUN rose");

    first = ar_log.size();
    for (int i = 0; i < 3; i++) begin
      jobs[i] = job_reduce(k, curve_e'(i % 2), rand_wide());
      stage(jobs[i]);
    end
    ring_doorbell(k);
    for (int i = 0; i < 3; i++) begin
      wait_status(jobs[i]);
      check_job(jobs[i]);
    end
    index_expect_fetch(k, start, first, "stopped ring");
    index_expect(k, start + 16'd3, "after three jobs");
  endtask

  // --------------------------------------------------------------------------
  // Busy context
  // --------------------------------------------------------------------------
  // The descriptor read held on AR, then on R and dropped by an abort, a job
  // waiting for entropy, the result and the status response held on B
  static task automatic index_busy(input int k);
    job_t j;
    logic [31:0] value;
    longint unsigned last_accept;
    int first;

    // Descriptor fetch
    u_mem.set_holds(1'b1, 1'b0, 1'b0, 1'b0, 1'b0);
    j = job_reduce(k, CURVE_JUBJUB, rand_wide());
    submit(j);
    index_wait_offer(ring_addr(k, j.idx), "fetch");
    index_busy_write(k, j.idx, "fetch");
    u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
    index_finish(j);
    index_expect(k, j.idx + 16'd1, "after the fetch");
    reg_write(ctx_reg(k, CTX_CTRL), 32'd1);

    // Read data to drop after an abort; the ring halts and fetches the entry
    // again after the restart
    u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b1, 1'b0);
    j = job_reduce(k, CURVE_ED25519, rand_wide());
    first = ar_log.size();
    submit(j);
    index_wait_port(1'b0, ring_addr(k, j.idx), first, "drop");
    reg_write(ctx_reg(k, CTX_CTRL), 32'd2);
    index_busy_write(k, j.idx, "drop");
    u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
    ring_stop(k);
    index_expect(k, j.idx, "after the drop");
    reg_read(ctx_reg(k, CTX_STATUS), value);
    if (!value[1]) fail($sformatf("ring %0d not halted after an abort", k));
    repeat (100) @(posedge clk);
    check_unwritten(j, 0, "dropped descriptor");
    reg_write(ctx_reg(k, CTX_CTRL), 32'd1);
    wait_status(j);
    check_job(j);

    // Job waiting for entropy, then aborted
    u_entropy.set_word_limit(0);
    last_accept = desc_accept[k];
    j = job_point(k, MODE_VARMUL, CURVE_JUBJUB, compress(rand_point(CURVE_JUBJUB)), rand_fe());
    j.custom_expect = 1'b1;
    j.exp = '{code: ST_ABORTED, has_result: 1'b0, result: '0};
    submit(j);
    wait_accept(k, last_accept);
    repeat (300) @(posedge clk);
    index_busy_write(k, j.idx, "job");
    reg_write(ctx_reg(k, CTX_CTRL), 32'd2);
    index_finish(j);
    u_entropy.set_word_limit(-1);
    index_expect(k, j.idx + 16'd1, "after the aborted job");
    reg_write(ctx_reg(k, CTX_CTRL), 32'd1);

    // Result write
    u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
    j = job_reduce(k, CURVE_JUBJUB, rand_wide());
    first = aw_log.size();
    submit(j);
    index_wait_port(1'b1, j.desc.result_addr, first, "result");
    repeat (10) @(posedge clk);
    index_busy_write(k, j.idx, "result");
    u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
    index_finish(j);
    index_expect(k, j.idx + 16'd1, "after the result write");
    reg_write(ctx_reg(k, CTX_CTRL), 32'd1);

    // Status write
    j = job_reduce(k, CURVE_ED25519, rand_wide());
    index_hold_status(j, "status");
    index_busy_write(k, j.idx, "status");
    u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
    index_finish(j);
    index_expect(k, j.idx + 16'd1, "after the status write");
    reg_write(ctx_reg(k, CTX_CTRL), 32'd1);
  endtask

  // --------------------------------------------------------------------------
  // CONS write against the status response
  // --------------------------------------------------------------------------
  // The status response is held on B, RUN is written 0, and then the CONS
  // write and the release of the response are offered lead cycles apart.
  // Offset d is the cycle the write is performed (the one before its BVALID)
  // less the cycle of the B handshake. The write is taken only for d >= 2.
  static int index_status_hits[int];
  static int index_read_hits[int];

  static task automatic index_status_race(input int k, input int lead);
    job_t j;
    logic [15:0] value;
    logic [1:0] resp;
    bit ok;
    longint performed;
    longint offset;
    logic [15:0] expected;

    j = job_reduce(k, curve_e'(lead & 1), rand_wide());
    index_hold_status(j, "status race");
    reg_write(ctx_reg(k, CTX_CTRL), 32'd0);
    value = j.idx + 16'h4000 + 16'(lead + 64);

    reg_access_begin();
    u_host.set_max_delay(0);
    @(posedge clk);
    fork
      begin
        repeat ((lead > 0) ? lead : 0) @(posedge clk);
        u_host.write({20'd0, ctx_reg(k, CTX_CONS)}, 32'(value), 4'hf, resp, ok);
      end
      begin
        repeat ((lead < 0) ? -lead : 0) @(posedge clk);
        u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
      end
    join
    // The handshake monitor runs on the same edge as the host's return
    @(negedge clk);
    u_host.set_max_delay(3);
    reg_lock = 1'b0;
    if (!ok || resp != AXI_RESP_OKAY) fail($sformatf("CONS write got response %0d", resp));
    performed = longint'(index_bvalid_edge) - 1;

    index_finish(j);
    offset = performed - longint'(status_done[k]);
    expected = (offset >= 2) ? value : j.idx + 16'd1;
    index_expect(k, expected, $sformatf("CONS write %0d cycles after the status response",
                                        offset));
    if (index_status_hits.exists(int'(offset))) index_status_hits[int'(offset)]++;
    else index_status_hits[int'(offset)] = 1;

    index_write(k, 32'(prod[k]));
    reg_write(ctx_reg(k, CTX_CTRL), 32'd1);
  endtask

  // --------------------------------------------------------------------------
  // CONS read against the CONS write
  // --------------------------------------------------------------------------
  // A read whose address is taken in the cycle BVALID rises, or later, returns
  // the written value. A read taken earlier returns the old one, as a read in
  // the cycle of the write does.
  static task automatic index_read_race(input int k, input int lead);
    logic [15:0] old_value;
    logic [15:0] new_value;
    logic [31:0] data;
    logic [1:0] read_resp;
    logic [1:0] write_resp;
    bit read_ok;
    bit write_ok;
    longint offset;

    old_value = prod[k] + 16'(lead + 100);
    new_value = old_value ^ 16'h8421;
    index_write(k, 32'(old_value));

    reg_access_begin();
    u_host.set_max_delay(0);
    @(posedge clk);
    fork
      begin
        repeat ((lead < 0) ? -lead : 0) @(posedge clk);
        u_host.write({20'd0, ctx_reg(k, CTX_CONS)}, 32'(new_value), 4'hf, write_resp, write_ok);
      end
      begin
        repeat ((lead > 0) ? lead : 0) @(posedge clk);
        u_host.read({20'd0, ctx_reg(k, CTX_CONS)}, data, read_resp, read_ok);
      end
    join
    @(negedge clk);
    u_host.set_max_delay(3);
    reg_lock = 1'b0;
    if (!read_ok || !write_ok || read_resp != AXI_RESP_OKAY || write_resp != AXI_RESP_OKAY) begin
      fail($sformatf("CONS read and write got responses %0d and %0d", read_resp, write_resp));
    end

    offset = longint'(index_ar_edge) - longint'(index_bvalid_edge);
    if (data != 32'((offset >= 0) ? new_value : old_value)) begin
      fail($sformatf("CONS read taken %0d cycles after BVALID rose reads %h, old %h, new %h",
                     offset, data, old_value, new_value));
    end
    if (index_read_hits.exists(int'(offset))) index_read_hits[int'(offset)]++;
    else index_read_hits[int'(offset)] = 1;
  endtask

  static task automatic index_races();
    for (int lead = IndexLeadMin; lead <= IndexLeadMax; lead++) begin
      index_status_race((lead + IndexLeadMax) % 2, lead);
    end
    foreach (index_status_hits[offset]) begin
      $display("INFO CONS write %0d cycles after the status response: %0d runs", offset,
               index_status_hits[offset]);
    end
    for (int offset = -1; offset <= 3; offset++) begin
      if (!index_status_hits.exists(offset)) begin
        fail($sformatf("no CONS write performed %0d cycles after a status response", offset));
      end
    end

    for (int k = 0; k < 2; k++) ring_stop(k);
    for (int lead = IndexLeadMin; lead <= IndexLeadMax; lead++) begin
      index_read_race((lead + IndexLeadMax) % 2, lead);
    end
    foreach (index_read_hits[offset]) begin
      $display("INFO CONS read taken %0d cycles after BVALID rose: %0d runs", offset,
               index_read_hits[offset]);
    end
    for (int offset = -2; offset <= 1; offset++) begin
      if (!index_read_hits.exists(offset)) begin
        fail($sformatf("no CONS read taken %0d cycles after BVALID rose", offset));
      end
    end
    for (int k = 0; k < 2; k++) begin
      index_write(k, 32'(prod[k]));
      reg_write(ctx_reg(k, CTX_CTRL), 32'd1);
    end
  endtask

  // --------------------------------------------------------------------------
  // RUN 0 against a fetch about to start
  // --------------------------------------------------------------------------
  // RUN is written 0 a few cycles after the doorbell. Either the fetch started
  // and its job completes, or it never starts. Then a CONS write sets the
  // entry of the next fetch.
  static int index_fetches_started;
  static int index_fetches_held;

  static task automatic index_fetch_race(input int k, input int delay);
    job_t j;
    job_t next;
    int first = ar_log.size();
    int first_next;
    logic [15:0] jump;

    j = job_reduce(k, curve_e'(delay & 1), rand_wide());
    stage(j);
    u_host.set_max_delay(0);
    ring_doorbell(k);
    repeat (delay) @(posedge clk);
    reg_write(ctx_reg(k, CTX_CTRL), 32'd0);
    u_host.set_max_delay(3);
    ring_stop(k);
    repeat (200) @(posedge clk);

    if (index_desc_reads(k, j.idx, first) != 0) begin
      index_fetches_started++;
      read_status(j, j.sw);
      read_result(j.desc.result_addr, j.result);
      check_job(j);
      index_expect(k, j.idx + 16'd1, "fetch started before RUN 0");
    end else begin
      index_fetches_held++;
      check_unwritten(j, 0, "fetch held by RUN 0");
      index_expect(k, j.idx, "fetch held by RUN 0");
    end

    jump = j.idx + 16'd5 + 16'(delay);
    prod[k] = jump;
    next = job_reduce(k, CURVE_ED25519, rand_wide());
    stage(next);
    index_write(k, 32'(jump));
    ring_doorbell(k);
    first_next = ar_log.size();
    reg_write(ctx_reg(k, CTX_CTRL), 32'd1);
    wait_status(next);
    check_job(next);
    index_expect_fetch(k, jump, first_next, "after RUN 0 met the fetch");
  endtask

  // --------------------------------------------------------------------------
  // Halted ring
  // --------------------------------------------------------------------------
  // Halted on a misaligned status address or a descriptor read error, stopped,
  // and set past the entry. The halt, error code and index stay until RUN
  // rises, and the skipped entry gets no status word and no done event.
  static task automatic index_skip(input int k, input bit bus_error);
    job_t bad;
    job_t next;
    logic [7:0] code = bus_error ? ST_BUS_ERR : ST_BAD_DESC;
    int first_ar;
    int first_aw;
    int first_next;

    reg_write(REG_IRQ_STATUS, 32'h1f);
    bad = job_reduce(k, CURVE_ED25519, rand_wide());
    if (bus_error) begin
      u_mem.add_error(1'b0, ring_addr(k, prod[k]), ring_addr(k, prod[k]) + 64'd63,
                      AXI_RESP_SLVERR, 1'b0);
    end else begin
      bad.fixed_addr = 1'b1;
      bad.desc.opnd_addr = default_opnd_addr(k, prod[k]);
      bad.desc.result_addr = default_result_addr(k, prod[k]);
      bad.desc.status_addr = default_status_addr(k, prod[k]) + 64'd4;
    end
    first_ar = ar_log.size();
    first_aw = aw_log.size();
    submit(bad);
    index_wait_halt(k);
    expect_halted(k, code, bad.idx);
    index_write(k, 32'(bad.idx + 16'd1));
    index_expect(k, bad.idx, "halted ring with RUN 1");

    ring_stop(k);
    reg_write(REG_IRQ_STATUS, 32'h1f);
    index_write(k, 32'(bad.idx + 16'd1));
    index_expect(k, bad.idx + 16'd1, "halted ring set past its entry");
    expect_halted(k, code, bad.idx);
    reg_expect(REG_IRQ_STATUS, 32'd0, 32'h1f);

    reg_write(ctx_reg(k, CTX_CTRL), 32'd1);
    reg_expect(ctx_reg(k, CTX_STATUS), 32'd0);
    repeat (200) @(posedge clk);
    reg_expect(REG_IRQ_STATUS, 32'd0, 32'h1f);
    if (index_desc_reads(k, bad.idx, first_ar) != 1) begin
      fail($sformatf("skipped entry of context %0d read %0d times", k,
                     index_desc_reads(k, bad.idx, first_ar)));
    end
    if (index_writes_since(k, first_aw) != 0) begin
      fail($sformatf("context %0d wrote for its skipped entry", k));
    end
    check_unwritten(bad, 0, "skipped entry");

    first_next = ar_log.size();
    next = job_reduce(k, CURVE_JUBJUB, rand_wide());
    run_job(next);
    index_expect_fetch(k, bad.idx + 16'd1, first_next, "after the skip");
    reg_expect(REG_IRQ_STATUS, 32'(1 << k), 32'h1f);
    reg_write(REG_IRQ_STATUS, 32'h1f);
  endtask

  // --------------------------------------------------------------------------
  // Alarm
  // --------------------------------------------------------------------------
  // Ring 0 in an illegal state while it holds a job waiting for entropy, and a
  // descriptor of context 1 not fetched under the alarm. Both rings take CONS
  // once stopped and idle, with the alarm still set.
  static task automatic index_alarm();
    job_t held;
    job_t queued;
    job_t next[2];
    longint unsigned last_accept = desc_accept[0];
    int first_ar;
    int after_fault;

    first_ar = ar_log.size();
    u_entropy.set_word_limit(0);
    held = job_point(0, MODE_VARMUL, CURVE_JUBJUB, compress(rand_point(CURVE_JUBJUB)),
                     rand_fe());
    submit(held);
    wait_accept(0, last_accept);
    repeat (200) @(posedge clk);
    force_illegal(TARGET_RING0);
    check_illegal_alarm(TARGET_RING0);
    index_wait_halt(0);
    repeat (200) @(posedge clk);
    expect_halted(0, ST_FAULT, held.idx);

    // Context 1 waits behind the alarm, and RUN 1 refuses the write
    queued = job_reduce(1, CURVE_ED25519, rand_wide());
    submit(queued);
    repeat (300) @(posedge clk);
    if (index_desc_reads(1, queued.idx, first_ar) != 0) fail("descriptor fetched under the alarm");
    index_write(1, 32'(queued.idx + 16'd9));
    index_expect(1, queued.idx, "RUN 1 under the alarm");

    // Both rings stopped: the writes are taken with the alarm set
    ring_stop(1);
    index_write(1, 32'(queued.idx + 16'd1));
    index_expect(1, queued.idx + 16'd1, "stopped ring under the alarm");
    ring_stop(0);
    index_write(0, 32'(held.idx + 16'd1));
    index_expect(0, held.idx + 16'd1, "faulted ring under the alarm");
    expect_halted(0, ST_FAULT, held.idx);
    expect_alarm(1'b1);
    for (int k = 0; k < 2; k++) begin
      next[k] = job_reduce(k, CURVE_JUBJUB, rand_wide());
      submit(next[k]);
    end

    clear_alarm();
    u_entropy.set_word_limit(-1);
    reg_write(REG_IRQ_STATUS, 32'h1f);
    after_fault = ar_log.size();
    for (int k = 0; k < 2; k++) reg_write(ctx_reg(k, CTX_CTRL), 32'd1);
    for (int k = 0; k < 2; k++) begin
      wait_status(next[k]);
      check_job(next[k]);
    end
    index_expect_fetch(0, held.idx + 16'd1, after_fault, "after the fault");
    index_expect_fetch(1, queued.idx + 16'd1, after_fault, "after the alarm");
    if (index_desc_reads(0, held.idx, first_ar) != 1) fail("faulted entry fetched again");
    check_unwritten(held, 0, "job skipped after the fault");
    check_unwritten(queued, 0, "entry skipped under the alarm");
    reg_expect(ctx_reg(0, CTX_STATUS), 32'd0);
    reg_write(REG_IRQ_STATUS, 32'h1f);
  endtask

  // --------------------------------------------------------------------------
  // PROD ahead of CONS by more than the ring
  // --------------------------------------------------------------------------
  // Six indices on a ring of four entries: the ring reads entries 0 and 1
  // twice and runs their jobs again.
  static task automatic index_overrun(input int k);
    job_t jobs[4];
    logic [15:0] start = 16'($urandom()) & 16'hffc0;
    logic [63:0] addr;
    int first_ar = ar_log.size();
    int first_status = status_writes[k];
    int reads = 0;
    longint unsigned begin_cycle = cycle;
    logic [31:0] cons;

    ring_stop(k);
    reg_write(ctx_reg(k, CTX_RING_SIZE), IndexOverrunLog2);
    index_write(k, 32'(start));
    prod[k] = start;
    foreach (jobs[i]) begin
      jobs[i] = job_reduce(k, curve_e'(i % 2), rand_wide());
      stage(jobs[i]);
    end
    reg_write(ctx_reg(k, CTX_PROD), 32'(start + 16'(IndexOverrunRuns)));
    reg_write(ctx_reg(k, CTX_CTRL), 32'd1);
    do begin
      reg_read(ctx_reg(k, CTX_CONS), cons);
      if (cycle - begin_cycle > 50_000) fail($sformatf("CONS of context %0d stuck at %h", k, cons));
    end while (cons[15:0] != start + 16'(IndexOverrunRuns));
    ring_stop(k);

    for (int i = first_ar; i < ar_log.size(); i++) begin
      addr = ar_log[i];
      if (addr >= ring_addr(k, 0) && addr < ring_addr(k, 0) + 64'(DESC_BYTES * RingEntries)) begin
        if (reads >= IndexOverrunRuns || addr != ring_addr(k, 16'(reads % 4))) begin
          fail($sformatf("descriptor read %0d of context %0d at %h", reads, k, addr));
        end
        reads++;
      end
    end
    if (reads != IndexOverrunRuns) begin
      fail($sformatf("%0d descriptor reads for %0d indices", reads, IndexOverrunRuns));
    end
    if (status_writes[k] - first_status != IndexOverrunRuns) begin
      fail($sformatf("%0d status words for %0d indices", status_writes[k] - first_status,
                     IndexOverrunRuns));
    end
    foreach (jobs[i]) begin
      read_status(jobs[i], jobs[i].sw);
      read_result(jobs[i].desc.result_addr, jobs[i].result);
      check_job(jobs[i]);
    end

    reg_write(ctx_reg(k, CTX_RING_SIZE), RingLog2);
    prod[k] = start + 16'(IndexOverrunRuns);
    reg_write(ctx_reg(k, CTX_PROD), 32'(prod[k]));
    reg_write(ctx_reg(k, CTX_CTRL), 32'd1);
  endtask

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // A CONS write cut by reset, then a CONS write offered in the first cycle
  // after the synchronized reset ends, and jobs from the written index
  static task automatic index_reset();
    logic [15:0] value = 16'($urandom_range(64, 16'hffff));
    logic [1:0] resp;
    bit ok;
    job_t j;
    int first_ar;

    ring_stop(0);
    ring_stop(1);
    index_write(0, 32'h0000_3c3c);
    reg_access_begin();
    fork
      u_host.write({20'd0, ctx_reg(0, CTX_CONS)}, 32'h0000_a5a5, 4'hf, resp, ok);
      begin
        do @(posedge clk); while (!(axil_req.wvalid && axil_rsp.wready));
        #2 rst_n = 1'b0;
      end
    join
    reg_lock = 1'b0;
    if (ok) fail("CONS write answered across reset");
    repeat (3) @(posedge clk);
    #3 rst_n = 1'b1;
    model_reset();

    rp_wait_first_cycle();
    reg_access_begin();
    u_host.set_max_delay(0);
    u_host.write({20'd0, ctx_reg(1, CTX_CONS)}, 32'(value), 4'hf, resp, ok);
    u_host.set_max_delay(3);
    reg_lock = 1'b0;
    if (!ok || resp != AXI_RESP_OKAY) fail($sformatf("first-cycle CONS write: response %0d", resp));
    index_expect(0, 16'd0, "context 0 after reset");
    index_expect(1, value, "first-cycle write");

    first_ar = ar_log.size();
    ring_setup(0);
    prod[1] = value;
    j = job_reduce(1, CURVE_ED25519, rand_wide());
    stage(j);
    ring_setup(1);
    wait_status(j);
    check_job(j);
    index_expect_fetch(1, value, first_ar, "first-cycle write");
  endtask

  static task automatic test_ring_index();
    for (int k = 0; k < 2; k++) index_stopped(k);
    for (int k = 0; k < 2; k++) index_busy(k);
    index_races();
    for (int delay = 0; delay < 8; delay++) index_fetch_race(delay % 2, delay);
    $display("INFO RUN 0 after the doorbell: %0d fetches started, %0d never started",
             index_fetches_started, index_fetches_held);
    index_skip(0, 1'b0);
    index_skip(1, 1'b1);
    index_alarm();
    index_overrun(1);
    index_reset();
  endtask
`endif
