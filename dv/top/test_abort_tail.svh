// ============================================================================
// test_abort_tail.svh : abort of VARMUL during its final inversion
// ============================================================================

  // --------------------------------------------------------------------------
  // abort_tail
  // --------------------------------------------------------------------------
  // The compute phase starts at the first frame boundary of the context after
  // its last entropy word, so an offset from that word places the abort
  // within a few cycles of the intended compute cycle.
  static task automatic test_abort_tail();
    curve_e curve;
    string name;
    job_t j, other;
    fe_t k;
    longint unsigned last_word, compute;
    int unsigned before_end[3] = '{4600, 2800, 900};

    u_mem.set_stalls(0, 0, 0, 0, 0);
    for (int ci = 0; ci < 2; ci++) begin
      curve = curve_e'(ci);
      name  = (curve == CURVE_JUBJUB) ? "jubjub" : "ed25519";
      k     = rand_fe();

      // Reference run for the compute count
      j = job_point(0, MODE_VARMUL, curve, compress(rand_point(curve)), k);
      run_job(j);
      compute = j.sw.cycles;

      // Aborts in the inversion, the other context running a VARMUL
      foreach (before_end[p]) begin
        other = job_point(1, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe());
        submit(other);
        j = job_point(0, MODE_VARMUL, curve, compress(rand_point(curve)), k);
        start_held(j, 1, last_word);
        while (cycle < last_word + compute - before_end[p]) @(posedge clk);
        abort_checked(j, $sformatf("tail_%s_%0d", name, before_end[p]));
        wait_status(other);
        check_job(other);
      end

      // The context runs the next VARMUL in full
      j = job_point(0, MODE_VARMUL, curve, compress(rand_point(curve)), k);
      run_job(j);
      if (j.sw.cycles != compute) begin
        fail($sformatf("%s VARMUL after the aborts took %0d cycles, before %0d", name,
                       j.sw.cycles, compute));
      end
    end
    expect_alarm(1'b0);
  endtask
