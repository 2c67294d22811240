// ============================================================================
// test_hard_rows.svh : table-RAM lookup rows against the prediction
// ============================================================================

  // --------------------------------------------------------------------------
  // hard_rows
  // --------------------------------------------------------------------------
  // k-table lookups of VARMUL: four-row reads of one entry, in scratch
  // offsets 0 to 31, after the last write there, which ends the table's Gray
  // walk. Other reads of those rows are listed and left out.
  static function automatic row_list_t varmul_logged_rows(input int k);
    row_list_t reads;
    row_list_t rows;
    int unsigned lo = int'(scratch_row(TbCfg, 1'(k)));
    int last_write = -1;
    int i = 0;
    for (int a = 0; a < ram_log[k].size(); a++) begin
      if (ram_log[k][a].write && ram_log[k][a].row >= lo && ram_log[k][a].row < lo + 32) begin
        last_write = a;
      end
    end
    for (int a = last_write + 1; a < ram_log[k].size(); a++) begin
      if (!ram_log[k][a].write && ram_log[k][a].row >= lo && ram_log[k][a].row < lo + 32) begin
        reads.push_back(ram_log[k][a].row);
      end
    end
    while (i < reads.size()) begin
      if (i + 3 < reads.size() && (reads[i] - lo) % 4 == 0 && reads[i+1] == reads[i] + 1 &&
          reads[i+2] == reads[i] + 2 && reads[i+3] == reads[i] + 3) begin
        for (int c = 0; c < 4; c++) rows.push_back(reads[i+c]);
        i += 4;
      end else begin
        $display("INFO context %0d read k-table row %0d outside a four-row lookup", k,
                 reads[i] - lo);
        i++;
      end
    end
    return rows;
  endfunction

  // Runs a job alone with the RAM log on and checks its lookup rows
  static task automatic run_rows(inout job_t j, input word_list_t script, output row_list_t rows);
    word_list_t words;
    row_list_t want;
    string diff;
    ram_log_start();
    run_job_words(j, words, script);
    ram_log_on = 1'b0;
    if (j.desc.mode == MODE_VARMUL) rows = varmul_logged_rows(j.ctx);
    else rows = logged_rows(j.ctx, 0, NumSlots * SLOT_ROWS, 1'b0);
    want = predicted_rows(j, words);
    diff = first_difference(rows, want);
    if (diff != "") fail($sformatf("%s on context %0d: %s", cycle_key(j), j.ctx, diff));
    $display("INFO %s context %0d: %0d lookup rows as predicted", cycle_key(j), j.ctx, rows.size());
  endtask

  // The same job twice with fresh entropy: equal results, other rows
  static task automatic run_twice(input job_t j);
    job_t first = j;
    job_t second = j;
    row_list_t rows[2];
    word_list_t none;
    run_rows(first, none, rows[0]);
    run_rows(second, none, rows[1]);
    if (first.result != second.result) fail($sformatf("%s results differ", cycle_key(j)));
    if (first_difference(rows[0], rows[1]) == "") fail($sformatf("%s read the same rows with other entropy", cycle_key(j)));
  endtask

  // k-table writes of VARMUL in scratch offsets 0 to 31, in order
  static function automatic row_list_t varmul_table_writes(input int k);
    int unsigned lo = int'(scratch_row(TbCfg, 1'(k)));
    return logged_rows(k, lo, lo + 32, 1'b1);
  endfunction

  // One VARMUL under masks 0, 3 and 5, which between them flip every mask
  // bit: equal results and k-table write rows
  localparam int unsigned WalkRuns = 3;
  localparam logic [2:0] WalkMasks[WalkRuns] = '{3'd0, 3'd3, 3'd5};

  static task automatic run_walk(input job_t j);
    job_t runs[WalkRuns];
    row_list_t writes[WalkRuns];
    row_list_t rows;
    logic [31:0] fill = $urandom();
    string diff;
    for (int m = 0; m < WalkRuns; m++) begin
      runs[m] = j;
      run_rows(runs[m], job_script(runs[m], fill, ($urandom() & 32'hffff_fff8) | 32'(WalkMasks[m])),
               rows);
      if (u_entropy.taken[$][2:0] != WalkMasks[m]) begin
        fail($sformatf("%s took mask %0d, scripted %0d", cycle_key(j), u_entropy.taken[$][2:0],
                       WalkMasks[m]));
      end
      writes[m] = varmul_table_writes(j.ctx);
    end

    if (writes[0].size() == 0) fail($sformatf("%s wrote no k-table row", cycle_key(j)));
    for (int m = 1; m < WalkRuns; m++) begin
      if (runs[m].result != runs[0].result) begin
        fail($sformatf("%s result under mask %0d differs from mask 0", cycle_key(j), WalkMasks[m]));
      end
      diff = first_difference(writes[m], writes[0]);
      if (diff != "") fail($sformatf("%s k-table writes under mask %0d against mask 0: %s",
                                     cycle_key(j), WalkMasks[m], diff));
    end
    $display("INFO %s context %0d: %0d k-table writes, equal under masks 0, 3 and 5",
             cycle_key(j), j.ctx, writes[0].size());
  endtask

  static task automatic test_hard_rows();
    curve_e curve;
    int first;
    fe_t [7:0] s;
    job_t j;
    row_list_t rows;
    word_list_t none;

    key_write(2, rand_wide());
    for (int ci = 0; ci < 2; ci++) begin
      curve = curve_e'(ci);
      first = 3 * ci;
      build_masked(0, curve, first, rand_point(curve), $urandom());
      build_masked(1, curve, first + 1, rand_point(curve), $urandom());
      build_masked(0, curve, first + 2, rand_point(curve), (ci == 0) ? 32'h0 : 32'hffff_ffff);

      // COMMIT2 on both contexts, stream and extreme rho
      for (int i = 0; i < 8; i++) s[i] = rand_fe();
      j = job_commit(0, curve, 2, slot_list(first, first + 1), s);
      run_rows(j, none, rows);
      j = job_commit(1, curve, 2, slot_list(first + 2, first), s);
      run_rows(j, job_script(j, 32'h0, 32'h0), rows);
      j = job_commit(0, curve, 2, slot_list(first + 1, first + 1), s);
      j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd2, scalar: 3'd1};
      run_rows(j, job_script(j, 32'hffff_ffff, 32'h0), rows);

      // COMMITN with one, three and eight bases
      j = job_commitn(1, curve, 1, slot_list(first + 2), s);
      run_rows(j, none, rows);
      j = job_commitn(0, curve, 3, slot_list(first + 1, first, first + 2), s);
      j.desc.key_sel[1] = '{en: 1'b1, slot: 3'd2, scalar: 3'd0};
      run_rows(j, none, rows);
      j = job_commitn(1, curve, 8, slot_list(first, first + 1, first + 2, first, first + 1,
                                             first + 2, first, first), s);
      run_rows(j, none, rows);

      // VARMUL with four mask values per curve, every value over both
      for (int m = 4 * ci; m < 4 * ci + 4; m++) begin
        j = job_point(m % 2, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe());
        run_rows(j, job_script(j, $urandom(), ($urandom() & 32'hffff_fff8) | 32'(m)), rows);
      end

      // k-table walk of one job under every mask
      run_walk(job_point(ci, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe()));

      // Fresh entropy, equal results, other rows
      run_twice(job_commit(0, curve, 2, slot_list(first, first + 1), s));
      run_twice(job_commitn(1, curve, 3, slot_list(first + 2, first + 1, first), s));
      run_twice(job_point(0, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe()));
    end
  endtask
