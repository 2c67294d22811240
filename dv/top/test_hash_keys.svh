// ============================================================================
// test_hash_keys.svh : key-slot reservation of HASH against host events
// ============================================================================

  // --------------------------------------------------------------------------
  // Shared steps
  // --------------------------------------------------------------------------
  localparam int unsigned KeysLongLen = 16384;
  localparam int unsigned KeysMidJob = 600;

  // A long HASH of context k from the prefix slot into the destination, seen
  // reserving it in the middle of its message
  static task automatic keys_long(output job_t j, input int k, input int prefix, input int dest);
    logic [31:0] value;
    j = job_hash(k, CURVE_JUBJUB, KeysLongLen, rand_person());
    if (prefix >= 0) hash_set_prefix(j, prefix, 64);
    if (dest >= 0) hash_set_dest(j, dest);
    hash_start(j, KeysMidJob);
    if (dest >= 0) begin
      reg_read(REG_KEY_VALID, value);
      if (value[dest]) fail($sformatf("KEY_VALID[%0d] reads 1 while a HASH reserves the slot", dest));
    end
  endtask

  static task automatic keys_short(output job_t j, input int k, input int prefix, input int dest);
    j = job_hash(k, CURVE_JUBJUB, $urandom_range(1, 300), rand_person());
    if (prefix >= 0) hash_set_prefix(j, prefix, 32);
    if (dest >= 0) hash_set_dest(j, dest);
  endtask

  // The job ends with a cancelled reservation: KEY after its whole schedule
  static task automatic keys_cancelled(inout job_t j, input string what);
    j.cancel = 1'b1;
    finish_hash(j);
    if (j.sw.code != ST_KEY) fail($sformatf("%s: HASH ended with %s", what, j.sw.code.name()));
  endtask

  // A job that must end at its start with code, without reading its message
  static task automatic keys_refused(inout job_t j, input status_e code, input string what);
    if (code != ST_BAD_DESC && code != ST_KEY) begin
      j.custom_expect = 1'b1;
      j.exp = '{code: code, has_result: 1'b0, result: '0};
    end
    run_job(j);
    if (j.exp.code != code) fail($sformatf("%s: the testbench expects %s", what, j.exp.code.name()));
    if (j.sw.cycles != 0) fail($sformatf("%s: %0d compute cycles reported", what, j.sw.cycles));
    hash_expect_unread(j, what);
  endtask

  // --------------------------------------------------------------------------
  // hash_keys
  // --------------------------------------------------------------------------
  static task automatic test_hash_keys();
    job_t j;
    job_t other;
    key_t host_key;
    logic [31:0] value;

    share_slots(CURVE_JUBJUB, 0, 1);
    hash_probe_setup(CURVE_JUBJUB, 0);

    // KEY_CLEAR of the destination in the middle of the job
    key_write(KeysPrefix, rand_wide());
    key_write(KeysDest, rand_wide());
    keys_long(j, 0, KeysPrefix, KeysDest);
    key_clear(8'(1 << KeysDest));
    keys_cancelled(j, "KEY_CLEAR of the destination");
    hash_slot_gone(1, KeysDest, "KEY_CLEAR of the destination");
    hash_slot_check(1, KeysPrefix, "prefix after KEY_CLEAR of the destination");

    // KEY_CLEAR of the prefix slot in the middle of the job
    key_write(KeysDest, rand_wide());
    keys_long(j, 1, KeysPrefix, KeysDest);
    key_clear(8'(1 << KeysPrefix));
    keys_cancelled(j, "KEY_CLEAR of the prefix");
    hash_slot_gone(0, KeysDest, "KEY_CLEAR of the prefix");
    hash_slot_gone(0, KeysPrefix, "KEY_CLEAR of the prefix, the prefix slot");

    // The alarm in the middle of the job, from an illegal state of the idle
    // ring 1
    key_write(KeysPrefix, rand_wide());
    key_write(KeysDest, rand_wide());
    keys_long(j, 0, KeysPrefix, KeysDest);
    hash_raise_alarm();
    keys_cancelled(j, "alarm");
    reg_read(REG_ALARM, value);
    if (value[12:4] != FAULT_W'(1 << FAULT_RING1)) fail($sformatf("ALARM reads %h", value));
    check_keys_intact(8'd0);
    hash_clear_alarm();
    hash_slot_gone(0, KeysDest, "alarm");

    // Host words before the job: a complete key is replaced by the digest,
    // and words 0 to 7 before the start and 8 to 15 after the completion
    // leave the slot invalid
    key_write(KeysDest, rand_wide());
    keys_short(j, 0, -1, KeysDest);
    run_hash(j);
    hash_slot_check(1, KeysDest, "digest over a complete host key");
    host_key = rand_wide();
    key_words(KeysDest, host_key, 0, 8);
    keys_short(j, 0, -1, KeysDest);
    run_hash(j);
    key_words(KeysDest, host_key, 8, 8);
    hash_slot_gone(1, KeysDest, "host words 0 to 7 before the job and 8 to 15 after it");

    // Words 0 to 7 before the start and 8 to 15 during the job
    key_words(KeysDest, host_key, 0, 8);
    keys_long(j, 0, -1, KeysDest);
    key_words(KeysDest, host_key, 8, 8);
    keys_cancelled(j, "host words 8 to 15 during the job");
    hash_slot_gone(1, KeysDest, "host words 0 to 7 before the job and 8 to 15 during it");

    // One word during the job
    key_write(KeysPrefix, rand_wide());
    keys_long(j, 1, KeysPrefix, KeysDest);
    key_words(KeysDest, rand_wide(), $urandom_range(0, 15), 1);
    keys_cancelled(j, "one host word during the job");
    hash_slot_gone(0, KeysDest, "one host word during the job");
    hash_slot_check(0, KeysPrefix, "prefix after a host word to the destination");

    // A complete host key written during the job stands, and so does one
    // begun during the job and completed after it
    keys_long(j, 0, KeysPrefix, KeysDest);
    host_key = rand_wide();
    key_write(KeysDest, host_key);
    keys_cancelled(j, "a complete host key during the job");
    hash_slot_check(1, KeysDest, "a complete host key written during the job");
    keys_long(j, 0, -1, KeysDest);
    host_key = rand_wide();
    key_words(KeysDest, host_key, 0, 8);
    keys_cancelled(j, "host words 0 to 7 during the job");
    key_words(KeysDest, host_key, 8, 8);
    keys[KeysDest] = host_key;
    key_valid[KeysDest] = 1'b1;
    hash_slot_check(1, KeysDest, "host words 0 to 7 during the job and 8 to 15 after it");

    // A complete host key after the job replaces the digest
    keys_short(j, 1, KeysPrefix, KeysDest);
    run_hash(j);
    key_write(KeysDest, rand_wide());
    hash_slot_check(0, KeysDest, "a complete host key after the job");

    // Both contexts name one destination: the second ends with BUSY and
    // reads nothing, a key select of the reserved slot ends with KEY, and
    // the first completes
    for (int k = 0; k < 2; k++) begin
      key_write(KeysDest, rand_wide());
      keys_long(j, k, KeysPrefix, KeysDest);
      keys_short(other, 1 - k, -1, KeysDest);
      keys_refused(other, ST_BUSY, $sformatf("HASH of context %0d to a reserved slot", 1 - k));
      keys_short(other, 1 - k, KeysDest, KeysOther);
      keys_refused(other, ST_KEY, $sformatf("HASH of context %0d with a reserved prefix", 1 - k));
      hash_slot_check(1 - k, KeysDest, "a key select of a reserved slot");
      finish_hash(j);
      if (j.sw.code != ST_OK) fail($sformatf("reserving HASH ended with %s", j.sw.code.name()));
      hash_slot_check(1 - k, KeysDest, "digest after a BUSY of the other context");
    end

    // Prefix and destination in one slot, 64 and 32 bytes
    for (int i = 0; i < 2; i++) begin
      key_write(KeysDest, rand_wide());
      keys_short(j, i, KeysDest, KeysDest);
      if (i == 0) hash_set_prefix(j, KeysDest, 64);
      run_hash(j);
      hash_slot_check(1 - i, KeysDest, "prefix equal to the destination");
    end

    // An invalid prefix slot: KEY at once, the destination untouched
    key_clear(8'(1 << KeysPrefix));
    key_write(KeysDest, rand_wide());
    keys_short(j, 0, KeysPrefix, KeysDest);
    keys_refused(j, ST_KEY, "invalid prefix slot");
    hash_slot_check(1, KeysDest, "destination after a HASH with an invalid prefix");

    keys_refused_descriptors();
    keys_meetings();
    expect_alarm(1'b0);
  endtask

  // --------------------------------------------------------------------------
  // Refused descriptors
  // --------------------------------------------------------------------------
  typedef enum int {
    REFUSE_PREFIX_ALONE,
    REFUSE_PREFIX_LEN_2,
    REFUSE_PREFIX_LEN_HIGH,
    REFUSE_LEN_BYTE_UNUSED,
    REFUSE_BYTE_2,
    REFUSE_BYTE_3,
    REFUSE_BYTE_6,
    REFUSE_BYTE_8,
    REFUSE_BYTE_11,
    REFUSE_BYTE_15,
    REFUSE_SELECT_BITS,
    REFUSE_BYTE_19,
    REFUSE_BYTE_19_NO_DEST,
    REFUSE_BYTE_22,
    REFUSE_BYTE_23,
    REFUSE_MSG_ALIGN,
    REFUSE_MSG_ALIGN_EMPTY,
    REFUSE_RESULT_ALIGN_8,
    REFUSE_RESULT_ALIGN_16,
    REFUSE_MODE_8
  } refuse_e;

  localparam int unsigned RefuseCases = 20;

  static task automatic keys_refused_descriptors();
    job_t j;
    refuse_e which;
    int k;

    key_write(KeysPrefix, rand_wide());
    key_write(KeysDest, rand_wide());
    ar_log.delete();
    aw_log.delete();
    for (int c = 0; c < RefuseCases; c++) begin
      which = refuse_e'(c);
      k = c % 2;
      keys_short(j, k, KeysPrefix, KeysDest);
      unique case (which)
        REFUSE_PREFIX_ALONE: j.desc.key_sel[1] = '0;
        REFUSE_PREFIX_LEN_2: j.desc.key_sel[0].scalar = 3'd2;
        REFUSE_PREFIX_LEN_HIGH: j.raw_xor[143] = 1'b1;
        REFUSE_LEN_BYTE_UNUSED: begin
          j.desc.key_sel[0] = '0;
          j.desc.key_sel[0].scalar = 3'd1;
        end
        REFUSE_BYTE_2: j.desc.num_bases = base_idx_t'(1);
        REFUSE_BYTE_3: j.desc.build_slot = 3'd1;
        REFUSE_BYTE_6: j.raw_xor[48+8*$urandom_range(0, 1)+$urandom_range(0, 7)] = 1'b1;
        REFUSE_BYTE_8: j.desc.slots[0] = 3'd1;
        REFUSE_BYTE_11: j.raw_xor[88+$urandom_range(0, 7)] = 1'b1;
        REFUSE_BYTE_15: j.raw_xor[127] = 1'b1;
        REFUSE_SELECT_BITS: j.raw_xor[128+16*$urandom_range(0, 1)+$urandom_range(3, 6)] = 1'b1;
        REFUSE_BYTE_19: j.desc.key_sel[1].scalar = 3'd1;
        REFUSE_BYTE_19_NO_DEST: begin
          j.desc.key_sel[0] = '0;
          j.desc.key_sel[1] = '0;
          j.raw_xor[152+$urandom_range(0, 7)] = 1'b1;
        end
        REFUSE_BYTE_22: j.raw_xor[176+$urandom_range(0, 7)] = 1'b1;
        REFUSE_BYTE_23: j.raw_xor[184+$urandom_range(0, 7)] = 1'b1;
        REFUSE_MSG_ALIGN: j.msg_offset = 64'(8 * $urandom_range(0, 7) + $urandom_range(1, 7));
        REFUSE_MSG_ALIGN_EMPTY: begin
          j.msg_len = 0;
          j.msg_offset = 64'(4);
        end
        REFUSE_RESULT_ALIGN_8, REFUSE_RESULT_ALIGN_16: begin
          j.desc.key_sel = '0;
          j.fixed_addr = 1'b1;
          j.desc.opnd_addr = hash_msg_addr(k, prod[k]) + j.msg_offset;
          j.desc.result_addr = default_result_addr(k, prod[k]) +
              ((which == REFUSE_RESULT_ALIGN_8) ? 64'd8 : 64'd16);
          j.desc.status_addr = default_status_addr(k, prod[k]);
        end
        default: j.raw_xor[3] = 1'b1;
      endcase
      keys_refused(j, ST_BAD_DESC, $sformatf("refused HASH descriptor %s", which.name()));
      if (logged(j.desc.result_addr & ~64'h1f, (j.desc.result_addr & ~64'h1f) + 64, 1'b1)) begin
        fail($sformatf("refused HASH descriptor %s wrote a result", which.name()));
      end
    end
    hash_slot_check(0, KeysDest, "destination after the refused descriptors");

    // A destination ignores the result address, and an empty message at an
    // aligned address is not read
    keys_short(j, 1, KeysPrefix, KeysDest);
    j.fixed_addr = 1'b1;
    j.desc.opnd_addr = hash_msg_addr(1, prod[1]);
    j.desc.result_addr = default_result_addr(1, prod[1]) + 64'd12;
    j.desc.status_addr = default_status_addr(1, prod[1]);
    run_hash(j);
    if (logged(j.desc.result_addr & ~64'h1f, (j.desc.result_addr & ~64'h1f) + 64, 1'b1)) begin
      fail("HASH to a key slot wrote at its result address");
    end
    j = job_hash(0, CURVE_JUBJUB, 0, rand_person());
    run_hash(j);
    hash_expect_unread(j, "HASH of an empty message");
    hash_slot_check(0, KeysDest, "destination of a HASH with a misaligned result address");
  endtask
