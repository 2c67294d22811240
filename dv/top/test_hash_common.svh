// ============================================================================
// test_hash_common.svh : shared steps of the HASH tests
// ============================================================================

`ifdef TB_TOP_MODULE_ITEMS
  // --------------------------------------------------------------------------
  // Message reads
  // --------------------------------------------------------------------------
  // Every message read request with its context and cycle, and the count and
  // last cycle of the message beats taken by each context
  typedef struct {
    longint unsigned cycle;
    int              ctx;
    logic [63:0]     addr;
    int unsigned     beats;
  } hash_read_t;

  typedef struct {
    bit hash;
    int ctx;
  } hash_tag_t;

  hash_read_t      hash_reads     [$];
  hash_tag_t       hash_rd_tags   [16][$];
  int unsigned     hash_beats     [2];
  longint unsigned hash_last_beat [2];
  longint unsigned alarm_rise = 0;
  logic            alarm_seen = 1'b0;

  always @(posedge clk) begin
    hash_tag_t tag;
    if (!rst_n) begin
      for (int id = 0; id < 16; id++) hash_rd_tags[id].delete();
      alarm_seen = 1'b0;
    end else begin
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        tag.hash = in_hash_area(axi_req.ar.addr);
        tag.ctx  = (axi_req.ar.addr >= HashArea + HashStride) ? 1 : 0;
        hash_rd_tags[axi_req.ar.id].push_back(tag);
        if (tag.hash) begin
          hash_reads.push_back('{cycle: cycle, ctx: tag.ctx, addr: axi_req.ar.addr,
                                 beats: int'(axi_req.ar.len) + 1});
        end
      end
      if (axi_rsp.r_valid && axi_req.r_ready && hash_rd_tags[axi_rsp.r_id].size() != 0) begin
        tag = hash_rd_tags[axi_rsp.r_id][0];
        if (tag.hash) begin
          hash_beats[tag.ctx]++;
          hash_last_beat[tag.ctx] = cycle;
        end
        if (axi_rsp.r_last) void'(hash_rd_tags[axi_rsp.r_id].pop_front());
      end
      if (alarm && !alarm_seen) alarm_rise = cycle;
      alarm_seen = alarm;
    end
  end

  // --------------------------------------------------------------------------
  // Hash unit secrets
  // --------------------------------------------------------------------------
  // The first cycle of the current run of cycles in which every secret of a
  // hash unit is zero
  logic            hash_zero       [2] = '{1'b0, 1'b0};
  longint unsigned hash_zero_since [2] = '{0, 0};

  always @(posedge clk) begin
    logic zero[2];
    zero[0] = dut.u_hash0.h_q == '0 && dut.u_hash0.v_q == '0 && dut.u_hash0.msg_q == '0 &&
        dut.u_hash0.buffer_q == '0 && dut.u_hash0.t_q == '0;
    zero[1] = dut.u_hash1.h_q == '0 && dut.u_hash1.v_q == '0 && dut.u_hash1.msg_q == '0 &&
        dut.u_hash1.buffer_q == '0 && dut.u_hash1.t_q == '0;
    for (int k = 0; k < 2; k++) begin
      if (zero[k] && !hash_zero[k]) hash_zero_since[k] = cycle;
      hash_zero[k] = zero[k];
    end
  end

  // --------------------------------------------------------------------------
  // Forced illegal states
  // --------------------------------------------------------------------------
  // An odd-weight control code of a hash unit, and a reservation record in
  // state 0001, each for one clock edge
  task automatic apply_force_hash_state(input int k);
    @(negedge clk);
    if (k == 0) begin
      force dut.u_hash0.state_q = 4'b0111;
      #1 release dut.u_hash0.state_q;
    end else begin
      force dut.u_hash1.state_q = 4'b0111;
      #1 release dut.u_hash1.state_q;
    end
  endtask

  task automatic apply_force_reservation(input int k);
    @(negedge clk);
    if (k == 0) begin
      force dut.u_keyslot.res_q[0] = 12'b0001_0000_0000;
      #1 release dut.u_keyslot.res_q[0];
    end else begin
      force dut.u_keyslot.res_q[1] = 12'b0001_0000_0000;
      #1 release dut.u_keyslot.res_q[1];
    end
  endtask
`else

  // --------------------------------------------------------------------------
  // Jobs
  // --------------------------------------------------------------------------
  localparam int unsigned HashBlockCycles = 50;
  localparam longint HashOneBlockScalarTarget = 150;
  localparam longint HashOneBlockKeyTarget = 60;
  localparam longint HashLongTarget = 27000;
  localparam longint HashSpanMargin = 100;
  localparam int unsigned HashMaxLen = 65535;

  // Key slots of the reservation tests
  localparam int KeysPrefix = 1;
  localparam int KeysDest = 2;
  localparam int KeysOther = 3;

  // Personalization text, character 0 in byte 0
  static function automatic logic [127:0] person_text(input string text);
    logic [127:0] value = '0;
    for (int i = 0; i < 16 && i < text.len(); i++) value[8*i+:8] = text[i];
    return value;
  endfunction

  static function automatic logic [127:0] rand_person();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // A message at a random 8-byte offset of its place
  static function automatic job_t job_hash(input int k, input curve_e curve, input int unsigned len,
                                           input logic [127:0] person);
    job_t j = new_job(k, MODE_HASH, curve);
    j.msg_len    = len;
    j.msg_seed   = $urandom();
    j.person     = person;
    j.msg_offset = 64'(8 * $urandom_range(0, 15));
    return j;
  endfunction

  static function automatic void hash_set_prefix(inout job_t j, input int slot,
                                                 input int unsigned bytes);
    j.desc.key_sel[0] = '{en: 1'b1, slot: 3'(slot), scalar: (bytes == 64) ? 3'd1 : 3'd0};
  endfunction

  static function automatic void hash_set_dest(inout job_t j, input int slot);
    j.desc.key_sel[1] = '{en: 1'b1, slot: 3'(slot), scalar: 3'd0};
  endfunction

  static function automatic string hash_label(input job_t j);
    return $sformatf("hash_%s_%s_%0d", curve_label(j.desc.curve),
                     pick_text(j.desc.key_sel[1].en, "key", "scalar"), hash_job_blocks(j));
  endfunction

  static function automatic int unsigned hash_count(input job_t j);
    string key = cycle_key(j);
    return ref_cycles.exists(key) ? ref_cycles[key] : 0;
  endfunction

  // --------------------------------------------------------------------------
  // Message reads
  // --------------------------------------------------------------------------
  static function automatic int unsigned hash_reads_between(input int k, input longint unsigned from,
                                                            input longint unsigned to);
    int unsigned count = 0;
    foreach (hash_reads[i]) begin
      if (hash_reads[i].ctx == k && hash_reads[i].cycle > from && hash_reads[i].cycle <= to) count++;
    end
    return count;
  endfunction

  static function automatic longint unsigned hash_last_read(input int k);
    longint unsigned at = 0;
    foreach (hash_reads[i]) if (hash_reads[i].ctx == k) at = hash_reads[i].cycle;
    return at;
  endfunction

  // Message bytes read by a job, each word exactly once and nothing around it
  static task automatic hash_check_words(input job_t j, input string what);
    int unsigned count;
    int unsigned beats = (j.msg_len + 7) / 8;
    for (int b = -1; b <= int'(beats); b++) begin
      u_mem.get_read_count(j.desc.opnd_addr + 64'(8 * b), count);
      if (b >= 0 && b < int'(beats) && count != 1) begin
        fail($sformatf("%s: message word %0d read %0d times", what, b, count));
      end
      if ((b < 0 || b >= int'(beats)) && count != 0) begin
        fail($sformatf("%s: word %0d outside the message read", what, b));
      end
    end
  endtask

  // No message read of the job's context from its accept on
  static task automatic hash_expect_unread(input job_t j, input string what);
    longint unsigned accept = status_done[j.ctx] - longint'(j.span);
    foreach (hash_reads[i]) begin
      if (hash_reads[i].ctx == int'(j.ctx) && hash_reads[i].cycle >= accept) begin
        fail($sformatf("%s: message read at %h", what, hash_reads[i].addr));
      end
    end
  endtask

  // Every secret of the context's hash unit zero from at most 64 cycles
  // after the given cycle on
  static task automatic hash_secrets_zero(input int k, input longint unsigned since,
                                          input string what);
    while (cycle < since + AbortTarget) @(posedge clk);
    @(negedge clk);
    if (!hash_zero[k]) fail($sformatf("%s: hash unit %0d holds secrets", what, k));
    if (hash_zero_since[k] > since + AbortTarget) begin
      fail($sformatf("%s: hash unit %0d zero only %0d cycles after", what, k,
                     hash_zero_since[k] - since));
    end
    measured($sformatf("hash_zero_%s_ctx%0d", what, k),
             (hash_zero_since[k] > since) ? longint'(hash_zero_since[k] - since) : 0);
  endtask

  // --------------------------------------------------------------------------
  // Key slots
  // --------------------------------------------------------------------------
  // Table slot and curve of the COMMITN that reads a key slot back
  static int     hash_probe_slot = 0;
  static curve_e hash_probe_curve = CURVE_JUBJUB;

  static task automatic hash_probe_setup(input curve_e curve, input int slot);
    hash_probe_curve = curve;
    hash_probe_slot  = slot;
  endtask

  // KEY_VALID of the slot against the key model, then a COMMITN with a key
  // select of the slot: KEY when it is not valid, the model's commitment of
  // the key when it is
  static task automatic hash_slot_check(input int k, input int slot, input string what);
    logic [31:0] value;
    job_t j;
    reg_read(REG_KEY_VALID, value);
    if (value[slot] !== key_valid[slot]) begin
      fail($sformatf("%s: KEY_VALID[%0d] reads %b, expected %b", what, slot, value[slot],
                     key_valid[slot]));
    end
    j = job_commitn(k, hash_probe_curve, 1, slot_list(hash_probe_slot), scalar_list(rand_fe(), 1));
    j.desc.key_sel[0] = '{en: 1'b1, slot: 3'(slot), scalar: 3'd0};
    submit(j);
    wait_status(j);
    if (j.sw.code != (key_valid[slot] ? ST_OK : ST_KEY)) begin
      fail($sformatf("%s: a job naming key slot %0d ended with %s, the slot %s", what, slot,
                     j.sw.code.name(), pick_text(key_valid[slot], "valid", "not valid")));
    end
    check_job(j);
  endtask

  // The slot must read not valid, and a job naming it must end with KEY
  static task automatic hash_slot_gone(input int k, input int slot, input string what);
    if (key_valid[slot]) fail($sformatf("%s: key model holds slot %0d valid", what, slot));
    hash_slot_check(k, slot, what);
  endtask

  // The key model at a job's start: the destination is cleared and reserved
  static function automatic void hash_reserved(input job_t j);
    if (j.desc.key_sel[1].en) begin
      key_valid[j.desc.key_sel[1].slot] = 1'b0;
      keys[j.desc.key_sel[1].slot] = '0;
    end
  endfunction

  // Words first to first + count - 1 of a key, each of which clears the
  // valid bit; the caller models a write that completes a key
  static task automatic key_words(input int slot, input key_t key, input int first, input int count);
    for (int w = first; w < first + count; w++) begin
      reg_write(REG_KEY_BASE + REG_KEY_STRIDE * 12'(slot) + 12'(4 * w), key[32*w+:32]);
    end
    key_valid[slot] = 1'b0;
    keys[slot] = '0;
  endtask

  // A HASH of context k started from its doorbell and seen accepted
  static task automatic hash_start(inout job_t j, input int unsigned after = 0);
    longint unsigned last_accept = desc_accept[j.ctx];
    submit(j);
    wait_accept(j.ctx, last_accept);
    hash_reserved(j);
    repeat (after) @(posedge clk);
  endtask

  // The key model forgets every slot, as the alarm does
  static function automatic void hash_keys_cleared();
    for (int i = 0; i < NUM_KEYS; i++) begin
      key_valid[i] = 1'b0;
      keys[i] = '0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Compute counts
  // --------------------------------------------------------------------------
  // The count of a key output is 50 cycles per block, and a scalar output
  // adds a constant of the curve
  static int unsigned hash_reduce_part[curve_e];

  static task automatic hash_check_count(input job_t j);
    int unsigned blocks = hash_job_blocks(j);
    int unsigned part;
    if (!(j.sw.code == ST_OK || (j.sw.code == ST_KEY && j.cancel))) return;
    if (j.sw.cycles < HashBlockCycles * blocks) begin
      fail($sformatf("%s: %0d cycles for %0d blocks", hash_label(j), j.sw.cycles, blocks));
    end
    part = j.sw.cycles - HashBlockCycles * blocks;
    if (j.desc.key_sel[1].en) begin
      if (part != 0) begin
        fail($sformatf("%s: %0d cycles, not %0d per block", hash_label(j), j.sw.cycles,
                       HashBlockCycles));
      end
    end else if (hash_reduce_part.exists(j.desc.curve)) begin
      if (hash_reduce_part[j.desc.curve] != part) begin
        fail($sformatf("%s: %0d cycles past the blocks, an earlier scalar HASH %0d", hash_label(j),
                       part, hash_reduce_part[j.desc.curve]));
      end
    end else begin
      hash_reduce_part[j.desc.curve] = part;
    end
  endtask

  static task automatic run_hash(inout job_t j);
    run_job(j);
    hash_check_count(j);
  endtask

  static task automatic finish_hash(inout job_t j);
    wait_status(j);
    check_job(j);
    hash_check_count(j);
  endtask

  // Jobs of both contexts with the count check
  static task automatic hash_run_queued();
    run_queued();
    for (int k = 0; k < 2; k++) begin
      foreach (queue_jobs[k][i]) begin
        if (queue_jobs[k][i].desc.mode == MODE_HASH) hash_check_count(queue_jobs[k][i]);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Alarm
  // --------------------------------------------------------------------------
  // An illegal state of ring 1, which must be idle: the alarm rises and the
  // ring halts with FAULT
  static task automatic hash_raise_alarm();
    logic [31:0] value;
    force_illegal(TARGET_RING1);
    repeat (4) @(posedge clk);
    expect_alarm(1'b1);
    hash_keys_cleared();
  endtask

  static task automatic hash_clear_alarm();
    clear_alarm();
    expect_alarm(1'b0);
    reg_write(REG_IRQ_STATUS, 32'h1f);
    ring_restart(1);
  endtask
`endif
