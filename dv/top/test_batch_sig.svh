// ============================================================================
// test_batch_sig.svh : Ed25519 signature batches
// ============================================================================

  // --------------------------------------------------------------------------
  // Signatures
  // --------------------------------------------------------------------------
  typedef struct packed {
    fe_t a;
    fe_t r;
    fe_t s;
    fe_t k;
  } signature_t;

  static signature_t signatures[$];

  static task automatic read_signatures();
    string path = "dv/tests/cases/ed25519_batch.txt";
    string line;
    int fd;
    logic [255:0] a_bytes;
    logic [255:0] r_bytes;
    logic [255:0] s_value;
    logic [255:0] k_value;
    signature_t sig;

    void'($value$plusargs("signatures=%s", path));
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    signatures.delete();
    while ($fgets(line, fd) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      // Scanned into plain variables first, since a struct member as a
      // scan target is not written under the Verilator build
      if ($sscanf(line, "%h %h %h %h", a_bytes, r_bytes, s_value, k_value) != 4) begin
        fail($sformatf("bad signature line: %s", line));
      end
      sig.s = s_value;
      sig.k = k_value;
      sig.a = le_bytes(a_bytes);
      sig.r = le_bytes(r_bytes);
      signatures.push_back(sig);
    end
    $fclose(fd);
  endtask

  // s B = R + k A in the model
  static task automatic check_signature(input signature_t sig, input int index);
    curve_e c = CURVE_ED25519;
    point_t lhs = pt_mul(c, sig.s, generator(c));
    point_t rhs = pt_add(c, decompress(c, sig.r).pt, pt_mul(c, sig.k, decompress(c, sig.a).pt));
    if (decompress(c, sig.r).verdict != DEC_OK || decompress(c, sig.a).verdict != DEC_OK ||
        !pt_equal(lhs, rhs)) begin
      fail($sformatf("signature %0d does not verify in the model", index));
    end
  endtask

  // Records z_i R_i and z_i k_i A_i for each signature, then the generator
  // with -(sum z_i s_i) mod l. One s can be changed by delta.
  static function automatic job_t signature_batch(input int k, input int first, input int count,
                                                  input int changed, input fe_t delta,
                                                  output fe_t z_changed);
    curve_e c = CURVE_ED25519;
    fe_t l = order_l(c);
    fe_t z;
    fe_t s;
    fe_t total = '0;
    job_t j = job_batch(k, c, 2 * count + 1);
    z_changed = '0;
    for (int i = 0; i < count; i++) begin
      do z = {128'd0, $urandom(), $urandom(), $urandom(), $urandom()}; while (z == '0);
      s = signatures[first+i].s;
      if (i == changed) begin
        s = mod_add(s, delta, l);
        z_changed = z;
      end
      batch_set(j, 2 * i, signatures[first+i].r, z);
      batch_set(j, 2 * i + 1, signatures[first+i].a, mod_mul(z, signatures[first+i].k, l));
      total = mod_add(total, mod_mul(z, s, l), l);
    end
    batch_set(j, 2 * count, compress(generator(c)), mod_sub('0, total, l));
    return j;
  endfunction

  // --------------------------------------------------------------------------
  // batch_sig
  // --------------------------------------------------------------------------
  static task automatic test_batch_sig();
    job_t ok_first;
    job_t ok_second;
    job_t bad;
    fe_t z;
    fe_t unused;
    int changed;

    read_signatures();
    if (signatures.size() < 17) fail($sformatf("%0d signatures, need 17", signatures.size()));
    for (int i = 0; i < 17; i++) check_signature(signatures[i], i);

    // Five signatures in context 0, five with one s changed in context 1,
    // both queued at once, then seven in context 1
    changed = $urandom_range(0, 4);
    ok_first = signature_batch(0, 0, 5, -1, '0, unused);
    bad = signature_batch(1, 5, 5, changed, fe_t'(1), z);
    ok_second = signature_batch(1, 10, 7, -1, '0, unused);
    stage(ok_first);
    stage(bad);
    stage(ok_second);
    ring_doorbell(0);
    ring_doorbell(1);
    batch_finish(ok_first);
    batch_finish(bad);
    batch_finish(ok_second);

    expect_code(ok_first, ST_OK, "five signatures");
    expect_code(ok_second, ST_OK, "seven signatures");
    if (ok_first.result != fe_t'(1) || ok_second.result != fe_t'(1)) begin
      fail("valid signatures do not sum to the identity");
    end
    expect_code(bad, ST_MISMATCH, $sformatf("five signatures with s %0d changed", changed));
    if (bad.result != compress(pt_neg(CURVE_ED25519, pt_mul(CURVE_ED25519, z,
                                                           generator(CURVE_ED25519))))) begin
      fail($sformatf("changed signature sums to %h, expected -z B", bad.result));
    end
    batch_measure(ok_first);
    batch_measure(ok_second);
    expect_alarm(1'b0);
    fail_missed_targets();
  endtask
