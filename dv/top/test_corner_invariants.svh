// ============================================================================
// test_corner_invariants.svh : group order, identity and range corners
// ============================================================================

  // Jubjub VARMUL compute cycles and inversion length, from the cycle-count
  // tables of the microcode description. Only the affine result and its
  // encoding (96 cycles) follow the inversion.
  localparam longint InvVarmulCycles = 32217;
  localparam longint InvLength = 5600;
  localparam longint InvTail = 96;

  static task automatic inv_expect(input job_t j, input fe_t value, input string what);
    if (j.sw.code != ST_OK || j.result != value) begin
      fail($sformatf("%s %s: status %s result %h, expected OK and %h", j.desc.curve.name(), what,
                     j.sw.code.name(), j.result, value));
    end
  endtask

  static task automatic inv_on_curve(input job_t j);
    decoded_t dec = decompress(j.desc.curve, j.result);
    if (dec.verdict != DEC_OK || !on_curve(j.desc.curve, dec.pt)) begin
      fail($sformatf("%s %s result %h is not a valid point (%s)", j.desc.curve.name(),
                     j.desc.mode.name(), j.result, dec.verdict.name()));
    end
  endtask

  static task automatic inv_corners(input curve_e curve);
    fe_t l = order_l(curve);
    fe_t id_enc = compress(identity());
    fe_t top_y = {1'b0, {255{1'b1}}};
    int first = 2 * int'(curve);
    point_t pt[2];
    point_t sum;
    fe_t [7:0] s;
    job_t j;
    int at[12][2];

    pt[0] = rand_point(curve);
    pt[1] = rand_point(curve);
    clear_queues();

    // Points the block validates, then k = 0, 1, l - 1 and l on them
    at[0] = '{0, queue_jobs[0].size()};
    queue_jobs[0].push_back(job_point(0, MODE_VALIDATE, curve, compress(pt[0])));
    at[1] = '{1, queue_jobs[1].size()};
    queue_jobs[1].push_back(job_point(1, MODE_VALIDATE, curve, compress(pt[1])));
    at[2] = '{0, queue_jobs[0].size()};
    queue_jobs[0].push_back(job_point(0, MODE_VARMUL, curve, compress(pt[0]), '0));
    at[3] = '{1, queue_jobs[1].size()};
    queue_jobs[1].push_back(job_point(1, MODE_VARMUL, curve, compress(pt[1]), fe_t'(1)));
    at[4] = '{0, queue_jobs[0].size()};
    queue_jobs[0].push_back(job_point(0, MODE_VARMUL, curve, compress(pt[0]), l - fe_t'(1)));
    at[5] = '{1, queue_jobs[1].size()};
    queue_jobs[1].push_back(job_point(1, MODE_VARMUL, curve, compress(pt[1]), l));

    // The all-ones 512-bit key as k of VARMUL and as r of COMMIT2
    j = job_point(0, MODE_VARMUL, curve, compress(pt[0]), rand_fe());
    j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd1, scalar: 3'd0};
    at[6] = '{0, queue_jobs[0].size()};
    queue_jobs[0].push_back(j);
    s = '0;
    s[0] = rand_fe();
    j = job_commit(1, curve, 2, slot_list(first, first + 1), s);
    j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd1, scalar: 3'd1};
    at[7] = '{1, queue_jobs[1].size()};
    queue_jobs[1].push_back(j);

    // Identity doubled through every comb column, and an output of COMMITN
    s = '0;
    s[1] = l;
    at[8] = '{1, queue_jobs[1].size()};
    queue_jobs[1].push_back(job_commit(1, curve, 2, slot_list(first, first + 1), s));
    for (int i = 0; i < 3; i++) s[i] = rand_fe();
    at[9] = '{0, queue_jobs[0].size()};
    queue_jobs[0].push_back(job_commitn(0, curve, 3, slot_list(first + 1, first, first + 1), s));

    // y = 2^255 - 1, the largest y an encoding holds, with either sign
    at[10] = '{1, queue_jobs[1].size()};
    queue_jobs[1].push_back(job_point(1, MODE_VALIDATE, curve, top_y));
    at[11] = '{1, queue_jobs[1].size()};
    queue_jobs[1].push_back(job_point(1, MODE_VALIDATE, curve, {1'b1, top_y[254:0]}));
    run_queued();

    // Group order times each validated point
    for (int i = 0; i < 2; i++) begin
      j = queue_jobs[at[i][0]][at[i][1]];
      if (j.sw.code != ST_OK) fail($sformatf("%s point %0d not validated", curve.name(), i));
      if (!is_identity(pt_mul(curve, l, pt[i]))) begin
        fail($sformatf("%s: l times validated point %0d is not the identity", curve.name(), i));
      end
    end
    inv_expect(queue_jobs[at[2][0]][at[2][1]], id_enc, "VARMUL with k = 0");
    inv_expect(queue_jobs[at[3][0]][at[3][1]], compress(pt[1]), "VARMUL with k = 1");
    inv_expect(queue_jobs[at[5][0]][at[5][1]], id_enc, "VARMUL with k = l");
    j = queue_jobs[at[4][0]][at[4][1]];
    inv_on_curve(j);
    sum = pt_add(curve, decompress(curve, j.result).pt, pt[0]);
    if (!is_identity(sum)) fail($sformatf("%s: (l - 1)P + P is not the identity", curve.name()));
    inv_expect(queue_jobs[at[8][0]][at[8][1]], id_enc, "COMMIT2 with scalars 0 and l");

    // Every point output on the curve and in the subgroup
    for (int i = 6; i < 10; i++) begin
      if (i != 8) inv_on_curve(queue_jobs[at[i][0]][at[i][1]]);
    end
    inv_on_curve(queue_jobs[at[3][0]][at[3][1]]);
    for (int i = 10; i < 12; i++) begin
      j = queue_jobs[at[i][0]][at[i][1]];
      if (j.sw.code != ST_INVALID) fail($sformatf("%s: y = 2^255 - 1 accepted", curve.name()));
    end
    clear_queues();
  endtask

  // Abort of a context 1 VARMUL in its inversion while context 0 computes
  static task automatic inv_abort();
    job_t busy, j, again;
    point_t pt = rand_point(CURVE_JUBJUB);
    fe_t k = rand_fe();
    longint unsigned last_accept = desc_accept[1];
    longint unsigned into;
    status_word_t sw;

    busy = job_point(0, MODE_VARMUL, CURVE_JUBJUB, compress(rand_point(CURVE_JUBJUB)), rand_fe());
    submit(busy);
    j = job_point(1, MODE_VARMUL, CURVE_JUBJUB, compress(pt), k);
    submit(j);
    wait_accept(1, last_accept);
    into = InvVarmulCycles - InvTail - InvLength / 2;
    repeat (int'(into)) @(posedge clk);
    abort_ctx(1);
    read_status(busy, sw);
    if (sw.code != ST_NONE) fail("context 0 finished before the abort");
    read_status(j, sw);
    if (sw.code != ST_NONE) fail("context 1 finished before the abort");
    aborted_job_checks(j, 1'b1);
    $display("INFO context 1 aborted %0d cycles after its descriptor, status reports %0d cycles",
             abort_cycle[1] - desc_accept[1], j.sw.cycles);
    wait_status(busy);
    check_job(busy);
    ring_restart(1);
    again = job_point(1, MODE_VARMUL, CURVE_JUBJUB, compress(pt), k);
    run_job(again);
    inv_on_curve(again);
  endtask

  static task automatic test_corner_invariants();
    key_write(1, '1);
    build_random(CURVE_ED25519, 0, 2);
    build_random(CURVE_JUBJUB, 2, 2);
    inv_corners(CURVE_JUBJUB);
    inv_corners(CURVE_ED25519);
    inv_abort();
  endtask
