// ============================================================================
// test_ped_sapling.svh : NoteCommit and MerkleCRH against the Sapling vectors
// ============================================================================

  // Every NoteCommit with r from memory and with r from a key slot, whose
  // 512 bits reduce to r mod l, and every MerkleCRH, on the Sapling
  // generators built into slots. The results are checked against the file
  // as well as the model. The key jobs give the encoding, the others u.
  static task automatic test_ped_sapling();
    string path = "dv/tests/cases/pedersen_sapling.txt";
    ped_vector_q_t vectors;
    int unsigned errors;
    int slot_of_id[int];
    fe_t enc_of_id[int];
    int slot_numbers[$];
    point_t points[$];
    point_t [7:0] base;
    logic [7:0][2:0] list;
    int notes = 0;
    int merkles = 0;
    int count = 0;
    int k;
    int placed[$];
    job_t j;
    job_t runs[$];
    int which[$];
    bit by_key[$];
    ped_vector_t v;
    string key;

    void'($value$plusargs("pedersen_sapling=%s", path));
    vectors = ped_read_vectors(path, errors);
    if (errors != 0) fail($sformatf("%s has %0d bad lines", path, errors));

    // One slot per generator, in the order the file first names them
    foreach (vectors[i]) begin
      v = vectors[i];
      if (v.curve != CURVE_JUBJUB) fail($sformatf("vector %0d is not on Jubjub", i));
      if (v.label != "note" && v.label != "merkle") begin
        fail($sformatf("vector %0d is labelled %s", i, v.label));
      end
      if (ped_vector_bases(v, base) != 0) fail($sformatf("vector %0d has a bad base", i));
      for (int b = 0; b < int'(v.segments) + int'(v.commit); b++) begin
        if (!slot_of_id.exists(v.id[b])) begin
          if (slot_numbers.size() == int'(NumSlots)) fail("the vectors name more generators than slots");
          slot_of_id[v.id[b]] = slot_numbers.size();
          enc_of_id[v.id[b]] = v.base_enc[b];
          slot_numbers.push_back(slot_numbers.size());
          points.push_back(base[b]);
        end else if (enc_of_id[v.id[b]] != v.base_enc[b]) begin
          fail($sformatf("vector %0d gives generator %0d another encoding", i, v.id[b]));
        end
      end
    end
    ped_build_points(CURVE_JUBJUB, slot_numbers, points);

    // Jobs in both contexts, at most seven between two runs, so that each
    // key job has a key slot of its own
    clear_queues();
    foreach (vectors[i]) begin
      v = vectors[i];
      list = '0;
      for (int b = 0; b < int'(v.segments) + int'(v.commit); b++) list[b] = 3'(slot_of_id[v.id[b]]);
      for (int run = 0; run < ((v.label == "note") ? 2 : 1); run++) begin
        k = count % 2;
        j = job_ped(k, CURVE_JUBJUB, v.bit_len, v.commit, 1'(run == 0), list);
        ped_fill(j, 1'b1);
        ped_set_message(j, v.msg);
        if (v.commit) ped_set_r(j, v.r);
        if (run == 1) begin
          key_write(count % int'(NUM_KEYS),
                    wide_t'(v.r) + wide_t'(order_l(CURVE_JUBJUB)) * wide_t'(rand_fe() >> 6));
          ped_key_r(j, count % int'(NUM_KEYS));
          ped_set_r(j, rand_fe());
        end
        placed.push_back(2 * queue_jobs[k].size() + k);
        queue_jobs[k].push_back(j);
        which.push_back(i);
        by_key.push_back(run == 1);
        count++;
      end
      if (v.label == "note") notes++;
      else merkles++;
      if (placed.size() >= 6 || i == vectors.size() - 1) begin
        run_queued();
        ped_expect_ok("Sapling vectors");
        foreach (placed[q]) runs.push_back(queue_jobs[placed[q]%2][placed[q]/2]);
        placed.delete();
        clear_queues();
      end
    end
    if (notes == 0 || merkles == 0) fail("the file lacks NoteCommit or MerkleCRH vectors");

    // Results against the file
    foreach (runs[q]) begin
      v = vectors[which[q]];
      if (runs[q].result != (runs[q].desc.ped_u ? v.x : v.enc)) begin
        fail($sformatf("%s vector %0d with r from %s: result %h, the file gives %h", v.label,
                       which[q], pick_text(by_key[q], "a key slot", "memory"), runs[q].result,
                       runs[q].desc.ped_u ? v.x : v.enc));
      end
    end
    $display("INFO %0d NoteCommit and %0d MerkleCRH vectors matched in %0d jobs", notes, merkles,
             runs.size());

    key = ped_count_key(CURVE_JUBJUB, 4, 1'b1);
    if (!ref_cycles.exists(key)) fail("no NoteCommit ran");
    measured("pedhash_notecommit_jubjub_cycles", longint'(ref_cycles[key]));
    key = ped_count_key(CURVE_JUBJUB, 3, 1'b0);
    if (!ref_cycles.exists(key)) fail("no MerkleCRH ran");
    measured("pedhash_merklecrh_jubjub_cycles", longint'(ref_cycles[key]));
    expect_alarm(1'b0);
  endtask
