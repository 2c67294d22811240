// ============================================================================
// test_hash_meet.svh : HASH start and completion met in one cycle
// ============================================================================

  // --------------------------------------------------------------------------
  // Placement of one event
  // --------------------------------------------------------------------------
  // A HASH of one block (a 32-byte prefix and 64 bytes) runs alone with a
  // memory that never stalls and entropy always offered, so its accept and
  // status offer follow its doorbell by a fixed number of cycles. A register
  // write is performed in the cycle before its BVALID, which is the cycle the
  // interface specification gives the write. An event is placed by offset
  // from the descriptor accept (start) or from the status offer (completion)
  // and sorted by its outcome: early or late. A start event is late when it
  // meets the start cycle or follows it, and a completion event when it
  // follows the completion cycle. The alarm is timed by the cycle alarm_o
  // is first seen high.
  typedef enum int {
    MEET_NONE,
    MEET_DEST_WORD,
    MEET_PREFIX_WORD,
    MEET_CLEAR_DEST,
    MEET_CLEAR_PREFIX,
    MEET_ALARM
  } meet_event_e;

  typedef struct {
    int offset;
    bit late;
  } meet_point_t;

  typedef meet_point_t meet_points_t[$];

  localparam int unsigned MeetLen = 64;
  localparam int MeetStartFirst = -5;
  localparam int MeetStartLast = 8;
  localparam int MeetEndFirst = -10;
  localparam int MeetEndLast = 3;

  // Doorbell issue to accept, accept to status offer, issue to perform
  static longint meet_accept_delay[2];
  static longint meet_offer_delay[2];
  static longint meet_write_delay;
  static longint meet_alarm_delay = 3;
  static int     meet_start[2];
  static int     meet_end;

  // A write at the next edge, with the cycle it was performed
  static task automatic meet_write(input logic [11:0] addr, input logic [31:0] data,
                                   output longint performed);
    logic [1:0] resp;
    bit ok;
    u_host.write({20'd0, addr}, data, 4'hf, resp, ok);
    @(negedge clk);
    if (!ok || resp != AXI_RESP_OKAY) fail($sformatf("register write %h got response %0d", addr, resp));
    performed = longint'(index_bvalid_edge) - 1;
  endtask

  static function automatic job_t meet_job(input int k, input int prefix, input int dest,
                                           input int unsigned len = MeetLen);
    job_t j = job_hash(k, CURVE_JUBJUB, len, rand_person());
    if (prefix >= 0) hash_set_prefix(j, prefix, 32);
    if (dest >= 0) hash_set_dest(j, dest);
    return j;
  endfunction

  // Doorbell of a staged job on frame phase 0, returning the issue cycle
  static task automatic meet_doorbell(input int k, output longint unsigned issued,
                                      output longint performed);
    do @(posedge clk); while (cycle % 4 != 0);
    issued = cycle;
    meet_write(ctx_reg(k, CTX_PROD), 32'(prod[k]), performed);
  endtask

  static task automatic meet_wait_status(inout job_t j);
    status_word_t sw;
    longint unsigned start = cycle;
    do begin
      @(posedge clk);
      read_status(j, sw);
      if (cycle - start > 20_000) fail($sformatf("no status from context %0d", j.ctx));
    end while (sw.code == ST_NONE);
    wait_status(j);
  endtask

  // --------------------------------------------------------------------------
  // One run
  // --------------------------------------------------------------------------
  static task automatic meet_run(input int k, input meet_event_e ev, input bit at_end,
                                 input longint aim, output meet_point_t point,
                                 input bit probe = 1'b0);
    job_t j;
    key_t prefix_key = rand_wide();
    key_t old_dest = rand_wide();
    wide_t digest;
    longint unsigned issued;
    longint unsigned accept;
    longint unsigned offer;
    longint unsigned last_accept = desc_accept[k];
    longint unsigned last_offer = status_offer[k];
    longint unsigned last_rise = alarm_rise;
    longint performed;
    longint doorbell;
    int unsigned full;
    bit early_key0;
    string what;

    key_write(KeysPrefix, prefix_key);
    key_write(KeysDest, old_dest);
    j = meet_job(k, KeysPrefix, KeysDest);
    stage(j);
    digest = expect_hash(CURVE_JUBJUB, PREFIX_32, prefix_key, hash_message(j.msg_seed, j.msg_len),
                         j.person).digest;

    // Doorbell, then the event at the aimed cycle
    reg_access_begin();
    u_host.set_max_delay(0);
    meet_doorbell(k, issued, doorbell);
    if (ev == MEET_NONE) meet_write_delay = doorbell - longint'(issued);
    if (at_end) begin
      while (desc_accept[k] == last_accept) @(posedge clk);
      while (longint'(cycle) < longint'(desc_accept[k]) + aim) @(posedge clk);
    end else begin
      while (longint'(cycle) < longint'(issued) + aim) @(posedge clk);
    end
    unique case (ev)
      MEET_DEST_WORD: begin
        meet_write(REG_KEY_BASE + REG_KEY_STRIDE * 12'(KeysDest), $urandom(), performed);
      end
      MEET_PREFIX_WORD: begin
        meet_write(REG_KEY_BASE + REG_KEY_STRIDE * 12'(KeysPrefix), $urandom(), performed);
      end
      MEET_CLEAR_DEST: meet_write(REG_KEY_CLEAR, 32'(1 << KeysDest), performed);
      MEET_CLEAR_PREFIX: meet_write(REG_KEY_CLEAR, 32'(1 << KeysPrefix), performed);
      MEET_ALARM: begin
        performed = longint'(cycle);
        force_illegal(TARGET_RING1);
      end
      default: performed = 0;
    endcase
    u_host.set_max_delay(3);
    reg_lock = 1'b0;

    // The alarm stops fetches, so it is cleared once it has been seen
    if (ev == MEET_ALARM) begin
      while (alarm_rise == last_rise) begin
        @(posedge clk);
        if (longint'(cycle) - performed > 50) fail("no alarm after an illegal ring state");
      end
      meet_alarm_delay = longint'(alarm_rise) - performed;
      performed = longint'(alarm_rise);
      repeat (300) @(posedge clk);
      hash_keys_cleared();
      hash_clear_alarm();
    end
    meet_wait_status(j);
    accept = desc_accept[k];
    offer = status_offer[k];
    if (accept == last_accept || offer == last_offer) fail("no accept or status offer seen");
    if (ev == MEET_NONE) begin
      meet_accept_delay[k] = longint'(accept) - longint'(issued);
      meet_offer_delay[k] = longint'(offer) - longint'(accept);
    end
    point.offset = int'(performed - longint'(at_end ? offer : accept));

    // Outcome: OK, KEY with the whole count, or KEY at the start
    full = hash_count(j);
    if (!(j.sw.code == ST_OK || j.sw.code == ST_KEY) ||
        (j.sw.cycles != 0 && full != 0 && j.sw.cycles != full)) begin
      fail($sformatf("%s at offset %0d: %s with %0d cycles", ev.name(), point.offset,
                     j.sw.code.name(), j.sw.cycles));
    end
    early_key0 = j.sw.code == ST_KEY && j.sw.cycles == 0;
    what = $sformatf("%s %s at offset %0d ended with %s and %0d cycles", ev.name(),
                     pick_text(at_end, "at completion", "at start"), point.offset, j.sw.code.name(),
                     j.sw.cycles);
    unique case (ev)
      MEET_NONE: begin
        if (j.sw.code != ST_OK) fail(what);
        point.late = 1'b0;
      end
      MEET_DEST_WORD, MEET_CLEAR_DEST: begin
        point.late = at_end ? j.sw.code == ST_OK : j.sw.code == ST_KEY;
        if (j.sw.code == ST_KEY && j.sw.cycles == 0) fail(what);
      end
      MEET_PREFIX_WORD: begin
        if (at_end) fail("no prefix word sweep at completion");
        point.late = j.sw.code == ST_OK;
        if (j.sw.code == ST_KEY && j.sw.cycles != 0) fail(what);
      end
      default: begin
        point.late = at_end ? j.sw.code == ST_OK : !early_key0;
        if (!at_end && j.sw.code == ST_OK) fail(what);
        if (at_end && early_key0) fail(what);
      end
    endcase

    // The status word, then the key slots after the run
    j.custom_expect = 1'b1;
    j.exp = '{code: j.sw.code, has_result: 1'b0, result: '0};
    j.cancel = j.sw.code == ST_KEY && j.sw.cycles != 0;
    j.digest = digest;
    check_job(j);
    unique case (ev)
      MEET_NONE, MEET_DEST_WORD, MEET_CLEAR_DEST: begin
        keys[KeysDest] = key_t'(digest);
        key_valid[KeysDest] = j.sw.code == ST_OK && !at_end;
        if (ev == MEET_NONE) key_valid[KeysDest] = 1'b1;
      end
      MEET_PREFIX_WORD: begin
        key_valid[KeysPrefix] = 1'b0;
        keys[KeysDest] = point.late ? key_t'(digest) : old_dest;
        key_valid[KeysDest] = 1'b1;
      end
      MEET_CLEAR_PREFIX: begin
        key_valid[KeysPrefix] = 1'b0;
        keys[KeysDest] = early_key0 ? old_dest : key_t'(digest);
        key_valid[KeysDest] = early_key0 || j.sw.code == ST_OK;
      end
      default: hash_keys_cleared();
    endcase
    for (int i = 0; i < NUM_KEYS; i++) if (!key_valid[i]) keys[i] = '0;
    check_keys_intact(key_valid);
    if (probe) hash_slot_check(1 - k, KeysDest, what);
  endtask

  // --------------------------------------------------------------------------
  // Sweeps
  // --------------------------------------------------------------------------
  // First late offset of a sweep whose early and late points do not mix
  static task automatic meet_threshold(input meet_points_t points, input string what,
                                       output int first_late);
    int last_early = -1000;
    first_late = 1000;
    foreach (points[i]) begin
      if (points[i].late && points[i].offset < first_late) first_late = points[i].offset;
      if (!points[i].late && points[i].offset > last_early) last_early = points[i].offset;
    end
    if (first_late == 1000 || last_early == -1000) begin
      fail($sformatf("%s: the sweep saw only %s outcomes", what,
                     pick_text(first_late == 1000, "early", "late")));
    end
    if (last_early >= first_late) begin
      fail($sformatf("%s: an early outcome at offset %0d and a late one at %0d", what, last_early,
                     first_late));
    end
    if (first_late - last_early != 1) begin
      fail($sformatf("%s: no event placed between offsets %0d and %0d", what, last_early,
                     first_late));
    end
    $display("INFO %s: late from offset %0d", what, first_late);
  endtask

  // Events aimed at offsets first to last of the anchor
  static task automatic meet_sweep(input int k, input meet_event_e ev, input bit at_end,
                                   input int first, input int last, output int first_late);
    meet_points_t points;
    meet_point_t point;
    longint base;
    longint lead = (ev == MEET_ALARM) ? meet_alarm_delay : meet_write_delay;
    for (int offset = first; offset <= last; offset++) begin
      base = at_end ? meet_offer_delay[k] : meet_accept_delay[k];
      meet_run(k, ev, at_end, base + longint'(offset) - lead, point);
      points.push_back(point);
    end
    meet_threshold(points, $sformatf("context %0d %s %s", k, ev.name(), pick_text(at_end, "at completion",
                                     "at start")), first_late);
  endtask

  // --------------------------------------------------------------------------
  // Both contexts
  // --------------------------------------------------------------------------
  // Two staged jobs rung one after the other in a random order, their
  // starts apart by delta cycles, context 1 less context 0
  static task automatic meet_pair(inout job_t j0, inout job_t j1, output int delta);
    longint unsigned last_accept[2] = '{desc_accept[0], desc_accept[1]};
    longint unsigned issued;
    longint performed;
    int first = $urandom_range(0, 1);
    stage(j0);
    stage(j1);
    reg_access_begin();
    u_host.set_max_delay(0);
    meet_doorbell(first, issued, performed);
    repeat ($urandom_range(0, 3)) @(posedge clk);
    meet_write(ctx_reg(1 - first, CTX_PROD), 32'(prod[1-first]), performed);
    u_host.set_max_delay(3);
    reg_lock = 1'b0;
    meet_wait_status(j0);
    meet_wait_status(j1);
    if (desc_accept[0] == last_accept[0] || desc_accept[1] == last_accept[1]) fail("no accept seen");
    delta = (int'(desc_accept[1]) + meet_start[1]) - (int'(desc_accept[0]) + meet_start[0]);
  endtask

  static task automatic meet_expect(inout job_t j, input status_e code, input string what);
    if (j.sw.code != code) begin
      fail($sformatf("%s: context %0d ended with %s, expected %s", what, j.ctx, j.sw.code.name(),
                     code.name()));
    end
    if (code != ST_OK) begin
      j.custom_expect = 1'b1;
      j.exp = '{code: code, has_result: 1'b0, result: '0};
    end
    check_job(j);
  endtask

  static task automatic meet_contexts();
    job_t j0, j1;
    int delta;
    int hits[string];
    string what;
    key_t old_dest;
    longint unsigned issued;
    longint performed;
    longint aim;
    meet_point_t point;

    // Both contexts start a HASH to one destination
    for (int run = 0; run < 12; run++) begin
      j0 = meet_job(0, -1, KeysDest);
      j1 = meet_job(1, -1, KeysDest);
      meet_pair(j0, j1, delta);
      what = $sformatf("both contexts to one destination, starts %0d apart", delta);
      hits[$sformatf("busy %0d", delta)] = 1;
      if (delta >= 0) begin
        meet_expect(j1, ST_BUSY, what);
        meet_expect(j0, ST_OK, what);
      end else begin
        meet_expect(j0, ST_BUSY, what);
        meet_expect(j1, ST_OK, what);
      end
      check_keys_intact(key_valid);
    end

    // Context 0 ends at its start with an invalid prefix, so context 1
    // reserves the destination whatever the order
    key_clear(8'(1 << KeysOther));
    for (int run = 0; run < 6; run++) begin
      j0 = meet_job(0, KeysOther, KeysDest);
      j1 = meet_job(1, -1, KeysDest);
      meet_pair(j0, j1, delta);
      what = $sformatf("context 0 ending at its start, starts %0d apart", delta);
      hits[$sformatf("busy after KEY %0d", delta)] = 1;
      meet_expect(j0, ST_KEY, what);
      meet_expect(j1, ST_OK, what);
      check_keys_intact(key_valid);
    end

    // Context 1 starts with a prefix select of the slot that context 0
    // reserves: the old key when it starts first or in the same cycle
    for (int run = 0; run < 12; run++) begin
      old_dest = rand_wide();
      key_write(KeysDest, old_dest);
      j0 = meet_job(0, -1, KeysDest);
      j1 = meet_job(1, KeysDest, KeysOther, 8);
      meet_pair(j0, j1, delta);
      what = $sformatf("prefix select of a slot reserved by the other context, starts %0d apart",
                       delta);
      hits[$sformatf("copy %0d", delta)] = 1;
      meet_expect(j1, (delta <= 0) ? ST_OK : ST_KEY, what);
      meet_expect(j0, ST_OK, what);
      check_keys_intact(key_valid);
    end

    // Context 1 starts with a prefix select of the slot around the
    // completion cycle of context 0's HASH to it. Fetches start on frame
    // phase 0, so the doorbell moves the start of context 1 in steps of four
    // cycles, and the message length of context 0 moves its completion by
    // one cycle per beat.
    for (int run = 0; run < 16; run++) begin
      key_write(KeysPrefix, rand_wide());
      j0 = meet_job(0, KeysPrefix, KeysDest, MeetLen + 8 * (run % 4));
      j1 = meet_job(1, KeysDest, KeysOther, 8);
      stage(j0);
      stage(j1);
      reg_access_begin();
      u_host.set_max_delay(0);
      meet_doorbell(0, issued, performed);
      while (desc_accept[0] <= issued) @(posedge clk);
      aim = meet_offer_delay[0] + longint'(meet_end) - 1 - longint'(meet_start[1]) -
          meet_accept_delay[1] + longint'(4 * (run / 4) - 6);
      while (longint'(cycle) < longint'(desc_accept[0]) + aim) @(posedge clk);
      meet_write(ctx_reg(1, CTX_PROD), 32'(prod[1]), performed);
      u_host.set_max_delay(3);
      reg_lock = 1'b0;
      meet_wait_status(j0);
      meet_wait_status(j1);
      delta = (int'(desc_accept[1]) + meet_start[1]) -
          (int'(status_offer[0]) + meet_end - 1);
      what = $sformatf("prefix select %0d cycles after the other context's completion", delta);
      hits[$sformatf("completion %0d", delta)] = 1;
      meet_expect(j0, ST_OK, what);
      meet_expect(j1, (delta <= 0) ? ST_KEY : ST_OK, what);
      check_keys_intact(key_valid);
    end
    foreach (hits[name]) $display("INFO meeting seen: %s", name);
    if (!hits.exists("busy 0")) $display("INFO no HASH pair started in one cycle");
    if (!hits.exists("copy 0")) $display("INFO no prefix select started with a reservation");
    if (!hits.exists("completion 0")) fail("no prefix select started in a completion cycle");
  endtask

  // --------------------------------------------------------------------------
  // All meetings
  // --------------------------------------------------------------------------
  static task automatic keys_meetings();
    meet_event_e ev;
    meet_point_t point;
    int alarm_start;
    int alarm_end;
    int other;

    u_mem.set_stalls(0, 0, 0, 0, 0);
    u_entropy.set_max_gap(0);

    // Calibration in each context
    for (int k = 0; k < 2; k++) meet_run(k, MEET_NONE, 1'b0, 0, point);
    $display("INFO doorbell to accept %0d and %0d cycles, accept to status offer %0d, write %0d",
             meet_accept_delay[0], meet_accept_delay[1], meet_offer_delay[0], meet_write_delay);

    // Start: a word of the prefix slot in the start cycle is seen after the
    // copy, and every cancelling event there cancels
    meet_sweep(0, MEET_PREFIX_WORD, 1'b0, MeetStartFirst, MeetStartLast, meet_start[0]);
    meet_sweep(1, MEET_PREFIX_WORD, 1'b0, MeetStartFirst, MeetStartLast, meet_start[1]);
    measured("hash_start_after_accept_ctx0", meet_start[0]);
    measured("hash_start_after_accept_ctx1", meet_start[1]);
    for (int e = MEET_DEST_WORD; e <= MEET_CLEAR_PREFIX; e++) begin
      ev = meet_event_e'(e);
      if (ev == MEET_PREFIX_WORD) continue;
      meet_sweep(0, ev, 1'b0, MeetStartFirst, MeetStartLast, other);
      if (other != meet_start[0]) begin
        fail($sformatf("%s at start: late from offset %0d, the prefix copy from %0d", ev.name(),
                       other, meet_start[0]));
      end
    end

    // The prefix word in the start cycle: the digest of the old prefix
    meet_run(0, MEET_PREFIX_WORD, 1'b0, meet_accept_delay[0] + meet_start[0] - meet_write_delay,
             point, 1'b1);
    if (!point.late || point.offset != meet_start[0]) begin
      fail($sformatf("the prefix word aimed at the start cycle fell at offset %0d", point.offset));
    end

    // Completion
    meet_sweep(0, MEET_DEST_WORD, 1'b1, MeetEndFirst, MeetEndLast, meet_end);
    measured("hash_completion_before_status_offer", 1 - meet_end);
    if (meet_end > 0) fail($sformatf("completion cycle at or after the status offer (%0d)", meet_end));
    for (int e = MEET_CLEAR_DEST; e <= MEET_CLEAR_PREFIX; e++) begin
      ev = meet_event_e'(e);
      meet_sweep(0, ev, 1'b1, MeetEndFirst, MeetEndLast, other);
      if (other != meet_end) begin
        fail($sformatf("%s at completion: late from offset %0d, a destination word from %0d",
                       ev.name(), other, meet_end));
      end
    end

    // The alarm, timed by alarm_o, must meet the start and the completion
    // alike
    meet_run(0, MEET_ALARM, 1'b0, meet_accept_delay[0], point);
    meet_sweep(0, MEET_ALARM, 1'b0, MeetStartFirst, MeetStartLast, alarm_start);
    meet_sweep(0, MEET_ALARM, 1'b1, MeetEndFirst, MeetEndLast, alarm_end);
    if (alarm_start - meet_start[0] != alarm_end - meet_end) begin
      fail($sformatf("the alarm cancels from %0d cycles of alarm_o after the start, but from %0d after the completion",
                     alarm_start - meet_start[0], alarm_end - meet_end));
    end

    meet_contexts();
    u_entropy.set_max_gap(8);
  endtask
