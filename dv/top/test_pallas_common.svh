// ============================================================================
// test_pallas_common.svh : shared steps of the Pallas tests
// ============================================================================

  // --------------------------------------------------------------------------
  // Vector file
  // --------------------------------------------------------------------------
  // Lines of every record of one kind
  static task automatic pallas_lines(input string kind, output string lines[$]);
    string path = "dv/tests/cases/pallas_vectors.txt";
    string line;
    pallas_words_t words;
    logic ok;
    int fd;

    void'($value$plusargs("pallas_vectors=%s", path));
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    lines.delete();
    while ($fgets(line, fd) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      words = pallas_split(line, ok);
      if (!ok) fail($sformatf("bad line in %s: %s", path, line));
      if (words.size() != 0 && words[0] == kind) lines.push_back(line);
    end
    $fclose(fd);
    if (lines.size() == 0) fail($sformatf("%s holds no %s records", path, kind));
  endtask

  // Field index of a record: a number of digits hex digits, or an encoding
  // given byte 0 first
  static task automatic pallas_field(input string line, input int index, input int unsigned digits,
                                     input bit enc, output wide_t value);
    pallas_words_t words;
    logic ok;
    words = pallas_split(line, ok);
    value = '0;
    if (ok && index < words.size() && enc) value = wide_t'(pallas_hex_enc(words[index], ok));
    else if (ok && index < words.size()) value = pallas_hex(words[index], digits, ok);
    if (!ok || index >= words.size()) fail($sformatf("bad vector record: %s", line));
  endtask

  // --------------------------------------------------------------------------
  // Counts
  // --------------------------------------------------------------------------
  // The counts of two jobs, both measured and equal
  static task automatic pallas_same_count(input job_t pallas_job, input job_t other_job);
    string key = cycle_key(pallas_job);
    string other = cycle_key(other_job);
    if (!ref_cycles.exists(key)) fail($sformatf("no %s ran", key));
    if (!ref_cycles.exists(other)) fail($sformatf("no %s ran", other));
    if (ref_cycles[key] != ref_cycles[other]) begin
      fail($sformatf("%s took %0d cycles, %s %0d", key, ref_cycles[key], other, ref_cycles[other]));
    end
  endtask

  // --------------------------------------------------------------------------
  // Jobs alone
  // --------------------------------------------------------------------------
  // A job with the other context idle, which must take exactly one entropy
  // word as in every REDUCE, HASH and VALIDATE
  static task automatic pallas_run_alone(inout job_t j);
    int unsigned first = u_entropy.taken.size();
    run_job(j);
    if (j.desc.mode == MODE_HASH) hash_check_count(j);
    if (u_entropy.taken.size() - first != 1) begin
      fail($sformatf("context %0d %s on %s took %0d entropy words", j.ctx, j.desc.mode.name(),
                     curve_label(j.desc.curve), u_entropy.taken.size() - first));
    end
  endtask

  // --------------------------------------------------------------------------
  // Refused descriptors
  // --------------------------------------------------------------------------
  // A curve byte other than the descriptor's curve, with the model's outcome
  static function automatic void pallas_raw_curve(inout job_t j, input logic [7:0] curve);
    j.raw_xor[15:8] = curve ^ 8'(j.desc.curve);
    if (j.desc.mode == MODE_HASH) return;
    j.custom_expect = 1'b1;
    j.exp = '{code: curve_refused(curve, j.desc.mode) ? ST_BAD_DESC : ST_NONE, has_result: 1'b0,
              result: '0};
  endfunction

  // Operand bytes that a job would read
  static function automatic int unsigned pallas_opnd_bytes(input job_t j);
    unique case (j.desc.mode)
      MODE_BATCH: return 64 * int'(j.desc.num_bases);
      MODE_HASH:  return j.msg_len;
      default:    return OPND_BYTES;
    endcase
  endfunction

  // A job that ended with BAD_DESC reports no cycles, and no operand read or
  // result write at its addresses follows the port logs' entries ar_from and
  // aw_from
  static task automatic pallas_check_refused(input job_t j, input int ar_from, input int aw_from);
    logic [63:0] opnd_end = j.desc.opnd_addr + 64'(pallas_opnd_bytes(j));
    if (j.sw.code != ST_BAD_DESC) return;
    if (j.sw.cycles != 0) begin
      fail($sformatf("context %0d index %0d %s: BAD_DESC reports %0d cycles", j.ctx, j.idx,
                     j.desc.mode.name(), j.sw.cycles));
    end
    for (int i = ar_from; i < ar_log.size(); i++) begin
      if (ar_log[i] >= j.desc.opnd_addr && ar_log[i] < opnd_end) begin
        fail($sformatf("context %0d index %0d %s: refused, but read %h", j.ctx, j.idx,
                       j.desc.mode.name(), ar_log[i]));
      end
    end
    for (int i = aw_from; i < aw_log.size(); i++) begin
      if (aw_log[i] >= j.desc.result_addr && aw_log[i] < j.desc.result_addr + 64'd32) begin
        fail($sformatf("context %0d index %0d %s: refused, but wrote %h", j.ctx, j.idx,
                       j.desc.mode.name(), aw_log[i]));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------
  // The queued BUILD jobs, every one of which computes, then the state of
  // each slot they named as the model gives it
  static task automatic pallas_build_queued();
    longint unsigned start = cycle;
    pallas_run_words();
    for (int k = 0; k < 2; k++) begin
      foreach (queue_jobs[k][i]) begin
        check_slot_state(int'(queue_jobs[k][i].desc.build_slot),
                         slots[queue_jobs[k][i].desc.build_slot].ready ? SLOT_READY : SLOT_EMPTY);
      end
    end
    check_slot_curves();
    clear_queues();
    slot_build_cycles += cycle - start;
  endtask

  // Slot base of a READY Pallas slot
  static function automatic pallas_pt_t pallas_base(input int slot);
    return pallas_slot_point(slots[slot].base);
  endfunction

  // --------------------------------------------------------------------------
  // Entropy
  // --------------------------------------------------------------------------
  // The queued jobs of both contexts, every one of which must compute. The
  // words taken in all are the sum of the words that each job's mode, curve
  // and base count take.
  static task automatic pallas_run_words();
    int unsigned first = u_entropy.taken.size();
    int unsigned expected = 0;
    run_queued();
    for (int k = 0; k < 2; k++) begin
      foreach (queue_jobs[k][i]) begin
        if (!(queue_jobs[k][i].sw.code inside {ST_OK, ST_INVALID})) begin
          fail($sformatf("context %0d %s ended with %s among jobs that compute", k,
                         cycle_key(queue_jobs[k][i]), queue_jobs[k][i].sw.code.name()));
        end
        expected += spec_entropy_words(queue_jobs[k][i].desc.mode, queue_jobs[k][i].desc.curve,
                                       int'(queue_jobs[k][i].desc.num_bases));
      end
    end
    if (u_entropy.taken.size() - first != expected) begin
      fail($sformatf("%0d entropy words taken by the queued jobs, expected %0d",
                     u_entropy.taken.size() - first, expected));
    end
  endtask

  // One job with the other context idle and its own word count
  static task automatic pallas_run_counted(inout job_t j);
    int unsigned first = u_entropy.taken.size();
    int unsigned expected = spec_entropy_words(j.desc.mode, j.desc.curve, int'(j.desc.num_bases));
    run_job(j);
    if (u_entropy.taken.size() - first != expected) begin
      fail($sformatf("context %0d %s took %0d entropy words, expected %0d", j.ctx, cycle_key(j),
                     u_entropy.taken.size() - first, expected));
    end
  endtask

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  // A result of a job that ended OK is a point of the curve: 32 zero bytes
  // for the identity, or an encoding that decodes and encodes back to itself
  static task automatic pallas_result_point(input job_t j, output pallas_pt_t pt);
    pallas_decoded_t dec;
    pt = pallas_identity();
    if (j.result == '0) return;
    dec = pallas_decode(j.result);
    if (dec.verdict != PALLAS_DEC_OK || pallas_encode(dec.pt) != j.result) begin
      fail($sformatf("context %0d %s wrote %h, not a point of Pallas", j.ctx, cycle_key(j),
                     j.result));
    end
    pt = dec.pt;
  endtask

  // An affine x of the u output: below p, and 0 or the x of a point
  static task automatic pallas_check_x(input job_t j);
    if (j.result >= PALLAS_P || (j.result != '0 && !pallas_is_square(pallas_curve_rhs(j.result))))
    begin
      fail($sformatf("context %0d %s wrote x = %h, not the x of a point of Pallas", j.ctx,
                     cycle_key(j), j.result));
    end
  endtask

  // Every queued job that ended OK with a result on the curve
  static task automatic pallas_check_points();
    pallas_pt_t pt;
    for (int k = 0; k < 2; k++) begin
      foreach (queue_jobs[k][i]) begin
        if (queue_jobs[k][i].sw.code != ST_OK || !queue_jobs[k][i].exp.has_result) continue;
        if (queue_jobs[k][i].desc.mode == MODE_PEDHASH && queue_jobs[k][i].desc.ped_u) begin
          pallas_check_x(queue_jobs[k][i]);
        end else begin
          pallas_result_point(queue_jobs[k][i], pt);
        end
      end
    end
  endtask

  // Counts that must have ended OK in both contexts
  static task automatic pallas_both_contexts(input string keys[$]);
    bit seen[2][string];
    for (int k = 0; k < 2; k++) begin
      foreach (queue_jobs[k][i]) begin
        if (queue_jobs[k][i].sw.code == ST_OK) seen[k][cycle_key(queue_jobs[k][i])] = 1'b1;
      end
    end
    foreach (keys[i]) begin
      if (!seen[0].exists(keys[i]) || !seen[1].exists(keys[i])) begin
        fail($sformatf("%s did not end OK in both contexts", keys[i]));
      end
    end
  endtask
