// ============================================================================
// test_batch_common.svh : shared steps of the BATCH tests
// ============================================================================

`ifdef TB_TOP_MODULE_ITEMS
  // --------------------------------------------------------------------------
  // Batch-area bit flip
  // --------------------------------------------------------------------------
  // Flips one bit of a row right after the armed context has written it the
  // given number of times. The RAM takes the write on the edge, so the flip
  // waits for the next falling edge.
  bit              batch_flip_armed   = 1'b0;
  bit              batch_flip_pending = 1'b0;
  int unsigned     batch_flip_row;
  int unsigned     batch_flip_bit;
  int unsigned     batch_flip_writes;
  int              batch_flip_ctx;
  longint unsigned batch_flip_cycle   = 0;

  always @(posedge clk) begin
    if (rst_n && batch_flip_armed && dut.u_comb.u_ram.req_i && dut.u_comb.u_ram.we_i &&
        int'(dut.u_comb.u_ram.addr_i) == batch_flip_row &&
        int'(dut.u_comb.owner) == batch_flip_ctx) begin
      if (batch_flip_writes > 1) begin
        batch_flip_writes--;
      end else begin
        batch_flip_armed   = 1'b0;
        batch_flip_pending = 1'b1;
      end
    end
  end

  always @(negedge clk) begin
    if (batch_flip_pending) begin
      dut.u_comb.u_ram.flip_bit(batch_flip_row, batch_flip_bit);
      batch_flip_pending = 1'b0;
      batch_flip_cycle   = cycle;
    end
  end
`else

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  typedef int int_list_t[$];

  static bit batch_measured[string];

  static function automatic string curve_label(input curve_e curve);
    if (curve == CURVE_PALLAS) return "pallas";
    return (curve == CURVE_JUBJUB) ? "jubjub" : "ed25519";
  endfunction

  static function automatic job_t job_batch(input int k, input curve_e curve, input int n);
    job_t j = new_job(k, MODE_BATCH, curve);
    j.desc.num_bases = base_idx_t'(n);
    return j;
  endfunction

  static function automatic void batch_set(inout job_t j, input int i, input fe_t enc,
                                           input fe_t scalar);
    j.recs[i] = '{scalar: scalar, enc: enc};
  endfunction

  // Compute count budget of a Pallas batch of 64 bases
  localparam longint PallasBatchCycleLimit = 400000;

  // Encoding of a random point of the job's curve, in the subgroup on the
  // Edwards curves
  static function automatic fe_t batch_rand_enc(input curve_e curve);
    if (curve == CURVE_PALLAS) return pallas_encode(pallas_rand_point());
    return compress(rand_point(curve));
  endfunction

  // Subgroup points and 256-bit scalars from record first on
  static function automatic void batch_fill_random(inout job_t j, input int first = 0);
    for (int i = first; i < int'(j.desc.num_bases); i++) begin
      batch_set(j, i, batch_rand_enc(j.desc.curve), rand_fe());
    end
  endfunction

  // Multiples 1 P to n P of one random point, for records that no result
  // check reads
  static function automatic void batch_fill_multiples(inout job_t j);
    point_t base;
    point_t pt;
    pallas_pt_t pallas_base;
    pallas_pt_t pallas_multiple;
    if (j.desc.curve == CURVE_PALLAS) begin
      pallas_base = pallas_rand_point();
      pallas_multiple = pallas_base;
      for (int i = 0; i < int'(j.desc.num_bases); i++) begin
        batch_set(j, i, pallas_encode(pallas_multiple), rand_fe());
        pallas_multiple = pallas_add(pallas_multiple, pallas_base);
      end
      return;
    end
    base = rand_point(j.desc.curve);
    pt = base;
    for (int i = 0; i < int'(j.desc.num_bases); i++) begin
      batch_set(j, i, compress(pt), rand_fe());
      pt = pt_add(j.desc.curve, pt, base);
    end
  endfunction

  // The last record cancels the sum of the others, which must be subgroup
  // points: their sum times l - 1
  static function automatic void batch_close(inout job_t j);
    int n = int'(j.desc.num_bases);
    curve_e c = j.desc.curve;
    batch_scalars_t k;
    batch_points_t base;
    point_t sum;
    batch_expect_t first;
    if (c == CURVE_PALLAS) begin
      first = pallas_expect_batch(n - 1, j.recs);
      if (first.result == '0) batch_set(j, n - 1, batch_rand_enc(c), PALLAS_Q);
      else batch_set(j, n - 1, first.result, PALLAS_Q - fe_t'(1));
      return;
    end
    for (int i = 0; i < n - 1; i++) begin
      base[i] = batch_decode(c, j.recs[i].enc).pt;
      k[i] = reduce_scalar(c, j.recs[i].scalar);
    end
    sum = batch_sum(c, n - 1, k, base);
    if (is_identity(sum)) batch_set(j, n - 1, compress(rand_point(c)), order_l(c));
    else batch_set(j, n - 1, compress(sum), order_l(c) - fe_t'(1));
  endfunction

  // --------------------------------------------------------------------------
  // Running and checking
  // --------------------------------------------------------------------------
  static task automatic batch_wait(inout job_t j);
    wait_status(j, 900_000);
  endtask

  static task automatic batch_result_checks(input job_t j);
    longint limit;
    if (j.sw.code inside {ST_OK, ST_MISMATCH}) begin
      if (!enc_on_curve(j.desc.curve, j.result)) begin
        fail($sformatf("%s result %h is not on the curve", cycle_key(j), j.result));
      end
    end
    // Every check of the test runs before a count above the limit ends it
    limit = (j.desc.curve == CURVE_PALLAS) ? PallasBatchCycleLimit : BatchCycleLimit;
    if (j.sw.code inside {ST_OK, ST_MISMATCH, ST_INVALID} && j.sw.cycles > limit) begin
      target_missed($sformatf("%s took %0d compute cycles, more than %0d", cycle_key(j),
                              j.sw.cycles, limit));
    end
  endtask

  static task automatic batch_finish(inout job_t j);
    batch_wait(j);
    check_job(j);
    batch_result_checks(j);
  endtask

  static task automatic run_batch(inout job_t j);
    submit(j);
    batch_finish(j);
  endtask

  // One MEASURED line per curve and base count
  static task automatic batch_measure(input job_t j);
    string name = $sformatf("batch_%s_%0d_cycles", curve_label(j.desc.curve),
                            int'(j.desc.num_bases));
    if (!(j.sw.code inside {ST_OK, ST_MISMATCH, ST_INVALID}) || batch_measured.exists(name)) return;
    batch_measured[name] = 1'b1;
    measured(name, longint'(j.sw.cycles));
  endtask

  static task automatic expect_code(input job_t j, input status_e code, input string what);
    if (j.sw.code != code) fail($sformatf("%s ended with %s, expected %s", what, j.sw.code.name(),
                                          code.name()));
  endtask

  // --------------------------------------------------------------------------
  // Record reads
  // --------------------------------------------------------------------------
  static function automatic longint unsigned first_record_read(input int k,
                                                               input longint unsigned after);
    foreach (record_reads[i]) begin
      if (record_reads[i].ctx == k && record_reads[i].cycle > after) return record_reads[i].cycle;
    end
    return 0;
  endfunction

  static function automatic int unsigned record_reads_between(input int k,
                                                              input longint unsigned from,
                                                              input longint unsigned to);
    int unsigned count = 0;
    foreach (record_reads[i]) begin
      if (record_reads[i].ctx == k && record_reads[i].cycle > from && record_reads[i].cycle <= to) begin
        count++;
      end
    end
    return count;
  endfunction

  static task automatic wait_record_read(input int k, input longint unsigned after,
                                         output longint unsigned at);
    longint unsigned start = cycle;
    at = first_record_read(k, after);
    while (at == 0) begin
      @(posedge clk);
      if (cycle - start > 1_000_000) fail($sformatf("context %0d read no record", k));
      at = first_record_read(k, after);
    end
  endtask

  // The next batch of context k, staged and accepted while the area is held
  static task automatic batch_queue_waiting(output job_t j, input int k, input curve_e curve);
    longint unsigned last_accept = desc_accept[k];
    j = job_batch(k, curve, 4);
    batch_fill_random(j);
    batch_close(j);
    submit(j);
    wait_accept(k, last_accept);
    if (first_record_read(k, desc_accept[k]) != 0) fail("a batch read records while the area was held");
  endtask

  // Contexts of the runs of record reads, one run per intake
  static function automatic int_list_t record_read_owners(input longint unsigned after);
    int_list_t owners;
    foreach (record_reads[i]) begin
      if (record_reads[i].cycle <= after) continue;
      if (owners.size() == 0 || owners[owners.size()-1] != record_reads[i].ctx) begin
        owners.push_back(record_reads[i].ctx);
      end
    end
    return owners;
  endfunction

  // --------------------------------------------------------------------------
  // Batch-area rows
  // --------------------------------------------------------------------------
  static function automatic int unsigned batch_rec_row(input int i, input int offset);
    return int'(batch_row(TbCfg)) + BATCH_REC_ROWS * i + offset;
  endfunction

  static function automatic bit is_batch_row(input int unsigned row);
    return row >= int'(batch_row(TbCfg)) && row < int'(batch_row(TbCfg)) + BATCH_ROWS;
  endfunction

  // Owners of the runs of batch-area accesses in the RAM log, both contexts
  // merged in cycle order
  static function automatic int_list_t batch_area_owners();
    int_list_t owners;
    int at[2] = '{0, 0};
    int k;
    forever begin
      for (int c = 0; c < 2; c++) begin
        while (at[c] < ram_log[c].size() && !is_batch_row(ram_log[c][at[c]].row)) at[c]++;
      end
      if (at[0] >= ram_log[0].size() && at[1] >= ram_log[1].size()) break;
      if (at[1] >= ram_log[1].size()) k = 0;
      else if (at[0] >= ram_log[0].size()) k = 1;
      else k = (ram_log[0][at[0]].cycle <= ram_log[1][at[1]].cycle) ? 0 : 1;
      if (owners.size() == 0 || owners[owners.size()-1] != k) owners.push_back(k);
      at[k]++;
    end
    return owners;
  endfunction

  static function automatic string list_text(input int_list_t values);
    string text = "";
    foreach (values[i]) text = {text, $sformatf("%0d", values[i])};
    return text;
  endfunction

  // Cycles of one batch job's phases in the RAM log of context k, from the
  // first batch-area read after the given cycle: the compute phase reads the
  // scalar rows first, the decompression the encoding rows, and the main loop
  // reads only, from after the last write of the normalization to the end
  typedef struct {
    longint unsigned start;
    longint unsigned enc_read;
    longint unsigned main_start;
    longint unsigned last_read;
  } batch_phases_t;

  static function automatic batch_phases_t batch_phases(input int k, input longint unsigned after);
    batch_phases_t ph = '{0, 0, 0, 0};
    longint unsigned last_write = 0;
    int unsigned offset;
    for (int i = 0; i < ram_log[k].size(); i++) begin
      if (ram_log[k][i].cycle <= after || !is_batch_row(ram_log[k][i].row)) continue;
      offset = (ram_log[k][i].row - int'(batch_row(TbCfg))) % BATCH_REC_ROWS;
      if (!ram_log[k][i].write) begin
        if (ph.start == 0) ph.start = ram_log[k][i].cycle;
        if (ph.enc_read == 0 && offset == BATCH_ENC) ph.enc_read = ram_log[k][i].cycle;
        ph.last_read = ram_log[k][i].cycle;
      end else if (ph.start != 0) begin
        last_write = ram_log[k][i].cycle;
      end
    end
    for (int i = 0; i < ram_log[k].size(); i++) begin
      if (ram_log[k][i].cycle > last_write && ram_log[k][i].cycle > ph.start &&
          is_batch_row(ram_log[k][i].row) && !ram_log[k][i].write) begin
        ph.main_start = ram_log[k][i].cycle;
        break;
      end
    end
    return ph;
  endfunction

  // --------------------------------------------------------------------------
  // Faults
  // --------------------------------------------------------------------------
  static task automatic batch_flip_arm(input int k, input int unsigned row, input int unsigned bit_index,
                                       input int unsigned writes);
    batch_flip_row    = row;
    batch_flip_bit    = bit_index;
    batch_flip_writes = writes;
    batch_flip_ctx    = k;
    batch_flip_cycle  = 0;
    batch_flip_armed  = 1'b1;
  endtask
`endif
