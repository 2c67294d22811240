// ============================================================================
// test_hard_results.svh : hardened results with corner scalars and rho
// ============================================================================

  // --------------------------------------------------------------------------
  // hard_results
  // --------------------------------------------------------------------------
  // Rho fills of the scripted words: all zero gives rho = 1, all ones the
  // largest rho, and the seeded stream one at random
  typedef enum int {
    FILL_ZERO,
    FILL_ONES,
    FILL_STREAM
  } rho_fill_e;

  // Runs one job alone with its rho words filled as asked
  static task automatic run_filled(inout job_t j, input rho_fill_e fill);
    word_list_t words;
    word_list_t script;
    unique case (fill)
      FILL_ZERO: script = job_script(j, 32'h0000_0000, $urandom());
      FILL_ONES: script = job_script(j, 32'hffff_ffff, $urandom());
      default:   script.delete();
    endcase
    run_job_words(j, words, script);
    if (fill != FILL_STREAM) begin
      for (int unsigned w = 1; w < words.size(); w++) begin
        if (words[w] != script[w]) begin
          fail($sformatf("%s took entropy word %0d as %h, scripted %h", cycle_key(j), w, words[w],
                         script[w]));
        end
      end
    end
  endtask

  static task automatic test_hard_results();
    curve_e curve;
    int first;
    fe_t l;
    fe_t corner[4];
    fe_t [7:0] s;
    job_t j;
    int k = 0;
    rho_fill_e fill;
    string path = "dv/tests/cases/ed25519_vectors.txt";
    string line;
    int fd;
    int count = 0;
    logic [255:0] seed_bytes;
    fe_t scalar;
    logic [255:0] key_bytes;

    // The all-ones 512-bit input comes from key slot 7
    key_write(7, '1);
    key_write(6, rand_wide());

    for (int ci = 0; ci < 2; ci++) begin
      curve = curve_e'(ci);
      first = 2 * ci;
      l = order_l(curve);
      corner[0] = '0;
      corner[1] = l - fe_t'(1);
      corner[2] = l;
      corner[3] = '1;
      build_masked(0, curve, first, rand_point(curve), $urandom());
      build_masked(1, curve, first + 1, rand_point(curve), $urandom());

      // COMMIT2: every corner scalar on either base, both rho extremes
      for (int v = 0; v < 4; v++) begin
        for (int f = 0; f < 2; f++) begin
          s = '0;
          s[v%2] = corner[v];
          s[1-v%2] = corner[(v+1+f)%4];
          j = job_commit(k, curve, 2, slot_list(first, first + 1), s);
          run_filled(j, rho_fill_e'(f));
          k = 1 - k;
        end
      end

      // The all-ones key as r and as v, stream entropy
      s[0] = rand_fe();
      s[1] = rand_fe();
      j = job_commit(k, curve, 2, slot_list(first, first + 1), s);
      j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd7, scalar: 3'd1};
      run_filled(j, FILL_ONES);
      j = job_commit(k, curve, 2, slot_list(first + 1, first), s);
      j.desc.key_sel[1] = '{en: 1'b1, slot: 3'd7, scalar: 3'd0};
      run_filled(j, FILL_ZERO);

      // COMMITN with one, three and eight bases
      for (int i = 0; i < 8; i++) s[i] = corner[i%4];
      j = job_commitn(k, curve, 1, slot_list(first + 1), scalar_list(corner[1], 1));
      run_filled(j, FILL_ONES);
      j = job_commitn(k, curve, 3, slot_list(first, first + 1, first), s);
      j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd7, scalar: 3'd2};
      run_filled(j, FILL_ZERO);
      for (int f = 0; f < 3; f++) begin
        j = job_commitn(f % 2, curve, 8, slot_list(first, first + 1, first, first + 1, first + 1,
                                                   first, first + 1, first), s);
        if (f == 2) j.desc.key_sel[1] = '{en: 1'b1, slot: 3'd6, scalar: 3'd5};
        run_filled(j, rho_fill_e'(f));
      end

      // VARMUL on every corner scalar and the all-ones key
      for (int v = 0; v < 5; v++) begin
        j = job_point(k, MODE_VARMUL, curve, compress(rand_point(curve)), (v < 4) ? corner[v] : '0);
        if (v == 4) j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd7, scalar: 3'd0};
        run_filled(j, rho_fill_e'(v % 2));
        k = 1 - k;
      end
      j = job_point(k, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe());
      run_filled(j, FILL_STREAM);

      // Modes without blinding, with the same extremes in their words
      j = job_reduce(k, curve, '1);
      run_filled(j, FILL_ONES);
      j = job_point(k, MODE_VALIDATE, curve, compress(rand_point(curve)));
      run_filled(j, FILL_ZERO);
      j = job_point(1 - k, MODE_VALIDATE, curve, non_square_enc(curve));
      run_filled(j, FILL_STREAM);
    end

    // Ed25519 vectors on the base point, rho at either extreme
    void'($value$plusargs("vectors=%s", path));
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    build_masked(0, CURVE_ED25519, 4, generator(CURVE_ED25519), 32'h000f_ffff);
    while ($fgets(line, fd) != 0 && count < 6) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%h %h %h", seed_bytes, scalar, key_bytes) != 3) begin
        fail($sformatf("bad vector line: %s", line));
      end
      j = job_commitn(count % 2, CURVE_ED25519, 1, slot_list(4), scalar_list(scalar, 1));
      j.custom_expect = 1'b1;
      j.exp = '{code: ST_OK, has_result: 1'b1, result: le_bytes(key_bytes)};
      fill = (count < 2) ? FILL_ZERO : (count < 4) ? FILL_ONES : FILL_STREAM;
      run_filled(j, fill);
      count++;
    end
    $fclose(fd);
    if (count == 0) fail("vector file holds no vectors");
  endtask
