// ============================================================================
// tb_ctx.sv : context job controller testbench
// ============================================================================

module tb_ctx;
  import bdl_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int unsigned ClkHalf = 5;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned DefaultSeed = 1;
  localparam int unsigned RandomJobs = 60;
  localparam int unsigned MaxBeats = BATCH_MAX * RECORD_BEATS;
  localparam row_t BatchBase = batch_row(BDL_CFG_DEFAULT);
  localparam int unsigned ZeroCycles = 4;
  localparam int unsigned StateWaitMax = 2000;
  localparam int unsigned PedSegBits = 189;
  localparam int unsigned PedSegChunks = 63;
  localparam int unsigned PedMsgBeat = 4;
  localparam int unsigned PedBitsMax = 1512;

  // Context state codes, used to place aborts
  localparam logic [3:0] StIdle = 4'b0000;
  localparam logic [3:0] StStart = 4'b0011;
  localparam logic [3:0] StFetch = 4'b0101;
  localparam logic [3:0] StAlign = 4'b0110;
  localparam logic [3:0] StRun = 4'b1001;
  localparam logic [3:0] StZero = 4'b1010;
  localparam logic [3:0] StDone = 4'b1100;
  localparam logic [3:0] StClaim = 4'b1111;
  localparam logic [3:0] StIllegal = 4'b0111;

  typedef enum int unsigned {
    AT_NONE,
    AT_START,
    AT_CLAIM,
    AT_FETCH,
    AT_ENTROPY,
    AT_ALIGN,
    AT_RUN,
    AT_ZERO,
    AT_DONE
  } abort_at_e;

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  logic clk;
  logic rst_n = 1'b1;
  phase_t phase;
  logic desc_valid;
  bdl_desc_t desc;
  logic desc_ready;
  logic fetch;
  bdl_opnd_beat_t opnd;
  logic opnd_done;
  logic opnd_err;
  logic abort;
  logic commit;
  logic done_valid;
  bdl_job_done_t done;
  logic done_ready;
  fe_t result;
  logic result_clear;
  logic [1:0][2:0] key_slot_q;
  key_t [1:0] key_data;
  logic [1:0] key_valid;
  bdl_claim_req_t claim;
  claim_e claim_answer;
  bdl_release_t release_req;
  logic entropy_valid;
  logic [31:0] entropy;
  logic entropy_ready;
  logic flush;
  logic kill;
  bdl_sb_req_t sb;
  logic eb_busy;
  logic ram_busy;
  bdl_mul_req_t mul;
  bdl_ram_req_t ram_req;
  logic [11:0] rom_addr;
  logic fault;
  table_mask_t [MAX_SLOTS-1:0] slot_masks;
  logic [MAX_SLOTS-1:0] drop;
  logic mask_fault;
  logic batch_req;
  logic batch_grant;
  bdl_key_res_t key_res;
  logic key_busy;
  logic key_end;
  logic key_write;
  logic key_intact;
  logic key_written;
  logic key_fault;
  logic hash_start;
  bdl_hash_job_t hash_job;
  logic hash_clear;
  logic hash_work;
  logic hash_done;
  key_t hash_digest;
  logic hash_fault;

  bdl_ctx #(
      .Cfg  (BDL_CFG_DEFAULT),
      .CtxId(1'b0)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .desc_valid_i   (desc_valid),
      .desc_i         (desc),
      .desc_ready_o   (desc_ready),
      .fetch_o        (fetch),
      .opnd_i         (opnd),
      .opnd_done_i    (opnd_done),
      .opnd_err_i     (opnd_err),
      .abort_i        (abort),
      .commit_i       (commit),
      .done_valid_o   (done_valid),
      .done_o         (done),
      .done_ready_i   (done_ready),
      .result_o       (result),
      .result_clear_i (result_clear),
      .key_data_i     (key_data),
      .key_valid_i    (key_valid),
      .key_res_o      (key_res),
      .key_busy_i     (key_busy),
      .key_end_o      (key_end),
      .key_write_o    (key_write),
      .key_intact_i   (key_intact),
      .key_written_i  (key_written),
      .key_fault_i    (key_fault),
      .hash_start_o   (hash_start),
      .hash_job_o     (hash_job),
      .hash_clear_o   (hash_clear),
      .hash_work_i    (hash_work),
      .hash_done_i    (hash_done),
      .hash_digest_i  (hash_digest),
      .hash_fault_i   (hash_fault),
      .claim_o        (claim),
      .claim_i        (claim_answer),
      .release_o      (release_req),
      .slot_masks_i   (slot_masks),
      .drop_o         (drop),
      .batch_req_o    (batch_req),
      .batch_grant_i  (batch_grant),
      .entropy_valid_i(entropy_valid),
      .entropy_i      (entropy),
      .entropy_ready_o(entropy_ready),
      .phase_i        (phase),
      .flush_o        (flush),
      .kill_o         (kill),
      .sb_o           (sb),
      .eb_busy_o      (eb_busy),
      .ram_busy_o     (ram_busy),
      .issue_i        (1'b0),
      .mul_o          (mul),
      .mul_rsp_i      ('0),
      .ram_req_o      (ram_req),
      .ram_rsp_i      ('0),
      .rom_addr_o     (rom_addr),
      .rom_word_i     ('0),
      .rom_sb_i       ('0),
      .rom_illegal_i  (1'b0),
      .fault_o        (fault),
      .mask_fault_o   (mask_fault)
  );

  initial begin
    clk = 1'b0;
    forever #(ClkHalf) clk = ~clk;
  end

  // Reset falls after time 0, so the flops take it before the first edge
  initial #1 rst_n = 1'b0;

  // --------------------------------------------------------------------------
  // Error count and frame phase
  // --------------------------------------------------------------------------
  int errors;
  int cycle;

  function automatic void fail(input string what);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, what);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Key slot model
  // --------------------------------------------------------------------------
  key_t keys[NUM_KEYS];
  logic [NUM_KEYS-1:0] keys_valid;

  // The slots register the selects of the offered descriptor every cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_slot_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) key_slot_q[k] <= desc.key_sel[k].slot;
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      key_data[k]  = keys[key_slot_q[k]];
      key_valid[k] = keys_valid[key_slot_q[k]];
    end
  end

  // --------------------------------------------------------------------------
  // Entropy source
  // --------------------------------------------------------------------------
  bit entropy_on;
  bit entropy_taken;

  always @(negedge clk) begin
    if (!rst_n || !entropy_on) begin
      entropy_valid <= 1'b0;
      entropy       <= '0;
    end else if (!entropy_valid || entropy_taken) begin
      entropy_valid <= entropy_on && ($urandom_range(0, 3) != 0);
      entropy       <= $urandom;
    end
  end

  // --------------------------------------------------------------------------
  // Hash unit and key-slot reservation
  // --------------------------------------------------------------------------
  // The unit works 50 cycles per block, with a gap before each block, and
  // holds its digest until cleared. The reservation answers by the knobs.
  localparam int unsigned BlockCycles = 50;

  int   hash_gap_max;
  int   hash_fault_after;
  bit   res_busy_knob;
  bit   res_cancel_knob;
  int   res_fault_after;
  key_t hash_value;

  bit   h_active;
  int   h_left;
  int   h_run;
  int   h_wait;
  int   h_since;
  bit   r_held;

  assign key_busy = key_res.valid && res_busy_knob;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_active = 1'b0;
      h_left   = 0;
      h_run    = 0;
      h_wait   = 0;
      h_since  = 0;
      hash_work   <= 1'b0;
      hash_done   <= 1'b0;
      hash_digest <= '0;
      hash_fault  <= 1'b0;
    end else begin
      hash_fault <= 1'b0;
      if (hash_clear) begin
        h_active = 1'b0;
        h_run    = 0;
        hash_work   <= 1'b0;
        hash_done   <= 1'b0;
        hash_digest <= '0;
      end else if (hash_start) begin
        h_active = 1'b1;
        h_left   = int'(hash_blocks(hash_job.prefix, hash_job.msg_len));
        h_run    = 0;
        h_wait   = $urandom_range(0, hash_gap_max);
        h_since  = 0;
        hash_work   <= 1'b0;
        hash_done   <= 1'b0;
        hash_digest <= '0;
      end else if (h_active) begin
        h_since++;
        if (hash_fault_after != 0 && h_since == hash_fault_after) hash_fault <= 1'b1;
        if (h_run > 0) begin
          hash_work <= 1'b1;
          h_run--;
          if (h_run == 0) h_left--;
        end else if (h_left > 0) begin
          hash_work <= 1'b0;
          if (h_wait > 0) begin
            h_wait--;
          end else begin
            h_run  = BlockCycles;
            h_wait = $urandom_range(0, hash_gap_max);
          end
        end else begin
          hash_work   <= 1'b0;
          hash_done   <= 1'b1;
          hash_digest <= hash_value;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_held = 1'b0;
      key_intact  <= 1'b0;
      key_written <= 1'b0;
      key_fault   <= 1'b0;
    end else begin
      key_written <= key_write && r_held && key_intact && !res_cancel_knob;
      key_fault   <= key_res.valid && !key_busy && (res_fault_after != 0);
      if (key_res.valid && !key_busy) r_held = 1'b1;
      else if (key_write || key_end) r_held = 1'b0;
      key_intact <= r_held && !res_cancel_knob;
    end
  end

  // --------------------------------------------------------------------------
  // Batch area
  // --------------------------------------------------------------------------
  // The grant follows the request after a set delay, or not at all while
  // held, and falls in the cycle after the request
  bit batch_hold;
  int batch_grant_delay;
  int batch_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_grant <= 1'b0;
      batch_wait = 0;
    end else if (!batch_req) begin
      batch_grant <= 1'b0;
      batch_wait = 0;
    end else if (!batch_grant && !batch_hold) begin
      if (batch_wait >= batch_grant_delay) batch_grant <= 1'b1;
      else batch_wait++;
    end
  end

  // --------------------------------------------------------------------------
  // Monitors
  // --------------------------------------------------------------------------
  int n_fetch;
  int n_claim;
  bdl_claim_req_t last_claim;
  int n_release;
  bit last_built_ok;
  int n_start;
  int last_start_cycle;
  phase_t last_start_phase;
  int n_opnd_done;
  int last_opnd_done_cycle;
  phase_t last_opnd_done_phase;
  int n_entropy;
  logic [31:0] last_entropy_word;
  int last_entropy_cycle;
  phase_t last_entropy_phase;
  int n_fault;
  int n_mask_fault;
  logic [MAX_SLOTS-1:0] drops_seen;
  logic [31:0] entropy_log[$];
  logic [19:0] last_release_masks;
  int n_kill;
  int n_flush;
  int n_done;
  bdl_job_done_t last_done;
  fe_t last_done_result;
  bit tb_claimed;
  bit done_seen;
  logic [3:0] ready_phases_seen;
  fe_t batch_rows[int];
  int n_row_writes;
  int last_row_cycle;
  phase_t last_row_phase;
  int n_batch_req_rise;
  int n_batch_req_fall;
  bit batch_req_seen;
  bit batch_grant_seen;

  always @(posedge clk) begin
    entropy_taken = entropy_valid && entropy_ready;
    if (rst_n) begin
      if (fetch) n_fetch++;
      if (claim.valid) begin
        n_claim++;
        last_claim = claim;
        if (claim_answer == CLAIM_OK) tb_claimed = 1'b1;
      end
      if (drop != '0 && !tb_claimed) fail("drop without a claim");
      if (release_req.valid) begin
        n_release++;
        last_built_ok = release_req.built_ok;
        last_release_masks = release_req.masks;
        if (!tb_claimed) fail("release without a claim");
        tb_claimed = 1'b0;
      end
      if (dut.u_engine.start_i) begin
        n_start++;
        last_start_cycle = cycle;
        last_start_phase = phase;
      end
      if (opnd_done) begin
        n_opnd_done++;
        last_opnd_done_cycle = cycle;
        last_opnd_done_phase = phase;
      end
      if (entropy_taken) begin
        n_entropy++;
        last_entropy_word  = entropy;
        last_entropy_cycle = cycle;
        last_entropy_phase = phase;
        entropy_log.push_back(entropy);
      end
      if (fault) n_fault++;
      if (mask_fault) n_mask_fault++;
      if (ram_req.valid) begin
        if (!ram_req.we) fail("intake read the table RAM");
        if (phase[0] != 1'b0) fail("row written outside the own port cycle");
        if (!batch_req || !batch_grant) fail("row written without the batch area");
        if (batch_rows.exists(int'(ram_req.row)))
          fail($sformatf("row %0d written twice", ram_req.row));
        batch_rows[int'(ram_req.row)] = ram_req.wdata;
        n_row_writes++;
        last_row_cycle = cycle;
        last_row_phase = phase;
      end
      if (batch_req && !batch_req_seen) n_batch_req_rise++;
      if (!batch_req && batch_req_seen) n_batch_req_fall++;
      if (batch_req && (dut.state_q inside {StIdle, StStart, StDone}))
        fail("batch area requested outside the job");
      if (batch_req && dut.state_q == StZero && !(batch_req_seen && batch_grant_seen))
        fail("batch area requested in the clearing cycles without a grant");
      batch_req_seen   = batch_req;
      batch_grant_seen = batch_grant;
      drops_seen |= drop;
      if (kill) n_kill++;
      if (flush) n_flush++;
      if (done_valid && !done_seen) begin
        if (tb_claimed) fail("done offered before the claims were released");
        if (batch_req) fail("done offered with the batch area requested");
        if (dut.u_engine.opl_i != '0 || dut.u_engine.oph_i != '0 || dut.u_engine.pt_i != '0
            || dut.u_engine.z_i != '0 || dut.u_engine.rho_i != '0 || dut.u_engine.mask_word_i != '0
            || dut.ped_lanes != '0)
          fail("operands not zeroized when done is offered");
        if (!done.has_result && result != '0) fail("result buffer holds data without a result");
      end
      done_seen = done_valid;
      if (done_valid && done_ready) begin
        n_done++;
        last_done        = done;
        last_done_result = result;
        done_seen        = 1'b0;
      end
      // Ports stay quiet while the context has no job
      if (dut.state_q == StIdle && (fetch || claim.valid || entropy_ready || done_valid || batch_req))
        fail("activity while idle");
    end else begin
      tb_claimed = 1'b0;
      done_seen  = 1'b0;
    end
    cycle <= cycle + 1;
  end

  // Nothing is offered or taken while the context is in reset
  bit reset_held;

  always @(negedge clk) begin
    if (!rst_n && reset_held) begin
      if (desc_ready || fetch || done_valid || claim.valid || release_req.valid || entropy_ready
          || flush || kill || fault || result != '0 || batch_req || ram_req.valid)
        fail("port active in reset");
      if (dut.u_engine.opl_i != '0 || dut.u_engine.pt_i != '0 || dut.u_engine.z_i != '0
          || dut.u_engine.oph_i != '0 || dut.u_engine.rho_i != '0
          || dut.u_engine.mask_word_i != '0 || dut.ped_lanes != '0)
        fail("operands not cleared in reset");
      if (drop != '0 || mask_fault) fail("mask port active in reset");
    end
    reset_held = !rst_n;
  end

  // The lanes of the last fetch cycle and of the first align cycle, and the
  // decode cycles
  logic [3:0] prev_state;
  fe_t [7:0] prev_lanes;
  fe_t [7:0] fetch_lanes;
  fe_t [7:0] align_lanes;
  bit align_seen;
  int n_decode;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.state_q == StAlign && prev_state == StFetch) begin
        fetch_lanes = prev_lanes;
        align_lanes = dut.opl_q;
        align_seen  = 1'b1;
      end
      if (dut.ped_decode) n_decode++;
    end
    prev_state = dut.state_q;
    prev_lanes = dut.opl_q;
  end

  // --------------------------------------------------------------------------
  // Job stimulus
  // --------------------------------------------------------------------------
  bdl_desc_t job_desc;
  word_t job_beats[MaxBeats];
  int job_err_after;
  int job_gap_max;
  int job_done_delay;
  int job_clear_delay;
  abort_at_e job_abort_at;
  int job_abort_delay;
  bit job_release_reset;
  bit job_over;
  bit abort_sent;
  logic [3:0] abort_state;
  int job_fetch_base;

  function automatic bit mode_has_point(input mode_e mode);
    return mode inside {MODE_VARMUL, MODE_BUILD, MODE_VALIDATE};
  endfunction

  function automatic bit mode_has_result(input mode_e mode);
    return mode inside {MODE_COMMIT2, MODE_COMMITN, MODE_VARMUL, MODE_REDUCE, MODE_BATCH,
                        MODE_PEDHASH};
  endfunction

  function automatic bit mode_claims(input mode_e mode);
    return mode inside {MODE_COMMIT2, MODE_COMMITN, MODE_BUILD, MODE_PEDHASH};
  endfunction

  function automatic logic [MAX_SLOTS-1:0] expected_mask(input bdl_desc_t d);
    logic [MAX_SLOTS-1:0] mask;
    int count;
    mask  = '0;
    count = (d.mode inside {MODE_COMMITN, MODE_PEDHASH}) ? int'(d.num_bases) : 2;
    if (d.mode == MODE_BUILD) return '0;
    for (int b = 0; b < count; b++) mask[d.slots[b]] = 1'b1;
    return mask;
  endfunction

  function automatic bit key_bad(input bdl_desc_t d);
    for (int k = 0; k < 2; k++) begin
      if (d.key_sel[k].en && !keys_valid[d.key_sel[k].slot]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int blinded_count(input bdl_desc_t d);
    return (d.mode == MODE_COMMIT2) ? 2 : (d.mode inside {MODE_COMMITN, MODE_PEDHASH}) ?
        int'(d.num_bases) : (d.mode == MODE_VARMUL) ? 1 : 0;
  endfunction

  // Blinding factors of 128, 64 and 160 bits
  function automatic int words_per_scalar(input curve_e curve);
    unique case (curve)
      CURVE_ED25519: return 4;
      CURVE_JUBJUB:  return 2;
      default:       return 5;
    endcase
  endfunction

  // Every mode runs on the three curves, and the hand-off refuses curve code 3
  function automatic bit curve_refused(input bdl_desc_t d);
    return !(d.curve inside {CURVE_ED25519, CURVE_JUBJUB, CURVE_PALLAS});
  endfunction

  // Entropy words of a job, counted independently of the package function
  function automatic int expected_words(input bdl_desc_t d);
    return 1 + blinded_count(d) * words_per_scalar(d.curve) +
        int'(d.mode inside {MODE_BUILD, MODE_VARMUL});
  endfunction

  function automatic logic [7:0] expected_used(input bdl_desc_t d);
    logic [7:0] used;
    used = '0;
    if (d.mode == MODE_COMMIT2) used = 8'h03;
    if (d.mode inside {MODE_COMMITN, MODE_PEDHASH})
      for (int b = 0; b < int'(d.num_bases); b++) used[b] = 1'b1;
    return used;
  endfunction

  function automatic table_mask_t random_masks();
    table_mask_t value;
    value = table_mask_t'({$urandom, $urandom});
    return value;
  endfunction

  // --------------------------------------------------------------------------
  // PEDHASH scalars, from the definition of the hash
  // --------------------------------------------------------------------------
  function automatic int ped_segment_count(input int bits);
    return (bits + PedSegBits - 1) / PedSegBits;
  endfunction

  // Operand beats that the ring reads: r only for a commitment without a key
  function automatic int ped_first_beat(input bdl_desc_t d);
    return (d.ped_commit && !d.key_sel[0].en) ? 0 : PedMsgBeat;
  endfunction

  function automatic int ped_end_beat(input bdl_desc_t d);
    return PedMsgBeat + (int'(d.msg_len) + 63) / 64;
  endfunction

  // Bit k of the message, zero at and past its length
  function automatic bit ped_bit(input int k);
    if (k >= int'(job_desc.msg_len)) return 1'b0;
    return job_beats[PedMsgBeat+k/64][k%64];
  endfunction

  // Chunk j of segment i gives e = (1 - 2 s2) (1 + s0 + 2 s1), or nothing
  // when it lies past the padded message, and the scalar is the sum of
  // e 16^j mod l. The decoder writes e + 4 in the chunk's 4-bit field and 4
  // in the field of a missing chunk of a present segment.
  task automatic ped_expected(output fe_t [7:0] pmag, output fe_t [7:0] scalar);
    logic [FE_W:0] l;
    logic [FE_W:0] term;
    int bits;
    int k;
    int e;
    l      = {1'b0, BDL_CFG_DEFAULT.curve[job_desc.curve].l.modulus};
    pmag   = '0;
    scalar = '0;
    bits   = int'(job_desc.msg_len);
    for (int i = 0; i < ped_segment_count(bits); i++) begin
      for (int j = 0; j < int'(PedSegChunks); j++) begin
        k = 3 * (int'(PedSegChunks) * i + j);
        pmag[i][4*j+:4] = 4'd4;
        if (k < bits) begin
          e = 1 + int'(ped_bit(k)) + 2 * int'(ped_bit(k + 1));
          if (ped_bit(k + 2)) e = -e;
          pmag[i][4*j+:4] = 4'(e + 4);
          term = ((FE_W + 1)'(e < 0 ? -e : e) << (4 * j)) % l;
          if (e < 0) term = (l - term) % l;
          scalar[i] = FE_W'(({1'b0, scalar[i]} + term) % l);
        end
      end
    end
  endtask

  // P + H 2^256 mod l, with H the high half that the segment bases read
  function automatic fe_t ped_reduced(input fe_t pmag);
    logic [2*FE_W:0] wide;
    wide = {1'b0, BDL_CFG_DEFAULT.curve[job_desc.curve].ped_high, pmag};
    return FE_W'(wide % (2 * FE_W + 1)'(BDL_CFG_DEFAULT.curve[job_desc.curve].l.modulus));
  endfunction

  // Lanes as fetched, before the decode
  task automatic ped_fetched(output fe_t [7:0] lanes);
    lanes = '0;
    for (int b = ped_first_beat(job_desc); b < ped_end_beat(job_desc); b++) begin
      lanes[b/4][(b%4)*64+:64] = job_beats[b];
    end
    if (job_desc.key_sel[0].en) lanes[0] = keys[job_desc.key_sel[0].slot][255:0];
  endtask

  // Lanes after the decode: P of each segment, then r in base S. The
  // segments' high half is checked against the definition with the lanes.
  task automatic ped_decoded(output fe_t [7:0] opl, output fe_t [7:0] oph);
    fe_t [7:0] pmag;
    fe_t [7:0] scalar;
    fe_t [7:0] fetched;
    int segments;
    ped_expected(pmag, scalar);
    ped_fetched(fetched);
    segments = ped_segment_count(int'(job_desc.msg_len));
    opl = '0;
    oph = '0;
    for (int b = 0; b < segments; b++) begin
      opl[b] = pmag[b];
      oph[b] = BDL_CFG_DEFAULT.curve[job_desc.curve].ped_high;
    end
    if (job_desc.ped_commit) begin
      opl[segments] = fetched[0];
      if (job_desc.key_sel[0].en) oph[segments] = keys[job_desc.key_sel[0].slot][511:256];
    end
  endtask

  // Operand buffer as the engine should see it
  task automatic expected_operands(output fe_t [7:0] opl, output fe_t [7:0] oph, output fe_t pt);
    int nbeats;
    opl = '0;
    oph = '0;
    pt  = '0;
    if (job_desc.mode == MODE_BATCH) return;
    if (job_desc.mode == MODE_PEDHASH) begin
      ped_decoded(opl, oph);
      return;
    end
    nbeats = int'(opnd_beats(job_desc.mode, job_desc.num_bases));
    for (int b = 0; b < nbeats; b++) begin
      if (mode_has_point(job_desc.mode)) begin
        if (b < 4) pt[b*64+:64] = job_beats[b];
        else opl[0][(b-4)*64+:64] = job_beats[b];
      end else begin
        opl[b/4][(b%4)*64+:64] = job_beats[b];
      end
    end
    for (int k = 0; k < 2; k++) begin
      if (job_desc.key_sel[k].en) begin
        opl[job_desc.key_sel[k].scalar] = keys[job_desc.key_sel[k].slot][255:0];
        oph[job_desc.key_sel[k].scalar] = keys[job_desc.key_sel[k].slot][511:256];
      end
    end
  endtask

  function automatic fe_t model_result(input fe_t [7:0] opl, input fe_t [7:0] oph, input fe_t pt,
                                       input fe_t z);
    fe_t sum;
    sum = pt + z;
    for (int s = 0; s < 8; s++) begin
      sum = sum + (opl[s] ^ {opl[s][127:0], opl[s][255:128]}) + oph[s];
    end
    return sum;
  endfunction

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------
  task automatic drive_desc();
    @(negedge clk);
    desc_valid = 1'b1;
    desc       = job_desc;
    if (job_release_reset) rst_n = 1'b1;
    #1;
    while (!desc_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    desc_valid = 1'b0;
    desc       = '0;
  endtask

  task automatic drive_operands();
    int first;
    int nbeats;
    first  = 0;
    nbeats = int'(opnd_beats(job_desc.mode, job_desc.num_bases));
    if (job_desc.mode == MODE_PEDHASH) begin
      first  = ped_first_beat(job_desc);
      nbeats = ped_end_beat(job_desc);
    end
    while (!job_over && n_fetch == job_fetch_base) @(negedge clk);
    if (job_over) return;
    @(negedge clk);
    for (int b = first; b < nbeats; b++) begin
      if (job_err_after == b - first || job_over || abort_sent) break;
      repeat ($urandom_range(0, job_gap_max)) @(negedge clk);
      if (abort_sent) break;
      opnd.valid = 1'b1;
      opnd.idx   = BEAT_IDX_W'(b);
      opnd.data  = job_beats[b];
      @(negedge clk);
      opnd = '0;
    end
    if (abort_sent || job_over) return;
    repeat ($urandom_range(0, job_gap_max)) @(negedge clk);
    opnd_done = 1'b1;
    opnd_err  = (job_err_after >= 0);
    @(negedge clk);
    opnd_done = 1'b0;
    opnd_err  = 1'b0;
  endtask

  task automatic take_done();
    bit has_result;
    @(negedge clk);
    while (!done_valid) @(negedge clk);
    repeat (job_done_delay) @(negedge clk);
    has_result = done.has_result;
    done_ready = 1'b1;
    @(negedge clk);
    done_ready = 1'b0;
    job_over   = 1'b1;
    if (has_result) begin
      repeat (job_clear_delay) @(negedge clk);
      result_clear = 1'b1;
      @(negedge clk);
      result_clear = 1'b0;
    end
    @(negedge clk);
    if (result != '0) fail("result buffer not cleared");
  endtask

  task automatic inject_abort();
    logic [3:0] target;
    int waited;
    if (job_abort_at == AT_NONE) return;
    unique case (job_abort_at)
      AT_START: target = StStart;
      AT_CLAIM: target = StClaim;
      AT_FETCH, AT_ENTROPY: target = StFetch;
      AT_ALIGN: target = StAlign;
      AT_RUN: target = StRun;
      AT_ZERO: target = StZero;
      default: target = StDone;
    endcase
    @(negedge clk);
    waited = 0;
    while (!job_over && waited < StateWaitMax &&
           !(dut.state_q == target
             && (job_abort_at != AT_ENTROPY || (dut.opnd_in_q && !dut.entropy_in)))) begin
      @(negedge clk);
      waited++;
    end
    if (job_over || waited >= StateWaitMax) begin
      fail($sformatf("abort point %s not reached", job_abort_at.name()));
      return;
    end
    repeat (job_abort_delay) @(negedge clk);
    abort       = 1'b1;
    abort_sent  = 1'b1;
    abort_state = dut.state_q;
    @(negedge clk);
    abort  = 1'b0;
    waited = 1;
    while (waited <= int'(ZEROIZE_MAX) && !(done_valid && done.code == ST_ABORTED)) begin
      @(negedge clk);
      waited++;
    end
    if (waited > int'(ZEROIZE_MAX)) begin
      fail($sformatf("abort in state %b not ended within %0d cycles", abort_state, ZEROIZE_MAX));
    end else if (dut.u_engine.opl_i != '0 || dut.u_engine.oph_i != '0 || dut.u_engine.pt_i != '0
                 || dut.u_engine.z_i != '0 || dut.u_engine.rho_i != '0
                 || dut.u_engine.mask_word_i != '0
                 || dut.ped_lanes != '0 || result != '0 || done.has_result) begin
      fail("aborted job not zeroized");
    end
  endtask

  // Rows of the records and of the padding, each written once
  task automatic check_batch_rows();
    int n;
    int padded;
    fe_t expected;
    bdl_curve_t curve;
    n      = int'(job_desc.num_bases);
    padded = 4 * ((n + 3) / 4);
    curve  = BDL_CFG_DEFAULT.curve[job_desc.curve];
    if (batch_rows.size() != 2 * padded)
      fail($sformatf(
           "batch of %0d: %0d rows written, expected %0d", n, batch_rows.size(), 2 * padded));
    for (int i = 0; i < padded; i++) begin
      for (int half = 0; half < 2; half++) begin
        if (i < n) begin
          for (int w = 0; w < 4; w++) expected[64*w+:64] = job_beats[8*i+4*half+w];
        end else begin
          // The generator's encoding: y and the sign of x on the Edwards
          // curves, x and the parity of y on Pallas
          if (half != 0) expected = '0;
          else if (curve.form == FORM_WEIERSTRASS) expected = {curve.gy[0], curve.gx[254:0]};
          else expected = {curve.gx[0], curve.gy[254:0]};
        end
        if (!batch_rows.exists(int'(BatchBase) + 26 * i + half))
          fail($sformatf("batch of %0d: row of base %0d half %0d missing", n, i, half));
        else if (batch_rows[int'(BatchBase)+26*i+half] != expected)
          fail($sformatf(
               "batch of %0d: row of base %0d half %0d holds %h",
               n,
               i,
               half,
               batch_rows[int'(BatchBase)+26*i+half]
               ));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // One job, driven and checked
  // --------------------------------------------------------------------------
  int jobs_run;

  task automatic run_job();
    fe_t [7:0] exp_opl;
    fe_t [7:0] exp_oph;
    fe_t exp_pt;
    fe_t exp_z;
    status_e exp_code;
    bit exp_claim;
    bit exp_fetch;
    bit exp_start;
    bit exp_engine_done;
    bit exp_result;
    bit exp_built_ok;
    int exp_faults;
    int base_claim;
    int base_release;
    int base_start;
    int base_fault;
    int base_kill;
    int base_done;
    int base_entropy;
    int base_clears;
    int base_aborts;
    int ready_cycle;
    phase_t ready_phase;
    int exp_start_cycle;
    int latency;
    int fault_at;
    bit invalid;
    bit build_ok;
    bit exp_mask_load;
    bit mask_fetch;
    bit mask_run;
    bit exp_mask_fault;
    logic [MAX_SLOTS-1:0] exp_drops;
    int base_mask_loads;
    int base_mask_faults;
    int nwords;
    rho_t [7:0] exp_rho;
    logic [31:0] exp_mask_word;
    table_mask_t [7:0] exp_masks;
    bit mismatch;
    bit batch;
    bit exp_req;
    int base_rows;
    int base_req_rise;
    int base_req_fall;
    bit pedhash;
    bit exp_decode;
    int base_decode;
    mode_e exp_eng_mode;
    fe_t [7:0] exp_pmag;
    fe_t [7:0] exp_scalar;
    fe_t [7:0] exp_lanes;
    fe_t [7:0] exp_lanes_high;

    latency       = int'(dut.u_engine.latency);
    fault_at      = int'(dut.u_engine.fault_at);
    invalid       = dut.u_engine.invalid;
    mismatch      = dut.u_engine.mismatch;
    batch         = (job_desc.mode == MODE_BATCH);
    base_rows     = n_row_writes;
    base_req_rise = n_batch_req_rise;
    base_req_fall = n_batch_req_fall;
    batch_rows.delete();
    build_ok         = dut.u_engine.build_ok;

    job_over         = 1'b0;
    abort_sent       = 1'b0;
    job_fetch_base   = n_fetch;
    base_claim       = n_claim;
    base_release     = n_release;
    base_start       = n_start;
    base_fault       = n_fault;
    base_kill        = n_kill;
    base_done        = n_done;
    base_entropy     = n_entropy;
    base_clears      = dut.u_engine.clears;
    base_aborts      = dut.u_engine.aborts;
    base_mask_loads  = dut.u_engine.mask_loads;
    base_mask_faults = n_mask_fault;
    drops_seen       = '0;
    base_decode      = n_decode;
    align_seen       = 1'b0;
    entropy_log.delete();

    fork
      drive_desc();
      drive_operands();
      take_done();
      inject_abort();
    join
    jobs_run++;

    // Expected outcome
    exp_claim = mode_claims(job_desc.mode) && !key_bad(job_desc) && job_abort_at != AT_START &&
        !curve_refused(job_desc);
    exp_req = batch && !key_bad(job_desc) && job_abort_at != AT_START && !curve_refused(job_desc);
    exp_fetch = !key_bad(job_desc) && !(job_abort_at inside {AT_START, AT_CLAIM}) &&
        (!mode_claims(job_desc.mode) || claim_answer == CLAIM_OK) && !curve_refused(job_desc);
    // Every start of a job that claims slots for its bases loads the mask
    // copies, but only a held claim has them checked. A mask fault in the
    // fetch follows the mask load, and one in the run acts as an engine fault.
    exp_mask_load = job_desc.mode inside {MODE_COMMIT2, MODE_COMMITN, MODE_PEDHASH};
    mask_fetch = exp_mask_load && exp_fetch && dut.u_engine.mask_fault_after != 0;
    exp_start = exp_fetch && job_err_after < 0 && !mask_fetch
        && !(job_abort_at inside {AT_FETCH, AT_ENTROPY, AT_ALIGN});
    mask_run = exp_start && dut.u_engine.mask_fault_at != 0 && job_abort_at != AT_RUN;
    exp_mask_fault = mask_fetch || mask_run;
    exp_engine_done = exp_start && (fault_at == 0 || fault_at >= latency) && job_abort_at != AT_RUN
        && !mask_run;
    exp_faults = 0;
    if (job_abort_at == AT_START) exp_code = ST_ABORTED;
    else if (curve_refused(job_desc)) exp_code = ST_FAULT;
    else if (key_bad(job_desc)) exp_code = ST_KEY;
    else if (mode_claims(job_desc.mode) && claim_answer == CLAIM_SLOT) exp_code = ST_SLOT;
    else if (mode_claims(job_desc.mode) && claim_answer != CLAIM_OK) exp_code = ST_BUSY;
    else if (job_abort_at != AT_NONE) exp_code = ST_ABORTED;
    else if (job_err_after >= 0) exp_code = ST_BUS_ERR;
    else if (exp_mask_fault) exp_code = ST_FAULT;
    else if (fault_at != 0 && fault_at <= latency) exp_code = ST_FAULT;
    else if (job_desc.mode == MODE_BUILD && !invalid && !build_ok) exp_code = ST_FAULT;
    else if (invalid) exp_code = ST_INVALID;
    else if (batch && mismatch) exp_code = ST_MISMATCH;
    else exp_code = ST_OK;
    if (exp_start && fault_at != 0 && fault_at <= latency && job_abort_at != AT_RUN) exp_faults = 1;
    if (exp_engine_done && job_desc.mode == MODE_BUILD && !invalid && !build_ok) exp_faults = 1;
    exp_result = (exp_code inside {ST_OK, ST_MISMATCH}) && mode_has_result(job_desc.mode);
    // The claims are released before done is offered, so an abort while done
    // waits leaves a finished build in place.
    exp_built_ok = job_desc.mode == MODE_BUILD && exp_engine_done && !invalid && build_ok
        && (fault_at == 0 || fault_at > latency) && job_abort_at inside {AT_NONE, AT_DONE};
    exp_drops = '0;
    if (exp_mask_fault) begin
      for (int b = 0; b < MAX_BASES; b++) begin
        if (expected_used(job_desc) [b] && dut.u_engine.mask_bad_bases[b])
          exp_drops[job_desc.slots[b]] = 1'b1;
      end
    end

    // Status
    if (n_done != base_done + 1) fail($sformatf("%0d done handshakes", n_done - base_done));
    if (last_done.code != exp_code)
      fail($sformatf(
           "%s job (%0d bases) ended with %s, expected %s (abort %s)",
           job_desc.mode.name(),
           job_desc.num_bases,
           last_done.code.name(),
           exp_code.name(),
           job_abort_at.name()
           ));
    if (last_done.has_result != exp_result)
      fail($sformatf("%s %s: has_result wrong", job_desc.mode.name(), last_done.code.name()));
    if (last_done.index != ((batch && exp_code == ST_INVALID) ? 8'(dut.u_engine.first_index) : 8'd0))
      fail($sformatf("status index %0d", last_done.index));

    // Batch area request, records and padding
    if (n_batch_req_rise != base_req_rise + int'(exp_req) || n_batch_req_fall != n_batch_req_rise)
      fail($sformatf(
           "batch area requested %0d times, dropped %0d times, expected %0d",
           n_batch_req_rise - base_req_rise,
           n_batch_req_fall - base_req_fall,
           exp_req
           ));
    if (exp_start && batch) check_batch_rows();
    else if (!batch && n_row_writes != base_rows) fail("rows written outside a batch");
    if (exp_start && batch && last_start_cycle <= last_row_cycle)
      fail("engine started before the last row was written");
    if (last_done.cycles != (exp_engine_done ? 32'(latency) : 32'd0))
      fail($sformatf("cycles %0d, expected %0d", last_done.cycles, exp_engine_done ? latency : 0));

    // Claim and release
    if (n_claim != base_claim + int'(exp_claim))
      fail($sformatf("%0d claims, expected %0d", n_claim - base_claim, exp_claim));
    if (exp_claim) begin
      if (last_claim.build != (job_desc.mode == MODE_BUILD)) fail("claim build bit wrong");
      if (last_claim.curve != job_desc.curve) fail("claim curve wrong");
      if (job_desc.mode == MODE_BUILD && last_claim.build_slot != job_desc.build_slot)
        fail("claim build slot wrong");
      if (job_desc.mode != MODE_BUILD && last_claim.use_mask != expected_mask(job_desc))
        fail($sformatf("claim mask %b, expected %b", last_claim.use_mask, expected_mask(job_desc)));
    end
    if (n_release != base_release + int'(exp_claim && claim_answer == CLAIM_OK))
      fail("release count wrong");
    if (exp_claim && claim_answer == CLAIM_OK && last_built_ok != exp_built_ok)
      fail($sformatf(
           "%s job released with built_ok %b (abort %s)",
           job_desc.mode.name(),
           last_built_ok,
           job_abort_at.name()
           ));

    // Fetch, entropy and frame-aligned start
    if (n_fetch != job_fetch_base + int'(exp_fetch)) fail("fetch count wrong");
    if (n_start != base_start + int'(exp_start)) fail("engine start count wrong");
    if (!exp_fetch && n_entropy != base_entropy) fail("entropy taken without a fetch");
    if (exp_start) begin
      nwords = expected_words(job_desc);
      if (n_entropy != base_entropy + nwords)
        fail($sformatf(
             "%s %s: %0d entropy words taken, expected %0d",
             job_desc.mode.name(),
             job_desc.curve.name(),
             n_entropy - base_entropy,
             nwords
             ));
      exp_rho       = '0;
      exp_mask_word = '0;
      if (entropy_log.size() == nwords) begin
        for (int sc = 0; sc < blinded_count(job_desc); sc++) begin
          for (int w = 0; w < words_per_scalar(job_desc.curve); w++) begin
            exp_rho[sc][32*w+:32] = entropy_log[1+sc*words_per_scalar(job_desc.curve)+w];
          end
        end
        if (job_desc.mode inside {MODE_BUILD, MODE_VARMUL}) exp_mask_word = entropy_log[nwords-1];
      end
      if (dut.u_engine.snap_rho != exp_rho)
        fail($sformatf("%s rho words wrong", job_desc.mode.name()));
      if (dut.u_engine.snap_mask_word != exp_mask_word) fail("mask word wrong");
      if (job_desc.mode == MODE_BUILD && exp_built_ok && last_release_masks != exp_mask_word[19:0])
        fail("release masks differ from the mask word");
      // A batch is in once its rows are written, padding included, which
      // starts with the operand end
      if (batch && (last_row_cycle >= last_entropy_cycle) &&
          (last_row_cycle > last_opnd_done_cycle)) begin
        ready_cycle = last_row_cycle;
        ready_phase = last_row_phase;
      end else if (last_opnd_done_cycle >= last_entropy_cycle) begin
        ready_cycle = last_opnd_done_cycle;
        ready_phase = last_opnd_done_phase;
      end else begin
        ready_cycle = last_entropy_cycle;
        ready_phase = last_entropy_phase;
      end
      ready_phases_seen[2'(ready_phase+2'd2)] = 1'b1;
      exp_start_cycle = ready_cycle + 2 + int'(2'(2'd2 - ready_phase));
      if (last_start_phase != 2'd0) fail("engine started outside phase 0");
      if (last_start_cycle != exp_start_cycle)
        fail($sformatf(
             "%s: start in cycle %0d, expected %0d (rows %0d, operands %0d, entropy %0d)",
             job_desc.mode.name(),
             last_start_cycle,
             exp_start_cycle,
             last_row_cycle,
             last_opnd_done_cycle,
             last_entropy_cycle
             ));
      expected_operands(exp_opl, exp_oph, exp_pt);
      exp_z = (entropy_log.size() > 0) ? FE_W'(entropy_log[0] | 32'd1) : '0;
      if (dut.u_engine.snap_opl != exp_opl)
        fail($sformatf("%s scalars wrong", job_desc.mode.name()));
      if (dut.u_engine.snap_oph != exp_oph) fail("key high words wrong");
      if (dut.u_engine.snap_pt != exp_pt) fail("point wrong");
      if (dut.u_engine.snap_z != exp_z) fail("entropy word wrong");
      if (exp_result && last_done_result != model_result(exp_opl, exp_oph, exp_pt, exp_z))
        fail("result wrong");
    end
    if (!exp_result && last_done_result != '0) fail("result buffer not empty at handshake");

    // PEDHASH: the lanes before and after the decode cycle, and the engine's
    // routine
    pedhash = (job_desc.mode == MODE_PEDHASH);
    exp_pmag = '0;
    exp_scalar = '0;
    if (pedhash) ped_expected(exp_pmag, exp_scalar);
    exp_decode = pedhash && exp_fetch && job_err_after < 0 && !mask_fetch &&
        !(job_abort_at inside {AT_FETCH, AT_ENTROPY});
    if (n_decode != base_decode + int'(exp_decode))
      fail($sformatf("%0d decode cycles, expected %0d", n_decode - base_decode, exp_decode));
    if (exp_decode) begin
      ped_fetched(exp_lanes);
      if (!align_seen || fetch_lanes != exp_lanes) fail("PEDHASH lanes wrong as fetched");
      ped_decoded(exp_lanes, exp_lanes_high);
      if (align_lanes != exp_lanes)
        fail($sformatf(
             "PEDHASH lanes wrong after the decode (%0d bits, commitment %0d)",
             job_desc.msg_len,
             job_desc.ped_commit
             ));
      for (int b = 0; b < ped_segment_count(int'(job_desc.msg_len)); b++) begin
        if (ped_reduced(exp_pmag[b]) != exp_scalar[b])
          fail($sformatf("P + H 2^256 of segment %0d is not the segment scalar mod l", b));
      end
    end
    if (exp_start) begin
      exp_eng_mode = !pedhash ? job_desc.mode : job_desc.ped_u ? MODE_PEDHASH_U : MODE_PEDHASH;
      if (dut.u_engine.snap_mode != exp_eng_mode)
        fail($sformatf(
             "engine routine %s, expected %s", dut.u_engine.snap_mode.name(), exp_eng_mode.name()));
      if (dut.u_engine.snap_curve != job_desc.curve)
        fail($sformatf(
             "engine curve %s, expected %s", dut.u_engine.snap_curve.name(), job_desc.curve.name()
             ));
    end

    // Mask copies, mask faults and drops
    if (dut.u_engine.mask_loads != base_mask_loads + int'(exp_mask_load))
      fail($sformatf(
           "%0d mask loads, expected %0d", dut.u_engine.mask_loads - base_mask_loads, exp_mask_load
           ));
    if (exp_mask_load) begin
      exp_masks = '0;
      for (int b = 0; b < MAX_BASES; b++) begin
        if (expected_used(job_desc) [b]) exp_masks[b] = slot_masks[job_desc.slots[b]];
      end
      if (dut.u_engine.snap_masks != exp_masks) fail("mask copies wrong");
    end
    if (n_mask_fault != base_mask_faults + int'(exp_mask_fault))
      fail($sformatf(
           "%0d mask fault pulses, expected %0d", n_mask_fault - base_mask_faults, exp_mask_fault));
    if (drops_seen != exp_drops) fail($sformatf("drops %b, expected %b", drops_seen, exp_drops));
    if (n_release != base_release + int'(exp_claim && claim_answer == CLAIM_OK))
      fail("release count wrong");
    if (!last_built_ok && last_release_masks != '0) fail("masks released without a build");

    // Faults and zeroization
    if (n_fault != base_fault + exp_faults)
      fail($sformatf("%0d fault pulses, expected %0d", n_fault - base_fault, exp_faults));
    if (dut.u_engine.clears != base_clears + 1) fail("engine not cleared once");
    if (dut.u_engine.aborts != base_aborts + int'(exp_start && job_abort_at == AT_RUN))
      fail("engine abort count wrong");
    if (n_kill != base_kill + int'(ZeroCycles)) fail("multiplier kill length wrong");
    if (n_flush != n_kill) fail("flush and kill differ");
    if (dut.u_engine.param_changes != 0) fail("job parameters changed while busy");
    if (dut.u_engine.bad_starts != 0) fail("bad engine start");
  endtask

  // --------------------------------------------------------------------------
  // Job set-up
  // --------------------------------------------------------------------------
  task automatic default_knobs();
    job_err_after                 = -1;
    job_gap_max                   = 3;
    job_done_delay                = $urandom_range(0, 4);
    job_clear_delay               = $urandom_range(0, 6);
    job_abort_at                  = AT_NONE;
    job_abort_delay               = 0;
    job_release_reset             = 1'b0;
    claim_answer                  = CLAIM_OK;
    entropy_on                    = 1'b1;
    dut.u_engine.latency          = $urandom_range(12, 60);
    dut.u_engine.result_at        = $urandom_range(2, dut.u_engine.latency - 1);
    dut.u_engine.fault_at         = 0;
    dut.u_engine.invalid          = 1'b0;
    dut.u_engine.mismatch         = 1'b0;
    dut.u_engine.first_index      = BASES_W'($urandom_range(0, BATCH_MAX - 1));
    batch_hold                    = 1'b0;
    batch_grant_delay             = $urandom_range(0, 20);
    dut.u_engine.build_ok         = 1'b1;
    dut.u_engine.mask_fault_after = 0;
    dut.u_engine.mask_fault_at    = 0;
    dut.u_engine.mask_bad_bases   = '0;
    for (int slot = 0; slot < MAX_SLOTS; slot++) slot_masks[slot] = random_masks();
    hash_gap_max     = $urandom_range(0, 6);
    hash_fault_after = 0;
    res_busy_knob    = 1'b0;
    res_cancel_knob  = 1'b0;
    res_fault_after  = 0;
    for (int w = 0; w < KEY_W / 32; w++) hash_value[32*w+:32] = $urandom;
  endtask

  task automatic random_job(input mode_e mode);
    int scalars;
    int bits;
    int curves;
    curves         = (mode == MODE_VARMUL) ? 2 : 3;
    job_desc       = '0;
    job_desc.mode  = mode;
    job_desc.curve = curve_e'($urandom_range(0, curves - 1));
    if (mode == MODE_COMMITN) job_desc.num_bases = BASES_W'($urandom_range(1, 8));
    else if (mode == MODE_BATCH) job_desc.num_bases = BASES_W'($urandom_range(1, BATCH_MAX));
    else job_desc.num_bases = BASES_W'(2);
    job_desc.build_slot = 3'($urandom);
    job_desc.tag        = 16'($urandom);
    for (int b = 0; b < MAX_BASES; b++) job_desc.slots[b] = 3'($urandom);
    scalars = (mode == MODE_COMMITN) ? int'(job_desc.num_bases)
            : (mode == MODE_VARMUL) ? 1 : (mode inside {MODE_COMMIT2, MODE_REDUCE}) ? 2 : 0;
    for (int k = 0; k < 2; k++) begin
      if (scalars > 0 && $urandom_range(0, 3) == 0) begin
        job_desc.key_sel[k].en     = 1'b1;
        job_desc.key_sel[k].slot   = 3'($urandom);
        job_desc.key_sel[k].scalar = 3'($urandom_range(0, scalars - 1));
      end
    end
    for (int b = 0; b < MaxBeats; b++) job_beats[b] = {$urandom, $urandom};
    default_knobs();
    // Lengths over the whole range, and near the segment edges
    if (mode == MODE_PEDHASH) begin
      if ($urandom_range(0, 1) == 0) bits = $urandom_range(1, PedBitsMax);
      else bits = $urandom_range(1, 8) * PedSegBits - $urandom_range(0, 2);
      ped_shape(bits, (ped_segment_count(bits) < MAX_BASES) && ($urandom_range(0, 1) == 0));
      job_desc.ped_u = 1'($urandom_range(0, 1));
    end
  endtask

  // Length, commitment and base count of a PEDHASH, r from a key slot at times
  task automatic ped_shape(input int bits, input bit commit);
    job_desc.msg_len    = 16'(bits);
    job_desc.ped_commit = commit;
    job_desc.num_bases  = BASES_W'(ped_segment_count(bits) + int'(commit));
    job_desc.key_sel    = '0;
    if (commit && $urandom_range(0, 2) == 0)
      job_desc.key_sel[0] = '{en: 1'b1, slot: 3'($urandom), scalar: 3'd0};
  endtask

  // Ones in every message bit from the length on, which the decoder must ignore
  task automatic ped_ones_past();
    for (int k = int'(job_desc.msg_len); k < 64 * (int'(PED_BEATS_MAX) - PedMsgBeat); k++) begin
      job_beats[PedMsgBeat+k/64][k%64] = 1'b1;
    end
  endtask

  task automatic load_keys();
    for (int s = 0; s < NUM_KEYS; s++) begin
      for (int w = 0; w < KEY_W / 32; w++) keys[s][w*32+:32] = $urandom;
    end
    keys_valid = '1;
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_modes();
    mode_e modes[6] = '{
        MODE_COMMIT2,
        MODE_COMMITN,
        MODE_VARMUL,
        MODE_BUILD,
        MODE_REDUCE,
        MODE_VALIDATE
    };
    foreach (modes[m]) begin
      random_job(modes[m]);
      job_desc.key_sel = '0;
      run_job();
    end
    for (int j = 0; j < int'(RandomJobs); j++) begin
      random_job(modes[$urandom_range(0, 5)]);
      run_job();
    end
  endtask

  task automatic test_key_status();
    load_keys();
    random_job(MODE_COMMIT2);
    keys_valid[5] = 1'b0;
    job_desc.key_sel[0] = '{en: 1'b1, slot: 3'd5, scalar: 3'd1};
    run_job();
    random_job(MODE_VARMUL);
    job_desc.key_sel[0] = '{en: 1'b1, slot: 3'd2, scalar: 3'd0};
    job_desc.key_sel[1] = '{en: 1'b1, slot: 3'd5, scalar: 3'd0};
    run_job();
    // A disabled select on a cleared slot is not checked
    random_job(MODE_REDUCE);
    job_desc.key_sel[0] = '{en: 1'b0, slot: 3'd5, scalar: 3'd0};
    job_desc.key_sel[1] = '0;
    run_job();
    load_keys();
  endtask

  task automatic test_slot_status();
    random_job(MODE_COMMIT2);
    job_desc.key_sel = '0;
    claim_answer = CLAIM_SLOT;
    run_job();
    random_job(MODE_COMMITN);
    job_desc.num_bases = BASES_W'(8);
    claim_answer = CLAIM_SLOT;
    run_job();
    random_job(MODE_BUILD);
    claim_answer = CLAIM_BUSY;
    run_job();
    // Modes without slots ignore the claim answer
    random_job(MODE_VALIDATE);
    claim_answer = CLAIM_BUSY;
    run_job();
  endtask

  // Pallas in every mode. VARMUL and BATCH, which it does not run, end at
  // the start with FAULT, before the key and slot checks, and claim, read
  // and compute nothing.
  task automatic test_refused_curve();
    mode_e modes[7] = '{
        MODE_COMMIT2,
        MODE_COMMITN,
        MODE_VARMUL,
        MODE_BUILD,
        MODE_BATCH,
        MODE_PEDHASH,
        MODE_COMMIT2
    };
    load_keys();
    foreach (modes[m]) begin
      random_job(modes[m]);
      job_desc.curve = CURVE_PALLAS;
      if (m == 6) begin
        keys_valid[4] = 1'b0;
        job_desc.key_sel[0] = '{en: 1'b1, slot: 3'd4, scalar: 3'd0};
        claim_answer = CLAIM_SLOT;
      end
      run_job();
    end
    load_keys();
  endtask

  task automatic test_key_override();
    random_job(MODE_COMMIT2);
    job_desc.key_sel[0] = '{en: 1'b1, slot: 3'd3, scalar: 3'd1};
    run_job();
    random_job(MODE_COMMIT2);
    job_desc.key_sel[0] = '{en: 1'b1, slot: 3'd0, scalar: 3'd0};
    job_desc.key_sel[1] = '{en: 1'b1, slot: 3'd7, scalar: 3'd1};
    run_job();
    random_job(MODE_COMMITN);
    job_desc.num_bases  = BASES_W'(8);
    job_desc.key_sel[0] = '{en: 1'b1, slot: 3'd1, scalar: 3'd6};
    job_desc.key_sel[1] = '{en: 1'b1, slot: 3'd2, scalar: 3'd6};
    run_job();
    random_job(MODE_VARMUL);
    job_desc.key_sel[1] = '{en: 1'b1, slot: 3'd4, scalar: 3'd0};
    run_job();
  endtask

  task automatic test_bus_error();
    random_job(MODE_COMMITN);
    job_desc.num_bases = BASES_W'(4);
    job_err_after = 0;
    run_job();
    random_job(MODE_BUILD);
    job_err_after = 3;
    run_job();
    random_job(MODE_COMMIT2);
    job_desc.key_sel[0] = '{en: 1'b1, slot: 3'd6, scalar: 3'd0};
    job_err_after = 7;
    run_job();
  endtask

  task automatic test_alignment();
    for (int j = 0; j < 16; j++) begin
      random_job(MODE_REDUCE);
      job_gap_max = j % 5;
      run_job();
    end
    if (ready_phases_seen != '1)
      fail($sformatf("operands ready in phases %b only", ready_phases_seen));
  endtask

  task automatic test_engine_end();
    // Fault inside the routine
    random_job(MODE_VARMUL);
    dut.u_engine.fault_at = dut.u_engine.latency / 2;
    run_job();
    // Fault with done
    random_job(MODE_COMMIT2);
    dut.u_engine.fault_at = dut.u_engine.latency;
    run_job();
    // Build that fails its entry checks
    random_job(MODE_BUILD);
    dut.u_engine.build_ok = 1'b0;
    run_job();
    // Invalid points
    random_job(MODE_VARMUL);
    dut.u_engine.invalid = 1'b1;
    run_job();
    random_job(MODE_BUILD);
    dut.u_engine.invalid  = 1'b1;
    dut.u_engine.build_ok = 1'b0;
    run_job();
    random_job(MODE_VALIDATE);
    dut.u_engine.invalid = 1'b1;
    run_job();
    // Fault pulse with no job
    repeat (3) @(negedge clk);
    begin
      int base;
      base = n_fault;
      dut.u_engine.fault_now = 1'b1;
      @(negedge clk);
      dut.u_engine.fault_now = 1'b0;
      repeat (4) @(negedge clk);
      if (n_fault != base + 1) fail("idle engine fault not forwarded");
      if (done_valid || dut.state_q != StIdle) fail("idle engine fault started a job end");
    end
  endtask

  // Entropy words of every mode, curve and base count
  task automatic test_entropy();
    mode_e modes[6] = '{
        MODE_COMMIT2,
        MODE_COMMITN,
        MODE_VARMUL,
        MODE_BUILD,
        MODE_REDUCE,
        MODE_VALIDATE
    };
    for (int c = 0; c < 3; c++) begin
      foreach (modes[m]) begin
        if (c == 2 && modes[m] == MODE_VARMUL) continue;
        for (int n = 1; n <= ((modes[m] == MODE_COMMITN) ? 8 : 1); n++) begin
          random_job(modes[m]);
          job_desc.curve = curve_e'(c);
          if (modes[m] == MODE_COMMITN) job_desc.num_bases = BASES_W'(n);
          job_gap_max = 0;
          run_job();
        end
      end
    end
  endtask

  // A mask fault ends the job with FAULT and drops the slots of flagged bases
  task automatic test_mask_fault();
    // In the fetch, one base of two
    random_job(MODE_COMMIT2);
    job_desc.slots[0] = 3'd2;
    job_desc.slots[1] = 3'd5;
    dut.u_engine.mask_fault_after = 2;
    dut.u_engine.mask_bad_bases = 8'h02;
    run_job();
    // In the run, both bases on one slot
    random_job(MODE_COMMIT2);
    job_desc.slots[0] = 3'd6;
    job_desc.slots[1] = 3'd6;
    dut.u_engine.mask_fault_at = dut.u_engine.latency / 2;
    dut.u_engine.mask_bad_bases = 8'h03;
    run_job();
    // Bases the job does not use drop nothing
    for (int n = 1; n <= 8; n++) begin
      random_job(MODE_COMMITN);
      job_desc.num_bases = BASES_W'(n);
      dut.u_engine.mask_fault_after = $urandom_range(1, 3);
      dut.u_engine.mask_bad_bases = 8'($urandom);
      run_job();
    end
    random_job(MODE_COMMITN);
    job_desc.num_bases = BASES_W'(8);
    dut.u_engine.mask_fault_at = $urandom_range(2, dut.u_engine.latency - 2);
    dut.u_engine.mask_bad_bases = 8'hFF;
    run_job();
    // The k-table mask of VARMUL has no slot
    random_job(MODE_VARMUL);
    dut.u_engine.mask_fault_at  = $urandom_range(2, dut.u_engine.latency - 2);
    dut.u_engine.mask_bad_bases = 8'hFF;
    run_job();
    // A build ends without its slot
    random_job(MODE_BUILD);
    dut.u_engine.mask_fault_at = $urandom_range(2, dut.u_engine.latency - 2);
    run_job();
    // Starts that fail load bad copies and end with their status, unchecked
    for (int j = 0; j < 12; j++) begin
      random_job((j % 3 == 0) ? MODE_COMMIT2 : (j % 3 == 1) ? MODE_COMMITN : MODE_PEDHASH);
      job_desc.key_sel = '0;
      dut.u_engine.mask_fault_after = $urandom_range(1, 3);
      dut.u_engine.mask_bad_bases = 8'hFF;
      unique case (j % 4)
        0: claim_answer = CLAIM_SLOT;
        1: claim_answer = CLAIM_BUSY;
        2: begin
          keys_valid[3] = 1'b0;
          job_desc.key_sel[0] = '{en: 1'b1, slot: 3'd3, scalar: 3'd0};
        end
        default: job_abort_at = AT_START;
      endcase
      run_job();
      load_keys();
    end
  endtask

  task automatic test_abort();
    abort_at_e points[7] = '{AT_START, AT_FETCH, AT_ENTROPY, AT_ALIGN, AT_RUN, AT_ZERO, AT_DONE};
    mode_e modes[3] = '{MODE_BUILD, MODE_COMMIT2, MODE_VARMUL};
    foreach (points[p]) begin
      foreach (modes[m]) begin
        random_job(modes[m]);
        if (modes[m] == MODE_COMMIT2)
          job_desc.key_sel[0] = '{en: 1'b1, slot: 3'($urandom), scalar: 3'd1};
        job_abort_at = points[p];
        unique case (points[p])
          AT_FETCH: job_abort_delay = $urandom_range(0, 3);
          AT_RUN:   job_abort_delay = $urandom_range(0, dut.u_engine.latency - 2);
          AT_ZERO:  job_abort_delay = $urandom_range(0, ZeroCycles - 1);
          AT_DONE: begin
            job_abort_delay = $urandom_range(0, 3);
            job_done_delay  = job_abort_delay + 2;
          end
          default:  job_abort_delay = 0;
        endcase
        if (points[p] == AT_ENTROPY) entropy_on = 1'b0;
        run_job();
        entropy_on = 1'b1;
      end
    end
    test_abort_idle();
  endtask

  // Abort after the done handshake, while the ring still writes the result
  task automatic test_abort_idle();
    int base_done;
    random_job(MODE_VARMUL);
    job_desc.key_sel = '0;
    base_done = n_done;
    job_over = 1'b0;
    abort_sent = 1'b0;
    job_fetch_base = n_fetch;
    fork
      drive_desc();
      drive_operands();
    join_none
    @(negedge clk);
    while (!done_valid) @(negedge clk);
    done_ready = 1'b1;
    @(negedge clk);
    done_ready = 1'b0;
    job_over   = 1'b1;
    wait fork;
    if (last_done.code != ST_OK || !last_done.has_result) fail("result job did not end OK");
    if (result == '0) fail("result buffer empty before the write");
    repeat (2) @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    if (result != '0) fail("abort in idle left the result buffer");
    repeat (10) @(negedge clk);
    if (n_done != base_done + 1 || done_valid) fail("abort in idle produced a done");
    if (!desc_ready) fail("context not idle after an idle abort");
  endtask

  // Batch jobs: claim wait, records and padding rows, verdicts, bus error and
  // aborts in the claim wait and during the intake
  task automatic test_batch();
    int sizes[10] = '{1, 2, 3, 4, 5, 6, 7, 8, 63, 64};
    abort_at_e points[5] = '{AT_CLAIM, AT_FETCH, AT_ENTROPY, AT_RUN, AT_DONE};
    foreach (sizes[i]) begin
      for (int c = 0; c < 2; c++) begin
        random_job(MODE_BATCH);
        job_desc.num_bases = BASES_W'(sizes[i]);
        job_desc.curve     = curve_e'(c);
        job_gap_max        = (i % 3);
        run_job();
      end
    end
    // A long claim wait, the grant given in each frame phase
    for (int d = 0; d < 4; d++) begin
      random_job(MODE_BATCH);
      batch_grant_delay = 300 + d;
      run_job();
    end
    // Verdicts
    random_job(MODE_BATCH);
    dut.u_engine.invalid = 1'b1;
    run_job();
    random_job(MODE_BATCH);
    dut.u_engine.invalid     = 1'b1;
    dut.u_engine.first_index = BASES_W'(0);
    run_job();
    random_job(MODE_BATCH);
    dut.u_engine.invalid  = 1'b1;
    dut.u_engine.mismatch = 1'b1;
    run_job();
    random_job(MODE_BATCH);
    dut.u_engine.mismatch = 1'b1;
    run_job();
    // Other modes report index 0 whatever the engine holds
    random_job(MODE_VARMUL);
    dut.u_engine.invalid     = 1'b1;
    dut.u_engine.first_index = BASES_W'(5);
    run_job();
    random_job(MODE_COMMIT2);
    dut.u_engine.mismatch = 1'b1;
    run_job();
    // Bus error on a record read
    for (int j = 0; j < 3; j++) begin
      random_job(MODE_BATCH);
      job_desc.num_bases = BASES_W'(9 + j);
      job_err_after = $urandom_range(0, 8 * (9 + j) - 1);
      run_job();
    end
    // Aborts, the claim wait held so that the abort meets it
    foreach (points[p]) begin
      for (int j = 0; j < 3; j++) begin
        random_job(MODE_BATCH);
        job_abort_at = points[p];
        unique case (points[p])
          AT_CLAIM: begin
            batch_hold      = 1'b1;
            job_abort_delay = $urandom_range(0, 40);
          end
          AT_FETCH: job_abort_delay = $urandom_range(0, 8 * int'(job_desc.num_bases));
          AT_RUN:   job_abort_delay = $urandom_range(0, dut.u_engine.latency - 2);
          AT_DONE: begin
            job_abort_delay = $urandom_range(0, 3);
            job_done_delay  = job_abort_delay + 2;
          end
          default:  job_abort_delay = 0;
        endcase
        if (points[p] == AT_ENTROPY) entropy_on = 1'b0;
        run_job();
        entropy_on = 1'b1;
      end
    end
  endtask

  task automatic test_illegal_state();
    int base_fault;
    int base_release;
    // In the middle of a build
    random_job(MODE_BUILD);
    dut.u_engine.latency = 50;
    base_fault = n_fault;
    base_release = n_release;
    job_over = 1'b0;
    abort_sent = 1'b0;
    job_fetch_base = n_fetch;
    fork
      drive_desc();
      drive_operands();
    join_none
    @(negedge clk);
    while (dut.state_q != StRun) @(negedge clk);
    repeat (5) @(negedge clk);
    force dut.state_q = StIllegal;
    @(posedge clk);
    #1;
    release dut.state_q;
    @(negedge clk);
    while (!done_valid) @(negedge clk);
    if (done.code != ST_FAULT || done.has_result) fail("illegal state did not end with a fault");
    if (n_release != base_release + 1 || last_built_ok) fail("illegal state left the build claim");
    done_ready = 1'b1;
    @(negedge clk);
    done_ready = 1'b0;
    job_over   = 1'b1;
    wait fork;
    if (n_fault == base_fault) fail("illegal state raised no fault");
    // With no job
    repeat (4) @(negedge clk);
    base_fault = n_fault;
    force dut.state_q = StIllegal;
    @(posedge clk);
    #1;
    release dut.state_q;
    repeat (ZeroCycles + 4) @(negedge clk);
    if (n_fault == base_fault) fail("idle illegal state raised no fault");
    if (done_valid || dut.state_q != StIdle) fail("idle illegal state did not return to idle");
  endtask

  // Batch area lost under a held request: in the run state, in the clearing
  // cycles of a clean end, and in those of an abort
  task automatic test_lost_grant();
    int base_fault;
    status_e exp_code[3] = '{ST_FAULT, ST_FAULT, ST_ABORTED};
    for (int c = 0; c < 3; c++) begin
      random_job(MODE_BATCH);
      dut.u_engine.latency = 60;
      dut.u_engine.invalid = 1'b0;
      batch_rows.delete();
      base_fault = n_fault;
      job_over = 1'b0;
      abort_sent = 1'b0;
      job_fetch_base = n_fetch;
      fork
        drive_desc();
        drive_operands();
      join_none
      @(negedge clk);
      while (dut.state_q != StRun) @(negedge clk);
      repeat (5) @(negedge clk);
      if (c == 2) begin
        abort      = 1'b1;
        abort_sent = 1'b1;
        @(negedge clk);
        abort = 1'b0;
      end
      if (c != 0) begin
        while (dut.state_q != StZero) @(negedge clk);
        @(negedge clk);
      end
      if (!batch_req || !batch_grant) fail($sformatf("lost grant %0d: area not held", c));
      force batch_grant = 1'b0;
      @(posedge clk);
      #1;
      release batch_grant;
      @(negedge clk);
      while (!done_valid) @(negedge clk);
      if (done.code != exp_code[c] || done.has_result)
        fail($sformatf("lost grant %0d: status %s, expected %s", c, done.code.name(),
                       exp_code[c].name()));
      done_ready = 1'b1;
      @(negedge clk);
      done_ready = 1'b0;
      job_over   = 1'b1;
      wait fork;
      if (n_fault == base_fault) fail($sformatf("lost grant %0d raised no fault", c));
      if (batch_req || batch_grant) fail($sformatf("lost grant %0d: area still held", c));
    end
  endtask

  task automatic test_reset();
    // Reset in the middle of a job, then a descriptor waiting as reset ends
    abort_at_e points[2] = '{AT_FETCH, AT_RUN};
    foreach (points[p]) begin
      random_job(MODE_COMMIT2);
      job_desc.key_sel[1] = '{en: 1'b1, slot: 3'd2, scalar: 3'd0};
      dut.u_engine.latency = 80;
      job_over = 1'b0;
      abort_sent = 1'b0;
      job_fetch_base = n_fetch;
      fork
        begin
          fork
            drive_desc();
            drive_operands();
          join
        end
        begin
          @(negedge clk);
          while (dut.state_q != (points[p] == AT_FETCH ? StFetch : StRun)) @(negedge clk);
          repeat (2) @(negedge clk);
        end
      join_any
      disable fork;
      rst_n        = 1'b0;
      desc_valid   = 1'b0;
      desc         = '0;
      opnd         = '0;
      opnd_done    = 1'b0;
      opnd_err     = 1'b0;
      done_ready   = 1'b0;
      result_clear = 1'b0;
      abort        = 1'b0;
      repeat (ResetCycles) @(negedge clk);
      if (dut.u_engine.running) fail("engine still running in reset");
      // Descriptor offered in the first cycle after reset
      random_job(MODE_COMMIT2);
      job_desc.key_sel[0] = '{en: 1'b1, slot: 3'd1, scalar: 3'd1};
      job_release_reset   = 1'b1;
      run_job();
    end
  endtask

  // --------------------------------------------------------------------------
  // PEDHASH jobs
  // --------------------------------------------------------------------------
  task automatic test_pedhash();
    int partial[7] = '{1, 2, 4, 8, 188, 190, 1324};
    int edges[4] = '{189, 378, 1323, 1512};
    abort_at_e points[7] = '{AT_START, AT_FETCH, AT_ENTROPY, AT_ALIGN, AT_RUN, AT_ZERO, AT_DONE};
    load_keys();

    // Every segment count, with and without the commitment
    for (int segments = 1; segments <= 8; segments++) begin
      for (int c = 0; c < 2; c++) begin
        if (segments + c > 8) continue;
        random_job(MODE_PEDHASH);
        ped_shape($urandom_range(PedSegBits * (segments - 1) + 1, PedSegBits * segments), c);
        job_desc.curve = curve_e'((segments + c) % 2);
        run_job();
      end
    end

    // Partial last chunks and bytes, and the segment edges, with ones past
    // the message
    foreach (partial[i]) begin
      random_job(MODE_PEDHASH);
      ped_shape(partial[i], i % 2);
      ped_ones_past();
      run_job();
    end
    foreach (edges[i]) begin
      random_job(MODE_PEDHASH);
      ped_shape(edges[i], edges[i] < PedBitsMax);
      ped_ones_past();
      run_job();
    end

    // NoteCommit with r from memory and from a key slot, and MerkleCRH
    random_job(MODE_PEDHASH);
    ped_shape(582, 1'b1);
    job_desc.ped_u   = 1'b1;
    job_desc.key_sel = '0;
    run_job();
    random_job(MODE_PEDHASH);
    ped_shape(582, 1'b1);
    job_desc.ped_u      = 1'b1;
    job_desc.key_sel[0] = '{en: 1'b1, slot: 3'd5, scalar: 3'd0};
    run_job();
    random_job(MODE_PEDHASH);
    ped_shape(516, 1'b0);
    job_desc.ped_u = 1'b1;
    run_job();
    for (int j = 0; j < 20; j++) begin
      random_job(MODE_PEDHASH);
      run_job();
    end

    // An invalid key slot for r, slot statuses, a bus error and mask faults
    random_job(MODE_PEDHASH);
    ped_shape(582, 1'b1);
    keys_valid[6] = 1'b0;
    job_desc.key_sel[0] = '{en: 1'b1, slot: 3'd6, scalar: 3'd0};
    run_job();
    load_keys();
    random_job(MODE_PEDHASH);
    claim_answer = CLAIM_SLOT;
    run_job();
    random_job(MODE_PEDHASH);
    claim_answer = CLAIM_BUSY;
    run_job();
    random_job(MODE_PEDHASH);
    job_err_after = $urandom_range(0, ped_end_beat(job_desc) - ped_first_beat(job_desc) - 1);
    run_job();
    random_job(MODE_PEDHASH);
    dut.u_engine.mask_fault_after = 2;
    dut.u_engine.mask_bad_bases   = 8'($urandom);
    run_job();
    random_job(MODE_PEDHASH);
    dut.u_engine.mask_fault_at  = dut.u_engine.latency / 2;
    dut.u_engine.mask_bad_bases = 8'hFF;
    run_job();

    // Aborts in every state
    foreach (points[p]) begin
      for (int j = 0; j < 2; j++) begin
        random_job(MODE_PEDHASH);
        job_abort_at = points[p];
        unique case (points[p])
          AT_FETCH: job_abort_delay = $urandom_range(0, 3);
          AT_RUN:   job_abort_delay = $urandom_range(0, dut.u_engine.latency - 2);
          AT_ZERO:  job_abort_delay = $urandom_range(0, ZeroCycles - 1);
          AT_DONE: begin
            job_abort_delay = $urandom_range(0, 3);
            job_done_delay  = job_abort_delay + 2;
          end
          default:  job_abort_delay = 0;
        endcase
        if (points[p] == AT_ENTROPY) entropy_on = 1'b0;
        run_job();
        entropy_on = 1'b1;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // HASH jobs
  // --------------------------------------------------------------------------
  int n_hash_start;
  int n_hash_clear;
  int n_key_res;
  int n_key_write;
  int n_key_end;
  bdl_hash_job_t last_hash_job;
  bdl_key_res_t last_key_res;

  always @(posedge clk) begin
    if (rst_n) begin
      if (hash_start) begin
        n_hash_start++;
        last_hash_job = hash_job;
      end
      if (hash_clear) n_hash_clear++;
      if (key_res.valid) begin
        n_key_res++;
        last_key_res = key_res;
      end
      if (key_write) n_key_write++;
      if (key_end) n_key_end++;
    end
  end

  task automatic random_hash_job();
    bit dest;
    int pick;
    job_desc           = '0;
    job_desc.mode      = MODE_HASH;
    job_desc.curve     = curve_e'($urandom_range(0, 2));
    job_desc.num_bases = BASES_W'(1);
    job_desc.tag       = 16'($urandom);
    dest               = $urandom_range(0, 1);
    if (dest) job_desc.key_sel[1] = '{en: 1'b1, slot: 3'($urandom), scalar: 3'd0};
    if (dest && $urandom_range(0, 1))
      job_desc.key_sel[0] = '{en: 1'b1, slot: 3'($urandom), scalar: 3'($urandom_range(0, 1))};
    pick = $urandom_range(0, 4);
    job_desc.msg_len = (pick == 0) ? 16'd0 : (pick == 1) ? 16'($urandom_range(1, 128)) :
        (pick == 2) ? 16'(128 * $urandom_range(1, 4)) : 16'($urandom_range(129, 2000));
    job_desc.person = {$urandom, $urandom, $urandom, $urandom};
    default_knobs();
  endtask

  task automatic drive_hash_opnd();
    while (!job_over && n_fetch == job_fetch_base) @(negedge clk);
    if (job_over) return;
    repeat ($urandom_range(1, 60)) @(negedge clk);
    if (abort_sent || job_over) return;
    opnd_done = 1'b1;
    opnd_err  = (job_err_after >= 0);
    @(negedge clk);
    opnd_done = 1'b0;
    opnd_err  = 1'b0;
  endtask

  task automatic run_hash_job();
    bit dest;
    bit prefix_bad;
    bit reserve;
    bit complete;
    bit faulty;
    bit early_abort;
    bit exp_start;
    bit exp_write;
    bit exp_end;
    int blocks;
    prefix_e prefix;
    status_e exp_code;
    logic [31:0] exp_cycles;
    fe_t [7:0] exp_opl;
    fe_t exp_z;
    int base_start;
    int base_done;
    int base_fault;
    int base_claim;
    int base_entropy;
    int base_hash_start;
    int base_hash_clear;
    int base_key_res;
    int base_key_write;
    int base_key_end;
    int base_kill;

    job_over        = 1'b0;
    abort_sent      = 1'b0;
    job_fetch_base  = n_fetch;
    base_start      = n_start;
    base_done       = n_done;
    base_fault      = n_fault;
    base_claim      = n_claim;
    base_entropy    = n_entropy;
    base_hash_start = n_hash_start;
    base_hash_clear = n_hash_clear;
    base_key_res    = n_key_res;
    base_key_write  = n_key_write;
    base_key_end    = n_key_end;
    base_kill       = n_kill;
    entropy_log.delete();

    fork
      drive_desc();
      drive_hash_opnd();
      take_done();
      inject_abort();
    join
    jobs_run++;

    // Expected outcome, in the order of the specification's checks
    dest = job_desc.key_sel[1].en;
    prefix_bad = job_desc.key_sel[0].en && !keys_valid[job_desc.key_sel[0].slot];
    prefix      = !job_desc.key_sel[0].en ? PREFIX_NONE :
        job_desc.key_sel[0].scalar[0] ? PREFIX_64 : PREFIX_32;
    blocks = int'(hash_blocks(prefix, job_desc.msg_len));
    faulty = (hash_fault_after != 0) || (res_fault_after != 0 && dest);
    early_abort = job_abort_at inside {AT_FETCH, AT_ENTROPY, AT_ALIGN, AT_RUN};
    reserve = dest && job_abort_at != AT_START && !prefix_bad;
    complete    = job_abort_at != AT_START && !prefix_bad && !(dest && res_busy_knob) &&
        !early_abort && job_err_after < 0 && !faulty;
    exp_start   = !dest && (complete || job_abort_at == AT_RUN) && !prefix_bad &&
        job_abort_at != AT_START && job_err_after < 0 && !faulty;
    exp_write = dest && complete;
    exp_end = reserve && !res_busy_knob && (!exp_write || job_abort_at inside {AT_ZERO, AT_DONE});
    if (job_abort_at == AT_START) exp_code = ST_ABORTED;
    else if (prefix_bad) exp_code = ST_KEY;
    else if (dest && res_busy_knob) exp_code = ST_BUSY;
    else if (early_abort) exp_code = ST_ABORTED;
    else if (job_err_after >= 0) exp_code = ST_BUS_ERR;
    else if (faulty) exp_code = ST_FAULT;
    else if (job_abort_at != AT_NONE) exp_code = ST_ABORTED;
    else if (dest && res_cancel_knob) exp_code = ST_KEY;
    else exp_code = ST_OK;
    exp_cycles = !complete ? 32'd0 : dest ? 32'(BlockCycles * blocks) :
        32'(BlockCycles * blocks + int'(dut.u_engine.latency));

    if (n_done != base_done + 1) fail($sformatf("HASH: %0d done handshakes", n_done - base_done));
    if (last_done.code != exp_code)
      fail($sformatf(
           "HASH (%0d bytes, prefix %s, dest %0d) ended with %s, expected %s (abort %s)",
           job_desc.msg_len,
           prefix.name(),
           dest,
           last_done.code.name(),
           exp_code.name(),
           job_abort_at.name()
           ));
    if (last_done.cycles != exp_cycles)
      fail($sformatf(
           "HASH %s: cycles %0d, expected %0d", last_done.code.name(), last_done.cycles, exp_cycles
           ));
    if (last_done.has_result != (exp_code == ST_OK && !dest)) fail("HASH has_result wrong");
    if (last_done.index != 8'd0) fail("HASH status index not zero");

    // Hash unit
    if (n_hash_start != base_hash_start + 1) fail("HASH unit not started once");
    if (n_hash_clear != base_hash_clear + 1) fail("HASH unit not cleared once");
    if (last_hash_job.person != job_desc.person || last_hash_job.msg_len != job_desc.msg_len ||
        last_hash_job.prefix != prefix || last_hash_job.prefix_key != '0)
      fail("HASH unit job wrong");
    if (h_active || hash_done || hash_digest != '0) fail("HASH unit not idle after the job");

    // Reservation
    if (n_key_res != base_key_res + int'(reserve))
      fail($sformatf("%0d reservation requests, expected %0d", n_key_res - base_key_res, reserve));
    if (reserve && (last_key_res.dest != job_desc.key_sel[1].slot ||
                    last_key_res.prefix_en != job_desc.key_sel[0].en ||
                    (job_desc.key_sel[0].en && last_key_res.prefix != job_desc.key_sel[0].slot)))
      fail("reservation request fields wrong");
    if (n_key_write != base_key_write + int'(exp_write))
      fail($sformatf("%0d digest writes, expected %0d", n_key_write - base_key_write, exp_write));
    if (n_key_end != base_key_end + int'(exp_end))
      fail($sformatf(
           "%0d reservation ends, expected %0d (abort %s)",
           n_key_end - base_key_end,
           exp_end,
           job_abort_at.name()
           ));

    // Reduction of the digest, entropy, claims and clearing
    if (n_start != base_start + int'(exp_start)) fail("HASH engine start count wrong");
    if (exp_start) begin
      exp_opl    = '0;
      exp_opl[0] = hash_value[255:0];
      exp_opl[1] = hash_value[511:256];
      exp_z      = (entropy_log.size() > 0) ? FE_W'(entropy_log[0] | 32'd1) : '0;
      if (dut.u_engine.snap_mode != MODE_REDUCE) fail("HASH digest not reduced as REDUCE");
      if (dut.u_engine.snap_curve != job_desc.curve) fail("HASH digest reduced on another curve");
      if (dut.u_engine.snap_opl != exp_opl) fail("HASH digest not in the operand buffer");
      if (dut.u_engine.snap_oph != '0 || dut.u_engine.snap_pt != '0) fail("HASH operands wrong");
      if (dut.u_engine.snap_z != exp_z) fail("HASH entropy word wrong");
      if (exp_code == ST_OK && last_done_result != model_result(exp_opl, '0, '0, exp_z))
        fail("HASH result wrong");
    end
    if (complete && n_entropy != base_entropy + 1)
      fail($sformatf("HASH took %0d entropy words", n_entropy - base_entropy));
    if (n_claim != base_claim) fail("HASH claimed a table slot");
    if (n_fault != base_fault + int'(faulty && reserve || hash_fault_after != 0))
      fail($sformatf("HASH: %0d fault pulses", n_fault - base_fault));
    if (n_kill != base_kill + int'(ZeroCycles)) fail("HASH clearing length wrong");
  endtask

  task automatic test_hash();
    abort_at_e points[6] = '{AT_START, AT_FETCH, AT_ENTROPY, AT_RUN, AT_ZERO, AT_DONE};
    load_keys();

    // Both outputs, every prefix kind, lengths at the block edges
    for (int j = 0; j < 30; j++) begin
      random_hash_job();
      run_hash_job();
    end

    // The prefix slot is checked, the destination is not
    random_hash_job();
    keys_valid[3] = 1'b0;
    keys_valid[4] = 1'b0;
    job_desc.key_sel[0] = '{en: 1'b1, slot: 3'd3, scalar: 3'd0};
    job_desc.key_sel[1] = '{en: 1'b1, slot: 3'd5, scalar: 3'd0};
    run_hash_job();
    random_hash_job();
    job_desc.key_sel[0] = '{en: 1'b1, slot: 3'd6, scalar: 3'd1};
    job_desc.key_sel[1] = '{en: 1'b1, slot: 3'd4, scalar: 3'd0};
    run_hash_job();
    load_keys();

    // The other context holds the destination
    random_hash_job();
    job_desc.key_sel[1] = '{en: 1'b1, slot: 3'd2, scalar: 3'd0};
    res_busy_knob = 1'b1;
    run_hash_job();

    // A cancelled reservation runs to its end and ends with KEY
    for (int j = 0; j < 2; j++) begin
      random_hash_job();
      job_desc.key_sel[1] = '{en: 1'b1, slot: 3'd1, scalar: 3'd0};
      res_cancel_knob = 1'b1;
      run_hash_job();
    end

    // Bus error, unit fault and reservation fault
    for (int j = 0; j < 2; j++) begin
      random_hash_job();
      job_err_after = 0;
      run_hash_job();
      random_hash_job();
      hash_fault_after = 3;
      run_hash_job();
    end
    random_hash_job();
    job_desc.key_sel[1] = '{en: 1'b1, slot: 3'd7, scalar: 3'd0};
    res_fault_after = 1;
    run_hash_job();

    // Aborts in every phase, to memory and to a key slot
    foreach (points[p]) begin
      for (int d = 0; d < 2; d++) begin
        random_hash_job();
        job_desc.key_sel = '0;
        if (d == 1) job_desc.key_sel[1] = '{en: 1'b1, slot: 3'($urandom), scalar: 3'd0};
        if (d == 1 && points[p] == AT_RUN) continue;
        job_abort_at = points[p];
        unique case (points[p])
          AT_FETCH: job_abort_delay = $urandom_range(0, 30);
          AT_RUN:   job_abort_delay = $urandom_range(0, dut.u_engine.latency - 2);
          AT_ZERO:  job_abort_delay = $urandom_range(0, ZeroCycles - 1);
          AT_DONE: begin
            job_abort_delay = $urandom_range(0, 3);
            job_done_delay  = job_abort_delay + 2;
          end
          default:  job_abort_delay = 0;
        endcase
        if (points[p] == AT_ENTROPY) entropy_on = 1'b0;
        run_hash_job();
        entropy_on = 1'b1;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Main sequence and watchdog
  // --------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = DefaultSeed;
    void'($urandom(seed));
    errors            = 0;
    cycle             = 0;
    jobs_run          = 0;
    n_decode          = 0;
    ready_phases_seen = '0;
    desc_valid        = 1'b0;
    desc              = '0;
    opnd              = '0;
    opnd_done         = 1'b0;
    opnd_err          = 1'b0;
    abort             = 1'b0;
    done_ready        = 1'b0;
    result_clear      = 1'b0;
    entropy_on        = 1'b1;
    claim_answer      = CLAIM_OK;
    hash_gap_max      = 0;
    hash_fault_after  = 0;
    res_busy_knob     = 1'b0;
    res_cancel_knob   = 1'b0;
    res_fault_after   = 0;
    hash_value        = '0;
    load_keys();
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;

    test_modes();
    test_key_status();
    test_slot_status();
    test_refused_curve();
    test_key_override();
    test_bus_error();
    test_alignment();
    test_engine_end();
    test_entropy();
    test_mask_fault();
    test_abort();
    test_batch();
    test_illegal_state();
    test_lost_grant();
    test_reset();
    test_hash();
    test_pedhash();

    repeat (10) @(negedge clk);
    $display("%0d jobs run", jobs_run);
    if (errors == 0) begin
      $display("PASS tb_ctx");
      $finish;
    end else begin
      $display("FAIL tb_ctx: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL tb_ctx: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1);
  end

  // The ring raises commit when it offers the status write, after the done handshake
  always @(posedge clk) begin
    commit <= rst_n && done_valid && done_ready;
  end

endmodule
