// ============================================================================
// test_status_align.svh : status address off the 8-byte grid
// ============================================================================

  // Writes of context k taken at the port since entry first of the log
  static function automatic int align_writes(input int k, input int first, output logic [63:0] addr);
    int count = 0;
    xfer_t x;
    for (int i = first; i < aw_log.size(); i++) begin
      x = classify(aw_log[i], 1'b1);
      if (x.ctx == k) begin
        if (count == 0) addr = aw_log[i];
        count++;
      end
    end
    return count;
  endfunction

  static function automatic int align_reads(input logic [63:0] lo, input logic [63:0] hi, input int first);
    int count = 0;
    for (int i = first; i < ar_log.size(); i++) begin
      if (ar_log[i] >= lo && ar_log[i] < hi) count++;
    end
    return count;
  endfunction

  // Ring k halted on the descriptor of j, with nothing written and nothing
  // but that descriptor read since the log positions given
  static task automatic align_expect_halt(input job_t j, input int first_aw, input int first_ar,
                                   input int unsigned desc_reads);
    int unsigned k = j.ctx;
    longint unsigned start = cycle;
    logic [31:0] value;
    logic [31:0] cons;
    logic [63:0] addr;
    int writes;
    status_word_t sw;

    // Halt, or the old rule's status word, whichever shows first
    do begin
      reg_read(ctx_reg(k, CTX_STATUS), value);
      reg_read(ctx_reg(k, CTX_CONS), cons);
    end while (!value[1] && cons[15:0] == j.idx && cycle - start < 3000);
    repeat (200) @(posedge clk);

    writes = align_writes(k, first_aw, addr);
    if (writes != 0) begin
      u_mem.read_word({addr[63:3], 3'd0}, sw);
      fail($sformatf(
           "context %0d index %0d %s, status address %h: %0d writes, first at %h (word there %h)",
           k, j.idx, j.desc.mode.name(), j.desc.status_addr, writes, addr, sw));
    end
    reg_read(ctx_reg(k, CTX_CONS), cons);
    if (cons[15:0] != j.idx) begin
      fail($sformatf("context %0d CONS %0d, expected %0d", k, cons[15:0], j.idx));
    end
    expect_halted(k, ST_BAD_DESC, j.idx);
    reg_expect(REG_IRQ_STATUS, 32'(1 << (2 + k)), 32'(1 << (2 + k) | 1 << k));
    if (irq_error !== 1'b1) fail("irq_error_o low with the error event enabled");
    if (align_reads(ring_addr(k, j.idx), ring_addr(k, j.idx) + 64, first_ar) != desc_reads) begin
      fail($sformatf("context %0d read the descriptor %0d times, expected %0d", k,
                     align_reads(ring_addr(k, j.idx), ring_addr(k, j.idx) + 64, first_ar),
                     desc_reads));
    end
    if (align_reads(OpndArea + ContextStride * k, OpndArea + ContextStride * (k + 1), first_ar) !=
        0) begin
      fail($sformatf("context %0d read operands of a descriptor it rejected", k));
    end
    if (align_reads(ring_addr(k, j.idx + 16'd1), ring_addr(k, j.idx + 16'd1) + 64, first_ar) != 0)
      fail($sformatf("context %0d fetched past the halted descriptor", k));
  endtask

  static task automatic align_case(input int k, input mode_e mode, input int offset);
    job_t j, next, other;
    curve_e curve = curve_e'($urandom_range(0, 1));
    int first_aw, first_ar;
    desc_raw_t raw;

    // A long job on the other context
    other = job_point(1 - k, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe());
    submit(other);
    repeat ($urandom_range(200, 2000)) @(posedge clk);
    reg_write(REG_IRQ_STATUS, 32'h1f);

    unique case (mode)
      MODE_REDUCE: j = job_reduce(k, curve, rand_wide());
      MODE_VARMUL: j = job_point(k, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe());
      MODE_BUILD: j = job_build(k, curve, 5, compress(rand_point(curve)));
      default: j = job_point(k, MODE_VALIDATE, curve, compress(rand_point(curve)));
    endcase
    j.fixed_addr = 1'b1;
    j.desc.opnd_addr = default_opnd_addr(k, prod[k]);
    j.desc.result_addr = default_result_addr(k, prod[k]);
    j.desc.status_addr = default_status_addr(k, prod[k]) + 64'(offset);
    next = job_reduce(k, curve, rand_wide());
    first_aw = aw_log.size();
    first_ar = ar_log.size();
    stage(j);
    stage(next);
    ring_doorbell(k);
    align_expect_halt(j, first_aw, first_ar, 1);

    // Restart fetches the same descriptor and halts again
    reg_write(REG_IRQ_STATUS, 32'h1f);
    ring_restart(k);
    align_expect_halt(j, first_aw, first_ar, 2);

    // The host mends the status address
    j.desc.status_addr = default_status_addr(k, j.idx);
    u_mem.write_word(j.desc.status_addr, '0);
    raw = encode_desc(j.desc);
    for (int b = 0; b < DESC_BEATS; b++)
      u_mem.write_word(ring_addr(k, j.idx) + 64'(8 * b), raw[64*b+:64]);
    reg_write(REG_IRQ_STATUS, 32'h1f);
    ring_restart(k);
    wait_status(j);
    check_job(j);
    if (j.sw.code != ST_OK) fail($sformatf("mended %s ended %s", mode.name(), j.sw.code.name()));
    wait_status(next);
    check_job(next);
    wait_status(other);
    check_job(other);
  endtask

  static task automatic test_status_align();
    reg_write(REG_IRQ_ENABLE, 32'h0c);
    align_case(0, MODE_REDUCE, 4);
    align_case(1, MODE_VALIDATE, 1);
    align_case(1, MODE_VARMUL, 2);
    align_case(0, MODE_BUILD, 7);
    align_case(0, MODE_VALIDATE, 6);
    align_case(1, MODE_REDUCE, 3);
    reg_write(REG_IRQ_ENABLE, 32'h00);
  endtask
