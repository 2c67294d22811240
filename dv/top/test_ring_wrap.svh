// ============================================================================
// test_ring_wrap.svh : both rings across the 16-bit index wrap
// ============================================================================

  // --------------------------------------------------------------------------
  // Ring geometry of each pass
  // --------------------------------------------------------------------------
  // Pass 0 runs real jobs across the wrap, pass 1 cheap jobs on the largest
  // ring, placed above 4 GiB, and on a ring of one entry
  localparam int unsigned WrapPasses = 2;
  localparam int unsigned WrapLog2[WrapPasses][2] = '{'{4, 3}, '{12, 0}};
  localparam logic [15:0] WrapStart[WrapPasses][2] = '{'{16'hfff3, 16'hfff6},
                                                      '{16'hfff9, 16'hfffc}};
  localparam int unsigned WrapAfter[WrapPasses] = '{8, 10};
  localparam logic [63:0] WrapFarRing = 64'h0000_0001_0000_0000;
  localparam int unsigned WrapRealJobs = 12;

`ifdef TB_TOP_MODULE_ITEMS
  // Ring of each context in the current pass
  logic [63:0] wrap_ring_base[2];
  int unsigned wrap_ring_log2[2];

  // Descriptor reads of each context, by address, not yet matched to a job
  logic [63:0] wrap_desc_addrs[2][$];

  // Transfers of each context seen at the port, counted in beats
  longint unsigned wrap_opnd_beats  [2];
  longint unsigned wrap_result_beats[2];

  // Expected totals, from the model's verdict of each job
  longint unsigned wrap_opnd_expect  [2];
  longint unsigned wrap_result_expect[2];

  // Status words acknowledged with OKAY, from the port
  xfer_t wrap_wr_tags[16][$];
  longint unsigned wrap_status_acks[2];
  logic [15:0] wrap_cons_base[2];

  // Checked jobs, by status code
  int unsigned wrap_codes[2][16];

  always @(posedge clk) begin
    xfer_t x;
    logic [63:0] span;
    if (rst_n && test_name == "ring_wrap") begin
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        x = classify(axi_req.ar.addr, 1'b0);
        if (x.kind == XFER_OPND) wrap_opnd_beats[x.ctx] += longint'(axi_req.ar.len) + 1;
        for (int k = 0; k < 2; k++) begin
          span = 64'(DESC_BYTES) << wrap_ring_log2[k];
          if (axi_req.ar.addr >= wrap_ring_base[k] && axi_req.ar.addr < wrap_ring_base[k] + span)
            wrap_desc_addrs[k].push_back(axi_req.ar.addr);
        end
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        x = classify(axi_req.aw.addr, 1'b1);
        if (x.kind == XFER_RESULT) wrap_result_beats[x.ctx] += longint'(axi_req.aw.len) + 1;
        wrap_wr_tags[axi_req.aw.id].push_back(x);
      end
      if (axi_rsp.b_valid && axi_req.b_ready && wrap_wr_tags[axi_rsp.b_id].size() != 0) begin
        x = wrap_wr_tags[axi_rsp.b_id].pop_front();
        if (x.kind == XFER_STATUS && axi_rsp.b_resp == AXI_RESP_OKAY) wrap_status_acks[x.ctx]++;
      end
    end
  end
`else

  static function automatic logic [63:0] wrap_ring_addr(input int k, input logic [15:0] idx);
    logic [15:0] entry = idx & 16'((17'd1 << wrap_ring_log2[k]) - 17'd1);
    return wrap_ring_base[k] + 64'(DESC_BYTES) * 64'(entry);
  endfunction

  static function automatic int unsigned wrap_entries(input int k);
    return 1 << wrap_ring_log2[k];
  endfunction

  // --------------------------------------------------------------------------
  // Cheap jobs
  // --------------------------------------------------------------------------
  // Each variant fails one descriptor check, chosen at random. Raw variants
  // corrupt a zero field or a field the decoded descriptor cannot hold.
  static function automatic job_t wrap_bad_job(input int k);
    job_t j;
    int unsigned variant = $urandom_range(0, 12);
    curve_e curve = curve_e'($urandom_range(0, 1));
    j = new_job(k, MODE_REDUCE, curve);
    unique case (variant)
      0: j.desc.mode = mode_e'(8'($urandom_range(6, 255)));
      1: begin
        j.desc.mode = MODE_COMMIT2;
        j.desc.num_bases = 4'($urandom_range(3, 15));
      end
      2: begin
        j.desc.mode = MODE_COMMITN;
        j.desc.num_bases = ($urandom_range(0, 1) == 0) ? 4'd0 : 4'($urandom_range(9, 15));
      end
      3: j.desc.key_sel[0] = '{en: 1'b1, slot: 3'($urandom()), scalar: 3'd0};
      4: begin
        j.desc.mode = MODE_VARMUL;
        j.desc.key_sel[1] = '{en: 1'b1, slot: 3'($urandom()), scalar: 3'($urandom_range(1, 7))};
      end
      5: begin
        j.desc.mode = MODE_COMMIT2;
        j.desc.num_bases = 4'd2;
        j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd0, scalar: 3'd1};
        j.desc.key_sel[1] = '{en: 1'b1, slot: 3'd1, scalar: 3'd1};
      end
      6: begin
        j.fixed_addr = 1'b1;
        j.desc.opnd_addr = default_opnd_addr(k, prod[k]) + 64'($urandom_range(1, 7));
        j.desc.result_addr = default_result_addr(k, prod[k]);
        j.desc.status_addr = default_status_addr(k, prod[k]);
      end
      7: begin
        j.fixed_addr = 1'b1;
        j.desc.opnd_addr = default_opnd_addr(k, prod[k]);
        j.desc.result_addr = default_result_addr(k, prod[k]) + 64'(8 * $urandom_range(1, 3));
        j.desc.status_addr = default_status_addr(k, prod[k]);
      end
      8: j.raw_xor[48+:16] = 16'($urandom_range(1, 16'hffff));
      9: j.raw_xor[160+:32] = 32'($urandom_range(1, 32'h7fff_ffff));
      10: j.raw_xor[384+:64] = 64'(1) << $urandom_range(0, 63);
      11: begin
        j.desc.mode = MODE_VARMUL;
        j.raw_xor[128+16*$urandom_range(0, 1)+3+:4] = 4'($urandom_range(1, 15));
      end
      default: j.raw_xor[8+:8] = 8'($urandom_range(1, 127)) << 1;
    endcase
    if (j.raw_xor != '0) begin
      j.custom_expect = 1'b1;
      j.exp = '{code: ST_BAD_DESC, has_result: 1'b0, result: '0};
    end
    return j;
  endfunction

  // COMMITN over eight bases with both key selects on key slots that hold no
  // key, so that the job ends at once with KEY. The selects walk every scalar
  // position of the descriptor, counted over both contexts.
  static int unsigned wrap_key_jobs = 0;

  static function automatic job_t wrap_key_job(input int k, input int unsigned step);
    job_t j;
    fe_t [7:0] s;
    int unsigned position = step % 8;
    for (int i = 0; i < 8; i++) s[i] = rand_fe();
    j = job_commitn(k, curve_e'(step % 2), 8, slot_list(0, 1, 2, 3, 4, 5, 6, 7), s);
    j.desc.key_sel[0] = '{en: 1'b1, slot: 3'(4 + step % 4), scalar: 3'(position)};
    j.desc.key_sel[1] = '{en: 1'b1, slot: 3'(4 + (step + 1) % 4), scalar: 3'(position ^ 1)};
    return j;
  endfunction

  // REDUCE with junk in the fields that REDUCE ignores
  static function automatic job_t wrap_reduce_job(input int k);
    job_t j = job_reduce(k, curve_e'($urandom_range(0, 1)), rand_wide());
    j.desc.num_bases  = 4'($urandom());
    j.desc.build_slot = 3'($urandom());
    j.desc.slots      = slot_list($urandom(), $urandom(), $urandom(), $urandom());
    return j;
  endfunction

  // --------------------------------------------------------------------------
  // Real jobs around the wrap
  // --------------------------------------------------------------------------
  // Context 0 builds the Jubjub slot 3 and context 1 the Ed25519 slot 7 before
  // the wrap, and each uses them after it. A job that names the slot of the
  // other context ends with SLOT whatever that slot's state, so the model
  // orders every slot change within one context.
  static function automatic job_t wrap_real_job(input int k, input int unsigned step);
    job_t j;
    fe_t [7:0] s;
    curve_e curve = (k == 0) ? CURVE_JUBJUB : CURVE_ED25519;
    int own = 3 + 4 * k;
    int bases = (k == 0) ? 8 : 3;
    for (int i = 0; i < 8; i++) s[i] = rand_fe();
    unique case (step)
      0: j = job_reduce(k, curve, rand_wide());
      1: j = job_build(k, curve, own, compress(rand_point(curve)));
      2: begin
        if (k == 0) j = job_point(k, MODE_VALIDATE, curve, compress(rand_point(curve)));
        else j = job_point(k, MODE_VALIDATE, curve, non_square_enc(curve));
      end
      3: j = job_commit(k, curve, 2, slot_list(own, 10 - own), s);
      4: begin
        j = job_commit(k, curve, 2, slot_list(own, own), s);
        j.desc.key_sel[0] = '{en: 1'b1, slot: 3'(4 + k), scalar: 3'(k)};
      end
      6: j = job_commit(k, curve, 2, slot_list(own, own), s);
      7: begin
        if (k == 0) j = job_point(k, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe());
        else j = job_point(k, MODE_VARMUL, curve, compress(order8_point(curve)), rand_fe());
      end
      8: begin
        j = job_commitn(k, curve, bases, slot_list(own, own, own, own, own, own, own, own), s);
        j.desc.key_sel[0] = '{en: 1'b1, slot: 3'(k), scalar: 3'd1};
        j.desc.key_sel[1] = '{en: 1'b1, slot: 3'(k + 2), scalar: 3'(bases - 1)};
      end
      9: j = job_reduce(k, curve, rand_wide());
      default: j = wrap_bad_job(k);
    endcase
    return j;
  endfunction

  // --------------------------------------------------------------------------
  // Staging and checking
  // --------------------------------------------------------------------------
  static task automatic wrap_stage(inout job_t j);
    int unsigned k = j.ctx;
    desc_raw_t raw;
    j.idx = prod[k];
    if (!j.fixed_addr) begin
      j.desc.opnd_addr   = default_opnd_addr(k, j.idx);
      j.desc.result_addr = default_result_addr(k, j.idx);
      j.desc.status_addr = default_status_addr(k, j.idx);
    end
    if (j.opnd != '0) begin
      for (int b = 0; b < 32; b++) u_mem.write_word(j.desc.opnd_addr + 64'(8 * b), j.opnd[64*b+:64]);
    end
    for (int b = 0; b < 4; b++) u_mem.write_word(j.desc.result_addr + 64'(8 * b), Poison);
    u_mem.write_word(j.desc.status_addr, '0);
    raw = encode_desc(j.desc) ^ j.raw_xor;
    for (int b = 0; b < DESC_BEATS; b++)
      u_mem.write_word(wrap_ring_addr(k, j.idx) + 64'(8 * b), raw[64*b+:64]);
    prod[k] = prod[k] + 16'd1;
  endtask

  // CONS equals the start index plus the status words acknowledged, give or
  // take the one acknowledged while the read was on its way, and it passes
  // the job
  static task automatic wrap_check_cons(input job_t j, input longint unsigned timeout);
    longint unsigned start = cycle;
    longint unsigned acks_before;
    logic [31:0] cons;
    logic [15:0] low;
    logic [15:0] high;
    do begin
      acks_before = wrap_status_acks[j.ctx];
      reg_read(ctx_reg(j.ctx, CTX_CONS), cons);
      low  = wrap_cons_base[j.ctx] + 16'(acks_before) - 16'(acks_before != 0);
      high = wrap_cons_base[j.ctx] + 16'(wrap_status_acks[j.ctx]);
      if (cons[31:16] != 16'd0 || 16'(cons[15:0] - low) > 16'(high - low)) begin
        fail($sformatf("context %0d CONS %h outside %h .. %h", j.ctx, cons, low, high));
      end
      if (cycle - start > timeout) fail($sformatf("CONS of context %0d stuck at %h", j.ctx, cons));
    end while (cons[15:0] == j.idx);
  endtask

  static task automatic wrap_finish(inout job_t j);
    longint unsigned start = cycle;
    status_word_t sw;
    logic [63:0] addr;
    int n;
    do begin
      @(posedge clk);
      read_status(j, sw);
      if (cycle - start > 400_000) begin
        fail($sformatf("no status from context %0d index %h", j.ctx, j.idx));
      end
    end while (sw.code == ST_NONE);
    j.sw = sw;
    read_result(j.desc.result_addr, j.result);
    check_job(j);

    // One descriptor read per job, at entry idx mod 2^RING_SIZE
    if (wrap_desc_addrs[j.ctx].size() == 0) begin
      fail($sformatf("context %0d index %h ran without a descriptor read", j.ctx, j.idx));
    end
    addr = wrap_desc_addrs[j.ctx].pop_front();
    if (addr != wrap_ring_addr(j.ctx, j.idx)) begin
      fail($sformatf("context %0d index %h read its descriptor at %h, expected %h", j.ctx, j.idx,
                     addr, wrap_ring_addr(j.ctx, j.idx)));
    end

    // A rejected descriptor reports no compute cycles (interface section 6.4)
    if (j.sw.code == ST_BAD_DESC && j.sw.cycles != 32'd0) begin
      fail($sformatf("BAD_DESC at context %0d index %h reports %0d cycles, expected 0", j.ctx,
                     j.idx, j.sw.cycles));
    end

    // Port transfers owed by the job
    n = (j.desc.mode inside {MODE_COMMIT2, MODE_COMMITN}) ? int'(j.desc.num_bases) : 1;
    if (j.exp.code inside {ST_OK, ST_INVALID}) begin
      wrap_opnd_expect[j.ctx] += longint'(opnd_beats(j.desc.mode, BASES_W'(n)));
    end
    if (j.exp.has_result) wrap_result_expect[j.ctx] += 4;
    wrap_codes[j.ctx][j.sw.code[3:0]]++;

    wrap_check_cons(j, 100_000);
  endtask

  // --------------------------------------------------------------------------
  // Ring set-up of a pass
  // --------------------------------------------------------------------------
  // The stopped ring takes its base, size, CONS and PROD in a random order.
  // PROD equals CONS, so the ring stays empty until the first doorbell.
  static task automatic wrap_configure(input int pass, input int k);
    logic [63:0] base = (pass == 0 || k == 1) ? RingArea + ContextStride * k : WrapFarRing;
    logic [15:0] index = WrapStart[pass][k];
    logic [31:0] values[5];
    logic [11:0] offsets[5] = '{CTX_RING_LO, CTX_RING_HI, CTX_RING_SIZE, CTX_CONS, CTX_PROD};
    int order[$] = '{0, 1, 2, 3, 4};

    ring_stop(k);
    values = '{base[31:0], base[63:32], WrapLog2[pass][k], 32'(index), 32'(index)};
    order.shuffle();
    foreach (order[i]) reg_write(ctx_reg(k, offsets[order[i]]), values[order[i]]);
    foreach (offsets[i]) reg_expect(ctx_reg(k, offsets[i]), values[i]);

    wrap_ring_base[k] = base;
    wrap_ring_log2[k] = WrapLog2[pass][k];
    wrap_desc_addrs[k].delete();
    wrap_status_acks[k] = 0;
    wrap_cons_base[k] = index;
    prod[k] = index;
    reg_write(ctx_reg(k, CTX_CTRL), 32'd1);
    reg_expect(ctx_reg(k, CTX_STATUS), 32'd0, 32'h0000_0003);
  endtask

  // --------------------------------------------------------------------------
  // One context through one pass
  // --------------------------------------------------------------------------
  // Jobs stay at most one ring deep, and the ring is topped up by half a ring
  // per doorbell to keep register traffic low. The real jobs of pass 0 sit
  // on both sides of the wrap.
  static task automatic wrap_context(input int pass, input int k);
    job_t pending[$];
    job_t j;
    int unsigned below_wrap = 32'h1_0000 - 32'(WrapStart[pass][k]);
    int unsigned total = below_wrap + WrapAfter[pass];
    int unsigned first_real = below_wrap - WrapRealJobs / 2;
    int unsigned entries = wrap_entries(k);
    int unsigned refill = (entries > 1) ? entries / 2 : 1;
    int unsigned checked = 0;
    int unsigned staged;
    int unsigned position;
    int unsigned first_status = status_writes[k];

    while (checked < total) begin
      if (pending.size() <= entries - refill) begin
        staged = 0;
        while (pending.size() < entries && checked + pending.size() < total) begin
          position = checked + pending.size();
          if (pass == 0 && position >= first_real && position < first_real + WrapRealJobs) begin
            j = wrap_real_job(k, position - first_real);
          end else if (position % 3 == 0) begin
            j = wrap_reduce_job(k);
          end else if (position % 3 == 1) begin
            j = wrap_key_job(k, wrap_key_jobs++);
          end else begin
            j = wrap_bad_job(k);
          end
          wrap_stage(j);
          pending.push_back(j);
          staged++;
        end
        if (staged != 0) ring_doorbell(k);
      end
      j = pending.pop_front();
      wrap_finish(j);
      checked++;
    end

    // Ring empty, CONS equal to PROD, one status word and one descriptor
    // read per job
    wrap_check_cons(j, 100_000);
    reg_expect(ctx_reg(k, CTX_CONS), 32'(prod[k]));
    reg_expect(ctx_reg(k, CTX_STATUS), 32'd0, 32'h0000_0003);
    if (status_writes[k] - first_status != total) begin
      fail($sformatf("context %0d wrote %0d status words for %0d jobs", k,
                     status_writes[k] - first_status, total));
    end
    if (wrap_desc_addrs[k].size() != 0) begin
      fail($sformatf("context %0d read %0d descriptors more than it ran", k,
                     wrap_desc_addrs[k].size()));
    end
    $display("INFO pass %0d context %0d ran %0d jobs from %h on %0d entries, CONS at %h", pass,
             k, total, WrapStart[pass][k], entries, prod[k]);
  endtask

  static task automatic test_ring_wrap();
    longint unsigned start = cycle;

    watchdog_limit = cycle + 1_000_000;

    for (int i = 0; i < 4; i++) key_write(i, rand_wide());
    u_mem.set_stalls(5, 5, 5, 5, 5);

    for (int k = 0; k < 2; k++) begin
      wrap_opnd_beats[k] = 0;
      wrap_result_beats[k] = 0;
      wrap_opnd_expect[k] = 0;
      wrap_result_expect[k] = 0;
    end

    for (int pass = 0; pass < WrapPasses; pass++) begin
      for (int k = 0; k < 2; k++) wrap_configure(pass, k);
      fork
        wrap_context(pass, 0);
        wrap_context(pass, 1);
      join
    end
    measured("ring_wrap_cycles", longint'(cycle - start));

    // Transfers at the port against the model's verdicts
    for (int k = 0; k < 2; k++) begin
      if (wrap_opnd_beats[k] != wrap_opnd_expect[k]) begin
        fail($sformatf("context %0d: %0d operand beats read, expected %0d", k, wrap_opnd_beats[k],
                       wrap_opnd_expect[k]));
      end
      if (wrap_result_beats[k] != wrap_result_expect[k]) begin
        fail($sformatf("context %0d: %0d result beats written, expected %0d", k,
                       wrap_result_beats[k], wrap_result_expect[k]));
      end
      for (int code = 1; code < 16; code++) begin
        if (wrap_codes[k][code] != 0) begin
          $display("INFO context %0d status %02h: %0d jobs", k, code, wrap_codes[k][code]);
        end
      end
    end

    // Both rings back on their usual geometry, empty at the current index
    for (int k = 0; k < 2; k++) begin
      ring_stop(k);
      ring_setup(k);
    end
  endtask
`endif
