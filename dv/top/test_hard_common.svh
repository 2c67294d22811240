// ============================================================================
// test_hard_common.svh : entropy, RAM log and prediction steps
// ============================================================================

  // --------------------------------------------------------------------------
  // Geometry
  // --------------------------------------------------------------------------
  typedef logic [31:0] word_list_t[$];
  typedef int unsigned row_list_t[$];

  // Mask word of the BUILD that made each slot READY
  static logic [31:0] slot_mask_word[MAX_SLOTS];

  static function automatic int unsigned job_entropy_words(input job_t j);
    return int'(entropy_words(TbCfg, j.desc.mode, j.desc.curve, j.desc.num_bases));
  endfunction

  static function automatic logic [31:0] job_mask_word(input job_t j, input word_list_t words);
    return words[job_entropy_words(j)-1];
  endfunction

  // Lookup rows of a COMMIT2, COMMITN or VARMUL in the model's order
  static function automatic row_list_t predicted_rows(input job_t j, input word_list_t words);
    row_seq_t seq;
    row_list_t rows;
    entropy_seq_t taken;
    comb_masks_t [MAX_SLOTS-1:0] masks;
    foreach (words[i]) taken.push_back(words[i]);
    for (int s = 0; s < MAX_SLOTS; s++) masks[s] = slot_mask_word[s][19:0];
    seq = job_lookup_rows(j.desc, j.opnd, key_array(), taken, masks, NumSlots, 1'(j.ctx));
    foreach (seq[i]) rows.push_back(int'(seq[i]));
    return rows;
  endfunction

  // --------------------------------------------------------------------------
  // Hooks
  // --------------------------------------------------------------------------
  static function automatic logic [259:0] ram_row(input int unsigned row);
    return dut.u_comb.u_ram.mem[row];
  endfunction

  // Accesses of one direction by one context, limited to rows lo .. hi - 1
  static function automatic row_list_t logged_rows(input int k, input int unsigned lo,
                                            input int unsigned hi, input bit write);
    row_list_t rows;
    for (int i = 0; i < ram_log[k].size(); i++) begin
      if (ram_log[k][i].write == write && ram_log[k][i].row >= lo && ram_log[k][i].row < hi) begin
        rows.push_back(ram_log[k][i].row);
      end
    end
    return rows;
  endfunction

  static function automatic string first_difference(input row_list_t got, input row_list_t want);
    int unsigned n = (got.size() < want.size()) ? got.size() : want.size();
    for (int unsigned i = 0; i < n; i++) begin
      if (got[i] != want[i]) begin
        return $sformatf("access %0d reads row %0d, expected %0d", i, got[i], want[i]);
      end
    end
    if (got.size() > want.size()) begin
      return $sformatf("%0d accesses, expected %0d, the first extra one of row %0d", got.size(),
                       want.size(), got[n]);
    end
    if (got.size() != want.size()) begin
      return $sformatf("%0d accesses, expected %0d", got.size(), want.size());
    end
    return "";
  endfunction

  // --------------------------------------------------------------------------
  // Jobs with their entropy
  // --------------------------------------------------------------------------
  // The other context must be idle, so that every word taken is this job's
  static task automatic run_job_words(inout job_t j, output word_list_t words,
                               input word_list_t script);
    int unsigned first;
    if (script.size() != 0) u_entropy.push_job_words(script);
    first = u_entropy.taken.size();
    submit(j);
    wait_status(j);
    void'(u_entropy.words_since(first, words));
    u_entropy.clear_script();
    check_job(j);
    if (j.sw.code inside {ST_OK, ST_INVALID} && words.size() != job_entropy_words(j)) begin
      fail($sformatf("%s took %0d entropy words, expected %0d", cycle_key(j), words.size(),
                     job_entropy_words(j)));
    end
    if (j.desc.mode == MODE_BUILD && j.sw.code == ST_OK) begin
      slot_mask_word[j.desc.build_slot] = job_mask_word(j, words);
    end
  endtask

  // Script of a job: Z, every rho word equal to fill, then the mask word
  static function automatic word_list_t job_script(input job_t j, input logic [31:0] fill,
                                            input logic [31:0] mask_word);
    word_list_t w;
    int unsigned count = job_entropy_words(j);
    w.push_back($urandom());
    for (int unsigned i = 1; i < count; i++) w.push_back(fill);
    if (j.desc.mode inside {MODE_BUILD, MODE_VARMUL}) w[count-1] = mask_word;
    return w;
  endfunction

  static task automatic build_masked(input int k, input curve_e curve, input int slot, input point_t pt,
                              input logic [31:0] mask_word);
    job_t j = job_build(k, curve, slot, compress(pt));
    word_list_t script;
    word_list_t words;
    longint unsigned start = cycle;
    script = '{$urandom(), mask_word};
    run_job_words(j, words, script);
    slot_build_cycles += cycle - start;
    if (j.sw.code != ST_OK) fail($sformatf("BUILD of slot %0d ended with %s", slot, j.sw.code.name()));
    if (slot_mask_word[slot] != mask_word) begin
      fail($sformatf("BUILD of slot %0d took mask word %h, scripted %h", slot,
                     slot_mask_word[slot], mask_word));
    end
  endtask
