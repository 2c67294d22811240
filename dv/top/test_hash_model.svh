// ============================================================================
// test_hash_model.svh : HASH digests and counts against the model
// ============================================================================

  // --------------------------------------------------------------------------
  // Vectors
  // --------------------------------------------------------------------------
  typedef struct {
    int unsigned  prefix;
    int unsigned  len;
    logic [127:0] person;
    key_t         key;
    logic [31:0]  seed;
    wide_t        digest;
    fe_t          scalar[2];
  } hash_vector_t;

  static hash_vector_t hash_vectors[$];

  static task automatic read_hash_vectors();
    string path = "dv/tests/cases/blake2b_vectors.txt";
    string line;
    int fd;
    hash_vector_t v;
    logic [127:0] person_hex;
    logic [511:0] key_hex;
    logic [511:0] digest_hex;
    logic [255:0] ed_hex;
    logic [255:0] jj_hex;

    void'($value$plusargs("blake2b_vectors=%s", path));
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    hash_vectors.delete();
    while ($fgets(line, fd) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d %h %h %h %h %h %h", v.prefix, v.len, person_hex, key_hex, v.seed,
                  digest_hex, ed_hex, jj_hex) != 8) begin
        fail($sformatf("bad vector line: %s", line));
      end
      v.person = 128'(text_bytes(512'(person_hex), 16));
      v.key = key_t'(text_bytes(key_hex, 64));
      v.digest = text_bytes(digest_hex, 64);
      v.scalar[CURVE_ED25519] = fe_t'(text_bytes(512'(ed_hex), 32));
      v.scalar[CURVE_JUBJUB] = fe_t'(text_bytes(512'(jj_hex), 32));
      hash_vectors.push_back(v);
    end
    $fclose(fd);
    if (hash_vectors.size() == 0) fail($sformatf("%s holds no vectors", path));
  endtask

  static function automatic job_t vector_job(input int k, input curve_e curve, input hash_vector_t v);
    job_t j = job_hash(k, curve, v.len, v.person);
    j.msg_seed = v.seed;
    return j;
  endfunction

  // The digest and scalar of a finished job against its vector
  static task automatic vector_check(input job_t j, input hash_vector_t v, input int index);
    if (j.digest != v.digest) fail($sformatf("model digest of vector %0d differs from the file", index));
    if (!j.desc.key_sel[1].en && j.result != v.scalar[j.desc.curve]) begin
      fail($sformatf("vector %0d: scalar %h, the file gives %h", index, j.result,
                     v.scalar[j.desc.curve]));
    end
  endtask

  // --------------------------------------------------------------------------
  // hash_model
  // --------------------------------------------------------------------------
  // One curve per run (+curve=ed25519 or +curve=jubjub)
  static task automatic test_hash_model();
    curve_e curve;
    string name;
    int first;
    int long_index;
    int count;
    int where[$];
    int slot;
    int prefix_slots[4] = '{0, 1, 6, 7};
    job_t j;
    job_t check[2];
    hash_vector_t v;
    hash_vector_t group[$];
    fe_t [7:0] s;
    string key;

    name = "ed25519";
    void'($value$plusargs("curve=%s", name));
    if (name == "jubjub") curve = CURVE_JUBJUB;
    else if (name == "ed25519") curve = CURVE_ED25519;
    else fail($sformatf("unknown curve %s", name));
    first = 2 * int'(curve);

    read_hash_vectors();
    share_slots(curve, first, 2);
    hash_probe_setup(curve, first);

    // Vectors without prefix to a scalar, under backpressure on both
    // contexts; one of the two 65,535-byte vectors per curve
    u_mem.set_stalls(25, 25, 25, 25, 25);
    long_index = 0;
    count = 0;
    clear_queues();
    where.delete();
    foreach (hash_vectors[i]) begin
      v = hash_vectors[i];
      if (v.prefix != 0) continue;
      if (v.len == HashMaxLen) begin
        if (long_index++ != int'(curve)) continue;
      end
      j = vector_job(count % 2, curve, v);
      where.push_back(i);
      queue_jobs[count%2].push_back(j);
      count++;
    end
    hash_run_queued();
    for (int i = 0; i < count; i++) begin
      vector_check(queue_jobs[i%2][i/2], hash_vectors[where[i]], where[i]);
    end
    $display("INFO %0d vectors without prefix matched", count);

    // Short vectors without prefix to a key slot, the key read back by
    // COMMIT2 with both key selects
    clear_queues();
    count = 0;
    foreach (hash_vectors[i]) begin
      v = hash_vectors[i];
      if (v.prefix != 0 || v.len > 256 || count == 4) continue;
      j = vector_job(count / 2, curve, v);
      hash_set_dest(j, 2 + count);
      queue_jobs[count/2].push_back(j);
      count++;
    end
    hash_run_queued();
    clear_queues();
    for (int k = 0; k < 2; k++) begin
      s = '0;
      j = job_commit(k, curve, 2, slot_list(first, first + 1), s);
      j.desc.key_sel[0] = '{en: 1'b1, slot: 3'(2 + 2 * k), scalar: 3'd0};
      j.desc.key_sel[1] = '{en: 1'b1, slot: 3'(3 + 2 * k), scalar: 3'd1};
      queue_jobs[k].push_back(j);
    end
    run_queued();

    // Vectors with a 32- or 64-byte prefix, four at a time: prefixes in key
    // slots 0, 1, 6 and 7, digests into slots 2 to 5, then a COMMIT2 of
    // each context on two of them
    where.delete();
    foreach (hash_vectors[i]) if (hash_vectors[i].prefix != 0) where.push_back(i);
    group.delete();
    count = 0;
    foreach (where[w]) begin
      group.push_back(hash_vectors[where[w]]);
      if (group.size() < 4 && w + 1 < where.size()) continue;
      clear_queues();
      foreach (group[g]) key_write(prefix_slots[g], group[g].key);
      foreach (group[g]) begin
        j = vector_job(g / 2, curve, group[g]);
        hash_set_prefix(j, prefix_slots[g], group[g].prefix);
        hash_set_dest(j, 2 + g);
        queue_jobs[g/2].push_back(j);
      end
      hash_run_queued();
      foreach (group[g]) vector_check(queue_jobs[g/2][g%2], group[g], count + g);
      clear_queues();
      for (int k = 0; k < 2; k++) begin
        if (2 * k >= group.size()) continue;
        s = '0;
        s[0] = rand_fe();
        s[1] = rand_fe();
        j = job_commit(k, curve, 2, slot_list(first + k, first + 1 - k), s);
        j.desc.key_sel[0] = '{en: 1'b1, slot: 3'(2 + 2 * k), scalar: 3'd0};
        if (2 * k + 1 < group.size()) begin
          j.desc.key_sel[1] = '{en: 1'b1, slot: 3'(3 + 2 * k), scalar: 3'd1};
        end
        queue_jobs[k].push_back(j);
      end
      run_queued();
      count += group.size();
      group.delete();
    end
    $display("INFO %0d vectors with a prefix matched through COMMIT2", count);
    u_mem.set_stalls(0, 0, 0, 0, 0);

    // Random lengths, offsets and personalizations, both output kinds, a
    // prefix equal to the destination, and a derived key read back by
    // VARMUL in context 1 while context 0 checks another by COMMIT2
    key_write(0, rand_wide());
    key_write(1, rand_wide());
    key_write(7, rand_wide());
    clear_queues();
    for (int i = 0; i < 8; i++) begin
      j = job_hash(i % 2, curve, (i < 2) ? 128 * $urandom_range(1, 6) : $urandom_range(1, 1100),
                   (i == 3) ? person_text("Zcash_RedJubjubH") : rand_person());
      if (i >= 4) begin
        hash_set_prefix(j, (i == 7) ? 7 : i % 2, (i % 3 == 0) ? 64 : 32);
        hash_set_dest(j, i);
      end
      queue_jobs[i%2].push_back(j);
    end
    hash_run_queued();
    clear_queues();
    s = '0;
    s[0] = rand_fe();
    j = job_commit(0, curve, 2, slot_list(first, first + 1), s);
    j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd6, scalar: 3'd1};
    j.desc.key_sel[1] = '{en: 1'b1, slot: 3'd5, scalar: 3'd0};
    queue_jobs[0].push_back(j);
    j = job_point(1, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe());
    j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd7, scalar: 3'd0};
    queue_jobs[1].push_back(j);
    run_queued();
    clear_queues();

    // One block with and without a prefix, the empty message and a prefix
    // alone, each in both contexts
    key_write(0, rand_wide());
    for (int i = 0; i < 6; i++) begin
      j = job_hash(i % 2, curve, (i < 2) ? 0 : (i < 4) ? 96 : 0, rand_person());
      if (i >= 2) begin
        hash_set_prefix(j, 0, (i < 4) ? 32 : 64);
        hash_set_dest(j, 2 + i);
      end
      queue_jobs[i%2].push_back(j);
    end
    hash_run_queued();
    clear_queues();

    // Budgets of the interface specification
    begin
      key = $sformatf("HASH_%s_SCALAR_1", curve.name());
      if (!ref_cycles.exists(key)) fail("no one-block HASH to a scalar ran");
      measured({"hash_", curve_label(curve), "_scalar_1_cycles"}, longint'(ref_cycles[key]));
      if (ref_cycles[key] > HashOneBlockScalarTarget) begin
        target_missed($sformatf("one-block HASH to a scalar on %s: %0d cycles", name,
                                ref_cycles[key]));
      end
      key = $sformatf("HASH_%s_KEY_1", curve.name());
      if (!ref_cycles.exists(key)) fail("no one-block HASH to a key slot ran");
      measured({"hash_", curve_label(curve), "_key_1_cycles"}, longint'(ref_cycles[key]));
      if (ref_cycles[key] > HashOneBlockKeyTarget) begin
        target_missed($sformatf("one-block HASH with prefix to a key slot on %s: %0d cycles",
                                name, ref_cycles[key]));
      end
      key = $sformatf("HASH_%s_SCALAR_512", curve.name());
      if (!ref_cycles.exists(key)) fail("no 65,535-byte HASH ran");
      measured({"hash_", curve_label(curve), "_scalar_512_cycles"}, longint'(ref_cycles[key]));
      if (ref_cycles[key] > HashLongTarget) begin
        target_missed($sformatf("65,535-byte HASH on %s: %0d cycles", name, ref_cycles[key]));
      end
    end
    if (hash_reduce_part.exists(curve)) begin
      measured({"hash_", curve_label(curve), "_reduce_cycles"}, longint'(hash_reduce_part[curve]));
    end
    foreach (ref_cycles[k]) begin
      if (k.substr(0, 4) == "HASH_") $display("INFO %s: %0d compute cycles", k, ref_cycles[k]);
    end
    expect_alarm(1'b0);
    fail_missed_targets();
  endtask
