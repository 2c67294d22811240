// ============================================================================
// tb_bus.sv : descriptor rings and AXI4 manager testbench
// ============================================================================

module tb_bus;

  import bdl_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam bdl_cfg_t Cfg = BDL_CFG_DEFAULT;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned WaitCycles = 40_000;
  localparam logic [63:0] Sentinel = 64'ha5a5_a5a5_a5a5_a5a5;
  localparam logic [63:0] DataBase = 64'h0000_0000_0010_0000;
  localparam int unsigned MaxReads = 4;
  localparam int unsigned CtxReads = 2;
  localparam int unsigned MaxOpndBeats = BATCH_MAX * RECORD_BEATS;

  typedef enum int {
    PLAN_NORMAL,
    PLAN_EARLY,
    PLAN_HOLD_COMPUTE,
    PLAN_HOLD_FETCH
  } plan_kind_e;

  typedef enum int {
    C_IDLE,
    C_ACCEPT,
    C_PREFETCH,
    C_FETCH,
    C_COMPUTE,
    C_DONE,
    C_ZERO
  } ctx_state_e;

  // What the context model does with its next job
  typedef struct {
    plan_kind_e  kind;
    status_e     code;
    int unsigned delay;
    int unsigned compute;
    logic [31:0] cycles;
    fe_t         result;
  } plan_t;

  // What the context model saw and returned
  typedef struct {
    bdl_desc_t               desc;
    int unsigned             beats;
    logic [MaxOpndBeats-1:0][WORD_W-1:0] opnd;
    bit                      fetched;
    bit                      opnd_err;
    status_e                 code;
    logic [31:0]             cycles;
    bit                      has_result;
    fe_t                     result;
    logic [7:0]              index;
    bit                      aborted;
    int unsigned             commits;
    int unsigned             clears;
  } job_rec_t;

  // What the ring model expects of one descriptor
  typedef struct {
    logic [15:0] idx;
    desc_raw_t   raw;
    bit          bad;
    logic [15:0] tag;
    logic [63:0] opnd_addr;
    logic [63:0] result_addr;
    logic [63:0] status_addr;
    bit          result_err;
    bit          check_writes;
  } exp_t;

  typedef struct {
    logic [63:0] addr;
    logic [7:0]  len;
  } aw_rec_t;

  typedef struct {
    logic [7:0] strb;
    longint     first;
  } w_rec_t;

  // --------------------------------------------------------------------------
  // Clock, reset and frame phase
  // --------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  phase_t phase;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase <= '0;
    else phase <= phase + 1'b1;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // --------------------------------------------------------------------------
  // Design and memory
  // --------------------------------------------------------------------------
  bdl_axi_req_t                 axi_req;
  bdl_axi_rsp_t                 axi_rsp;
  bdl_ring_cfg_t  [NUM_CTX-1:0] ring_cfg;
  bdl_ring_sts_t  [NUM_CTX-1:0] ring_sts;
  logic                         halt;
  logic           [NUM_CTX-1:0] desc_valid;
  bdl_desc_t      [NUM_CTX-1:0] desc;
  logic           [NUM_CTX-1:0] desc_ready;
  logic           [NUM_CTX-1:0] fetch;
  bdl_opnd_beat_t [NUM_CTX-1:0] opnd;
  logic           [NUM_CTX-1:0] opnd_done;
  logic           [NUM_CTX-1:0] opnd_err;
  logic           [NUM_CTX-1:0] abort;
  logic           [NUM_CTX-1:0] done_valid;
  bdl_job_done_t  [NUM_CTX-1:0] done;
  logic           [NUM_CTX-1:0] done_ready;
  fe_t            [NUM_CTX-1:0] result;
  logic           [NUM_CTX-1:0] result_clear;
  logic           [NUM_CTX-1:0] commit;
  logic           [NUM_CTX-1:0] late_abort;
  logic  [NUM_CTX-1:0][HASH_SPACE_W-1:0] hash_space;
  logic  [NUM_CTX-1:0]                   hash_claim;
  logic  [NUM_CTX-1:0][             3:0] hash_claim_len;
  logic  [NUM_CTX-1:0]                   hash_beat_valid;
  word_t [NUM_CTX-1:0]                   hash_beat;
  logic           [NUM_CTX-1:0] ring_fault;
  logic                         axi_fault;

  bdl_bus #(
      .Cfg      (Cfg),
      .axi_req_t(bdl_axi_req_t),
      .axi_rsp_t(bdl_axi_rsp_t)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .axi_req_o     (axi_req),
      .axi_rsp_i     (axi_rsp),
      .phase_i       (phase),
      .ring_cfg_i    (ring_cfg),
      .ring_sts_o    (ring_sts),
      .halt_i        (halt),
      .desc_valid_o  (desc_valid),
      .desc_o        (desc),
      .desc_ready_i  (desc_ready),
      .fetch_i       (fetch),
      .opnd_o        (opnd),
      .opnd_done_o   (opnd_done),
      .opnd_err_o    (opnd_err),
      .abort_o       (abort),
      .done_valid_i  (done_valid),
      .done_i        (done),
      .done_ready_o  (done_ready),
      .result_i      (result),
      .result_clear_o(result_clear),
      .commit_o      (commit),
      .late_abort_o  (late_abort),
      .hash_space_i  (hash_space),
      .hash_claim_o  (hash_claim),
      .hash_claim_len_o(hash_claim_len),
      .hash_beat_valid_o(hash_beat_valid),
      .hash_beat_o   (hash_beat),
      .ring_fault_o  (ring_fault),
      .axi_fault_o   (axi_fault)
  );

  bdl_axi_mem #(
      .axi_req_t(bdl_axi_req_t),
      .axi_rsp_t(bdl_axi_rsp_t)
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );

  // --------------------------------------------------------------------------
  // Testbench state
  // --------------------------------------------------------------------------
  int unsigned        errors = 0;
  int unsigned        checked = 0;
  plan_t              plan_q               [NUM_CTX] [$];
  job_rec_t           job_log              [NUM_CTX] [$];
  exp_t               exp_q                [NUM_CTX] [$];
  bit                 abort_on_accept      [NUM_CTX];
  exp_t               ring_q               [NUM_CTX] [$];
  aw_rec_t            aw_log               [NUM_CTX] [$];
  aw_rec_t            ar_log               [NUM_CTX] [$];
  bit                 ar_logging = 1'b0;
  w_rec_t             w_log                [NUM_CTX] [$];
  logic        [15:0] write_idx            [NUM_CTX];
  logic        [63:0] ring_base            [NUM_CTX];
  logic        [15:0] next_tag = 16'h0100;
  logic        [63:0] alloc_ptr = DataBase;

  function automatic bit writes_result(input mode_e mode);
    return (mode == MODE_COMMIT2) || (mode == MODE_COMMITN) || (mode == MODE_VARMUL) ||
        (mode == MODE_REDUCE) || (mode == MODE_BATCH) || (mode == MODE_HASH) ||
        (mode == MODE_PEDHASH);
  endfunction

  // A HASH into a key slot writes no result
  function automatic bit desc_writes_result(input bdl_desc_t d);
    return writes_result(d.mode) && !((d.mode == MODE_HASH) && d.key_sel[1].en);
  endfunction

  // A PEDHASH reads r in beats 0 to 3 only for a commitment without key
  // select 0, and its message of N bits from beat 4 on
  function automatic bit ped_reads_r(input bdl_desc_t d);
    return d.ped_commit && !d.key_sel[0].en;
  endfunction

  function automatic int first_beat(input bdl_desc_t d);
    return ((d.mode == MODE_PEDHASH) && !ped_reads_r(d)) ? 4 : 0;
  endfunction

  function automatic int expected_beats(input bdl_desc_t d);
    if (d.mode == MODE_PEDHASH) return (ped_reads_r(d) ? 4 : 0) + (int'(d.msg_len) + 63) / 64;
    return (d.mode == MODE_HASH) ? int'(hash_msg_beats(d.msg_len)) :
        int'(opnd_beats(d.mode, d.num_bases));
  endfunction

  // --------------------------------------------------------------------------
  // Hash unit models
  // --------------------------------------------------------------------------
  // The buffer frees claimed beats once they have arrived, one per cycle
  // while draining. A claim shows in the space one cycle later.
  bit          hash_drain    [NUM_CTX];
  int unsigned hash_claimed  [NUM_CTX];
  int unsigned hash_received [NUM_CTX];
  int unsigned hash_freed    [NUM_CTX];
  int unsigned hash_claims   [NUM_CTX];
  int unsigned late_aborts   [NUM_CTX];

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_hash
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hash_claimed[c]  = 0;
        hash_received[c] = 0;
        hash_freed[c]    = 0;
        hash_space[c]   <= HASH_SPACE_W'(HASH_BUF_BEATS);
      end else begin
        if (fetch[c]) begin
          hash_claimed[c]  = 0;
          hash_received[c] = 0;
          hash_freed[c]    = 0;
        end
        if (hash_claim[c]) begin
          if ((hash_claim_len[c] == 4'd0) || (hash_claim_len[c] > 4'd8))
            fail($sformatf("ctx%0d claim of %0d beats", c, hash_claim_len[c]));
          hash_claimed[c] += int'(hash_claim_len[c]);
          hash_claims[c]++;
          if (hash_claimed[c] - hash_freed[c] > HASH_BUF_BEATS)
            fail($sformatf("ctx%0d claims %0d beats past the free space", c,
                           hash_claimed[c] - hash_freed[c] - HASH_BUF_BEATS));
        end
        if (hash_beat_valid[c]) begin
          hash_received[c]++;
          if (hash_received[c] > hash_claimed[c]) fail($sformatf("ctx%0d beat without a claim", c));
        end
        if (hash_drain[c] && (hash_freed[c] < hash_received[c]) && ($urandom_range(3) != 0))
          hash_freed[c]++;
        hash_space[c] <= HASH_SPACE_W'(HASH_BUF_BEATS - (hash_claimed[c] - hash_freed[c]));
        if (late_abort[c]) late_aborts[c]++;
      end
    end
  end

  task automatic fail(input string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
  endtask

  // ==========================================================================
  // Context models
  // ==========================================================================
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    ctx_state_e  state;
    int unsigned wait_left;
    plan_t       plan;
    job_rec_t    rec;
    bit          abort_armed = 1'b0;

    function automatic plan_t default_plan();
      plan_t p;
      int unsigned pick;
      pick = $urandom_range(99);
      p.kind = (pick < 12) ? PLAN_EARLY : PLAN_NORMAL;
      p.code = (pick < 4) ? ST_SLOT : (pick < 8) ? ST_BUSY : (pick < 12) ? ST_KEY :
          (pick < 18) ? ST_INVALID : (pick < 22) ? ST_FAULT : ST_OK;
      p.delay = $urandom_range(12);
      p.compute = $urandom_range(60);
      p.cycles = $urandom();
      p.result = {
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      };
      return p;
    endfunction

    function automatic job_rec_t empty_rec();
      job_rec_t r;
      r.desc       = '0;
      r.beats      = 0;
      r.opnd       = '0;
      r.fetched    = 1'b0;
      r.opnd_err   = 1'b0;
      r.code       = ST_NONE;
      r.cycles     = '0;
      r.has_result = 1'b0;
      r.result     = '0;
      r.index      = '0;
      r.aborted    = 1'b0;
      r.commits    = 0;
      r.clears     = 0;
      return r;
    endfunction

    task automatic finish_job(input status_e code, input logic [31:0] cycles, input bit with_result,
                              input fe_t value);
      rec.code       = code;
      rec.cycles     = cycles;
      rec.has_result = with_result;
      rec.result     = value;
      // Any index goes out, and the ring keeps it only for a batch INVALID
      rec.index      = 8'($urandom_range(255));
      done_valid[c] <= 1'b1;
      done[c]       <= '{code: code, cycles: cycles, has_result: with_result, index: rec.index};
      result[c]     <= with_result ? value : '0;
      state = C_DONE;
    endtask

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state = C_IDLE;
        wait_left = 0;
        desc_ready[c] <= 1'b0;
        fetch[c]      <= 1'b0;
        done_valid[c] <= 1'b0;
        done[c]       <= '0;
        result[c]     <= '0;
      end else begin
        fetch[c] <= 1'b0;
        if (abort_armed) begin
          ring_cfg[c].abort_req <= 1'b0;
          abort_armed = 1'b0;
        end

        // Write-back side events of the last finished job
        if (result_clear[c]) begin
          result[c] <= '0;
          if (job_log[c].size() != 0) job_log[c][$].clears++;
        end
        if (commit[c]) begin
          if ((state == C_IDLE) && (job_log[c].size() != 0)) job_log[c][$].commits++;
          else fail($sformatf("ctx%0d commit_o outside a finished job", c));
        end

        // Message beats of a HASH
        if (hash_beat_valid[c]) begin
          if ((state != C_FETCH) || (rec.desc.mode != MODE_HASH)) begin
            fail($sformatf("ctx%0d message beat in state %s", c, state.name()));
          end else begin
            rec.opnd[rec.beats[BEAT_IDX_W-1:0]] = hash_beat[c];
            rec.beats++;
          end
        end

        // Operand beats
        if (opnd[c].valid && (rec.desc.mode == MODE_HASH)) begin
          fail($sformatf("ctx%0d operand beat in a HASH", c));
        end else if (opnd[c].valid) begin
          if (state != C_FETCH) begin
            fail($sformatf("ctx%0d operand beat in state %s", c, state.name()));
          end else begin
            if (opnd[c].idx != BEAT_IDX_W'(first_beat(rec.desc) + rec.beats)) begin
              fail($sformatf("ctx%0d operand idx %0d, expected %0d", c, opnd[c].idx,
                             first_beat(rec.desc) + rec.beats));
            end
            rec.opnd[opnd[c].idx] = opnd[c].data;
            rec.beats++;
          end
        end
        if ((opnd_done[c] || opnd_err[c]) && (state != C_FETCH)) begin
          fail($sformatf("ctx%0d opnd_done in state %s", c, state.name()));
        end

        if (abort[c]) begin
          if ((state == C_PREFETCH) || (state == C_FETCH) || (state == C_COMPUTE) ||
              (state == C_DONE)) begin
            rec.aborted = 1'b1;
            wait_left   = $urandom_range(20, 1);
            done_valid[c] <= 1'b0;
            result[c]     <= '0;
            state = C_ZERO;
          end else begin
            fail($sformatf("ctx%0d abort_o in state %s", c, state.name()));
          end
        end else begin
          unique case (state)
            C_IDLE: begin
              if (desc_valid[c]) begin
                wait_left = $urandom_range(3);
                state = C_ACCEPT;
              end
            end

            C_ACCEPT: begin
              if (desc_ready[c] && desc_valid[c]) begin
                desc_ready[c] <= 1'b0;
                rec = empty_rec();
                rec.desc = desc[c];
                plan = (plan_q[c].size() != 0) ? plan_q[c].pop_front() : default_plan();
                if ((desc[c].mode == MODE_BATCH) && (plan.code == ST_OK) && $urandom_range(3) == 0)
                  plan.code = ST_MISMATCH;
                wait_left = plan.delay;
                state = C_PREFETCH;
              end else if (!desc_valid[c]) begin
                desc_ready[c] <= 1'b0;
                state = C_IDLE;
              end else if (wait_left == 0) begin
                desc_ready[c] <= 1'b1;
                if (abort_on_accept[c]) begin
                  ring_cfg[c].abort_req <= 1'b1;
                  abort_on_accept[c] = 1'b0;
                  abort_armed = 1'b1;
                end
              end else begin
                wait_left--;
              end
            end

            C_PREFETCH: begin
              if (wait_left != 0) begin
                wait_left--;
              end else if (plan.kind == PLAN_EARLY) begin
                finish_job(plan.code, 32'd0, 1'b0, '0);
              end else if (plan.kind != PLAN_HOLD_FETCH) begin
                fetch[c] <= 1'b1;
                rec.fetched = 1'b1;
                state = C_FETCH;
              end
            end

            C_FETCH: begin
              if (opnd_done[c]) begin
                if (rec.beats != expected_beats(rec.desc)) begin
                  fail($sformatf("ctx%0d got %0d operand beats", c, rec.beats));
                end
                rec.opnd_err = opnd_err[c];
                if (opnd_err[c]) begin
                  finish_job(ST_BUS_ERR, 32'd0, 1'b0, '0);
                end else begin
                  wait_left = plan.compute;
                  state = C_COMPUTE;
                end
              end
            end

            C_COMPUTE: begin
              if (plan.kind == PLAN_HOLD_COMPUTE) begin
                state = C_COMPUTE;
              end else if (wait_left != 0) begin
                wait_left--;
              end else begin
                finish_job(plan.code, plan.cycles, desc_writes_result(rec.desc
                           ) && (plan.code inside {ST_OK, ST_MISMATCH}), plan.result);
              end
            end

            C_DONE: begin
              if (done_valid[c] && done_ready[c]) begin
                done_valid[c] <= 1'b0;
                job_log[c].push_back(rec);
                state = C_IDLE;
              end
            end

            C_ZERO: begin
              if (wait_left != 0) wait_left--;
              else finish_job(ST_ABORTED, 32'd0, 1'b0, '0);
            end

            default: state = C_IDLE;
          endcase
        end
      end
    end
  end

  // ==========================================================================
  // Bus monitors
  // ==========================================================================
  int unsigned reads_out = 0;
  int unsigned reads_peak = 0;
  int unsigned ctx_reads_out  [NUM_CTX];
  int unsigned ctx_reads_peak [NUM_CTX];
  int unsigned burst_lens     [9];  // reads of context 0 by length
  int unsigned ar_count = 0;
  int unsigned aw_count       [NUM_CTX];
  int unsigned writes_out     [NUM_CTX];
  int unsigned done_count     [NUM_CTX];
  int unsigned error_count    [NUM_CTX];
  int unsigned commit_count   [NUM_CTX];
  int unsigned ring_faults    [NUM_CTX];
  int unsigned axi_faults = 0;
  longint      last_b_cycle   [NUM_CTX];
  longint      w_first = 0;
  logic        w_wait = 1'b0;
  int          w_ctx_q        [      $];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_out = 0;
      for (int c = 0; c < NUM_CTX; c++) ctx_reads_out[c] = 0;
      w_wait = 1'b0;
      w_ctx_q.delete();
      for (int c = 0; c < NUM_CTX; c++) writes_out[c] = 0;
    end else begin
      // Read side
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        ar_count++;
        reads_out++;
        if (reads_out > reads_peak) reads_peak = reads_out;
        if (reads_out > MaxReads) fail($sformatf("%0d reads outstanding", reads_out));
        if ((axi_req.ar.addr[11:0] + 64'((axi_req.ar.len + 1) * 8)) > 64'd4096) begin
          fail($sformatf("AR crosses 4 KiB: %h len %0d", axi_req.ar.addr, axi_req.ar.len));
        end
        // Every read, descriptor or operand, stays inside one 64-byte line
        if ((axi_req.ar.len > 8'd7) || ((axi_req.ar.addr[5:0] + 64'((axi_req.ar.len + 1) * 8)) > 64'd64))
          fail($sformatf("AR crosses a 64-byte line: %h len %0d", axi_req.ar.addr, axi_req.ar.len));
        else if (axi_req.ar.id[0] == 1'b0) burst_lens[axi_req.ar.len+1]++;
        if (ar_logging && !ring_read(axi_req.ar.id[0], axi_req.ar.addr))
          ar_log[axi_req.ar.id[0]].push_back('{addr: axi_req.ar.addr, len: axi_req.ar.len});
        ctx_reads_out[axi_req.ar.id[0]]++;
        if (ctx_reads_out[axi_req.ar.id[0]] > ctx_reads_peak[axi_req.ar.id[0]])
          ctx_reads_peak[axi_req.ar.id[0]] = ctx_reads_out[axi_req.ar.id[0]];
        if (ctx_reads_out[axi_req.ar.id[0]] > CtxReads)
          fail($sformatf("ctx%0d has %0d reads outstanding", axi_req.ar.id[0],
                         ctx_reads_out[axi_req.ar.id[0]]));
      end
      if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r_last) begin
        reads_out--;
        ctx_reads_out[axi_rsp.r_id[0]]--;
      end

      // Write side: one write in flight per context
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        int id;
        id = int'(axi_req.aw.id);
        aw_count[id]++;
        if (writes_out[id] != 0) fail($sformatf("ctx%0d second write in flight", id));
        writes_out[id]++;
        aw_log[id].push_back('{addr: axi_req.aw.addr, len: axi_req.aw.len});
        w_ctx_q.push_back(id);
      end
      if (axi_req.w_valid && !w_wait) w_first = cycle;
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        if (w_ctx_q.size() == 0) begin
          fail("W beat ahead of its AW");
        end else begin
          w_log[w_ctx_q[0]].push_back('{strb: axi_req.w_strb, first: w_first});
          if (axi_req.w_last) void'(w_ctx_q.pop_front());
        end
        if ((axi_req.w_strb == 8'h00) && (axi_req.w_data != '0)) fail("data on a cut beat");
      end
      w_wait = axi_req.w_valid && !axi_rsp.w_ready;
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        writes_out[axi_rsp.b_id[0]]--;
        last_b_cycle[axi_rsp.b_id[0]] = cycle;
      end

      for (int c = 0; c < NUM_CTX; c++) begin
        if (ring_sts[c].done_pulse) done_count[c]++;
        if (ring_sts[c].error_pulse) error_count[c]++;
        if (commit[c]) commit_count[c]++;
        if (ring_fault[c]) ring_faults[c]++;
      end
      if (axi_fault) axi_faults++;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_bus: watchdog after %0d cycles, %0d errors", cycle, errors + 1);
      $fatal(1);
    end
  end

  // ==========================================================================
  // Descriptor model
  // ==========================================================================
  function automatic void model_decode(input desc_raw_t raw, output bit bad, output bdl_desc_t dec);
    logic [7:0] b[DESC_BYTES];
    int mode, nb, used, scalars, bits;
    logic [63:0] opnd_addr, result_addr, status_addr;
    for (int i = 0; i < DESC_BYTES; i++) b[i] = raw[8*i+:8];
    mode        = int'(b[0]);
    nb          = int'(b[2]);
    opnd_addr   = raw[3*64+:64];
    result_addr = raw[4*64+:64];
    status_addr = raw[5*64+:64];
    bad         = 1'b0;
    case (mode)
      0: begin
        used = 2;
        scalars = 2;
        if (nb != 2) bad = 1'b1;
      end
      1: begin
        used = nb;
        scalars = nb;
        if ((nb < 1) || (nb > 8)) bad = 1'b1;
      end
      2: begin
        used = 0;
        scalars = 1;
      end
      3, 4, 5: begin
        used = 0;
        scalars = 0;
      end
      6: begin
        used = 0;
        scalars = 0;
        if ((nb < 1) || (nb > int'(BATCH_MAX))) bad = 1'b1;
      end
      7: begin
        used = 0;
        scalars = 0;
        if ((nb != 0) || (b[3] != 0)) bad = 1'b1;
        for (int k = 0; k < 8; k++) if (b[8+k] != 0) bad = 1'b1;
        if ((b[17] > 8'd1) || (!b[16][7] && (b[17] != 0)) || (b[19] != 0)) bad = 1'b1;
        if (b[16][7] && !b[18][7]) bad = 1'b1;
      end
      // N bits in ceil(N / 189) segments, then r for a commitment
      8: begin
        used = nb;
        scalars = nb;
        bits = int'({b[21], b[20]});
        if ((nb < 1) || (nb > 8)) bad = 1'b1;
        if ((bits < 1) || (bits > 1512)) bad = 1'b1;
        if ((b[22] > 8'd1) || (b[23] > 8'd1)) bad = 1'b1;
        if (nb != (bits + 188) / 189 + int'(b[22])) bad = 1'b1;
        if (b[3] != 0) bad = 1'b1;
        if (b[16][7] && (b[22] != 8'd1)) bad = 1'b1;
        if ((b[17] != 0) || (b[18] != 0) || (b[19] != 0)) bad = 1'b1;
      end
      default: begin
        used = 0;
        scalars = 0;
        bad = 1'b1;
      end
    endcase
    // Curves 0 to 2, each in every mode
    if (b[1] > 8'd2) bad = 1'b1;
    if ((b[6] != 0) || (b[7] != 0)) bad = 1'b1;
    for (int k = 0; k < 8; k++) if ((k < used) && (int'(b[8+k]) >= int'(Cfg.num_slots))) bad = 1'b1;
    if ((mode == 3) && (int'(b[3]) >= int'(Cfg.num_slots))) bad = 1'b1;
    for (int s = 0; s < 2; s++) begin
      if ((b[16+2*s] & 8'h78) != 0) bad = 1'b1;
      if ((mode != 7) && b[16+2*s][7] && (int'(b[17+2*s]) >= scalars)) bad = 1'b1;
    end
    if ((mode != 7) && b[16][7] && b[18][7] && (b[17] == b[19])) bad = 1'b1;
    if (mode != 8) for (int i = (mode == 7) ? 22 : 20; i < 24; i++) if (b[i] != 0) bad = 1'b1;
    if (mode != 7) for (int i = 48; i < 64; i++) if (b[i] != 0) bad = 1'b1;
    if (opnd_addr % 8 != 0) bad = 1'b1;
    if (((mode inside {0, 1, 2, 4, 6, 8}) || ((mode == 7) && !b[18][7])) && (result_addr % 32 != 0))
      bad = 1'b1;

    dec            = '0;
    dec.mode       = mode_e'(b[0]);
    dec.curve      = curve_e'(b[1][1:0]);
    dec.num_bases  = (mode inside {1, 6, 8}) ? nb[BASES_W-1:0] :
        (mode == 0) ? BASES_W'(2) : BASES_W'(1);
    dec.build_slot = (mode == 3) ? b[3][2:0] : 3'd0;
    dec.tag        = {b[5], b[4]};
    for (int k = 0; k < 8; k++) dec.slots[k] = (k < used) ? b[8+k][2:0] : 3'd0;
    for (int s = 0; s < 2; s++) begin
      if (b[16+2*s][7])
        dec.key_sel[s] = '{en: 1'b1, slot: b[16+2*s][2:0], scalar: b[17+2*s][2:0]};
    end
    dec.opnd_addr   = opnd_addr;
    dec.result_addr = ((mode inside {0, 1, 2, 4, 6, 8}) || ((mode == 7) && !b[18][7])) ?
        result_addr : 64'd0;
    dec.status_addr = status_addr;
    if (mode == 7) begin
      dec.msg_len = {b[21], b[20]};
      dec.person  = raw[48*8+:128];
    end
    if (mode == 8) begin
      dec.msg_len    = {b[21], b[20]};
      dec.ped_commit = b[22][0];
      dec.ped_u      = b[23][0];
    end
  endfunction

  function automatic desc_raw_t set_byte(input desc_raw_t raw, input int pos, input logic [7:0] v);
    desc_raw_t out;
    out = raw;
    out[8*pos+:8] = v;
    return out;
  endfunction

  function automatic desc_raw_t set_word(input desc_raw_t raw, input int pos, input logic [63:0] v);
    desc_raw_t out;
    out = raw;
    out[64*pos+:64] = v;
    return out;
  endfunction

  function automatic logic [63:0] alloc(input int unsigned bytes, input int unsigned align);
    logic [63:0] addr;
    addr = (alloc_ptr + 64'(align - 1)) & ~64'(align - 1);
    alloc_ptr = addr + 64'(bytes);
    return addr;
  endfunction

  // PEDHASH fields: n = S + c, every slot byte valid, key select 0 for r
  // or a disabled select with slot bits, and zero bytes 17 to 19
  function automatic desc_raw_t ped_set(input desc_raw_t raw, input int bits, input int commit,
                                        input bit key_r, input int out);
    desc_raw_t r;
    r = set_byte(raw, 0, 8'(MODE_PEDHASH));
    r = set_byte(r, 2, 8'((bits + 188) / 189 + commit));
    r = set_byte(r, 3, 8'd0);
    for (int k = 0; k < 8; k++) r = set_byte(r, 8 + k, 8'($urandom_range(Cfg.num_slots - 1)));
    r = set_byte(r, 16, key_r ? (8'h80 | 8'($urandom_range(7))) : 8'($urandom_range(7)));
    r = set_byte(r, 17, 8'd0);
    r = set_byte(r, 18, 8'd0);
    r = set_byte(r, 19, 8'd0);
    r[160+:16] = 16'(bits);
    r = set_byte(r, 22, 8'(commit));
    r = set_byte(r, 23, 8'(out));
    return r;
  endfunction

  // A random descriptor that passes every check
  task automatic make_job(input int ctx, input mode_e mode, output desc_raw_t raw, output exp_t e);
    int nb, used, scalars, beats, bits, segs, commit;
    logic [63:0] opnd_addr, result_addr, status_addr, word;
    logic [7:0] key[4];
    int s0;
    nb = (mode == MODE_COMMIT2) ? 2 : (mode == MODE_COMMITN) ? $urandom_range(8, 1) :
        (mode == MODE_BATCH) ? $urandom_range(BATCH_MAX, 1) : $urandom_range(255);
    used = (mode == MODE_COMMIT2) ? 2 : (mode == MODE_COMMITN) ? nb : 0;
    scalars = (mode == MODE_COMMIT2) ? 2 : (mode == MODE_COMMITN) ? nb :
        (mode == MODE_VARMUL) ? 1 : 0;
    beats = int'(opnd_beats(mode, BASES_W'(nb)));

    raw = '0;
    raw[7:0] = 8'(mode);
    raw[15:8] = (mode inside {MODE_REDUCE, MODE_VALIDATE, MODE_HASH}) ? 8'($urandom_range(2)) :
        8'($urandom_range(1));
    raw[23:16] = 8'(nb);
    raw[31:24] = (mode == MODE_BUILD) ? 8'($urandom_range(Cfg.num_slots - 1)) :
        8'($urandom_range(255));
    raw[47:32] = next_tag;
    for (int k = 0; k < 8; k++) begin
      raw[64+8*k+:8] = (k < used) ? 8'($urandom_range(Cfg.num_slots - 1)) : 8'($urandom_range(255));
    end

    // Key selects: disabled ones carry random slot and scalar fields
    for (int s = 0; s < 2; s++) begin
      key[2*s]   = 8'($urandom_range(7));
      key[2*s+1] = 8'($urandom_range(255));
    end
    if ((scalars != 0) && (mode != MODE_BATCH)) begin
      s0 = $urandom_range(scalars - 1);
      if ($urandom_range(1)) begin
        key[0][7] = 1'b1;
        key[1]    = 8'(s0);
      end
      if ((scalars > 1) && $urandom_range(1)) begin
        key[2][7] = 1'b1;
        key[3]    = 8'((s0 + 1 + $urandom_range(scalars - 2)) % scalars);
      end
    end
    for (int i = 0; i < 4; i++) raw[128+8*i+:8] = key[i];

    // HASH: zero base fields, prefix and destination selects, a message of
    // up to 4 KiB and a personalization
    if (mode == MODE_HASH) begin
      raw[31:16] = '0;
      raw[64+:64] = '0;
      key[0] = 8'($urandom_range(7));
      key[1] = 8'd0;
      key[2] = 8'($urandom_range(7));
      key[3] = 8'd0;
      if ($urandom_range(1)) key[2][7] = 1'b1;
      if (key[2][7] && $urandom_range(1)) begin
        key[0][7] = 1'b1;
        key[1]    = 8'($urandom_range(1));
      end
      for (int i = 0; i < 4; i++) raw[128+8*i+:8] = key[i];
      raw[160+:16] = ($urandom_range(3) == 0) ? 16'($urandom_range(8)) :
          16'($urandom_range(MaxOpndBeats * 8));
      raw[384+:128] = {$urandom(), $urandom(), $urandom(), $urandom()};
      beats = int'(hash_msg_beats(raw[160+:16]));
    end

    // PEDHASH: a message length and commitment flag that fit eight bases
    if (mode == MODE_PEDHASH) begin
      commit = $urandom_range(1);
      segs = $urandom_range(8 - commit, 1);
      unique case ($urandom_range(3))
        0: bits = 189 * (segs - 1) + 1;
        1: bits = 189 * segs;
        default: bits = $urandom_range(189 * segs, 189 * (segs - 1) + 1);
      endcase
      raw = ped_set(raw, bits, commit, commit && $urandom_range(1), $urandom_range(1));
    end

    // Addresses and memory
    opnd_addr   = alloc(beats * 8 + 64, 8) + 64'(8 * $urandom_range(7));
    result_addr = alloc(64, 32);
    if (!writes_result(mode) || ((mode == MODE_HASH) && key[2][7]))
      result_addr = result_addr + 64'($urandom_range(31));
    status_addr   = alloc(8, 8);
    raw[3*64+:64] = opnd_addr;
    raw[4*64+:64] = result_addr;
    raw[5*64+:64] = status_addr;
    for (int i = 0; i < beats; i++) begin
      word = {$urandom(), $urandom()};
      u_mem.write_word(opnd_addr + 64'(8 * i), word);
    end
    for (int i = 0; i < 4; i++) u_mem.write_word((result_addr & ~64'd7) + 64'(8 * i), Sentinel);
    u_mem.write_word(status_addr, Sentinel);

    e = '{default: '0};
    e.raw = raw;
    e.tag = next_tag;
    e.opnd_addr = opnd_addr;
    e.result_addr = result_addr;
    e.status_addr = status_addr;
    e.check_writes = 1'b1;
    next_tag++;
  endtask

  // Descriptor reads of a ring
  function automatic bit ring_read(input int ctx, input logic [63:0] addr);
    return (addr >= ring_base[ctx]) &&
        (addr < ring_base[ctx] + (64'd64 << ring_cfg[ctx].ring_log2));
  endfunction

  function automatic mode_e random_mode();
    int pick;
    pick = $urandom_range(7);
    return (pick == 7) ? MODE_PEDHASH : mode_e'(pick);
  endfunction

  function automatic logic [63:0] entry_address(input int ctx, input logic [15:0] idx);
    logic [15:0] mask;
    mask = ~(16'hffff << ring_cfg[ctx].ring_log2);
    return ring_base[ctx] + {42'd0, idx & mask, 6'd0};
  endfunction

  // Queue a descriptor for the next ring entry; publish() stores it
  task automatic push_job(input int ctx, input desc_raw_t raw, inout exp_t e);
    bit bad;
    bdl_desc_t dec;
    model_decode(raw, bad, dec);
    if (bad != e.bad) fail($sformatf("testbench: descriptor %h expected bad=%0d", e.tag, e.bad));
    e.raw = raw;
    e.idx = write_idx[ctx];
    write_idx[ctx]++;
    exp_q[ctx].push_back(e);
    ring_q[ctx].push_back(e);
  endtask

  // Store every queued descriptor below the new producer index
  task automatic store_entries(input int ctx, input logic [15:0] prod);
    exp_t e;
    logic [63:0] entry_addr;
    while ((ring_q[ctx].size() != 0) && ((prod - ring_q[ctx][0].idx) != 16'd0) &&
           ((prod - ring_q[ctx][0].idx) <= (16'd1 << ring_cfg[ctx].ring_log2))) begin
      e = ring_q[ctx].pop_front();
      entry_addr = entry_address(ctx, e.idx);
      for (int i = 0; i < DESC_BEATS; i++)
      u_mem.write_word(entry_addr + 64'(8 * i), e.raw[64*i+:64]);
    end
  endtask

  task automatic add_job(input int ctx, input mode_e mode);
    desc_raw_t raw;
    exp_t e;
    make_job(ctx, mode, raw, e);
    push_job(ctx, raw, e);
  endtask

  // Queue what the context does with its next job
  task automatic push_plan(input int ctx, input plan_kind_e kind, input int unsigned delay,
                           input int unsigned compute);
    plan_t p;
    p.kind = kind;
    p.code = ST_OK;
    p.delay = delay;
    p.compute = compute;
    p.cycles = $urandom();
    p.result = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    plan_q[ctx].push_back(p);
  endtask

  // ==========================================================================
  // Ring control
  // ==========================================================================
  task automatic setup_ring(input int ctx, input int log2);
    ring_base[ctx] = 64'h0000_0000_0001_0000 * 64'(ctx + 1) + 64'h0000_0001_0000_0000 * 64'(ctx);
    @(posedge clk);
    ring_cfg[ctx].ring_base <= ring_base[ctx];
    ring_cfg[ctx].ring_log2 <= 4'(log2);
    @(posedge clk);
  endtask

  task automatic set_run(input int ctx, input bit run);
    @(posedge clk);
    ring_cfg[ctx].run <= run;
  endtask

  task automatic restart(input int ctx);
    set_run(ctx, 1'b0);
    repeat (2) @(posedge clk);
    set_run(ctx, 1'b1);
  endtask

  task automatic publish(input int ctx, input logic [15:0] prod);
    store_entries(ctx, prod);
    @(posedge clk);
    ring_cfg[ctx].prod_idx <= prod;
  endtask

  task automatic pulse_abort(input int ctx);
    @(posedge clk);
    ring_cfg[ctx].abort_req <= 1'b1;
    @(posedge clk);
    ring_cfg[ctx].abort_req <= 1'b0;
  endtask

  // One CONS write as the register port passes it on, in the next cycle
  task automatic write_cons(input int ctx, input logic [15:0] value,
                            input logic [1:0] strb = 2'b11);
    @(posedge clk);
    ring_cfg[ctx].cons_write <= 1'b1;
    ring_cfg[ctx].cons_value <= value;
    ring_cfg[ctx].cons_strb  <= strb;
    @(posedge clk);
    ring_cfg[ctx].cons_write <= 1'b0;
    ring_cfg[ctx].cons_value <= '0;
    ring_cfg[ctx].cons_strb  <= '0;
    @(posedge clk);
  endtask

  // Stop an empty ring and set both indices for the next descriptors
  task automatic reset_indices(input int ctx, input logic [15:0] index, input string what);
    set_run(ctx, 1'b0);
    wait_quiet(ctx);
    write_cons(ctx, index);
    if (ring_sts[ctx].cons_idx != index) begin
      fail($sformatf("%s: CONS %h after a write of %h on a stopped ring", what,
                     ring_sts[ctx].cons_idx, index));
    end
    write_idx[ctx] = index;
    publish(ctx, index);
  endtask

  task automatic wait_cons(input int ctx, input logic [15:0] target);
    int unsigned n;
    n = 0;
    while (!((ring_sts[ctx].cons_idx == target) && !ring_sts[ctx].busy) && (n < WaitCycles)) begin
      @(posedge clk);
      n++;
    end
    if (n >= WaitCycles) begin
      fail($sformatf(
           "ctx%0d stuck at cons %0d, waiting for %0d", ctx, ring_sts[ctx].cons_idx, target));
    end
  endtask

  task automatic wait_quiet(input int ctx);
    int unsigned n;
    n = 0;
    while (ring_sts[ctx].busy && (n < WaitCycles)) begin
      @(posedge clk);
      n++;
    end
    if (n >= WaitCycles) fail($sformatf("ctx%0d stays busy", ctx));
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_halted(input int ctx);
    int unsigned n;
    n = 0;
    while (!(ring_sts[ctx].halted && !ring_sts[ctx].busy) && (n < WaitCycles)) begin
      @(posedge clk);
      n++;
    end
    if (n >= WaitCycles) fail($sformatf("ctx%0d never halted", ctx));
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_state(input int ctx, input ctx_state_e st);
    int unsigned n;
    n = 0;
    while (((ctx == 0) ? g_ctx[0].state : g_ctx[1].state) != st) begin
      @(posedge clk);
      n++;
      if (n >= WaitCycles) begin
        fail($sformatf("ctx%0d never reached %s", ctx, st.name()));
        break;
      end
    end
  endtask

  // Publish every written descriptor, never more than the ring holds
  // The differences are held in 16 bits, because a cast to int would widen
  // them and break the count across the index wrap.
  task automatic feed(input int ctx);
    logic [15:0] size;
    logic [15:0] prod;
    logic [15:0] room;
    int unsigned n;
    size = 16'd1 << ring_cfg[ctx].ring_log2;
    prod = ring_cfg[ctx].prod_idx;
    n = 0;
    while ((prod != write_idx[ctx]) && (n < WaitCycles)) begin
      if ((prod - ring_sts[ctx].cons_idx) < size) begin
        room = size - (prod - ring_sts[ctx].cons_idx);
        prod = prod + 16'($urandom_range(1, int'(room)));
        if ((write_idx[ctx] - ring_sts[ctx].cons_idx) < (prod - ring_sts[ctx].cons_idx)) begin
          prod = write_idx[ctx];
        end
        publish(ctx, prod);
      end
      repeat ($urandom_range(30)) @(posedge clk);
      n++;
    end
  endtask

  // ==========================================================================
  // Checks against the ring model
  // ==========================================================================
  task automatic check_status(input logic [63:0] addr, input logic [63:0] expected,
                              input string what);
    logic [63:0] word;
    u_mem.read_word(addr, word);
    if (word !== expected) fail($sformatf("%s: status %h, expected %h", what, word, expected));
  endtask

  task automatic expect_aw(input int ctx, input logic [63:0] addr, input logic [7:0] len,
                           input string what);
    aw_rec_t aw;
    if (aw_log[ctx].size() == 0) begin
      fail($sformatf("%s: no write at %h", what, addr));
    end else begin
      aw = aw_log[ctx].pop_front();
      if ((aw.addr != addr) || (aw.len != len)) begin
        fail($sformatf(
             "%s: write at %h len %0d, expected %h len %0d", what, aw.addr, aw.len, addr, len));
      end
    end
  endtask

  // Status words and FAULT codes the ring has acknowledged so far
  int unsigned statuses[NUM_CTX];
  int unsigned faults  [NUM_CTX];

  task automatic check_ctx(input int ctx);
    exp_t e;
    job_rec_t rec;
    bit bad;
    bdl_desc_t dec;
    status_e code;
    logic [63:0] word;
    logic [31:0] last_cycles;
    bit any;
    string what;
    any = 1'b0;
    repeat (2) @(posedge clk);
    while (exp_q[ctx].size() != 0) begin
      e = exp_q[ctx].pop_front();
      checked++;
      what = $sformatf("ctx%0d idx %0d tag %h", ctx, e.idx, e.tag);
      model_decode(e.raw, bad, dec);
      if (bad) begin
        check_status(e.status_addr, {32'd0, e.tag, 8'd0, ST_BAD_DESC}, what);
        statuses[ctx]++;
        last_cycles = '0;
        any = 1'b1;
        if (e.check_writes) expect_aw(ctx, e.status_addr, 8'd0, what);
        continue;
      end
      if (job_log[ctx].size() == 0) begin
        fail($sformatf("%s: the context never got the job", what));
        continue;
      end
      rec = job_log[ctx].pop_front();
      if (rec.desc !== dec) fail($sformatf("%s: decoded %h, expected %h", what, rec.desc, dec));
      if (rec.fetched && !rec.aborted) begin
        for (int i = first_beat(dec); i < first_beat(dec) + int'(rec.beats); i++) begin
          u_mem.read_word(e.opnd_addr + 64'(8 * i), word);
          if (!rec.opnd_err && (rec.opnd[i] !== word)) begin
            fail($sformatf("%s: operand %0d is %h, expected %h", what, i, rec.opnd[i], word));
          end
        end
      end
      code = rec.aborted ? ST_ABORTED : (rec.has_result && e.result_err) ? ST_BUS_ERR : rec.code;
      check_status(e.status_addr, {
                   rec.cycles,
                   e.tag,
                   ((code == ST_INVALID) && (dec.mode == MODE_BATCH)) ? rec.index : 8'd0,
                   code
                   }, what);
      statuses[ctx]++;
      if (code == ST_FAULT) faults[ctx]++;
      last_cycles = rec.cycles;
      any = 1'b1;
      for (int i = 0; i < 4; i++) begin
        u_mem.read_word(e.result_addr + 64'(8 * i), word);
        if (rec.has_result && !e.result_err && !rec.aborted) begin
          if (word !== rec.result[64*i+:64]) begin
            fail($sformatf("%s: result word %0d is %h", what, i, word));
          end
        end else if (desc_writes_result(dec) && (word !== Sentinel)) begin
          fail($sformatf("%s: result word %0d written: %h", what, i, word));
        end
      end
      if (rec.commits != 1) fail($sformatf("%s: %0d commits", what, rec.commits));
      if (rec.has_result && (rec.clears == 0)) fail($sformatf("%s: result not cleared", what));
      if (e.check_writes) begin
        if (rec.has_result) expect_aw(ctx, e.result_addr, 8'd3, what);
        expect_aw(ctx, e.status_addr, 8'd0, what);
      end
    end
    if (job_log[ctx].size() != 0) begin
      fail($sformatf("ctx%0d ran %0d jobs the model did not expect", ctx, job_log[ctx].size()));
      job_log[ctx].delete();
    end
    if (aw_log[ctx].size() != 0) begin
      fail($sformatf("ctx%0d made %0d writes the model did not expect", ctx, aw_log[ctx].size()));
      aw_log[ctx].delete();
    end
    w_log[ctx].delete();
    if (done_count[ctx] != statuses[ctx]) begin
      fail($sformatf("ctx%0d %0d done pulses for %0d statuses", ctx, done_count[ctx], statuses[ctx]
           ));
      statuses[ctx] = done_count[ctx];
    end
    if (any && (ring_sts[ctx].last_cycles != last_cycles)) begin
      fail($sformatf(
           "ctx%0d last_cycles %h, expected %h", ctx, ring_sts[ctx].last_cycles, last_cycles));
    end
  endtask

  task automatic check_sts(input int ctx, input bit halted, input status_e err_code,
                           input logic [15:0] err_idx, input string what);
    if (ring_sts[ctx].halted != halted) begin
      fail($sformatf("%s: halted %0d, expected %0d", what, ring_sts[ctx].halted, halted));
    end
    if (ring_sts[ctx].err_code != err_code) begin
      fail($sformatf("%s: err_code %h, expected %h", what, ring_sts[ctx].err_code, err_code));
    end
    if (halted && (err_code != ST_NONE) && (ring_sts[ctx].err_idx != err_idx)) begin
      fail($sformatf("%s: err_idx %0d, expected %0d", what, ring_sts[ctx].err_idx, err_idx));
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  // Both rings, every mode, wrap and random producer updates
  task automatic test_traffic(input int jobs);
    int unsigned error_mark[NUM_CTX];
    int unsigned fault_mark[NUM_CTX];
    for (int c = 0; c < NUM_CTX; c++) begin
      error_mark[c] = error_count[c];
      fault_mark[c] = faults[c];
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int j = 0; j < jobs; j++) add_job(c, random_mode());
    end
    fork
      feed(0);
      feed(1);
    join
    wait_cons(0, write_idx[0]);
    wait_cons(1, write_idx[1]);
    check_ctx(0);
    check_ctx(1);
    for (int c = 0; c < NUM_CTX; c++) begin
      if ((error_count[c] - error_mark[c]) != (faults[c] - fault_mark[c])) begin
        fail($sformatf(
             "ctx%0d %0d error pulses for %0d FAULT statuses",
             c,
             error_count[c] - error_mark[c],
             faults[c] - fault_mark[c]
             ));
      end
    end
  endtask

  // Empty ring fetches nothing, a full ring drains
  task automatic test_empty_full();
    int unsigned mark;
    logic [15:0] size;
    size = 16'd1 << ring_cfg[0].ring_log2;
    mark = ar_count;
    repeat (200) @(posedge clk);
    if ((ar_count != mark) || ring_sts[0].busy) fail("empty ring fetched");
    for (int j = 0; j < int'(size); j++) add_job(0, random_mode());
    publish(0, write_idx[0]);
    wait_cons(0, write_idx[0]);
    check_ctx(0);
  endtask

  // Every descriptor check, with legal corner cases in between
  task automatic test_checks();
    desc_raw_t raw;
    exp_t e;
    int rules;
    mode_e pallas_taken[9] = '{
        MODE_VARMUL,
        MODE_REDUCE,
        MODE_VALIDATE,
        MODE_HASH,
        MODE_BUILD,
        MODE_COMMIT2,
        MODE_COMMITN,
        MODE_PEDHASH,
        MODE_BATCH
    };
    rules = 38;
    for (int rule = 0; rule < rules; rule++) begin
      unique case (rule)
        0: begin
          make_job(1, MODE_REDUCE, raw, e);
          raw = set_byte(raw, 0, 8'd7);
        end
        1: begin
          make_job(1, MODE_REDUCE, raw, e);
          raw = set_byte(raw, 0, 8'hff);
        end
        2: begin
          make_job(1, MODE_VARMUL, raw, e);
          raw = set_byte(raw, 1, 8'd4);
        end
        3: begin
          make_job(1, MODE_COMMIT2, raw, e);
          raw = set_byte(raw, 2, 8'd3);
        end
        4: begin
          make_job(1, MODE_COMMITN, raw, e);
          raw = set_byte(raw, 2, 8'd0);
        end
        5: begin
          make_job(1, MODE_COMMITN, raw, e);
          raw = set_byte(raw, 2, 8'd9);
        end
        6: begin
          make_job(1, MODE_COMMIT2, raw, e);
          raw = set_byte(raw, 9, 8'(Cfg.num_slots));
        end
        7: begin
          make_job(1, MODE_COMMITN, raw, e);
          raw = set_byte(raw, 2, 8'd3);
          raw = set_word(raw, 2, 64'd0);
          raw = set_byte(raw, 10, 8'h80);
        end
        8: begin
          make_job(1, MODE_BUILD, raw, e);
          raw = set_byte(raw, 3, 8'(Cfg.num_slots));
        end
        9: begin
          make_job(1, MODE_REDUCE, raw, e);
          raw = set_byte(raw, 16, 8'h82);
          raw = set_byte(raw, 17, 8'd0);
        end
        10: begin
          make_job(1, MODE_BUILD, raw, e);
          raw = set_byte(raw, 18, 8'h81);
          raw = set_byte(raw, 19, 8'd0);
        end
        11: begin
          make_job(1, MODE_VALIDATE, raw, e);
          raw = set_byte(raw, 16, 8'h80);
          raw = set_byte(raw, 17, 8'd0);
        end
        12: begin
          make_job(1, MODE_COMMIT2, raw, e);
          raw = set_word(raw, 2, 64'h0000_0000_0000_0283);
        end
        13: begin
          make_job(1, MODE_VARMUL, raw, e);
          raw = set_word(raw, 2, 64'h0000_0000_0185_0000);
        end
        14: begin
          make_job(1, MODE_COMMITN, raw, e);
          raw = set_byte(raw, 2, 8'd3);
          raw = set_word(raw, 1, 64'd0);
          raw = set_word(raw, 2, 64'h0000_0000_0000_0381);
        end
        15: begin
          make_job(1, MODE_COMMIT2, raw, e);
          raw = set_word(raw, 2, 64'h0000_0000_0182_0181);
        end
        16: begin
          make_job(1, MODE_COMMIT2, raw, e);
          raw = set_word(raw, 2, 64'h0000_0000_0000_0088);
        end
        17: begin
          make_job(1, MODE_VALIDATE, raw, e);
          raw = set_byte(raw, 16, 8'h40);
        end
        18: begin
          make_job(1, MODE_VARMUL, raw, e);
          raw = set_byte(raw, 20 + $urandom_range(3), 8'h01);
        end
        19: begin
          make_job(1, MODE_REDUCE, raw, e);
          raw = set_byte(raw, 6 + $urandom_range(1), 8'h10);
        end
        20: begin
          make_job(1, MODE_COMMIT2, raw, e);
          raw = set_word(raw, 3, e.opnd_addr + 64'd4);
        end
        21: begin
          make_job(1, MODE_VALIDATE, raw, e);
          raw = set_word(raw, 3, e.opnd_addr + 64'd2);
        end
        22: begin
          make_job(1, MODE_COMMIT2, raw, e);
          raw = set_word(raw, 4, e.result_addr + 64'd8);
        end
        23: begin
          make_job(1, MODE_REDUCE, raw, e);
          raw = set_word(raw, 4, e.result_addr + 64'd16);
        end
        24: begin
          make_job(1, MODE_COMMITN, raw, e);
          raw = set_word(raw, 6, 64'h1 << $urandom_range(63));
        end
        25: begin
          make_job(1, MODE_BUILD, raw, e);
          raw = set_word(raw, 7, 64'h1 << $urandom_range(63));
        end
        // Batch: base count, key selects and result alignment
        27: begin
          make_job(1, MODE_BATCH, raw, e);
          raw = set_byte(raw, 2, 8'd0);
        end
        28: begin
          make_job(1, MODE_BATCH, raw, e);
          raw = set_byte(raw, 2, 8'(BATCH_MAX + 1));
        end
        29: begin
          make_job(1, MODE_BATCH, raw, e);
          raw = set_byte(raw, 2, 8'h80 | 8'($urandom_range(BATCH_MAX, 1)));
        end
        30: begin
          make_job(1, MODE_BATCH, raw, e);
          raw = set_byte(raw, 16, 8'h80 | 8'($urandom_range(7)));
          raw = set_byte(raw, 17, 8'd0);
        end
        31: begin
          make_job(1, MODE_BATCH, raw, e);
          raw = set_byte(raw, 18, 8'h80 | 8'($urandom_range(7)));
          raw = set_byte(raw, 19, 8'd1);
        end
        32: begin
          make_job(1, MODE_BATCH, raw, e);
          raw = set_word(raw, 4, e.result_addr + 64'(8 * $urandom_range(3, 1)));
        end
        33: begin
          make_job(1, MODE_BATCH, raw, e);
          raw = set_byte(raw, 48 + $urandom_range(15), 8'h04);
        end
        // Curves above 2
        34: begin
          make_job(1, MODE_VARMUL, raw, e);
          raw = set_byte(raw, 1, 8'd3);
        end
        35: begin
          make_job(1, pallas_taken[$urandom_range(8)], raw, e);
          raw = set_byte(raw, 1, 8'd3);
        end
        36: begin
          make_job(1, pallas_taken[$urandom_range(8)], raw, e);
          raw = set_byte(raw, 1, 8'h02 | (8'h04 << $urandom_range(5)));
        end
        37: begin
          make_job(1, pallas_taken[$urandom_range(8)], raw, e);
          raw = set_byte(raw, 1, 8'hff);
        end
        default: begin
          make_job(1, MODE_VARMUL, raw, e);
          raw = set_word(raw, 4, e.result_addr + 64'd4);
        end
      endcase
      e.bad = 1'b1;
      push_job(1, raw, e);

      // A legal neighbour: Pallas in a mode that takes it
      if (rule >= 34) begin
        make_job(1, pallas_taken[rule%9], raw, e);
        raw = set_byte(raw, 1, 8'd2);
        push_job(1, raw, e);
        continue;
      end

      // A legal neighbour: ignored fields at odd values
      if (rule >= 27) begin
        // Batch slot bytes and the fields of disabled key selects are ignored
        make_job(1, MODE_BATCH, raw, e);
        raw = set_byte(raw, 2, (rule % 2 == 0) ? 8'(BATCH_MAX) : 8'd1);
        raw = set_byte(raw, 3, 8'hff);
        raw = set_word(raw, 1, {$urandom(), $urandom()});
        raw = set_word(raw, 2, 64'h0000_0000_ff07_ff07);
        e.opnd_addr = alloc(BATCH_MAX * 64 + 64, 8) + 64'(8 * $urandom_range(7));
        raw = set_word(raw, 3, e.opnd_addr);
        for (int i = 0; i < int'(MaxOpndBeats); i++)
          u_mem.write_word(e.opnd_addr + 64'(8 * i), {$urandom(), $urandom()});
        push_job(1, raw, e);
        continue;
      end
      unique case (rule % 4)
        0: begin
          make_job(1, MODE_BUILD, raw, e);
          raw = set_word(raw, 4, e.result_addr | 64'd7);
          raw = set_byte(raw, 2, 8'hff);
        end
        1: begin
          make_job(1, MODE_COMMITN, raw, e);
          raw = set_byte(raw, 2, 8'd1);
          raw = set_word(raw, 2, 64'h0000_0000_ff07_0000);
          raw = set_byte(raw, 15, 8'hff);
        end
        2: begin
          make_job(1, MODE_COMMIT2, raw, e);
          raw = set_word(raw, 2, 64'h0000_0000_0085_0187);
        end
        default: begin
          make_job(1, MODE_VARMUL, raw, e);
          raw = set_byte(raw, 3, 8'hff);
          raw = set_word(raw, 1, 64'hffff_ffff_ffff_ffff);
        end
      endcase
      push_job(1, raw, e);
    end
    feed(1);
    wait_cons(1, write_idx[1]);
    check_ctx(1);
  endtask

  // Operand bursts that straddle 4 KiB pages
  task automatic test_pages();
    desc_raw_t raw;
    exp_t e;
    logic [63:0] page;
    for (int j = 0; j < 12; j++) begin
      make_job(0, (j % 3 == 0) ? MODE_COMMITN : (j % 3 == 1) ? MODE_COMMIT2 : MODE_REDUCE, raw, e);
      if (j % 3 == 0) raw = set_byte(raw, 2, 8'd8);
      if (j % 3 == 0) raw = set_word(raw, 1, 64'd0);
      if (j % 3 == 0) raw = set_word(raw, 2, 64'd0);
      page = alloc(8192, 4096) + 64'd4096;
      e.opnd_addr = page - 64'(8 * $urandom_range(31, 1));
      raw = set_word(raw, 3, e.opnd_addr);
      for (int i = 0; i < 32; i++)
      u_mem.write_word(e.opnd_addr + 64'(8 * i), {$urandom(), $urandom()});
      push_job(0, raw, e);
      push_plan(0, PLAN_NORMAL, $urandom_range(8), $urandom_range(30));
    end
    feed(0);
    wait_cons(0, write_idx[0]);
    check_ctx(0);
  endtask

  // SLVERR and DECERR on each transfer kind
  task automatic test_bus_errors();
    desc_raw_t raw;
    exp_t e;
    logic [1:0] resp;
    logic [15:0] cons;
    logic [63:0] entry_addr;
    job_rec_t rec;
    plan_t p;
    int unsigned errs;
    for (int kind = 0; kind < 8; kind++) begin
      resp = kind[0] ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
      cons = ring_sts[0].cons_idx;
      errs = error_count[0];
      make_job(0, MODE_COMMIT2, raw, e);
      push_job(0, raw, e);
      for (int run = 0; run < 2; run++) begin
        p.kind = PLAN_NORMAL;
        p.code = ST_OK;
        p.delay = $urandom_range(8);
        p.compute = $urandom_range(30);
        p.cycles = $urandom();
        p.result = {
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom()
        };
        plan_q[0].push_back(p);
      end
      entry_addr = entry_address(0, e.idx);
      unique case (kind / 2)
        // Descriptor read: halt, no advance, refetch after restart
        0: begin
          u_mem.add_error(1'b0, entry_addr + 64'd16, entry_addr + 64'd23, resp, 1'b0);
          publish(0, write_idx[0]);
          wait_halted(0);
          check_sts(0, 1'b1, ST_BUS_ERR, cons, "descriptor read error");
          if (ring_sts[0].cons_idx != cons) fail("descriptor read error advanced the ring");
          if (error_count[0] != errs + 1) fail("descriptor read error: no error pulse");
          if (job_log[0].size() != 0) fail("descriptor read error reached the context");
          restart(0);
          wait_cons(0, cons + 16'd1);
          check_sts(0, 1'b0, ST_NONE, '0, "restart after descriptor error");
        end
        // Operand read: BUS_ERR from the context, ring goes on
        1: begin
          u_mem.add_error(1'b0, e.opnd_addr + 64'd40, e.opnd_addr + 64'd40, resp, 1'b0);
          publish(0, write_idx[0]);
          wait_cons(0, cons + 16'd1);
          check_sts(0, 1'b0, ST_NONE, '0, "operand read error");
          if ((job_log[0].size() != 0) && !job_log[0][0].opnd_err)
            fail("operand error not flagged");
        end
        // Result write: BUS_ERR status, ring goes on
        2: begin
          u_mem.add_error(1'b1, e.result_addr, e.result_addr + 64'd31, resp, 1'b0);
          exp_q[0][$].result_err = 1'b1;
          publish(0, write_idx[0]);
          wait_cons(0, cons + 16'd1);
          check_sts(0, 1'b0, ST_NONE, '0, "result write error");
        end
        // Status write: halt, no advance, the job runs again after restart
        default: begin
          u_mem.add_error(1'b1, e.status_addr, e.status_addr + 64'd7, resp, 1'b0);
          publish(0, write_idx[0]);
          wait_halted(0);
          check_sts(0, 1'b1, ST_BUS_ERR, cons, "status write error");
          if (ring_sts[0].cons_idx != cons) fail("status write error advanced the ring");
          if (error_count[0] != errs + 1) fail("status write error: no error pulse");
          if (job_log[0].size() != 1) begin
            fail("status write error: job did not run once");
          end else begin
            rec = job_log[0].pop_front();
            if (rec.commits != 1) fail("status write error: commit missing");
            if (rec.has_result) expect_aw(0, e.result_addr, 8'd3, "status write error");
            expect_aw(0, e.status_addr, 8'd0, "status write error");
          end
          restart(0);
          wait_cons(0, cons + 16'd1);
        end
      endcase
      check_ctx(0);
      plan_q[0].delete();
    end
  endtask

  // Abort in every phase of a job
  task automatic test_aborts();
    desc_raw_t raw;
    exp_t e;
    plan_t p;
    logic [15:0] cons;
    int unsigned mark;
    longint abort_cycle;
    job_rec_t rec;
    logic [63:0] word;
    w_rec_t w;

    p.kind    = PLAN_NORMAL;
    p.code    = ST_OK;
    p.delay   = 0;
    p.compute = 5;
    p.cycles  = 32'h1234;
    p.result  = {8{32'hc0de_0001}};

    for (int phase_sel = 0; phase_sel < 7; phase_sel++) begin
      cons = ring_sts[0].cons_idx;
      make_job(0, (phase_sel == 4) ? MODE_VALIDATE : MODE_COMMIT2, raw, e);
      push_job(0, raw, e);
      unique case (phase_sel)
        // Descriptor fetch held on R: nothing written, nothing advanced
        0: begin
          u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b1, 1'b0);
          mark = ar_count;
          publish(0, write_idx[0]);
          while (ar_count == mark) @(posedge clk);
          pulse_abort(0);
          repeat (10) @(posedge clk);
          u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
          wait_quiet(0);
          check_sts(0, 1'b1, ST_NONE, '0, "abort while fetching");
          if (ring_sts[0].cons_idx != cons) fail("abort while fetching advanced the ring");
          check_status(e.status_addr, Sentinel, "abort while fetching");
          if (job_log[0].size() != 0) fail("abort while fetching reached the context");
          restart(0);
          wait_cons(0, cons + 16'd1);
        end
        // Context computing
        1: begin
          p.kind = PLAN_HOLD_COMPUTE;
          plan_q[0].push_back(p);
          publish(0, write_idx[0]);
          wait_state(0, C_COMPUTE);
          repeat ($urandom_range(20)) @(posedge clk);
          pulse_abort(0);
          wait_cons(0, cons + 16'd1);
          exp_q[0][$].check_writes = 1'b0;
          aw_log[0].delete();
          check_sts(0, 1'b1, ST_NONE, '0, "abort while computing");
        end
        // Operand fetch held on R
        2: begin
          p.kind  = PLAN_NORMAL;
          p.delay = 10;
          plan_q[0].push_back(p);
          p.delay = 0;
          publish(0, write_idx[0]);
          wait_state(0, C_PREFETCH);
          u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b1, 1'b0);
          wait_state(0, C_FETCH);
          repeat (8) @(posedge clk);
          pulse_abort(0);
          repeat (10) @(posedge clk);
          u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
          wait_cons(0, cons + 16'd1);
          exp_q[0][$].check_writes = 1'b0;
          aw_log[0].delete();
          check_sts(0, 1'b1, ST_NONE, '0, "abort while fetching operands");
        end
        // Result burst stalled on W
        3: begin
          p.kind = PLAN_NORMAL;
          plan_q[0].push_back(p);
          u_mem.set_holds(1'b0, 1'b0, 1'b1, 1'b0, 1'b0);
          mark = aw_count[0];
          publish(0, write_idx[0]);
          while (aw_count[0] == mark) @(posedge clk);
          repeat (6) @(posedge clk);
          pulse_abort(0);
          abort_cycle = cycle;
          repeat (10) @(posedge clk);
          u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
          wait_cons(0, cons + 16'd1);
          check_sts(0, 1'b1, ST_NONE, '0, "abort in a stalled result burst");
          if (w_log[0].size() != 5) fail($sformatf("cut burst: %0d W beats", w_log[0].size()));
          for (int i = 0; i < 4; i++) begin
            w = w_log[0][i];
            u_mem.read_word(e.result_addr + 64'(8 * i), word);
            if ((w.first > abort_cycle + 2) && (w.strb != 8'h00))
              fail($sformatf("beat %0d not cut", i));
            if ((w.strb == 8'h00) && (word !== Sentinel))
              fail($sformatf("cut beat %0d written", i));
            if (word !== Sentinel) u_mem.write_word(e.result_addr + 64'(8 * i), Sentinel);
          end
          if (job_log[0].size() == 1) begin
            rec = job_log[0][0];
            if (rec.clears == 0) fail("abort in a result burst: result not cleared");
            job_log[0][0].has_result = 1'b0;
            job_log[0][0].aborted = 1'b1;
          end
          expect_aw(0, e.result_addr, 8'd3, "abort in a stalled result burst");
        end
        // Status response stalled after the commit point
        4: begin
          p.kind = PLAN_NORMAL;
          plan_q[0].push_back(p);
          u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
          mark = commit_count[0];
          publish(0, write_idx[0]);
          while (commit_count[0] == mark) @(posedge clk);
          repeat (12) @(posedge clk);
          pulse_abort(0);
          repeat (10) @(posedge clk);
          u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
          wait_cons(0, cons + 16'd1);
          repeat (50) @(posedge clk);
          if (ring_sts[0].cons_idx != cons + 16'd1) fail("abort after commit: ring advanced twice");
          check_sts(0, 1'b1, ST_NONE, '0, "abort after commit");
        end
        // Abort in the cycle the context takes the descriptor
        6: begin
          p.kind = PLAN_NORMAL;
          plan_q[0].push_back(p);
          abort_on_accept[0] = 1'b1;
          publish(0, write_idx[0]);
          wait_cons(0, cons + 16'd1);
          if (job_log[0].size() != 0) begin
            if (!job_log[0][0].aborted) fail("abort on accept: context saw no abort");
          end
          exp_q[0][$].check_writes = 1'b0;
          aw_log[0].delete();
          check_sts(0, 1'b1, ST_NONE, '0, "abort on accept");
        end
        // Idle ring
        5: begin
          pulse_abort(0);
          repeat (4) @(posedge clk);
          check_sts(0, 1'b1, ST_NONE, '0, "abort while idle");
          publish(0, write_idx[0]);
          repeat (100) @(posedge clk);
          if (ring_sts[0].cons_idx != cons) fail("halted ring fetched");
          restart(0);
          wait_cons(0, cons + 16'd1);
        end
      endcase
      check_ctx(0);

      // The next job runs normally after the restart
      restart(0);
      push_plan(0, PLAN_NORMAL, 2, 10);
      make_job(0, MODE_VARMUL, raw, e);
      push_job(0, raw, e);
      publish(0, write_idx[0]);
      wait_cons(0, cons + 16'd2);
      check_sts(0, 1'b0, ST_NONE, '0, "job after abort");
      check_ctx(0);
    end
  endtask

  // Aborts at random points of random jobs
  task automatic test_abort_random(input int ctx, input int rounds);
    desc_raw_t raw;
    exp_t e;
    job_rec_t rec;
    logic [15:0] cons;
    logic [63:0] word;
    status_word_t status;
    bit complete;
    string what;
    int unsigned outcome[3];
    outcome = '{0, 0, 0};
    for (int round = 0; round < rounds; round++) begin
      cons = ring_sts[ctx].cons_idx;
      make_job(ctx, random_mode(), raw, e);
      push_job(ctx, raw, e);
      what = $sformatf("random abort %0d, tag %h", round, e.tag);
      publish(ctx, write_idx[ctx]);
      repeat ($urandom_range(120)) @(posedge clk);
      pulse_abort(ctx);
      wait_halted(ctx);
      check_sts(ctx, 1'b1, ST_NONE, '0, what);
      u_mem.read_word(e.status_addr, word);
      status = word;
      if (ring_sts[ctx].cons_idx == cons) begin
        // Taken back before the context got it: fetched again after restart
        if (word !== Sentinel) fail($sformatf("%s: status written, ring not advanced", what));
        if (job_log[ctx].size() != 0) fail($sformatf("%s: accepted job left no status", what));
        if (aw_log[ctx].size() != 0) fail($sformatf("%s: writes without a job", what));
        outcome[0]++;
        restart(ctx);
        wait_cons(ctx, cons + 16'd1);
        check_ctx(ctx);
      end else if ((ring_sts[ctx].cons_idx == cons + 16'd1) && (job_log[ctx].size() == 1)) begin
        void'(exp_q[ctx].pop_back());
        rec = job_log[ctx].pop_front();
        statuses[ctx]++;
        complete = (status.code == rec.code) && !rec.aborted;
        outcome[complete?2 : 1]++;
        if ((status.tag != e.tag) || (status.cycles != rec.cycles) ||
            (status.index != (((status.code == ST_INVALID) && (rec.desc.mode == MODE_BATCH)) ?
                              rec.index : 8'd0))) begin
          fail($sformatf("%s: status %h", what, word));
        end
        if (!complete && (status.code != ST_ABORTED)) begin
          fail($sformatf("%s: status code %h, context said %h", what, status.code, rec.code));
        end
        if (complete && (status.code == ST_FAULT)) faults[ctx]++;
        if (rec.commits != 1) fail($sformatf("%s: %0d commits", what, rec.commits));
        for (int i = 0; i < 4; i++) begin
          u_mem.read_word(e.result_addr + 64'(8 * i), word);
          if (writes_result(rec.desc.mode) && rec.has_result && complete) begin
            if (word !== rec.result[64*i+:64]) fail($sformatf("%s: result word %0d lost", what, i));
          end else if (writes_result(rec.desc.mode) && rec.has_result) begin
            if ((word !== Sentinel) && (word !== rec.result[64*i+:64])) begin
              fail($sformatf("%s: result word %0d is %h", what, i, word));
            end
          end else if (writes_result(rec.desc.mode) && (word !== Sentinel)) begin
            fail($sformatf("%s: result word %0d written", what, i));
          end
        end
        aw_log[ctx].delete();
        w_log[ctx].delete();
        restart(ctx);
      end else begin
        fail($sformatf(
             "%s: cons %0d from %0d with %0d jobs logged",
             what,
             ring_sts[ctx].cons_idx,
             cons,
             job_log[ctx].size()
             ));
        restart(ctx);
      end
    end
    check_ctx(ctx);
    $display("tb_bus: random aborts: %0d before the job, %0d aborted jobs, %0d after the commit",
             outcome[0], outcome[1], outcome[2]);
  endtask

  // Alarm: the running job ends, nothing new starts
  task automatic test_alarm();
    plan_t p;
    logic [15:0] cons;
    int unsigned mark;
    cons = ring_sts[0].cons_idx;
    p.kind    = PLAN_NORMAL;
    p.code    = ST_OK;
    p.delay   = 0;
    p.compute = 300;
    p.cycles  = 32'h55;
    p.result  = {8{32'h0a1a_0001}};
    plan_q[0].push_back(p);
    for (int j = 0; j < 3; j++) add_job(0, MODE_REDUCE);
    publish(0, write_idx[0]);
    wait_state(0, C_COMPUTE);
    @(posedge clk);
    halt <= 1'b1;
    wait_cons(0, cons + 16'd1);
    mark = ar_count;
    repeat (400) @(posedge clk);
    if ((ring_sts[0].cons_idx != cons + 16'd1) || (ar_count != mark)) fail("alarm: ring went on");
    @(posedge clk);
    halt <= 1'b0;
    wait_cons(0, write_idx[0]);
    check_ctx(0);
  endtask

  // Both contexts fetch long operand lists against a stalled R channel
  task automatic test_read_limit();
    desc_raw_t raw;
    exp_t e;
    plan_t p;
    int unsigned now, peak, violations;
    for (int c = 0; c < NUM_CTX; c++) begin
      make_job(c, MODE_COMMITN, raw, e);
      raw = set_byte(raw, 2, 8'd8);
      raw = set_word(raw, 1, 64'd0);
      raw = set_word(raw, 2, 64'd0);
      e.opnd_addr = alloc(512, 64) + 64'd8;
      raw = set_word(raw, 3, e.opnd_addr);
      for (int i = 0; i < 32; i++)
      u_mem.write_word(e.opnd_addr + 64'(8 * i), {$urandom(), $urandom()});
      push_job(c, raw, e);
      p.kind    = PLAN_NORMAL;
      p.code    = ST_OK;
      p.delay   = 40;
      p.compute = 3;
      p.cycles  = 32'h77;
      p.result  = {8{32'h4ead_0001}};
      plan_q[c].push_back(p);
    end
    u_mem.set_stalls(0, 0, 0, 0, 0);
    publish(0, write_idx[0]);
    publish(1, write_idx[1]);
    wait_state(0, C_PREFETCH);
    wait_state(1, C_PREFETCH);
    u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b1, 1'b0);
    repeat (60) @(posedge clk);
    u_mem.get_stats(now, peak, violations);
    if (now != MaxReads) fail($sformatf("read limit: %0d reads in flight", now));
    u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
    wait_cons(0, write_idx[0]);
    wait_cons(1, write_idx[1]);
    check_ctx(0);
    check_ctx(1);
    if (reads_peak != MaxReads) fail($sformatf("read peak %0d", reads_peak));
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx_reads_peak[c] != CtxReads) fail($sformatf("ctx%0d read peak %0d", c, ctx_reads_peak[c]));
    end
  endtask

  // A batch of 64 records in context 0 under a slow R channel, beside short
  // jobs of context 1. Context 0 never has more than two reads out, and a
  // waiting read of context 1 sees at most one grant to context 0 while it
  // is below its own limit.
  task automatic test_batch_reads(input bit aligned);
    desc_raw_t raw;
    exp_t e;
    int unsigned wait_now, wait_max, passed, passed_max, grants[NUM_CTX];
    bit in_batch;
    string lens_text;
    make_job(0, MODE_BATCH, raw, e);
    raw = set_byte(raw, 2, 8'(BATCH_MAX));
    e.opnd_addr = alloc(MaxOpndBeats * 8 + 64, 64) + (aligned ? 64'd0 : 64'(8 * $urandom_range(7, 1)));
    raw = set_word(raw, 3, e.opnd_addr);
    for (int i = 0; i < int'(MaxOpndBeats); i++)
      u_mem.write_word(e.opnd_addr + 64'(8 * i), {$urandom(), $urandom()});
    push_job(0, raw, e);
    push_plan(0, PLAN_NORMAL, 0, 10);
    for (int j = 0; j < 8; j++) begin
      add_job(1, (j % 2 == 0) ? MODE_COMMITN : MODE_BATCH);
      push_plan(1, PLAN_NORMAL, 0, 4);
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_reads_peak[c] = 0;
      grants[c] = 0;
    end
    for (int i = 0; i < 9; i++) burst_lens[i] = 0;
    wait_max   = 0;
    passed_max = 0;
    u_mem.set_stalls(10, 10, 10, 60, 10);
    publish(0, write_idx[0]);
    wait_now = 0;
    passed   = 0;
    in_batch = 1'b1;
    fork
      feed(1);
    join_none
    while (in_batch) begin
      @(posedge clk);
      if (dut.rd_req_valid[1] && !dut.rd_req_ready[1]) wait_now++;
      else wait_now = 0;
      if (wait_now > wait_max) wait_max = wait_now;
      if (!dut.rd_req_valid[1] || dut.rd_req_ready[1] || (dut.rd_count[1] >= CtxReads)) passed = 0;
      else if (dut.rd_req_ready[0]) passed++;
      if (passed > passed_max) passed_max = passed;
      for (int c = 0; c < NUM_CTX; c++) if (dut.rd_req_ready[c]) grants[c]++;
      in_batch = (ring_sts[0].cons_idx != write_idx[0]) || ring_sts[0].busy;
    end
    wait fork;
    wait_cons(1, write_idx[1]);
    check_ctx(0);
    check_ctx(1);
    u_mem.set_stalls(20, 40, 40, 20, 40);
    $display("tb_bus: batch reads: %0d and %0d grants, read peaks %0d and %0d, longest wait of ctx1 %0d",
             grants[0], grants[1], ctx_reads_peak[0], ctx_reads_peak[1], wait_max);
    lens_text = "";
    for (int len = 1; len <= 8; len++) lens_text = {lens_text, $sformatf(" %0d", burst_lens[len])};
    $display("tb_bus: burst lengths 1..8:%s", lens_text);
    if (ctx_reads_peak[0] != CtxReads) fail($sformatf("batch: ctx0 read peak %0d", ctx_reads_peak[0]));
    if (grants[1] == 0) fail("batch: ctx1 got no read while ctx0 fetched");
    if (passed_max > 1) fail($sformatf("batch: %0d grants to ctx0 past a waiting ctx1 read", passed_max));
    if (aligned && (burst_lens[8] < int'(BATCH_MAX))) fail("batch: aligned records not read in bursts of 8");
    if (aligned && (burst_lens[1:7] != '{default: 0})) fail("batch: aligned records split");
  endtask

  // HASH: descriptor rules, message streams beside other jobs, the free
  // space gate, an empty message, bus errors on message reads
  task automatic test_hash();
    desc_raw_t raw;
    exp_t e;
    logic [15:0] cons;
    int unsigned mark;
    int unsigned claims;
    int unsigned ars;

    // Refused and accepted corner cases of the HASH rules
    for (int rule = 0; rule < 15; rule++) begin
      make_job(0, MODE_HASH, raw, e);
      unique case (rule)
        0: begin
          raw = set_byte(raw, 16, 8'h80);
          raw = set_byte(raw, 18, 8'h00);
        end
        1: begin
          raw = set_byte(raw, 16, 8'h83);
          raw = set_byte(raw, 18, 8'h85);
          raw = set_byte(raw, 17, 8'd2);
        end
        2: begin
          raw = set_byte(raw, 16, 8'h03);
          raw = set_byte(raw, 17, 8'd1);
        end
        3: raw = set_byte(raw, 19, 8'd1);
        4: raw = set_byte(raw, 2, 8'd1);
        5: raw = set_byte(raw, 3, 8'd1);
        6: raw = set_byte(raw, 8 + $urandom_range(7), 8'd1);
        7: raw = set_byte(raw, 18, raw[18*8+:8] | 8'h08);
        8: raw = set_byte(raw, 22 + $urandom_range(1), 8'd1);
        // Result address aligned only without a destination
        9: begin
          raw = set_byte(raw, 18, 8'h00);
          raw = set_byte(raw, 16, 8'h00);
          raw = set_byte(raw, 17, 8'h00);
          raw = set_word(raw, 4, e.result_addr + 64'd8);
        end
        10: begin
          raw = set_byte(raw, 18, 8'h86);
          raw = set_word(raw, 4, e.result_addr + 64'd9);
        end
        // Prefix and destination on one slot, 64-byte prefix
        11: begin
          raw = set_byte(raw, 16, 8'h84);
          raw = set_byte(raw, 17, 8'd1);
          raw = set_byte(raw, 18, 8'h84);
        end
        // Other modes keep the length and personalization bytes zero
        12: begin
          make_job(0, MODE_REDUCE, raw, e);
          raw = set_byte(raw, 20 + $urandom_range(1), 8'd1);
        end
        13: begin
          make_job(0, MODE_VARMUL, raw, e);
          raw = set_byte(raw, 48 + $urandom_range(15), 8'h40);
        end
        default: raw = set_byte(raw, 0, 8'd9);
      endcase
      e.bad = !(rule inside {10, 11});
      e.result_addr = raw[4*64+:64];
      push_job(0, raw, e);
    end
    feed(0);
    wait_cons(0, write_idx[0]);
    check_ctx(0);

    // Message streams in both contexts, beside other modes
    for (int j = 0; j < 10; j++) begin
      add_job(0, MODE_HASH);
      add_job(1, (j % 3 == 0) ? MODE_COMMITN : MODE_HASH);
    end
    fork
      feed(0);
      feed(1);
    join
    wait_cons(0, write_idx[0]);
    wait_cons(1, write_idx[1]);
    check_ctx(0);
    check_ctx(1);

    // The fetch stops at the free space and goes on as the buffer drains
    make_job(0, MODE_HASH, raw, e);
    raw[160+:16] = 16'd3000;
    e.opnd_addr = alloc(3100, 64) + 64'd24;
    raw = set_word(raw, 3, e.opnd_addr);
    for (int i = 0; i < 375; i++) u_mem.write_word(e.opnd_addr + 64'(8 * i), {$urandom(), $urandom()});
    push_job(0, raw, e);
    push_plan(0, PLAN_NORMAL, 0, 5);
    hash_drain[0] = 1'b0;
    u_mem.set_stalls(0, 0, 0, 0, 0);
    publish(0, write_idx[0]);
    wait_state(0, C_FETCH);
    repeat (300) @(posedge clk);
    claims = hash_claims[0];
    mark   = ar_count;
    repeat (200) @(posedge clk);
    // A line burst waits for space for all its beats
    if ((hash_claimed[0] + 8 <= HASH_BUF_BEATS) || (hash_claimed[0] > HASH_BUF_BEATS))
      fail($sformatf("HASH fetch claimed %0d beats of a full buffer", hash_claimed[0]));
    if ((hash_claims[0] != claims) || (ar_count != mark)) fail("HASH fetch read into a full buffer");
    hash_drain[0] = 1'b1;
    wait_cons(0, write_idx[0]);
    check_ctx(0);
    u_mem.set_stalls(20, 40, 40, 20, 40);

    // An empty message reads nothing
    make_job(1, MODE_HASH, raw, e);
    raw[160+:16] = 16'd0;
    push_job(1, raw, e);
    publish(1, write_idx[1]);
    wait_state(1, C_FETCH);
    mark = ar_count;
    wait_cons(1, write_idx[1]);
    if (ar_count != mark) fail("empty HASH message read");
    check_ctx(1);

    // SLVERR on a message read ends the job with BUS_ERR, the rest drained
    for (int j = 0; j < 2; j++) begin
      make_job(j, MODE_HASH, raw, e);
      raw[160+:16] = 16'd1000;
      e.opnd_addr = alloc(1100, 64) + 64'(8 * j);
      raw = set_word(raw, 3, e.opnd_addr);
      for (int i = 0; i < 125; i++) u_mem.write_word(e.opnd_addr + 64'(8 * i), {$urandom(), $urandom()});
      push_job(j, raw, e);
      push_plan(j, PLAN_NORMAL, 0, 5);
      u_mem.add_error(1'b0, e.opnd_addr + 64'(8 * (17 + 40 * j)), e.opnd_addr + 64'(8 * (17 + 40 * j)),
                      j ? AXI_RESP_DECERR : AXI_RESP_SLVERR, 1'b0);
      cons = ring_sts[j].cons_idx;
      publish(j, write_idx[j]);
      wait_cons(j, cons + 16'd1);
      if ((job_log[j].size() == 0) || !job_log[j][0].opnd_err) fail("message read error not flagged");
      check_ctx(j);
    end
    u_mem.clear_errors();
  endtask

  // PEDHASH: every refused descriptor beside a legal one, then the beats
  // read with r from memory, from a key slot and without a commitment
  localparam int unsigned PedRules = 29;

  // The operand reads of the jobs in order: none for a refused descriptor,
  // and one run of bursts from the first beat read for every other job
  task automatic check_ped_reads(input int ctx, input exp_t jobs[$], input string what);
    bit bad;
    bdl_desc_t dec;
    aw_rec_t ar;
    logic [63:0] start;
    int total, got;
    foreach (jobs[j]) begin
      model_decode(jobs[j].raw, bad, dec);
      if (bad) continue;
      start = jobs[j].opnd_addr + 64'(8 * first_beat(dec));
      total = expected_beats(dec);
      got = 0;
      while (got < total) begin
        if (ar_log[ctx].size() == 0) begin
          fail($sformatf("%s: tag %h read %0d of %0d beats", what, jobs[j].tag, got, total));
          break;
        end
        ar = ar_log[ctx].pop_front();
        if (ar.addr != start + 64'(8 * got)) begin
          fail($sformatf("%s: tag %h read at %h, expected %h", what, jobs[j].tag, ar.addr,
                         start + 64'(8 * got)));
        end
        got += int'(ar.len) + 1;
      end
      if (got != total) fail($sformatf("%s: tag %h read %0d beats, expected %0d", what,
                                       jobs[j].tag, got, total));
    end
    if (ar_log[ctx].size() != 0) begin
      fail($sformatf("%s: %0d reads of no accepted job, the first at %h", what,
                     ar_log[ctx].size(), ar_log[ctx][0].addr));
    end
    ar_log[ctx].delete();
  endtask

  task automatic test_pedhash();
    desc_raw_t raw;
    exp_t e;
    exp_t jobs[$];
    int lens[12] = '{1, 63, 64, 65, 188, 189, 190, 516, 582, 1000, 1323, 1512};
    int bits, commit, segs;
    logic [63:0] page;

    // Refused descriptors, each followed by a legal corner case
    ar_logging = 1'b1;
    ar_log[0].delete();
    for (int rule = 0; rule < PedRules; rule++) begin
      make_job(0, MODE_PEDHASH, raw, e);
      commit = $urandom_range(1);
      segs = $urandom_range(7 - commit, 1);
      bits = $urandom_range(189 * segs, 189 * (segs - 1) + 1);
      raw = ped_set(raw, bits, commit, 1'b0, $urandom_range(1));
      unique case (rule)
        // Lengths: 0, and past 1,512 where the segment count saturates at 8
        0: raw = ped_set(raw, 0, 1, 1'b0, 0);
        1: raw = set_byte(ped_set(raw, 1513, 0, 1'b0, 0), 2, 8'd8);
        2: raw = set_byte(ped_set(raw, 2047, 0, 1'b0, 1), 2, 8'd8);
        3: raw = set_byte(ped_set(raw, 1600, 0, 1'b0, 0), 2, 8'd8);
        // Base count one above and one below S + c, 0 and 9
        4: raw = set_byte(raw, 2, 8'(segs + commit + 1));
        5: raw = set_byte(ped_set(raw, bits + 189, commit, 1'b0, 0), 2, 8'(segs + commit));
        6: raw = set_byte(ped_set(raw, 1 + $urandom_range(188), 0, 1'b0, 0), 2, 8'd0);
        7: raw = ped_set(raw, 1324 + $urandom_range(188), 1, 1'b0, 1);
        // Key selects
        8: raw = set_byte(ped_set(raw, bits, 0, 1'b0, 0), 16, 8'h80 | 8'($urandom_range(7)));
        9: raw = set_byte(raw, 18, 8'h80 | 8'($urandom_range(7)));
        10: raw = set_byte(raw, 18, 8'(1 + $urandom_range(6)));
        11: raw = set_byte(ped_set(raw, bits, 1, 1'b1, 0), 17, 8'd1);
        12: raw = set_byte(raw, 17, 8'(1 << $urandom_range(7)));
        13: raw = set_byte(raw, 19, 8'(1 << $urandom_range(7)));
        21: raw = set_byte(ped_set(raw, bits, 1, 1'b1, 0), 16, 8'h80 | 8'(8 << $urandom_range(3)));
        // Commit and output bytes
        14: raw = set_byte(raw, 22, 8'd2);
        15: raw = set_byte(raw, 22, 8'h80 | 8'(commit));
        16: raw = set_byte(raw, 23, 8'd2);
        17: raw = set_byte(raw, 23, 8'hff);
        // Zero fields
        18: raw = set_byte(raw, 3, 8'(1 << $urandom_range(7)));
        19: raw = set_byte(raw, 6 + $urandom_range(1), 8'(1 << $urandom_range(7)));
        20: raw = set_byte(raw, 48 + $urandom_range(15), 8'(1 << $urandom_range(7)));
        // Slots, addresses, curve and mode
        22: raw = set_byte(raw, 8 + $urandom_range(segs + commit - 1), 8'(Cfg.num_slots));
        23: raw = set_word(raw, 3, e.opnd_addr + 64'(1 + $urandom_range(6)));
        24: raw = set_word(raw, 4, e.result_addr + 64'd8);
        25: raw = set_word(raw, 4, e.result_addr + 64'd16);
        26: raw = set_byte(raw, 1, 8'd3);
        27: raw = set_byte(raw, 0, 8'd9);
        default: raw = set_byte(raw, 0, 8'(MODE_PEDHASH_U));
      endcase
      e.bad = 1'b1;
      push_job(0, raw, e);
      jobs.push_back(exp_q[0][$]);

      make_job(0, MODE_PEDHASH, raw, e);
      unique case (rule % 8)
        0: raw = ped_set(raw, 1, 0, 1'b0, 0);
        1: raw = ped_set(raw, 189, 0, 1'b0, 1);
        2: raw = ped_set(raw, 190, 1, 1'b0, 0);
        3: raw = ped_set(raw, 1512, 0, 1'b0, 1);
        4: raw = ped_set(raw, 1323, 1, 1'b1, 0);
        5: raw = ped_set(raw, 1323, 1, 1'b0, 1);
        // Slot bytes past the bases are ignored
        6: begin
          raw = ped_set(raw, 1 + $urandom_range(377), 0, 1'b0, 0);
          for (int k = int'(raw[16+:8]); k < 8; k++) raw = set_byte(raw, 8 + k, 8'hff);
        end
        default: raw = ped_set(raw, 1 + $urandom_range(1511), 0, 1'b0, 1);
      endcase
      push_plan(0, PLAN_NORMAL, $urandom_range(4), $urandom_range(20));
      push_job(0, raw, e);
      jobs.push_back(exp_q[0][$]);
    end
    feed(0);
    wait_cons(0, write_idx[0]);
    check_ctx(0);
    check_ped_reads(0, jobs, "PEDHASH descriptor rules");
    jobs.delete();

    // Beats read with r from memory, from a key slot and without a
    // commitment, at every offset in a line and across a 4 KiB page
    ar_log[1].delete();
    foreach (lens[i]) begin
      for (int kind = 0; kind < 3; kind++) begin
        make_job(1, MODE_PEDHASH, raw, e);
        commit = (kind != 2);
        if (lens[i] > 1323) commit = 0;
        raw = ped_set(raw, lens[i], commit, commit && (kind == 1), $urandom_range(1));
        // Without r the message starts in the next page, with r it crosses
        if (i % 3 == 0) begin
          page = alloc(8192, 4096) + 64'd4096;
          e.opnd_addr = page - 64'(8 * ((kind == 0) ? $urandom_range(28, 5) : $urandom_range(4, 1)));
          raw = set_word(raw, 3, e.opnd_addr);
          for (int k = 0; k < int'(PED_BEATS_MAX); k++)
            u_mem.write_word(e.opnd_addr + 64'(8 * k), {$urandom(), $urandom()});
        end
        push_plan(1, PLAN_NORMAL, $urandom_range(4), $urandom_range(20));
        push_job(1, raw, e);
        jobs.push_back(exp_q[1][$]);
      end
    end
    feed(1);
    wait_cons(1, write_idx[1]);
    check_ctx(1);
    check_ped_reads(1, jobs, "PEDHASH operand reads");
    ar_logging = 1'b0;
  endtask

  // A misaligned status address halts the ring with BAD_DESC, writes nothing
  // and leaves CONS, so a restart fetches the same descriptor again
  task automatic test_status_align(input int ctx);
    desc_raw_t raw;
    exp_t e;
    logic [15:0] cons;
    int unsigned errs;
    int unsigned dones;
    int unsigned reads;
    int unsigned writes;
    cons = ring_sts[ctx].cons_idx;
    make_job(ctx, MODE_COMMIT2, raw, e);
    raw   = set_word(raw, 5, e.status_addr + 64'($urandom_range(7, 1)));
    e.raw = raw;
    e.idx = write_idx[ctx];
    write_idx[ctx]++;
    ring_q[ctx].push_back(e);
    for (int round = 0; round < 2; round++) begin
      errs   = error_count[ctx];
      dones  = done_count[ctx];
      reads  = ar_count;
      writes = aw_count[ctx];
      if (round == 0) begin
        publish(ctx, write_idx[ctx]);
      end else begin
        restart(ctx);
        while (ring_sts[ctx].halted) @(posedge clk);
      end
      wait_halted(ctx);
      check_sts(ctx, 1'b1, ST_BAD_DESC, cons, "misaligned status address");
      if (ring_sts[ctx].cons_idx != cons) fail("misaligned status address advanced the ring");
      if (error_count[ctx] != errs + 1) fail("misaligned status address: no error pulse");
      if (done_count[ctx] != dones) fail("misaligned status address: done pulse");
      if (ar_count != reads + 1)
        fail($sformatf("misaligned status address: %0d reads", ar_count - reads));
      if (aw_count[ctx] != writes) fail("misaligned status address: write made");
      if (job_log[ctx].size() != 0) fail("misaligned status address reached the context");
      check_status(e.status_addr, Sentinel, "misaligned status address");
    end

    // The host mends the entry and restarts
    raw = set_word(raw, 5, e.status_addr);
    for (int i = 0; i < DESC_BEATS; i++) begin
      u_mem.write_word(entry_address(ctx, e.idx) + 64'(8 * i), raw[64*i+:64]);
    end
    e.raw = raw;
    exp_q[ctx].push_back(e);
    push_plan(ctx, PLAN_NORMAL, 2, 10);
    restart(ctx);
    wait_cons(ctx, cons + 16'd1);
    check_sts(ctx, 1'b0, ST_NONE, '0, "mended status address");
    check_ctx(ctx);
  endtask

  // --------------------------------------------------------------------------
  // Consumer index writes
  // --------------------------------------------------------------------------
  task automatic test_cons_write();
    desc_raw_t raw;
    exp_t e;
    logic [15:0] cons;
    logic [15:0] value;
    logic [15:0] bad_idx;
    int unsigned refused;
    int unsigned dones;
    bit status_wait;
    bit was_busy;
    longint fall_cycle;

    // Ignored while RUN is 1, on an idle ring and beside a new PROD
    cons = ring_sts[0].cons_idx;
    write_cons(0, cons + 16'd5);
    if (ring_sts[0].cons_idx != cons) fail("CONS write taken with RUN 1");
    add_job(0, MODE_REDUCE);
    store_entries(0, write_idx[0]);
    @(posedge clk);
    ring_cfg[0].prod_idx   <= write_idx[0];
    ring_cfg[0].cons_write <= 1'b1;
    ring_cfg[0].cons_value <= cons + 16'd9;
    ring_cfg[0].cons_strb  <= 2'b11;
    @(posedge clk);
    ring_cfg[0].cons_write <= 1'b0;
    wait_cons(0, write_idx[0]);
    check_ctx(0);

    // Taken on a stopped ring with the alarm set, then fetches from there
    halt <= 1'b1;
    reset_indices(0, 16'h3a35, "stopped ring");
    halt <= 1'b0;
    check_sts(0, 1'b0, ST_NONE, '0, "CONS write on a stopped ring");
    for (int j = 0; j < 11; j++) add_job(0, random_mode());
    set_run(0, 1'b1);
    feed(0);
    wait_cons(0, write_idx[0]);
    check_ctx(0);

    // Ignored while busy, up to and including the cycle after the status
    // write response; taken in the cycle busy falls, when CONS has advanced
    cons = ring_sts[0].cons_idx;
    add_job(0, MODE_REDUCE);
    push_plan(0, PLAN_NORMAL, 0, 120);
    publish(0, write_idx[0]);
    wait_state(0, C_COMPUTE);
    set_run(0, 1'b0);
    refused = 0;
    status_wait = 1'b0;
    value = 16'($urandom);
    ring_cfg[0].cons_write <= 1'b1;
    ring_cfg[0].cons_value <= value;
    ring_cfg[0].cons_strb  <= 2'b11;
    do begin
      @(posedge clk);
      was_busy = ring_sts[0].busy;
      if (dut.g_ring[0].u_ring.state_q == 5'b10100) status_wait = 1'b1;
      if (was_busy) begin
        refused++;
        if (ring_sts[0].cons_idx != cons) fail("CONS moved while the ring was busy");
        value = 16'($urandom);
        ring_cfg[0].cons_value <= value;
        ring_cfg[0].cons_strb  <= 2'b11;
      end else begin
        fall_cycle = cycle;
        if (ring_sts[0].cons_idx != cons + 16'd1) begin
          fail($sformatf("busy fell with CONS %h, expected %h", ring_sts[0].cons_idx,
                         cons + 16'd1));
        end
      end
    end while (was_busy && (refused < WaitCycles));
    ring_cfg[0].cons_write <= 1'b0;
    @(posedge clk);
    if (!status_wait) fail("busy CONS writes never met a pending status write");
    if (fall_cycle != last_b_cycle[0] + 2) begin
      fail($sformatf("busy fell %0d cycles after the status response",
                     fall_cycle - last_b_cycle[0]));
    end
    if (ring_sts[0].cons_idx != value) begin
      fail($sformatf("CONS %h after busy fell, written %h", ring_sts[0].cons_idx, value));
    end
    check_ctx(0);
    write_idx[0] = value;
    publish(0, value);

    // Ignored on a stopped ring that is idle but still drains the reads of
    // an aborted fetch
    cons = value;
    set_run(0, 1'b1);
    add_job(0, MODE_REDUCE);
    u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b1, 1'b0);
    publish(0, write_idx[0]);
    while (ring_sts[0].busy == 1'b0) @(posedge clk);
    repeat (12) @(posedge clk);
    pulse_abort(0);
    set_run(0, 1'b0);
    repeat (4) @(posedge clk);
    if ((dut.g_ring[0].u_ring.state_q != 5'b00000) || !ring_sts[0].busy) begin
      fail("aborted fetch: ring not idle with reads to drop");
    end
    write_cons(0, cons + 16'h0200);
    if (ring_sts[0].cons_idx != cons) fail("CONS write taken while reads were draining");
    u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
    wait_quiet(0);
    set_run(0, 1'b1);
    wait_cons(0, write_idx[0]);
    check_ctx(0);
    set_run(0, 1'b0);
    wait_quiet(0);

    // Across the 16-bit wrap on both rings, each with real fetches
    reset_indices(0, 16'hfffb, "wrap ring 0");
    reset_indices(1, 16'hfffe, "wrap ring 1");
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int j = 0; j < 13; j++) add_job(c, random_mode());
      set_run(c, 1'b1);
    end
    fork
      feed(0);
      feed(1);
    join
    wait_cons(0, write_idx[0]);
    wait_cons(1, write_idx[1]);
    if ((write_idx[0] != 16'h0008) || (write_idx[1] != 16'h000b)) fail("wrap: wrong end index");
    check_ctx(0);
    check_ctx(1);

    // A write in the cycle RUN rises is ignored; one cycle earlier it is taken
    set_run(0, 1'b0);
    wait_quiet(0);
    cons = ring_sts[0].cons_idx;
    for (int j = 0; j < 2; j++) add_job(0, random_mode());
    publish(0, write_idx[0]);
    @(posedge clk);
    ring_cfg[0].run        <= 1'b1;
    ring_cfg[0].cons_write <= 1'b1;
    ring_cfg[0].cons_value <= cons + 16'h0100;
    ring_cfg[0].cons_strb  <= 2'b11;
    @(posedge clk);
    ring_cfg[0].cons_write <= 1'b0;
    wait_cons(0, write_idx[0]);
    check_ctx(0);

    set_run(0, 1'b0);
    wait_quiet(0);
    value = ring_sts[0].cons_idx + 16'h0100;
    @(posedge clk);
    ring_cfg[0].prod_idx   <= value;
    ring_cfg[0].cons_write <= 1'b1;
    ring_cfg[0].cons_value <= value;
    ring_cfg[0].cons_strb  <= 2'b11;
    @(posedge clk);
    ring_cfg[0].run        <= 1'b1;
    ring_cfg[0].cons_write <= 1'b0;
    @(posedge clk);
    if (ring_sts[0].cons_idx != value) fail("CONS write a cycle before RUN rose was dropped");
    write_idx[0] = value;
    for (int j = 0; j < 2; j++) add_job(0, random_mode());
    publish(0, write_idx[0]);
    wait_cons(0, write_idx[0]);
    check_ctx(0);

    // A write with one byte strobe keeps the other byte of the ring's index
    set_run(0, 1'b0);
    wait_quiet(0);
    cons  = ring_sts[0].cons_idx;
    value = cons ^ 16'h5a00 ^ 16'(8'($urandom) | 8'h01);
    write_cons(0, value, 2'b01);
    if (ring_sts[0].cons_idx != {cons[15:8], value[7:0]}) begin
      fail($sformatf("CONS %h after a low-byte write of %h over %h", ring_sts[0].cons_idx, value,
                     cons));
    end
    cons  = ring_sts[0].cons_idx;
    value = cons ^ 16'h00a5 ^ {8'($urandom) | 8'h01, 8'h00};
    write_cons(0, value, 2'b10);
    if (ring_sts[0].cons_idx != {value[15:8], cons[7:0]}) begin
      fail($sformatf("CONS %h after a high-byte write of %h over %h", ring_sts[0].cons_idx, value,
                     cons));
    end
    cons = ring_sts[0].cons_idx;
    write_cons(0, ~cons, 2'b00);
    if (ring_sts[0].cons_idx != cons) fail("CONS changed by a write without strobes");
    write_idx[0] = cons;
    publish(0, cons);
    for (int j = 0; j < 2; j++) add_job(0, random_mode());
    set_run(0, 1'b1);
    publish(0, write_idx[0]);
    wait_cons(0, write_idx[0]);
    check_ctx(0);

    // A halted ring keeps its halt and error through the write, and the
    // restart skips the entry
    make_job(0, MODE_COMMIT2, raw, e);
    raw = set_word(raw, 5, e.status_addr + 64'd4);
    e.raw = raw;
    e.idx = write_idx[0];
    bad_idx = e.idx;
    write_idx[0]++;
    ring_q[0].push_back(e);
    for (int j = 0; j < 3; j++) add_job(0, random_mode());
    dones = done_count[0];
    publish(0, write_idx[0]);
    wait_halted(0);
    check_sts(0, 1'b1, ST_BAD_DESC, bad_idx, "halted before the skip");
    set_run(0, 1'b0);
    wait_quiet(0);
    write_cons(0, bad_idx + 16'd1);
    if (ring_sts[0].cons_idx != bad_idx + 16'd1) fail("CONS write refused on a halted ring");
    check_sts(0, 1'b1, ST_BAD_DESC, bad_idx, "halted ring after a CONS write");
    if (done_count[0] != dones) fail("CONS write raised a done event");
    set_run(0, 1'b1);
    wait_cons(0, write_idx[0]);
    check_sts(0, 1'b0, ST_NONE, '0, "restart after a skip");
    check_status(e.status_addr, Sentinel, "skipped entry");
    check_ctx(0);
  endtask

  // --------------------------------------------------------------------------
  // Illegal states, forced for one clock edge
  // --------------------------------------------------------------------------
  logic [4:0] forced_ring_state;
  logic [2:0] forced_burst_state;

  task automatic force_ring_state(input int ctx, input logic [4:0] code);
    forced_ring_state = code;
    @(negedge clk);
    if (ctx == 0) force dut.g_ring[0].u_ring.state_q = forced_ring_state;
    else force dut.g_ring[1].u_ring.state_q = forced_ring_state;
    #1;
    if (ctx == 0) release dut.g_ring[0].u_ring.state_q;
    else release dut.g_ring[1].u_ring.state_q;
  endtask

  task automatic force_burst_state(input logic [2:0] code);
    forced_burst_state = code;
    @(negedge clk);
    force dut.u_axi_mgr.burst_state_q = forced_burst_state;
    #1;
    release dut.u_axi_mgr.burst_state_q;
  endtask

  // Halted with FAULT, nothing written, the job dropped, then the same
  // descriptor runs after a restart
  task automatic check_ring_fault(input int ctx, input exp_t e, input logic [15:0] cons,
                                  input int unsigned faults_before, input int unsigned errs,
                                  input string what);
    job_rec_t rec;
    wait_halted(ctx);
    check_sts(ctx, 1'b1, ST_FAULT, cons, what);
    if (ring_faults[ctx] != faults_before + 1) fail($sformatf("%s: no fault pulse", what));
    if (error_count[ctx] != errs + 1) fail($sformatf("%s: no error pulse", what));
    if (ring_sts[ctx].cons_idx != cons) fail($sformatf("%s: ring advanced", what));
    check_status(e.status_addr, Sentinel, what);
    if (aw_log[ctx].size() != 0) fail($sformatf("%s: %0d writes", what, aw_log[ctx].size()));
    if (job_log[ctx].size() != 1) begin
      fail($sformatf("%s: %0d jobs logged", what, job_log[ctx].size()));
    end else begin
      rec = job_log[ctx].pop_front();
      if (!rec.aborted || (rec.commits != 0)) fail($sformatf("%s: job not dropped", what));
    end
    push_plan(ctx, PLAN_NORMAL, 2, 10);
    restart(ctx);
    wait_cons(ctx, cons + 16'd1);
    check_sts(ctx, 1'b0, ST_NONE, '0, what);
    check_ctx(ctx);
  endtask

  task automatic test_illegal_ring();
    desc_raw_t raw;
    exp_t e;
    plan_t p;
    job_rec_t rec;
    logic [63:0] word;
    int unsigned writes;
    logic [15:0] cons;
    int unsigned marks[2];
    int unsigned reads;

    // Idle ring
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      cons  = ring_sts[ctx].cons_idx;
      marks = '{ring_faults[ctx], error_count[ctx]};
      force_ring_state(ctx, 5'b00001 << (2 * ctx));
      repeat (4) @(posedge clk);
      check_sts(ctx, 1'b1, ST_FAULT, cons, "illegal state in an idle ring");
      if (ring_faults[ctx] != marks[0] + 1) fail("illegal state in an idle ring: no fault pulse");
      if (error_count[ctx] != marks[1] + 1) fail("illegal state in an idle ring: no error pulse");
      add_job(ctx, MODE_REDUCE);
      reads = ar_count;
      publish(ctx, write_idx[ctx]);
      repeat (100) @(posedge clk);
      if (ar_count != reads) fail("ring halted by an illegal state fetched");
      restart(ctx);
      wait_cons(ctx, cons + 16'd1);
      check_ctx(ctx);
    end

    // Context computing
    p.kind    = PLAN_HOLD_COMPUTE;
    p.code    = ST_OK;
    p.delay   = 0;
    p.compute = 0;
    p.cycles  = 32'h99;
    p.result  = {8{32'hfa17_0001}};
    cons = ring_sts[0].cons_idx;
    marks = '{ring_faults[0], error_count[0]};
    plan_q[0].push_back(p);
    make_job(0, MODE_COMMIT2, raw, e);
    push_job(0, raw, e);
    publish(0, write_idx[0]);
    wait_state(0, C_COMPUTE);
    repeat ($urandom_range(10)) @(posedge clk);
    force_ring_state(0, 5'b01110);
    check_ring_fault(0, e, cons, marks[0], marks[1], "illegal state while computing");

    // Operand fetch held on R, reads outstanding
    p.kind = PLAN_NORMAL;
    p.delay = 10;
    cons = ring_sts[1].cons_idx;
    marks = '{ring_faults[1], error_count[1]};
    plan_q[1].push_back(p);
    make_job(1, MODE_COMMITN, raw, e);
    push_job(1, raw, e);
    publish(1, write_idx[1]);
    wait_state(1, C_PREFETCH);
    u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b1, 1'b0);
    wait_state(1, C_FETCH);
    repeat (8) @(posedge clk);
    force_ring_state(1, 5'b11111);
    repeat (10) @(posedge clk);
    u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
    check_ring_fault(1, e, cons, marks[0], marks[1], "illegal state while fetching operands");

    // Result burst held on W, after the context's end was taken
    cons  = ring_sts[0].cons_idx;
    marks = '{ring_faults[0], error_count[0]};
    push_plan(0, PLAN_NORMAL, 0, 5);
    make_job(0, MODE_COMMIT2, raw, e);
    push_job(0, raw, e);
    u_mem.set_holds(1'b0, 1'b0, 1'b1, 1'b0, 1'b0);
    writes = aw_count[0];
    publish(0, write_idx[0]);
    while (aw_count[0] == writes) @(posedge clk);
    repeat (6) @(posedge clk);
    force_ring_state(0, 5'b10110);
    repeat (10) @(posedge clk);
    u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
    wait_halted(0);
    check_sts(0, 1'b1, ST_FAULT, cons, "illegal state in a result burst");
    if (ring_faults[0] != marks[0] + 1) fail("illegal state in a result burst: no fault pulse");
    if (error_count[0] != marks[1] + 1) fail("illegal state in a result burst: no error pulse");
    if (ring_sts[0].cons_idx != cons) fail("illegal state in a result burst: ring advanced");
    check_status(e.status_addr, Sentinel, "illegal state in a result burst");
    if (w_log[0].size() != 4) begin
      fail($sformatf("illegal state in a result burst: %0d W beats", w_log[0].size()));
    end else begin
      for (int i = 1; i < 4; i++) begin
        if (w_log[0][i].strb != 8'h00) fail($sformatf("result beat %0d not cut", i));
      end
    end
    w_log[0].delete();
    for (int i = 1; i < 4; i++) begin
      u_mem.read_word(e.result_addr + 64'(8 * i), word);
      if (word !== Sentinel) fail($sformatf("result word %0d written after the fault", i));
    end
    u_mem.write_word(e.result_addr, Sentinel);
    expect_aw(0, e.result_addr, 8'd3, "illegal state in a result burst");
    if (job_log[0].size() != 1) begin
      fail($sformatf("illegal state in a result burst: %0d jobs logged", job_log[0].size()));
    end else begin
      rec = job_log[0].pop_front();
      if (rec.commits != 0) fail("illegal state in a result burst: job committed");
    end
    push_plan(0, PLAN_NORMAL, 2, 10);
    restart(0);
    wait_cons(0, cons + 16'd1);
    check_sts(0, 1'b0, ST_NONE, '0, "illegal state in a result burst");
    check_ctx(0);
  endtask

  // A stopped ring that reads idle is hit by an illegal state in the cycle of
  // a CONS write, or one or two cycles before it. The ring reads busy in the
  // cycle of the illegal state and the next, so only the last write is taken.
  task automatic test_cons_illegal();
    logic [15:0] cons;
    logic [15:0] value;
    logic [15:0] expected;

    for (int lead = 0; lead < 3; lead++) begin
      set_run(0, 1'b0);
      wait_quiet(0);
      cons     = ring_sts[0].cons_idx;
      value    = cons + 16'h0040 + 16'(lead);
      expected = (lead == 2) ? value : cons;
      if (ring_sts[0].busy) fail("illegal state beside a CONS write: ring busy before");

      @(posedge clk);
      if (lead == 0) begin
        ring_cfg[0].cons_write <= 1'b1;
        ring_cfg[0].cons_value <= value;
        ring_cfg[0].cons_strb  <= 2'b11;
      end
      force_ring_state(0, 5'b00001);
      repeat (lead) @(posedge clk);
      if (lead != 0) begin
        ring_cfg[0].cons_write <= 1'b1;
        ring_cfg[0].cons_value <= value;
        ring_cfg[0].cons_strb  <= 2'b11;
      end
      @(posedge clk);
      ring_cfg[0].cons_write <= 1'b0;
      ring_cfg[0].cons_value <= '0;
      ring_cfg[0].cons_strb  <= '0;
      repeat (2) @(posedge clk);

      if (ring_sts[0].cons_idx != expected) begin
        fail($sformatf("CONS write %0d cycles after an illegal state: CONS %h, expected %h", lead,
                       ring_sts[0].cons_idx, expected));
      end

      // Back to the index the model expects, then restart
      wait_quiet(0);
      write_cons(0, write_idx[0]);
      restart(0);
      repeat (4) @(posedge clk);
      check_sts(0, 1'b0, ST_NONE, '0, "restart after the illegal state");
    end
  endtask

  // The manager flushes the burst with no strobes and fails its response
  task automatic test_illegal_burst();
    desc_raw_t raw;
    exp_t e;
    int unsigned mark;
    int unsigned faults_before;
    logic [15:0] cons;
    logic [63:0] word;

    // Idle manager
    faults_before = axi_faults;
    force_burst_state(3'b111);
    repeat (4) @(posedge clk);
    if (axi_faults != faults_before + 1) fail("illegal burst state while idle: no fault pulse");
    for (int c = 0; c < NUM_CTX; c++)
      check_sts(c, 1'b0, ST_NONE, '0, "illegal burst state while idle");

    // Result burst stalled on W
    faults_before = axi_faults;
    cons = ring_sts[0].cons_idx;
    push_plan(0, PLAN_NORMAL, 0, 5);
    make_job(0, MODE_COMMIT2, raw, e);
    e.result_err = 1'b1;
    push_job(0, raw, e);
    u_mem.set_holds(1'b0, 1'b0, 1'b1, 1'b0, 1'b0);
    mark = aw_count[0];
    publish(0, write_idx[0]);
    while (aw_count[0] == mark) @(posedge clk);
    repeat (6) @(posedge clk);
    force_burst_state(3'b110);
    repeat (10) @(posedge clk);
    u_mem.set_holds(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
    wait_cons(0, cons + 16'd1);
    if (axi_faults != faults_before + 1) fail("illegal burst state: no fault pulse");
    check_sts(0, 1'b0, ST_NONE, '0, "illegal burst state");
    if (w_log[0].size() != 5) fail($sformatf("flushed burst: %0d W beats", w_log[0].size()));
    for (int i = 1; i < 4; i++) begin
      if (w_log[0][i].strb != 8'h00) fail($sformatf("flushed beat %0d carries strobes", i));
    end

    // The beat offered before the fault is written as offered
    u_mem.read_word(e.result_addr, word);
    if (word !== Sentinel) u_mem.write_word(e.result_addr, Sentinel);
    check_ctx(0);
  endtask

  // Reset with both rings busy, then a fetch right after reset
  task automatic test_reset();
    desc_raw_t raw;
    exp_t e;
    longint released;
    int unsigned mark;
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int j = 0; j < 6; j++) add_job(c, random_mode());
      publish(c, write_idx[c]);
    end
    repeat ($urandom_range(900, 200)) @(posedge clk);

    // The register block resets with the rings. The models are cleared one
    // cycle later, when no handshake of the old traffic can still land.
    rst_n <= 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      ring_cfg[c].run        <= 1'b0;
      ring_cfg[c].prod_idx   <= '0;
      ring_cfg[c].abort_req  <= 1'b0;
      ring_cfg[c].cons_write <= 1'b0;
    end
    @(posedge clk);
    for (int c = 0; c < NUM_CTX; c++) begin
      plan_q[c].delete();
      job_log[c].delete();
      exp_q[c].delete();
      ring_q[c].delete();
      aw_log[c].delete();
      w_log[c].delete();
      write_idx[c] = '0;
      statuses[c]  = done_count[c];
    end
    repeat (2) @(posedge clk);
    for (int c = 0; c < NUM_CTX; c++) begin
      if ((ring_sts[c].cons_idx != 0) || ring_sts[c].busy) fail("ring state survived reset");
    end
    make_job(0, MODE_VARMUL, raw, e);
    push_job(0, raw, e);
    store_entries(0, 16'd1);
    mark = ar_count;
    @(posedge clk);
    rst_n <= 1'b1;
    ring_cfg[0].run <= 1'b1;
    ring_cfg[0].prod_idx <= 16'd1;
    ring_cfg[1].cons_write <= 1'b1;
    ring_cfg[1].cons_value <= 16'h1234;
    ring_cfg[1].cons_strb  <= 2'b11;
    released = cycle;
    @(posedge clk);
    ring_cfg[1].cons_write <= 1'b0;
    while ((ar_count == mark) && (cycle < released + 100)) @(posedge clk);
    if (cycle > released + 20)
      fail($sformatf("first fetch %0d cycles after reset", cycle - released));
    if (ring_sts[1].cons_idx != 16'h1234) fail("CONS write in the first cycle after reset lost");
    wait_cons(0, 16'd1);
    check_ctx(0);
    write_idx[1] = 16'h1234;
    publish(1, 16'h1234);
    ring_cfg[1].run <= 1'b1;
    @(posedge clk);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int unsigned seed;
    int unsigned now, peak, violations;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    u_mem.set_seed(seed);

    halt = 1'b0;
    ring_cfg = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      write_idx[c]       = '0;
      aw_count[c]        = 0;
      done_count[c]      = 0;
      statuses[c]        = 0;
      faults[c]          = 0;
      error_count[c]     = 0;
      ring_faults[c]     = 0;
      commit_count[c]    = 0;
      abort_on_accept[c] = 1'b0;
      hash_drain[c]      = 1'b1;
      hash_claims[c]     = 0;
      late_aborts[c]     = 0;
    end
    // A falling edge at power-up, so that the asynchronous resets act at once
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    setup_ring(0, 3);
    setup_ring(1, 2);
    set_run(0, 1'b1);
    set_run(1, 1'b1);

    u_mem.set_stalls(30, 30, 30, 30, 30);
    test_traffic(20);
    $display("tb_bus: test_traffic done at cycle %0d, %0d descriptors checked, %0d errors", cycle,
             checked, errors);
    test_empty_full();
    $display("tb_bus: test_empty_full done at cycle %0d, %0d descriptors checked, %0d errors",
             cycle, checked, errors);
    u_mem.set_stalls(20, 40, 40, 20, 40);
    test_checks();
    $display("tb_bus: test_checks done at cycle %0d, %0d descriptors checked, %0d errors", cycle,
             checked, errors);
    test_pages();
    $display("tb_bus: test_pages done at cycle %0d, %0d descriptors checked, %0d errors", cycle,
             checked, errors);
    test_bus_errors();
    $display("tb_bus: test_bus_errors done at cycle %0d, %0d descriptors checked, %0d errors",
             cycle, checked, errors);
    test_aborts();
    $display("tb_bus: test_aborts done at cycle %0d, %0d descriptors checked, %0d errors", cycle,
             checked, errors);
    test_abort_random(1, 40);
    $display("tb_bus: test_abort_random done at cycle %0d, %0d descriptors checked, %0d errors",
             cycle, checked, errors);
    test_alarm();
    $display("tb_bus: test_alarm done at cycle %0d, %0d descriptors checked, %0d errors", cycle,
             checked, errors);
    test_read_limit();
    $display("tb_bus: test_read_limit done at cycle %0d, %0d descriptors checked, %0d errors",
             cycle, checked, errors);
    test_batch_reads(1'b0);
    test_batch_reads(1'b1);
    $display("tb_bus: test_batch_reads done at cycle %0d, %0d descriptors checked, %0d errors",
             cycle, checked, errors);
    test_hash();
    $display("tb_bus: test_hash done at cycle %0d, %0d descriptors checked, %0d errors", cycle,
             checked, errors);
    test_pedhash();
    $display("tb_bus: test_pedhash done at cycle %0d, %0d descriptors checked, %0d errors", cycle,
             checked, errors);
    test_status_align(0);
    test_status_align(1);
    $display("tb_bus: test_status_align done at cycle %0d, %0d descriptors checked, %0d errors",
             cycle, checked, errors);
    test_cons_write();
    $display("tb_bus: test_cons_write done at cycle %0d, %0d descriptors checked, %0d errors",
             cycle, checked, errors);
    test_illegal_ring();
    $display("tb_bus: test_illegal_ring done at cycle %0d, %0d descriptors checked, %0d errors",
             cycle, checked, errors);
    test_cons_illegal();
    $display("tb_bus: test_cons_illegal done at cycle %0d, %0d descriptors checked, %0d errors",
             cycle, checked, errors);
    test_illegal_burst();
    $display("tb_bus: test_illegal_burst done at cycle %0d, %0d descriptors checked, %0d errors",
             cycle, checked, errors);
    u_mem.set_stalls(30, 30, 30, 30, 30);
    test_reset();
    $display("tb_bus: test_reset done at cycle %0d, %0d descriptors checked, %0d errors", cycle,
             checked, errors);
    test_traffic(12);
    $display("tb_bus: test_traffic done at cycle %0d, %0d descriptors checked, %0d errors", cycle,
             checked, errors);

    u_mem.get_stats(now, peak, violations);
    errors += violations;
    if (errors == 0) begin
      $display("PASS tb_bus");
      $finish;
    end else begin
      $display("FAIL tb_bus: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
