// ============================================================================
// test_ped_model.svh : PEDHASH results and counts against the model
// ============================================================================

  // One curve per run (+curve=ed25519 or +curve=jubjub), generators in all
  // eight slots
  static task automatic test_ped_model();
    curve_e curve;
    string name = "ed25519";
    int count;
    int k;
    int lengths[11] = '{1, 2, 4, 8, 188, 190, 1324, 189, 378, 1323, 1512};
    logic commits[11] = '{0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 0};
    logic [7:0][2:0] list;
    job_t j;

    void'($value$plusargs("curve=%s", name));
    if (name == "jubjub") curve = CURVE_JUBJUB;
    else if (name == "ed25519") curve = CURVE_ED25519;
    else fail($sformatf("unknown curve %s", name));

    share_slots(curve, 0, int'(NumSlots));
    for (int s = 0; s < 4; s++) key_write(s, rand_wide());

    // Every segment count with and without r, random N within the segment
    // count and random bits past it, one job of each shape per context under
    // backpressure. Both output kinds and both sources of r run in each
    // context, and some jobs name a slot twice.
    u_mem.set_stalls(25, 25, 25, 25, 25);
    clear_queues();
    count = 0;
    for (int s = 1; s <= int'(PED_SEG_MAX); s++) begin
      for (int c = 0; c < 2; c++) begin
        if (s + c > int'(MAX_BASES)) continue;
        for (k = 0; k < 2; k++) begin
          list = ped_slot_ring(count);
          if (count % 5 == 0) list[s+c-1] = list[0];
          j = job_ped(k, curve, $urandom_range(int'(PED_SEG_BITS) * (s - 1) + 1,
                                               int'(PED_SEG_BITS) * s),
                      1'(c), 1'((s + k) % 2), list);
          ped_fill(j);
          if (c == 1 && k == s % 2) ped_key_r(j, count % 4);
          queue_jobs[k].push_back(j);
          count++;
        end
      end
    end
    run_queued();
    ped_expect_ok("segment counts");
    u_mem.set_stalls(0, 0, 0, 0, 0);
    $display("INFO %0d PEDHASH jobs of every shape matched", count);

    // Lengths at the chunk, byte and segment edges with every byte past the
    // message set. The longest message is all ones (every chunk -4) and 1,324
    // bits all zeros (every chunk +1).
    clear_queues();
    foreach (lengths[i]) begin
      k = i % 2;
      j = job_ped(k, curve, lengths[i], commits[i], 1'(i % 3 == 1), ped_slot_ring(3 * i));
      ped_fill(j, 1'b1);
      if (lengths[i] == 1512) ped_fill_message(j, 1'b1);
      if (lengths[i] == 1324) ped_fill_message(j, 1'b0);
      if (lengths[i] == 378) ped_key_r(j, 3);
      queue_jobs[k].push_back(j);
    end
    run_queued();
    ped_expect_ok("edge lengths");
    $display("INFO %0d PEDHASH jobs at edge lengths matched", $size(lengths));

    ped_measure(curve, 1'b1);
    expect_alarm(1'b0);
  endtask
