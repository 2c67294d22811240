// ============================================================================
// test_ped_errors.svh : refusals, errors, aborts and reset in PEDHASH
// ============================================================================

  // --------------------------------------------------------------------------
  // Shared steps
  // --------------------------------------------------------------------------
  typedef int unsigned ped_word_counts_t[OPND_BYTES/8];

  // Generators of the error tests: Jubjub in slot 0, Ed25519 in slot 4
  localparam int PedJubjubSlot = 0;
  localparam int PedEdSlot = 4;
  localparam int PedEmptySlot = 2;

  // Key slots: r of the key tests, the destination of the HASH that
  // reserves one, and a slot never written
  localparam int PedKeyR = 1;
  localparam int PedKeyDest = 5;
  localparam int PedKeyNever = 7;

  static function automatic logic [7:0][2:0] ped_same_slot(input int slot);
    return slot_list(slot, slot, slot, slot, slot, slot, slot, slot);
  endfunction

  // A job of context k on curve with random operands, every base in the
  // curve's slot of these tests
  static function automatic job_t ped_error_job(input int k, input curve_e curve,
                                                input int unsigned bit_len, input logic commit,
                                                input logic u_out = 1'b0);
    job_t j = job_ped(k, curve, bit_len, commit, u_out,
                      ped_same_slot((curve == CURVE_JUBJUB) ? PedJubjubSlot : PedEdSlot));
    ped_fill(j);
    return j;
  endfunction

  // Descriptor byte index set to value on top of the encoding of the fields.
  // The address bytes are set by stage and are not changed this way.
  static function automatic void ped_set_byte(inout job_t j, input int index,
                                              input logic [7:0] value);
    desc_raw_t raw = ped_encode_desc(j.desc);
    j.raw_xor[8*index+:8] = raw[8*index+:8] ^ value;
  endfunction

  static task automatic ped_word_counts(input logic [63:0] addr, output ped_word_counts_t counts);
    for (int w = 0; w < OPND_BYTES / 8; w++) u_mem.get_read_count(addr + 64'(8 * w), counts[w]);
  endtask

  static function automatic logic [63:0] ped_opnd_base(input job_t j);
    logic [63:0] addr = j.fixed_addr ? j.desc.opnd_addr : default_opnd_addr(j.ctx, prod[j.ctx]);
    return {addr[63:3], 3'd0};
  endfunction

  // A job that must end at its start with code: no operand word read, no
  // write but its status word, a count of zero and the ring running. SLOT
  // and KEY come from the model, which must agree with code.
  static task automatic ped_expect_early(inout job_t j, input status_e code, input string what);
    logic [63:0] base = ped_opnd_base(j);
    ped_word_counts_t words_before;
    ped_word_counts_t words_after;
    int first_ar = ar_log.size();
    int first_aw = aw_log.size();
    logic [63:0] addr;
    logic [31:0] value;

    ped_word_counts(base, words_before);
    if (code == ST_BAD_DESC) begin
      j.custom_expect = 1'b1;
      j.exp = '{code: ST_BAD_DESC, has_result: 1'b0, result: '0};
    end
    submit(j);
    wait_status(j);
    check_job(j);
    if (j.exp.code != code) begin
      fail($sformatf("%s: the model expects %s, the test %s", what, j.exp.code.name(),
                     code.name()));
    end
    ped_word_counts(base, words_after);
    for (int w = 0; w < OPND_BYTES / 8; w++) begin
      if (words_after[w] != words_before[w]) fail($sformatf("%s: operand word %0d read", what, w));
    end
    if (align_reads(base, base + 64'(OPND_BYTES), first_ar) != 0) begin
      fail($sformatf("%s: operand read requested", what));
    end
    if (align_writes(j.ctx, first_aw, addr) != 1 || addr != j.desc.status_addr) begin
      fail($sformatf("%s: %0d writes, the first at %h", what, align_writes(j.ctx, first_aw, addr),
                     addr));
    end
    if (j.sw.cycles != 0) fail($sformatf("%s: status reports %0d cycles", what, j.sw.cycles));
    reg_read(ctx_reg(j.ctx, CTX_STATUS), value);
    if (value[1]) fail($sformatf("%s: ring halted", what));
  endtask

  static task automatic ped_refused(inout job_t j, input string what);
    ped_expect_early(j, ST_BAD_DESC, what);
  endtask

  // Submits j once every entropy word of it is in, so that a later job can
  // hold the source without holding j
  static task automatic ped_start_other(inout job_t j);
    int unsigned first = u_entropy.taken.size();
    longint unsigned start = cycle;
    submit(j);
    while (u_entropy.taken.size() - first < job_entropy_words(j)) begin
      @(posedge clk);
      if (cycle - start > 50_000) fail($sformatf("%s took no entropy", cycle_key(j)));
    end
  endtask

  // Reads of slot rows by context k in the table-RAM log before a cycle,
  // and the cycle of the last one
  static function automatic int unsigned ped_slot_reads(input int k, input longint unsigned limit);
    int unsigned count = 0;
    for (int i = 0; i < ram_log[k].size(); i++) begin
      if (!ram_log[k][i].write && ram_log[k][i].row < NumSlots * SLOT_ROWS &&
          ram_log[k][i].cycle < limit) begin
        count++;
      end
    end
    return count;
  endfunction

  static function automatic longint unsigned ped_last_slot_read(input int k);
    longint unsigned at = 0;
    for (int i = 0; i < ram_log[k].size(); i++) begin
      if (!ram_log[k][i].write && ram_log[k][i].row < NumSlots * SLOT_ROWS) at = ram_log[k][i].cycle;
    end
    return at;
  endfunction

  // Reset asserted between edges for one to four edges
  static task automatic ped_reset_pulse();
    #($urandom_range(1, 11));
    rst_n = 1'b0;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    #($urandom_range(1, 11));
    rst_n = 1'b1;
    model_reset();
    u_mem.set_holds(0, 0, 0, 0, 0);
  endtask

  // --------------------------------------------------------------------------
  // Refused descriptors
  // --------------------------------------------------------------------------
  // Every refusal of the descriptor checks, alternating contexts
  static task automatic ped_refusals();
    job_t j;
    int k = 0;
    int first_aw;
    int first_ar;

    // Lengths and base counts
    j = ped_error_job(k, CURVE_JUBJUB, 1, 1'b0);
    j.desc.msg_len = 16'd0;
    ped_refused(j, "N = 0");
    j = ped_error_job(1 - k, CURVE_JUBJUB, 1512, 1'b0);
    j.desc.msg_len = 16'd1513;
    ped_refused(j, "N = 1,513 with n = 8");
    j = ped_error_job(k, CURVE_ED25519, 1512, 1'b0);
    j.desc.msg_len = 16'd1600;
    ped_refused(j, "N = 1,600 with n = 8");
    j = ped_error_job(1 - k, CURVE_JUBJUB, 1512, 1'b0);
    j.desc.msg_len = 16'd2047;
    ped_refused(j, "N = 2,047 with n = 8");
    j = ped_error_job(k, CURVE_JUBJUB, 1323, 1'b1);
    j.desc.msg_len = 16'd2047;
    ped_refused(j, "N = 2,047 with a commitment and n = 8");
    j = ped_error_job(1 - k, CURVE_JUBJUB, 1, 1'b0);
    j.desc.msg_len = 16'd2049;
    ped_refused(j, "N = 2,049 with n = 1");
    j = ped_error_job(k, CURVE_ED25519, 1512, 1'b0);
    j.desc.msg_len = 16'hffff;
    ped_refused(j, "N = 65,535 with n = 8");
    j = ped_error_job(1 - k, CURVE_JUBJUB, 400, 1'b1);
    j.desc.num_bases = 5;
    ped_refused(j, "n one above S + c");
    j = ped_error_job(k, CURVE_JUBJUB, 400, 1'b1);
    j.desc.num_bases = 3;
    ped_refused(j, "n one below S + c");
    j = ped_error_job(1 - k, CURVE_ED25519, 189, 1'b0);
    j.desc.num_bases = 2;
    ped_refused(j, "N = 189 with n = 2");
    j = ped_error_job(k, CURVE_JUBJUB, 190, 1'b0);
    j.desc.num_bases = 1;
    ped_refused(j, "N = 190 with n = 1");
    j = ped_error_job(1 - k, CURVE_JUBJUB, 100, 1'b0);
    j.desc.num_bases = 0;
    ped_refused(j, "n = 0");
    j = ped_error_job(k, CURVE_JUBJUB, 1512, 1'b1);
    ped_refused(j, "N = 1,512 with a commitment, n = 9");
    j = ped_error_job(1 - k, CURVE_ED25519, 100, 1'b0);
    ped_set_byte(j, 2, 8'd200);
    ped_refused(j, "n = 200");

    // Key selects, flags and the output kind
    j = ped_error_job(k, CURVE_JUBJUB, 300, 1'b0);
    ped_key_r(j, PedKeyR);
    ped_refused(j, "key select 0 without a commitment");
    j = ped_error_job(1 - k, CURVE_JUBJUB, 300, 1'b1);
    j.desc.key_sel[1] = '{en: 1'b1, slot: 3'(PedKeyR), scalar: 3'd0};
    ped_refused(j, "key select 1 enabled");
    j = ped_error_job(k, CURVE_ED25519, 300, 1'b1);
    ped_key_r(j, PedKeyR);
    j.desc.key_sel[1] = '{en: 1'b1, slot: 3'(PedKeyR + 1), scalar: 3'd1};
    ped_refused(j, "both key selects enabled");
    j = ped_error_job(1 - k, CURVE_JUBJUB, 300, 1'b1);
    ped_set_byte(j, 22, 8'd2);
    ped_refused(j, "commit byte 2");
    j = ped_error_job(k, CURVE_JUBJUB, 300, 1'b0);
    ped_set_byte(j, 22, 8'hff);
    ped_refused(j, "commit byte 0xff");
    j = ped_error_job(1 - k, CURVE_JUBJUB, 300, 1'b0);
    ped_set_byte(j, 23, 8'd2);
    ped_refused(j, "output byte 2");
    j = ped_error_job(k, CURVE_ED25519, 300, 1'b1, 1'b1);
    ped_set_byte(j, 23, 8'h81);
    ped_refused(j, "output byte 0x81");

    // Zero fields
    j = ped_error_job(1 - k, CURVE_JUBJUB, 300, 1'b0);
    ped_set_byte(j, 3, 8'd1);
    ped_refused(j, "build byte 1");
    j = ped_error_job(k, CURVE_JUBJUB, 300, 1'b0);
    ped_set_byte(j, 6, 8'd1);
    ped_refused(j, "byte 6 set");
    j = ped_error_job(1 - k, CURVE_JUBJUB, 300, 1'b0);
    ped_set_byte(j, 7, 8'h80);
    ped_refused(j, "byte 7 set");
    j = ped_error_job(k, CURVE_JUBJUB, 300, 1'b1);
    ped_key_r(j, PedKeyR);
    ped_set_byte(j, 16, 8'h88 | 8'(PedKeyR));
    ped_refused(j, "key select 0 bit 3 set");
    j = ped_error_job(1 - k, CURVE_JUBJUB, 300, 1'b1);
    ped_key_r(j, PedKeyR);
    ped_set_byte(j, 17, 8'd1);
    ped_refused(j, "key select 0 naming scalar 1");
    j = ped_error_job(k, CURVE_ED25519, 300, 1'b1);
    ped_set_byte(j, 17, 8'd2);
    ped_refused(j, "byte 17 set without a key select");
    j = ped_error_job(1 - k, CURVE_JUBJUB, 300, 1'b1);
    ped_set_byte(j, 18, 8'd3);
    ped_refused(j, "key select 1 slot bits without enable");
    j = ped_error_job(k, CURVE_JUBJUB, 300, 1'b1);
    ped_set_byte(j, 19, 8'd1);
    ped_refused(j, "byte 19 set");
    j = ped_error_job(1 - k, CURVE_JUBJUB, 300, 1'b0);
    ped_set_byte(j, 48, 8'd1);
    ped_refused(j, "byte 48 set");
    j = ped_error_job(k, CURVE_ED25519, 300, 1'b0);
    ped_set_byte(j, 63, 8'h80);
    ped_refused(j, "byte 63 set");

    // Slot of a used base at or above the slot count
    j = ped_error_job(1 - k, CURVE_JUBJUB, 400, 1'b1);
    ped_set_byte(j, 8 + 3, 8'(NumSlots));
    ped_refused(j, "slot of base S at the slot count");
    j = ped_error_job(k, CURVE_JUBJUB, 400, 1'b0);
    ped_set_byte(j, 8, 8'h80 | 8'(PedJubjubSlot));
    ped_refused(j, "slot of base 0 with bit 7 set");

    // Addresses
    j = ped_error_job(1 - k, CURVE_JUBJUB, 300, 1'b1);
    j.fixed_addr = 1'b1;
    j.desc.opnd_addr = default_opnd_addr(j.ctx, prod[j.ctx]) + 64'd4;
    j.desc.result_addr = default_result_addr(j.ctx, prod[j.ctx]);
    j.desc.status_addr = default_status_addr(j.ctx, prod[j.ctx]);
    ped_refused(j, "operand address 4 bytes off");
    for (int off = 8; off <= 16; off += 8) begin
      j = ped_error_job(k, CURVE_JUBJUB, 300, 1'b0);
      j.fixed_addr = 1'b1;
      j.desc.opnd_addr = default_opnd_addr(j.ctx, prod[j.ctx]);
      j.desc.result_addr = default_result_addr(j.ctx, prod[j.ctx]) + 64'(off);
      j.desc.status_addr = default_status_addr(j.ctx, prod[j.ctx]);
      ped_refused(j, $sformatf("result address %0d bytes off", off));
    end

    // Mode and curve
    j = ped_error_job(1 - k, CURVE_JUBJUB, 300, 1'b0);
    ped_set_byte(j, 0, 8'd9);
    ped_refused(j, "mode 9");
    j = ped_error_job(k, CURVE_JUBJUB, 300, 1'b1, 1'b1);
    ped_set_byte(j, 0, 8'h88);
    ped_refused(j, "mode 0x88");
    j = ped_error_job(1 - k, CURVE_JUBJUB, 300, 1'b0);
    ped_set_byte(j, 1, 8'd3);
    ped_refused(j, "curve 3");

    // A status address off the grid halts the ring, and the host skips the
    // entry
    reg_write(REG_IRQ_ENABLE, 32'h0c);
    j = ped_error_job(k, CURVE_JUBJUB, 300, 1'b1);
    j.fixed_addr = 1'b1;
    j.desc.opnd_addr = default_opnd_addr(j.ctx, prod[j.ctx]);
    j.desc.result_addr = default_result_addr(j.ctx, prod[j.ctx]);
    j.desc.status_addr = default_status_addr(j.ctx, prod[j.ctx]) + 64'd4;
    first_aw = aw_log.size();
    first_ar = ar_log.size();
    reg_write(REG_IRQ_STATUS, 32'h1f);
    submit(j);
    align_expect_halt(j, first_aw, first_ar, 1);
    ring_stop(k);
    reg_write(ctx_reg(k, CTX_CONS), 32'(j.idx + 16'd1));
    reg_write(REG_IRQ_STATUS, 32'h1f);
    reg_write(ctx_reg(k, CTX_CTRL), 32'd1);
    reg_write(REG_IRQ_ENABLE, 32'h00);
    j = ped_error_job(k, CURVE_JUBJUB, 300, 1'b1);
    run_job(j);
    if (j.sw.code != ST_OK) fail($sformatf("job after the skipped entry ended with %s",
                                           j.sw.code.name()));
  endtask

  // --------------------------------------------------------------------------
  // Aborts
  // --------------------------------------------------------------------------
  // Shape of the aborted jobs: Jubjub, one segment and r from memory
  localparam int unsigned PedAbortLen = 150;

  static function automatic job_t ped_abort_job(input int k);
    return ped_error_job(k, CURVE_JUBJUB, PedAbortLen, 1'b1);
  endfunction

  // A job of context 1 - k on Ed25519 that runs over the abort
  static function automatic job_t ped_long_other(input int k);
    return ped_error_job(1 - k, CURVE_ED25519, 1000, 1'b0, 1'b1);
  endfunction

  static task automatic ped_aborts();
    job_t j, other;
    longint unsigned last_word;
    longint unsigned first_lookup, last_lookup, compute;
    longint unsigned offset;
    longint unsigned last_accept;
    int unsigned lookups;
    int unsigned seen;
    int first_ar;

    u_mem.set_stalls(0, 0, 0, 0, 0);

    // Phases after the last entropy word, from a run with the table-RAM log:
    // the segment scalars and their blinding up to the first lookup, the
    // comb up to the last one, then the final inversion and the release
    // checks up to the end of the count
    j = ped_abort_job(0);
    ram_log_start();
    start_held(j, 200, last_word);
    wait_status(j);
    check_job(j);
    ram_log_on = 1'b0;
    first_lookup = first_slot_access(0, last_word);
    last_lookup = ped_last_slot_read(0);
    lookups = ped_slot_reads(0, cycle);
    compute = j.sw.cycles;
    if (first_lookup == 0 || lookups == 0) fail("PEDHASH made no lookup");
    measured("pedhash_abort_ref_entropy_to_lookup", longint'(first_lookup - last_word));
    measured("pedhash_abort_ref_comb", longint'(last_lookup - first_lookup));
    measured("pedhash_abort_ref_tail", longint'(last_word + compute - last_lookup));
    first_lookup -= last_word;
    last_lookup -= last_word;
    if (last_lookup + 200 > compute) fail("PEDHASH tail after the last lookup too short");

    // Operand read of context 1, its read data held
    first_ar = ar_log.size();
    last_accept = desc_accept[1];
    u_mem.set_holds(0, 0, 0, 1, 0);
    j = ped_error_job(1, CURVE_JUBJUB, 700, 1'b1);
    submit(j);
    abort_wait_read(ring_addr(1, j.idx), ring_addr(1, j.idx) + 64, first_ar, "descriptor");
    u_mem.set_holds(0, 0, 0, 0, 0);
    while (desc_accept[1] <= last_accept) @(posedge clk);
    u_mem.set_holds(0, 0, 0, 1, 0);
    abort_wait_read(j.desc.opnd_addr, j.desc.opnd_addr + 64'(OPND_BYTES), first_ar, "operand");
    abort_and_release(1, "pedhash_opnd_read");
    j.custom_expect = 1'b1;
    j.exp = '{code: ST_ABORTED, has_result: 1'b0, result: '0};
    wait_status(j);
    check_job(j);
    expect_halted(1, 8'h00, '0);
    ring_restart(1);

    // Segment scalars of context 0, a quarter into the window before the
    // first lookup
    j = ped_abort_job(0);
    ram_log_start();
    start_held(j, 200, last_word);
    while (cycle < last_word + first_lookup / 4) @(posedge clk);
    abort_checked(j, "pedhash_segment_scalars");
    ram_log_on = 1'b0;
    seen = ped_slot_reads(0, abort_cycle[0]);
    if (seen != 0) fail($sformatf("abort in the segment scalars came after %0d lookups", seen));

    // Comb of context 1 while context 0 runs
    other = ped_long_other(1);
    ped_start_other(other);
    j = ped_abort_job(1);
    ram_log_start();
    start_held(j, 200, last_word);
    while (cycle < last_word + (first_lookup + last_lookup) / 2) @(posedge clk);
    abort_checked(j, "pedhash_comb");
    ram_log_on = 1'b0;
    seen = ped_slot_reads(1, abort_cycle[1]);
    if (seen == 0 || seen >= lookups) begin
      fail($sformatf("abort in the comb came after %0d of %0d lookups", seen, lookups));
    end
    wait_status(other);
    check_job(other);

    // Final inversion of context 0 while context 1 runs
    other = ped_long_other(0);
    ped_start_other(other);
    j = ped_abort_job(0);
    ram_log_start();
    start_held(j, 200, last_word);
    offset = last_lookup + (compute - last_lookup) / 2;
    while (cycle < last_word + offset) @(posedge clk);
    abort_checked(j, "pedhash_final_inversion");
    ram_log_on = 1'b0;
    seen = ped_slot_reads(0, abort_cycle[0]);
    if (seen != lookups) begin
      fail($sformatf("abort in the inversion came after %0d of %0d lookups", seen, lookups));
    end
    wait_status(other);
    check_job(other);

    // Both contexts run the shape again with the same count
    clear_queues();
    queue_jobs[0].push_back(ped_abort_job(0));
    queue_jobs[1].push_back(ped_abort_job(1));
    run_queued();
    ped_expect_ok("jobs after the aborts");
    clear_queues();
    u_mem.set_stalls(0, 0, 0, 0, 0);
  endtask

  // --------------------------------------------------------------------------
  // Bus errors
  // --------------------------------------------------------------------------
  // SLVERR on the first beat of r, DECERR on the first message beat and
  // SLVERR on the last message beat with r from a key slot, in context k on
  // Ed25519: BUS_ERR, no result, the ring running
  static task automatic ped_bus_errors(input int k);
    job_t j;
    logic [31:0] value;
    logic [63:0] addr;
    int unsigned beat;
    string what;
    for (int c = 0; c < 3; c++) begin
      j = ped_error_job(k, CURVE_ED25519, 700, 1'b1, 1'(c));
      if (c == 2) ped_key_r(j, PedKeyR);
      beat = (c == 0) ? 0 : (c == 1) ? PED_MSG_BEAT : PED_MSG_BEAT + ped_msg_beats(700) - 1;
      what = $sformatf("%s on operand beat %0d of context %0d", pick_text(c == 1, "DECERR",
                       "SLVERR"), beat, k);
      addr = default_opnd_addr(k, prod[k]) + 64'(8 * beat);
      u_mem.add_error(1'b0, addr, addr + 64'd7, (c == 1) ? AXI_RESP_DECERR : AXI_RESP_SLVERR,
                      1'b0);
      j.custom_expect = 1'b1;
      j.exp = '{code: ST_BUS_ERR, has_result: 1'b0, result: '0};
      run_job(j);
      reg_read(ctx_reg(k, CTX_STATUS), value);
      if (value[1]) fail($sformatf("%s: ring halted", what));
    end
    u_mem.clear_errors();
  endtask

  // --------------------------------------------------------------------------
  // ped_errors
  // --------------------------------------------------------------------------
  static task automatic test_ped_errors();
    job_t j, hash, build, other, cut[2], first_jobs[2];
    curve_e curves[$];
    int slot_numbers[$];
    ped_word_counts_t words_before;
    ped_word_counts_t words_after;
    logic [63:0] base;
    logic [31:0] value;
    longint unsigned last_accept;
    int first_ar, first_aw;
    int ar_taken, aw_taken;
    int t, coord, bit_index;

    // Generators of both curves, built at once
    key_write(PedKeyR, rand_wide());
    key_write(PedKeyDest, rand_wide());
    curves = '{CURVE_JUBJUB, CURVE_ED25519};
    slot_numbers = '{PedJubjubSlot, PedEdSlot};
    build_slots(curves, slot_numbers);

    ped_refusals();

    // Slots that are EMPTY or of the other curve
    j = job_ped(0, CURVE_JUBJUB, 300, 1'b0, 1'b0, slot_list(PedJubjubSlot, PedEmptySlot));
    ped_fill(j);
    ped_expect_early(j, ST_SLOT, "EMPTY slot at base 1");
    j = job_ped(1, CURVE_JUBJUB, 100, 1'b1, 1'b1, slot_list(PedJubjubSlot, PedEdSlot));
    ped_fill(j);
    ped_expect_early(j, ST_SLOT, "R in an Ed25519 slot");
    j = job_ped(0, CURVE_ED25519, 200, 1'b0, 1'b0, slot_list(PedEdSlot, PedJubjubSlot));
    ped_fill(j);
    ped_expect_early(j, ST_SLOT, "Ed25519 job on a Jubjub slot");

    // Key slots: one never written, before an EMPTY slot as well
    j = ped_error_job(1, CURVE_JUBJUB, 582, 1'b1, 1'b1);
    ped_key_r(j, PedKeyNever);
    ped_expect_early(j, ST_KEY, "invalid key slot");
    j = job_ped(0, CURVE_JUBJUB, 100, 1'b1, 1'b0, slot_list(PedEmptySlot, PedEmptySlot));
    ped_fill(j);
    ped_key_r(j, PedKeyNever);
    ped_expect_early(j, ST_KEY, "invalid key slot and EMPTY slots");

    // A key slot reserved by a running HASH of the other context, then the
    // digest as r once the HASH is done, with bytes 0 to 31 never read
    hash = job_hash(1, CURVE_JUBJUB, 16384, rand_person());
    hash_set_dest(hash, PedKeyDest);
    hash_start(hash, 200);
    j = ped_error_job(0, CURVE_JUBJUB, 582, 1'b1, 1'b1);
    ped_key_r(j, PedKeyDest);
    ped_expect_early(j, ST_KEY, "key slot reserved by a HASH");
    reg_read(ctx_reg(1, CTX_STATUS), value);
    if (!value[0]) fail("the HASH ended before the PEDHASH that met its reservation");
    finish_hash(hash);
    if (hash.sw.code != ST_OK) fail($sformatf("HASH to a key slot ended with %s", hash.sw.code.name()));
    j = ped_error_job(0, CURVE_JUBJUB, 582, 1'b1, 1'b1);
    ped_key_r(j, PedKeyDest);
    base = ped_opnd_base(j);
    ped_word_counts(base, words_before);
    run_job(j);
    if (j.sw.code != ST_OK) fail($sformatf("PEDHASH on the digest ended with %s", j.sw.code.name()));
    ped_word_counts(base, words_after);
    for (int w = 0; w < OPND_BYTES / 8; w++) begin
      if (words_after[w] - words_before[w] != ((w >= PED_MSG_BEAT && w < PED_MSG_BEAT + ped_msg_beats(582)) ? 1 : 0)) begin
        fail($sformatf("r from a key slot: operand word %0d read %0d times", w,
                       words_after[w] - words_before[w]));
      end
    end

    ped_aborts();

    // A parity bit in every entry of a table of the Jubjub slot, read by
    // context 1 while context 0 runs on the Ed25519 slot
    reg_write(REG_IRQ_STATUS, 32'h1f);
    other = ped_long_other(1);
    ped_start_other(other);
    t = $urandom_range(0, 3);
    coord = $urandom_range(0, 2);
    bit_index = 256 + $urandom_range(0, 3);
    flip_table_column(PedJubjubSlot, t, coord, bit_index);
    j = ped_error_job(1, CURVE_JUBJUB, 400, 1'b1, 1'b1);
    j.custom_expect = 1'b1;
    j.exp = '{code: ST_FAULT, has_result: 1'b0, result: '0};
    run_job(j);
    check_fault_outcome(1, FAULT_CTX1, PedJubjubSlot, PedEdSlot);
    flip_table_column(PedJubjubSlot, t, coord, bit_index);
    wait_status(other);
    check_job(other);
    check_slot_after_fault(j);

    // The slot rebuilt by context 1: a job of context 0 naming it ends with
    // SLOT, and context 0 meets bus errors meanwhile
    key_write(PedKeyR, rand_wide());
    last_accept = desc_accept[1];
    build = job_build(1, CURVE_JUBJUB, PedJubjubSlot, compress(rand_point(CURVE_JUBJUB)));
    submit(build);
    wait_accept(1, last_accept);
    repeat (500) @(posedge clk);
    busy_expect_slot(PedJubjubSlot, SLOT_BUILDING, 1);
    j = ped_error_job(0, CURVE_JUBJUB, 300, 1'b0);
    ped_expect_early(j, ST_SLOT, "slot being rebuilt by context 1");
    busy_expect_slot(PedJubjubSlot, SLOT_BUILDING, 1);
    ped_bus_errors(0);
    wait_status(build);
    check_job(build);
    check_slot_state(PedJubjubSlot, SLOT_READY);
    ped_bus_errors(1);

    // Reset while context 0 computes and context 1 reads its operands, then
    // an ID read and a doorbell in the first cycle after it
    key_write(PedKeyR, rand_wide());
    cut[0] = ped_error_job(0, CURVE_JUBJUB, 800, 1'b1);
    last_accept = desc_accept[0];
    submit(cut[0]);
    wait_accept(0, last_accept);
    repeat ($urandom_range(2000, 6000)) @(posedge clk);
    first_ar = ar_log.size();
    u_mem.set_holds(0, 0, 0, 1, 0);
    cut[1] = ped_error_job(1, CURVE_ED25519, 1000, 1'b0, 1'b1);
    last_accept = desc_accept[1];
    submit(cut[1]);
    abort_wait_read(ring_addr(1, cut[1].idx), ring_addr(1, cut[1].idx) + 64, first_ar, "descriptor");
    u_mem.set_holds(0, 0, 0, 0, 0);
    while (desc_accept[1] <= last_accept) @(posedge clk);
    u_mem.set_holds(0, 0, 0, 1, 0);
    abort_wait_read(cut[1].desc.opnd_addr, cut[1].desc.opnd_addr + 64'(OPND_BYTES), first_ar,
                    "operand");
    ped_reset_pulse();
    rp_wait_first_cycle();
    rp_paired_access(0, 32'd0, ar_taken, aw_taken);
    $display("INFO after the first reset: ID read taken at edge %0d, PROD write at edge %0d",
             ar_taken, aw_taken);
    reg_expect(REG_KEY_VALID, 32'd0);
    reg_expect(REG_ALARM, 32'd0);
    reg_expect(REG_SLOT_STATE, 32'd0);
    for (int k = 0; k < 2; k++) reg_expect(ctx_reg(k, CTX_STATUS), 32'd0);
    repeat (300) @(posedge clk);
    for (int k = 0; k < 2; k++) begin
      read_status(cut[k], cut[k].sw);
      if (cut[k].sw.code != ST_NONE) begin
        fail($sformatf("context %0d wrote status %s for a job cut by reset", k,
                       cut[k].sw.code.name()));
      end
    end
    ring_setup(0);
    ring_setup(1);
    for (int k = 0; k < 2; k++) begin
      j = ped_error_job(k, CURVE_JUBJUB, 300, 1'b0);
      ped_expect_early(j, ST_SLOT, $sformatf("slot after reset, context %0d", k));
      j = ped_error_job(k, curve_e'(k), 300, 1'b1);
      ped_key_r(j, PedKeyR);
      ped_expect_early(j, ST_KEY, $sformatf("key slot after reset, context %0d", k));
    end

    // Reset while context 1 computes, with context 0 idle; the doorbell of
    // the first cycle rings jobs placed before it
    curves = '{CURVE_JUBJUB};
    slot_numbers = '{PedJubjubSlot};
    build_slots(curves, slot_numbers);
    cut[1] = ped_error_job(1, CURVE_JUBJUB, 1200, 1'b0, 1'b1);
    last_accept = desc_accept[1];
    submit(cut[1]);
    wait_accept(1, last_accept);
    repeat ($urandom_range(2000, 12000)) @(posedge clk);
    ped_reset_pulse();
    first_ar = ar_log.size();
    first_aw = aw_log.size();
    first_jobs[0] = ped_error_job(1, CURVE_JUBJUB, 300, 1'b1);
    first_jobs[1] = job_reduce(1, CURVE_ED25519, rand_wide());
    stage(first_jobs[0]);
    stage(first_jobs[1]);
    rp_wait_first_cycle();
    rp_paired_access(1, 32'(prod[1]), ar_taken, aw_taken);
    $display("INFO after the second reset: ID read taken at edge %0d, PROD write at edge %0d",
             ar_taken, aw_taken);
    reg_expect(ctx_reg(1, CTX_PROD), 32'(prod[1]));
    reg_expect(ctx_reg(1, CTX_CONS), 32'd0);
    reg_expect(REG_SLOT_STATE, 32'd0);
    if (ar_log.size() != first_ar || aw_log.size() != first_aw) begin
      fail("AXI4 transfer after reset before any ring was started");
    end
    read_status(cut[1], cut[1].sw);
    if (cut[1].sw.code != ST_NONE) fail("status written for a job cut by reset");
    rp_ring_config(1);
    ring_setup(0);
    for (int i = 0; i < 2; i++) begin
      wait_status(first_jobs[i]);
      check_job(first_jobs[i]);
    end
    if (first_jobs[0].sw.code != ST_SLOT) fail("slot kept across reset");
    j = ped_error_job(0, CURVE_JUBJUB, 300, 1'b0);
    ped_expect_early(j, ST_SLOT, "slot after the second reset");
    expect_alarm(1'b0);
  endtask
