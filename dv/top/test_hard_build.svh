// ============================================================================
// test_hard_build.svh : BUILD of one base under two mask words
// ============================================================================

  // --------------------------------------------------------------------------
  // hard_build
  // --------------------------------------------------------------------------
  static slot_image_t built_image[2];

  // Slot rows against the expected image, with parity and no zero word
  static task automatic check_slot_image(input int slot, input curve_e curve, input point_t base,
                                  input logic [31:0] mask_word, input int which);
    slot_image_t want;
    logic [259:0] row;
    want = build_image(curve, base, comb_masks_t'(mask_word[19:0]));
    for (int unsigned r = 0; r < SLOT_ROWS; r++) begin
      row = ram_row(SLOT_ROWS * slot + r);
      built_image[which][r] = row[255:0];
      for (int unsigned w = 0; w < 4; w++) begin
        if (row[64*w+:64] == '0) fail($sformatf("slot %0d row %0d word %0d is zero", slot, r, w));
        if (row[256+w] != ^row[64*w+:64]) begin
          fail($sformatf("slot %0d row %0d word %0d has odd parity", slot, r, w));
        end
      end
      if (row[255:0] != want[r]) begin
        fail($sformatf("slot %0d mask word %h row %0d (table %0d position %0d coordinate %0d) holds %h, expected %h",
                       slot, mask_word, r, r / 96, (r % 96) / 3, r % 3, row[255:0], want[r]));
      end
    end
  endtask

  static task automatic test_hard_build();
    curve_e curve;
    point_t pt;
    logic [31:0] masks[2];
    ram_access_t accesses[2][$];
    logic [19:0] flip;
    int slot;
    int unsigned r0, r1;
    longint unsigned walk_start = 0;
    longint unsigned walk_end = 0;

    for (int ci = 0; ci < 2; ci++) begin
      curve = curve_e'(ci);
      pt = rand_point(curve);
      slot = 5 + ci;

      // Every table mask differs between the two words
      if (ci == 0) begin
        masks[0] = $urandom();
        do flip = 20'($urandom()); while (flip[4:0] == 0 || flip[9:5] == 0 || flip[14:10] == 0 ||
                                             flip[19:15] == 0);
        masks[1] = masks[0] ^ {12'($urandom()), flip};
      end else begin
        masks[0] = 32'h0000_0000;
        masks[1] = 32'hffff_ffff;
      end

      for (int b = 0; b < 2; b++) begin
        ram_log_start();
        build_masked(1, curve, slot, pt, masks[b]);
        ram_log_on = 1'b0;
        accesses[b] = ram_log[1];
        for (int i = 0; i < accesses[b].size(); i++) begin
          if (accesses[b][i].row < NumSlots * SLOT_ROWS) begin
            if (accesses[b][i].write && walk_start == 0) walk_start = accesses[b][i].cycle;
            if (!accesses[b][i].write && walk_end == 0) walk_end = accesses[b][i].cycle;
          end
        end
        measured($sformatf("build_%s_walk_cycles", curve.name()), longint'(walk_end - walk_start));
        walk_start = 0;
        walk_end = 0;
        check_slot_image(slot, curve, pt, masks[b], b);
        $display("INFO BUILD %s mask word %h: %0d table-RAM accesses, slot rows as expected",
                 curve.name(), masks[b], accesses[b].size());
      end

      // The same rows in the same order, in either direction
      if (accesses[0].size() != accesses[1].size()) begin
        fail($sformatf("BUILD %s made %0d and %0d accesses under two masks", curve.name(),
                       accesses[0].size(), accesses[1].size()));
      end
      for (int i = 0; i < accesses[0].size(); i++) begin
        if (accesses[0][i].row != accesses[1][i].row ||
            accesses[0][i].write != accesses[1][i].write) begin
          fail($sformatf("BUILD %s access %0d: row %0d write %b, then row %0d write %b",
                         curve.name(), i, accesses[0][i].row, accesses[0][i].write,
                         accesses[1][i].row, accesses[1][i].write));
        end
        if (accesses[0][i].cycle - accesses[0][0].cycle != accesses[1][i].cycle - accesses[1][0].cycle) begin
          fail($sformatf("BUILD %s access %0d at another cycle under the second mask", curve.name(), i));
        end
      end

      // Position p under the first mask is position p ^ m1 ^ m2 under the second
      for (int unsigned t = 0; t < COMB_TABLES; t++) begin
        for (int unsigned p = 0; p < 32; p++) begin
          for (int unsigned c = 0; c < ENTRY_ROWS; c++) begin
            r0 = ENTRY_ROWS * (32 * t + p) + c;
            r1 = ENTRY_ROWS * (32 * t + (p ^ masks[0][5*t+:5] ^ masks[1][5*t+:5])) + c;
            if (built_image[0][r0] != built_image[1][r1]) begin
              fail($sformatf("BUILD %s table %0d position %0d is not the permuted entry", curve.name(),
                             t, p));
            end
          end
        end
      end
    end

    // The second tables serve commitments
    for (int ci = 0; ci < 2; ci++) begin
      job_t j;
      fe_t [7:0] s;
      s[0] = rand_fe();
      s[1] = rand_fe();
      j = job_commit(ci, curve_e'(ci), 2, slot_list(5 + ci, 5 + ci), s);
      run_job(j);
    end
  endtask
