// ============================================================================
// test_batch_model.svh : BATCH results against the model
// ============================================================================

  // --------------------------------------------------------------------------
  // Intake rows
  // --------------------------------------------------------------------------
  // After a job with valid bases the encoding rows hold the encodings as
  // read, the scalar rows c mod l and the entry rows e P in affine-Niels
  // form, and the padding records the generator with scalar zero. Every row
  // carries even parity per 64-bit word.
  static task automatic check_batch_rows(input job_t j);
    int n = int'(j.desc.num_bases);
    curve_e c = j.desc.curve;
    logic [259:0] row;
    fe_t want[BATCH_REC_ROWS];
    point_t base;
    point_t multiple;
    niels_t entry;
    for (int i = 0; i < int'(batch_padded_count(n)); i++) begin
      want[BATCH_ENC] = (i < n) ? j.recs[i].enc : compress(generator(c));
      want[BATCH_SCALAR] = (i < n) ? reduce_scalar(c, j.recs[i].scalar) : '0;
      base = batch_decode(c, want[BATCH_ENC]).pt;
      multiple = base;
      for (int e = 1; e <= BATCH_ENTRIES; e++) begin
        entry = comb_niels(c, multiple);
        for (int coord = 0; coord < ENTRY_ROWS; coord++) begin
          want[BATCH_ENTRY+ENTRY_ROWS*(e-1)+coord] = entry[coord];
        end
        multiple = pt_add(c, multiple, base);
      end
      for (int offset = 0; offset < BATCH_REC_ROWS; offset++) begin
        row = ram_row(batch_rec_row(i, offset));
        if (row[255:0] != want[offset]) begin
          fail($sformatf("%s record %0d row %0d holds %h, expected %h", cycle_key(j), i, offset,
                         row[255:0], want[offset]));
        end
        for (int w = 0; w < 4; w++) begin
          if (row[256+w] != ^row[64*w+:64]) begin
            fail($sformatf("%s record %0d row %0d has bad parity in word %0d", cycle_key(j), i,
                           offset, w));
          end
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // batch_model
  // --------------------------------------------------------------------------
  // One curve per run (+curve=ed25519 or +curve=jubjub); +batch_long=1 adds
  // the 32-record and 63-record batches
  static task automatic test_batch_model();
    curve_e curve;
    string name = "ed25519";
    int long_runs = 0;
    fe_t l;
    fe_t corner[8];
    fe_t booth[2];
    point_t pt;
    point_t t8;
    logic [16:0] seen;
    job_t j;
    int sizes[$];

    void'($value$plusargs("curve=%s", name));
    void'($value$plusargs("batch_long=%d", long_runs));
    if (name == "jubjub") curve = CURVE_JUBJUB;
    else if (name == "ed25519") curve = CURVE_ED25519;
    else fail($sformatf("unknown curve %s", name));
    l = order_l(curve);
    t8 = order8_point(curve);
    booth[0] = booth_pattern_scalar(0);
    booth[1] = booth_pattern_scalar(16);
    seen = booth_digits_seen(curve, booth[0]) | booth_digits_seen(curve, booth[1]);
    if (seen != '1) fail($sformatf("Booth scalars give the digits %b", seen));
    corner = '{'0, l - fe_t'(1), l, l + fe_t'(1), '1, booth[0], booth[1], rand_fe()};

    // One base: a multiple of l gives the identity, a random scalar a mismatch
    j = job_batch(0, curve, 1);
    batch_set(j, 0, compress(rand_point(curve)), l);
    run_batch(j);
    expect_code(j, ST_OK, "one base times l");
    if (j.result != fe_t'(1)) fail($sformatf("l P encodes as %h", j.result));
    batch_measure(j);
    j = job_batch(1, curve, 1);
    batch_set(j, 0, compress(rand_point(curve)), rand_fe());
    run_batch(j);
    expect_code(j, ST_MISMATCH, "one base with a random scalar");

    // A torsion base counts (l + 1) as 1 (DR16)
    pt = rand_point(curve);
    j = job_batch(0, curve, 2);
    batch_set(j, 0, compress(pt_add(curve, pt, t8)), l + fe_t'(1));
    batch_set(j, 1, compress(pt), l - fe_t'(1));
    run_batch(j);
    expect_code(j, ST_OK, "(l + 1)(P + T8) + (l - 1) P");
    if (j.result != compress(t8)) fail($sformatf("torsion sum %h, expected T8", j.result));
    batch_measure(j);
    j = job_batch(1, curve, 2);
    batch_set(j, 0, compress(pt_add(curve, pt, t8)), l + fe_t'(1));
    batch_set(j, 1, compress(rand_point(curve)), '0);
    run_batch(j);
    expect_code(j, ST_MISMATCH, "(l + 1)(P + T8)");
    if (j.result != compress(pt_add(curve, pt, t8))) fail("(l + 1)(P + T8) is not P + T8");

    // Booth scalars closed to the identity, then the rows left behind
    j = job_batch(0, curve, 3);
    batch_set(j, 0, compress(rand_point(curve)), booth[0]);
    batch_set(j, 1, compress(rand_point(curve)), booth[1]);
    batch_close(j);
    run_batch(j);
    expect_code(j, ST_OK, "three bases closed to the identity");
    check_batch_rows(j);

    // Corner and Booth scalars on random bases, then the same closed
    j = job_batch(1, curve, 8);
    batch_fill_random(j);
    for (int i = 0; i < 8; i++) j.recs[i].scalar = corner[i];
    run_batch(j);
    batch_measure(j);
    j = job_batch(0, curve, 8);
    batch_fill_random(j);
    for (int i = 0; i < 7; i++) j.recs[i].scalar = corner[(i+3)%8];
    batch_close(j);
    run_batch(j);
    expect_code(j, ST_OK, "eight bases closed to the identity");

    // Random records
    sizes = '{16};
    if (long_runs != 0) sizes.push_back(32);
    foreach (sizes[s]) begin
      j = job_batch(s % 2, curve, sizes[s]);
      batch_fill_random(j);
      run_batch(j);
      batch_measure(j);
    end

    // Full batches, closed to the identity, with every corner scalar
    sizes = '{64};
    if (long_runs != 0) sizes.push_back(63);
    foreach (sizes[s]) begin
      j = job_batch(1, curve, sizes[s]);
      batch_fill_random(j);
      for (int i = 0; i < 8; i++) j.recs[8*i+i%4].scalar = corner[i];
      batch_close(j);
      run_batch(j);
      expect_code(j, ST_OK, $sformatf("%0d bases closed to the identity", sizes[s]));
      batch_measure(j);
      if (sizes[s] == 64) check_batch_rows(j);
    end
    expect_alarm(1'b0);
    fail_missed_targets();
  endtask
