// ============================================================================
// tb_slot_sched.sv : slot scheduler testbench
// ============================================================================

module tb_slot_sched;
  import bdl_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int unsigned ClkHalf = 5;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned IsolationCycles = 4000;
  localparam int unsigned MixedCycles = 6000;
  localparam int unsigned MixedResets = 4;
  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned StubDepth = L_MUL;
  localparam int unsigned DefaultSeed = 1;
  localparam int unsigned FixedStreamSeed = 32'h5eed_0001;

  typedef enum int unsigned {
    CTX_IDLE,
    CTX_RANDOM,
    CTX_SCRIPT
  } ctx_mode_e;

  typedef struct packed {
    bdl_sb_req_t  sb;
    bdl_mul_req_t mul;
  } stim_word_t;

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  logic clk;
  logic rst_n = 1'b1;
  phase_t phase;
  logic [NUM_CTX-1:0] flush;
  bdl_sb_req_t [NUM_CTX-1:0] sb;
  logic [NUM_CTX-1:0] eb_busy;
  logic [NUM_CTX-1:0] ram_busy;
  logic [NUM_CTX-1:0] issue;
  bdl_mul_req_t [NUM_CTX-1:0] ctx_mul;
  bdl_mul_req_t [NUM_CTX-1:0] mul_req;
  bdl_mul_rsp_t [NUM_CTX-1:0] mul_rsp;
  bdl_mul_rsp_t [NUM_CTX-1:0] ctx_rsp;

  bdl_slot_sched dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .phase_o   (phase),
      .flush_i   (flush),
      .sb_i      (sb),
      .eb_busy_i (eb_busy),
      .ram_busy_i(ram_busy),
      .issue_o   (issue),
      .ctx_mul_i (ctx_mul),
      .mul_req_o (mul_req),
      .mul_rsp_i (mul_rsp),
      .ctx_rsp_o (ctx_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #(ClkHalf) clk = ~clk;
  end

  // Reset falls after time 0, so the flops take it before the first edge
  initial #1 rst_n = 1'b0;

  // --------------------------------------------------------------------------
  // Multiplier stubs
  // --------------------------------------------------------------------------
  // Each stub echoes a request L_MUL cycles later with res = a ^ b. A flush
  // of a context drops its products in flight, as the multiplier kill does.
  bdl_mul_req_t [NUM_CTX-1:0][StubDepth-1:0] stub_pipe;

  function automatic fe_t stub_result(input bdl_mul_req_t req);
    return req.a ^ req.b;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stub_pipe <= '0;
    end else begin
      for (int m = 0; m < NUM_CTX; m++) begin
        for (int j = 0; j < StubDepth; j++) begin
          bdl_mul_req_t entry;
          entry = (j == 0) ? mul_req[m] : stub_pipe[m][j-1];
          if (entry.valid && flush[entry.tag.ctx]) begin
            entry = '0;
          end
          stub_pipe[m][j] <= entry;
        end
      end
    end
  end

  always_comb begin
    for (int m = 0; m < NUM_CTX; m++) begin
      mul_rsp[m] = '0;
      if (stub_pipe[m][StubDepth-1].valid) begin
        mul_rsp[m].valid = 1'b1;
        mul_rsp[m].res   = stub_result(stub_pipe[m][StubDepth-1]);
        mul_rsp[m].tag   = stub_pipe[m][StubDepth-1].tag;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus generators
  // --------------------------------------------------------------------------
  int unsigned errors;
  int unsigned seed;
  int unsigned rng[NUM_CTX];

  function automatic int unsigned next_rand(inout int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic fe_t rand_fe(inout int unsigned state);
    fe_t value;
    for (int i = 0; i < FE_W / 32; i++) begin
      value[i*32+:32] = next_rand(state);
    end
    return value;
  endfunction

  function automatic stim_word_t gen_word(input int k, inout int unsigned state);
    stim_word_t  word;
    int unsigned reads;
    word = '0;
    word.sb.valid = 1'b1;
    reads = next_rand(state) % 4;
    for (int unsigned i = 0; i < reads; i++) begin
      word.sb.rd[next_rand(state)%SB_RES] = 1'b1;
    end
    word.sb.mul_en  = next_rand(state) % 2 == 0;
    word.sb.mul_dst = 5'(next_rand(state) % BANK_DEPTH);
    if (next_rand(state) % 2 == 0) begin
      word.sb.alu_wr[next_rand(state)%SB_RES] = 1'b1;
    end
    word.sb.eb_rd = next_rand(state) % 4 == 0;
    word.sb.ram = next_rand(state) % 8 == 0;
    word.mul.valid = next_rand(state) % 2 == 0;
    word.mul.mod_sel = mod_sel_t'(next_rand(state));
    word.mul.a = rand_fe(state);
    word.mul.b = rand_fe(state);
    word.mul.tag.ctx = 1'(k);
    word.mul.tag.dst = word.sb.mul_dst[3:0];
    return word;
  endfunction

  function automatic int unsigned gen_gap(inout int unsigned state);
    if (next_rand(state) % 8 != 0) return 0;
    return 1 + next_rand(state) % 3;
  endfunction

  // Directed stream of context 0 and its issue cycles, relative to the first
  localparam int unsigned ScriptLen = 11;
  int unsigned script_expect[ScriptLen] = '{0, 18, 19, 21, 22, 24, 40, 41, 42, 43, 56};

  function automatic stim_word_t script_word(input int unsigned idx);
    stim_word_t word;
    word = '0;
    word.sb.valid = 1'b1;
    unique case (idx)
      0: begin
        word.sb.mul_en  = 1'b1;
        word.sb.mul_dst = 5'd5;
      end
      1: word.sb.rd[5] = 1'b1;
      2: word.sb.alu_wr[20] = 1'b1;
      3: word.sb.rd[20] = 1'b1;
      4: begin
        word.sb.alu_wr[26] = 1'b1;
        word.sb.mul_en = 1'b1;
        word.sb.mul_dst = 5'd6;
      end
      5: word.sb.rd[26] = 1'b1;
      6: begin
        word.sb.mul_en  = 1'b1;
        word.sb.mul_dst = 5'd6;
      end
      default: begin
        word.sb.mul_en  = 1'b1;
        word.sb.mul_dst = 5'(idx);
      end
    endcase
    word.mul.a       = FE_W'(idx + 1);
    word.mul.b       = FE_W'(3 * idx + 7);
    word.mul.tag.ctx = 1'b0;
    word.mul.tag.dst = word.sb.mul_dst[3:0];
    return word;
  endfunction

  // --------------------------------------------------------------------------
  // Context drivers
  // --------------------------------------------------------------------------
  ctx_mode_e mode[NUM_CTX];
  stim_word_t cur_word[NUM_CTX];
  int unsigned cur_gap[NUM_CTX];
  int unsigned script_idx;
  logic flush_enable;

  task automatic ctx_start(input int k, input ctx_mode_e ctx_mode, input int unsigned rng_seed);
    mode[k] = ctx_mode;
    rng[k] = (rng_seed == 0) ? 32'h1 : rng_seed;
    cur_gap[k] = 0;
    unique case (ctx_mode)
      CTX_RANDOM: cur_word[k] = gen_word(k, rng[k]);
      CTX_SCRIPT: begin
        script_idx  = 0;
        cur_word[k] = script_word(0);
      end
      default: cur_word[k] = '0;
    endcase
  endtask

  task automatic ctx_drive(input int k);
    sb[k] = '0;
    ctx_mul[k] = '0;
    eb_busy[k] = 1'b0;
    ram_busy[k] = 1'b0;
    flush[k] = 1'b0;
    unique case (mode[k])
      CTX_RANDOM: begin
        eb_busy[k] = next_rand(rng[k]) % 4 == 0;
        ram_busy[k] = next_rand(rng[k]) % 4 == 0;
        flush[k] = flush_enable && (next_rand(rng[k]) % 256 == 0);
        if (cur_gap[k] == 0) begin
          sb[k] = cur_word[k].sb;
        end
        ctx_mul[k] = cur_word[k].mul;
      end
      CTX_SCRIPT: begin
        if (script_idx < ScriptLen) begin
          sb[k] = cur_word[k].sb;
          ctx_mul[k] = cur_word[k].mul;
        end
      end
      default: ;
    endcase
  endtask

  task automatic ctx_advance(input int k, input logic issued);
    unique case (mode[k])
      CTX_RANDOM: begin
        if (issued) begin
          cur_word[k] = gen_word(k, rng[k]);
          cur_gap[k]  = gen_gap(rng[k]);
        end else if (cur_gap[k] != 0) begin
          cur_gap[k]--;
        end
      end
      CTX_SCRIPT: begin
        if (issued) begin
          script_idx++;
          cur_word[k] = script_word(script_idx);
        end
      end
      default: ;
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Cycle model
  // --------------------------------------------------------------------------
  longint unsigned now;
  longint unsigned first_cycle;
  longint unsigned ready_at[NUM_CTX][SB_RES];
  bit mul_at[NUM_CTX][longint unsigned];
  bdl_mul_rsp_t rsp_due[NUM_CTX][longint unsigned];
  logic [NUM_CTX-1:0] exp_issue;

  task automatic model_reset();
    for (int k = 0; k < NUM_CTX; k++) begin
      for (int r = 0; r < SB_RES; r++) begin
        ready_at[k][r] = 0;
      end
      mul_at[k].delete();
      rsp_due[k].delete();
    end
  endtask

  function automatic logic [SB_RES-1:0] touched_mask(input bdl_sb_req_t req);
    logic [SB_RES-1:0] mask;
    mask = req.rd | req.alu_wr;
    if (req.mul_en) mask[req.mul_dst] = 1'b1;
    return mask;
  endfunction

  function automatic logic slot_taken(input int k);
    for (int j = 1; j < MUL_SLOT / FRAME_LEN; j++) begin
      longint unsigned back;
      back = longint'(j * FRAME_LEN);
      if (now >= back && mul_at[k].exists(now - back)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic model_issue(input int k);
    logic [SB_RES-1:0] mask;
    if (!sb[k].valid) return 1'b0;
    mask = touched_mask(sb[k]);
    for (int r = 0; r < SB_RES; r++) begin
      if (mask[r] && ready_at[k][r] > now) return 1'b0;
    end
    if (sb[k].eb_rd && eb_busy[k]) return 1'b0;
    if (sb[k].ram && ram_busy[k]) return 1'b0;
    if (sb[k].mul_en && slot_taken(k)) return 1'b0;
    return 1'b1;
  endfunction

  task automatic report_error(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", now - first_cycle, msg);
  endtask

  // Compare outputs of this cycle with the model, then step the model
  task automatic check_cycle();
    phase_t exp_phase;
    exp_phase = phase_t'(now - first_cycle);
    if (phase !== exp_phase) report_error($sformatf("phase %0d, expected %0d", phase, exp_phase));

    for (int k = 0; k < NUM_CTX; k++) begin
      exp_issue[k] = model_issue(k);
    end
    if (issue !== exp_issue) report_error($sformatf("issue %b, expected %b", issue, exp_issue));

    for (int m = 0; m < NUM_CTX; m++) begin
      bdl_mul_req_t exp_req;
      int owner;
      owner   = m ^ int'(exp_phase[0]);
      exp_req = '0;
      if (exp_issue[owner] && sb[owner].mul_en) begin
        exp_req = ctx_mul[owner];
        exp_req.valid = 1'b1;
      end
      if (mul_req[m] !== exp_req) report_error($sformatf("multiplier %0d request mismatch", m));
    end

    for (int k = 0; k < NUM_CTX; k++) begin
      bdl_mul_rsp_t exp_rsp;
      exp_rsp = rsp_due[k].exists(now) ? rsp_due[k][now] : '0;
      if (ctx_rsp[k] !== exp_rsp) begin
        report_error($sformatf(
                     "context %0d response mismatch (valid %b, expected %b)",
                     k,
                     ctx_rsp[k].valid,
                     exp_rsp.valid
                     ));
      end
      rsp_due[k].delete(now);
    end

    for (int k = 0; k < NUM_CTX; k++) begin
      if (exp_issue[k]) begin
        for (int r = 0; r < SB_RES; r++) begin
          if (sb[k].alu_wr[r]) ready_at[k][r] = now + L_ALU;
        end
        if (sb[k].mul_en) begin
          bdl_mul_rsp_t rsp;
          ready_at[k][sb[k].mul_dst] = now + L_MUL;
          mul_at[k][now] = 1'b1;
          rsp.valid = 1'b1;
          rsp.res = ctx_mul[k].a ^ ctx_mul[k].b;
          rsp.tag = ctx_mul[k].tag;
          rsp_due[k][now+L_MUL] = rsp;
        end
      end
      if (flush[k]) begin
        for (int r = 0; r < SB_RES; r++) begin
          ready_at[k][r] = 0;
        end
        mul_at[k].delete();
        rsp_due[k].delete();
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Cycle loop
  // --------------------------------------------------------------------------
  longint unsigned trace_idle  [$];
  longint unsigned trace_busy  [$];
  longint unsigned trace_script[$];

  task automatic drive_all();
    for (int k = 0; k < NUM_CTX; k++) begin
      ctx_drive(k);
    end
  endtask

  task automatic advance_all();
    for (int k = 0; k < NUM_CTX; k++) begin
      ctx_advance(k, exp_issue[k]);
    end
  endtask

  // Inputs change 1 time unit after the edge, outputs are checked 4 later.
  task automatic run_cycles(input int unsigned cycles, ref longint unsigned trace[$]);
    for (int unsigned c = 0; c < cycles; c++) begin
      drive_all();
      #4;
      check_cycle();
      if (exp_issue[0]) trace.push_back(now - first_cycle);
      advance_all();
      @(posedge clk);
      #1;
      now++;
    end
  endtask

  // Reset is asserted and released between edges, mid-cycle.
  task automatic apply_reset();
    #1;
    rst_n = 1'b0;
    model_reset();
    for (int i = 0; i < ResetCycles; i++) begin
      @(posedge clk);
      #1;
      now++;
      drive_all();
    end
    #1;
    rst_n = 1'b1;
    #1;
    first_cycle = now;
  endtask

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL tb_slot_sched: watchdog expired");
    $fatal(1);
  end

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin
    longint unsigned scratch[$];
    errors = 0;
    seed   = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    now = 0;
    first_cycle = 0;
    flush_enable = 1'b0;
    sb = '0;
    ctx_mul = '0;
    eb_busy = '0;
    ram_busy = '0;
    flush = '0;
    exp_issue = '0;
    @(posedge clk);
    #1;
    now++;

    // Directed timing with context 1 idle
    ctx_start(0, CTX_SCRIPT, 0);
    ctx_start(1, CTX_IDLE, 0);
    apply_reset();
    run_cycles(80, trace_script);
    if (trace_script.size() != ScriptLen) begin
      report_error($sformatf(
                   "directed stream issued %0d words, expected %0d", trace_script.size(), ScriptLen
                   ));
    end else begin
      for (int i = 0; i < ScriptLen; i++) begin
        if (trace_script[i] != longint'(script_expect[i])) begin
          report_error(
              $sformatf(
              "directed word %0d issued at %0d, expected %0d", i, trace_script[i], script_expect[i]
              ));
        end
      end
    end

    // Isolation: context 0 fixed, context 1 idle and then busy
    flush_enable = 1'b1;
    ctx_start(0, CTX_RANDOM, FixedStreamSeed);
    ctx_start(1, CTX_IDLE, 0);
    apply_reset();
    run_cycles(IsolationCycles, trace_idle);

    ctx_start(0, CTX_RANDOM, FixedStreamSeed);
    ctx_start(1, CTX_RANDOM, seed * 32'h9e37_79b9 + 1);
    apply_reset();
    run_cycles(IsolationCycles, trace_busy);

    if (trace_idle.size() == 0) report_error("context 0 never issued");
    if (trace_idle.size() != trace_busy.size()) begin
      report_error($sformatf(
                   "context 0 issued %0d words alone and %0d beside context 1",
                   trace_idle.size(),
                   trace_busy.size()
                   ));
    end else begin
      for (int i = 0; i < trace_idle.size(); i++) begin
        if (trace_idle[i] != trace_busy[i]) begin
          report_error($sformatf(
                       "context 0 word %0d issued at %0d alone and %0d beside context 1",
                       i,
                       trace_idle[i],
                       trace_busy[i]
                       ));
          break;
        end
      end
    end

    // Both random, reset in mid-traffic
    ctx_start(0, CTX_RANDOM, seed * 32'h0101_0101 + 7);
    ctx_start(1, CTX_RANDOM, seed * 32'h2545_f491 + 3);
    apply_reset();
    for (int i = 0; i < MixedResets; i++) begin
      run_cycles(MixedCycles / MixedResets + (rng[0] % 97), scratch);
      cur_gap[0] = 0;
      cur_gap[1] = 0;
      apply_reset();
    end
    run_cycles(200, scratch);

    if (errors == 0) begin
      $display("PASS tb_slot_sched");
      $finish;
    end else begin
      $display("FAIL tb_slot_sched: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
