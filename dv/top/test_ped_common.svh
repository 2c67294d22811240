// ============================================================================
// test_ped_common.svh : shared steps of the PEDHASH tests
// ============================================================================

  // --------------------------------------------------------------------------
  // Jobs
  // --------------------------------------------------------------------------
  // Bases 0 to S - 1 and, for a commitment, base S in the slots given
  static function automatic job_t job_ped(input int k, input curve_e curve,
                                          input int unsigned bit_len, input logic commit,
                                          input logic u_out, input logic [7:0][2:0] slots);
    job_t j = new_job(k, MODE_PEDHASH, curve);
    logic [15:0] tag = j.desc.tag;
    j.desc = ped_desc(curve, bit_len, commit, u_out, slots);
    j.desc.tag = tag;
    return j;
  endfunction

  // Random r and message. The bits past N are set when ones_past is given
  // and random otherwise, so that a design that reads them fails.
  static function automatic void ped_fill(inout job_t j, input bit ones_past = 1'b0);
    int unsigned bit_len = int'(j.desc.msg_len);
    for (int b = 0; b < OPND_BYTES / 32; b++) j.opnd[256*b+:256] = rand_fe();
    if (ones_past) begin
      for (int unsigned k = 256 + bit_len; k < OPND_BYTES * 8; k++) j.opnd[k] = 1'b1;
    end
  endfunction

  // Message bits 0 to N - 1 all equal to value, the bits past N untouched
  static function automatic void ped_fill_message(inout job_t j, input logic value);
    for (int unsigned k = 0; k < int'(j.desc.msg_len); k++) j.opnd[256+k] = value;
  endfunction

  static function automatic void ped_set_message(inout job_t j, input ped_msg_t msg);
    for (int unsigned k = 0; k < int'(j.desc.msg_len); k++) j.opnd[256+k] = msg[k];
  endfunction

  static function automatic void ped_set_r(inout job_t j, input fe_t r);
    j.opnd[255:0] = r;
  endfunction

  // r from key slot slot instead of operand bytes 0 to 31
  static function automatic void ped_key_r(inout job_t j, input int slot);
    j.desc.key_sel[0] = '{en: 1'b1, slot: 3'(slot), scalar: 3'd0};
  endfunction

  // Slots first, first + 1, ... modulo the slot count for the bases
  static function automatic logic [7:0][2:0] ped_slot_ring(input int first);
    logic [7:0][2:0] list;
    for (int i = 0; i < MAX_BASES; i++) list[i] = 3'((first + i) % int'(NumSlots));
    return list;
  endfunction

  // Key of the compute count of one curve, segment count and commitment
  static function automatic string ped_count_key(input curve_e curve, input int segments,
                                                 input logic commit);
    job_t j = job_ped(0, curve, int'(PED_SEG_BITS) * segments, commit, 1'b0, '0);
    return cycle_key(j);
  endfunction

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------
  // BUILD of each point into its slot, both contexts at once
  static task automatic ped_build_points(input curve_e curve, input int slot_numbers[$],
                                         input point_t points[$]);
    longint unsigned start = cycle;
    clear_queues();
    foreach (slot_numbers[i]) begin
      queue_jobs[i%2].push_back(job_build(i % 2, curve, slot_numbers[i], compress(points[i])));
    end
    run_queued();
    foreach (slot_numbers[i]) begin
      if (!slots[slot_numbers[i]].ready || !pt_equal(slots[slot_numbers[i]].base, points[i])) begin
        fail($sformatf("slot %0d not built from its point", slot_numbers[i]));
      end
    end
    clear_queues();
    slot_build_cycles += cycle - start;
  endtask

  // --------------------------------------------------------------------------
  // Counts
  // --------------------------------------------------------------------------
  // One MEASURED line per segment count and commitment that ran, and a
  // failure for a shape that did not when every shape is required
  static task automatic ped_measure(input curve_e curve, input bit require_all);
    string key;
    string label;
    for (int s = 1; s <= int'(PED_SEG_MAX); s++) begin
      for (int c = 0; c < 2; c++) begin
        if (s + c > int'(MAX_BASES)) continue;
        key = ped_count_key(curve, s, 1'(c));
        label = (curve == CURVE_JUBJUB) ? "jubjub" : "ed25519";
        if (ref_cycles.exists(key)) begin
          measured($sformatf("pedhash_%s_s%0d_c%0d_cycles", label, s, c),
                   longint'(ref_cycles[key]));
        end else if (require_all) begin
          fail($sformatf("no PEDHASH of %0d segments with commitment %0d ran on %s", s, c,
                         curve.name()));
        end
      end
    end
  endtask

  // Status OK for every queued job, with the contexts that ran each count
  static task automatic ped_expect_ok(input string what);
    for (int k = 0; k < 2; k++) begin
      foreach (queue_jobs[k][i]) begin
        if (queue_jobs[k][i].sw.code != ST_OK) begin
          fail($sformatf("%s: %s in context %0d ended with %s", what,
                         cycle_key(queue_jobs[k][i]), k, queue_jobs[k][i].sw.code.name()));
        end
      end
    end
  endtask
