// ============================================================================
// test_pallas_varmul.svh : directed Pallas VARMUL smoke case
// ============================================================================

  // --------------------------------------------------------------------------
  // pallas_varmul
  // --------------------------------------------------------------------------
  // A random k on a random point in each context, k = 0 and k = q, which give
  // the identity, and x = p, which is rejected. The reference model still
  // refuses Pallas VARMUL, so each job carries the expectation of the Pallas
  // model.
  static task automatic test_pallas_varmul();
    pallas_pt_t pt = pallas_rand_point();
    fe_t encs[5] = '{pallas_encode(pt), pallas_encode(pt), pallas_encode(pt), pallas_encode(pt),
                     PALLAS_P};
    fe_t scalars[5] = '{rand_fe(), rand_fe(), '0, PALLAS_Q, rand_fe()};
    pallas_expect_t exp;
    pallas_pt_t result;
    job_t j;

    for (int i = 0; i < 5; i++) begin
      j = job_point(i % 2, MODE_VARMUL, CURVE_PALLAS, encs[i], scalars[i]);
      exp = pallas_varmul(encs[i], scalars[i]);
      j.custom_expect = 1'b1;
      j.exp = '{code: exp.code, has_result: exp.has_result, result: exp.result};
      pallas_run_counted(j);
      if (j.sw.code == ST_OK) pallas_result_point(j, result);
      $display("pallas_varmul: context %0d case %0d status %s, %0d cycles, span %0d", j.ctx, i,
               j.sw.code.name(), j.sw.cycles, j.span);
    end
  endtask
