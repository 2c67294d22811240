// ============================================================================
// tb_hash.sv : BLAKE2b hash unit testbench
// ============================================================================

module tb_hash;
  import bdl_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned WatchdogCycles = 3000000;
  localparam int unsigned JobCycleLimit = 200000;
  localparam int unsigned MaxLatency = 40;
  localparam int unsigned MaxOutstanding = 2;
  localparam int unsigned MaxBurst = 8;
  localparam int unsigned LineBeats = 8;
  localparam int unsigned BlockBeats = HASH_BLOCK_BEATS;
  localparam int unsigned BufBeats = HASH_BUF_BEATS;
  localparam int unsigned ClearCases = 12;
  localparam int unsigned StaleBeats = 3;
  localparam int unsigned FaultHold = 5;
  localparam int unsigned SpanLatency = 32;
  localparam int unsigned SpanAllowance = 100;
  localparam int unsigned MaxLength = 65535;
  localparam int unsigned SlowGapMin = 80;
  localparam int unsigned SlowGapMax = 95;
  localparam int unsigned SlowEvery = 3;

  // Control state codes of the unit, used to place and check faults
  localparam logic [3:0] StIdle = 4'b0000;
  localparam logic [3:0] StWait = 4'b0011;
  localparam logic [3:0] StRound = 4'b0110;
  localparam logic [3:0] StHalt = 4'b1100;

  typedef struct {
    int unsigned prefix;
    int unsigned length;
    logic [127:0] person;
    key_t key;
    logic [31:0] seed;
    key_t digest;
  } vector_t;

  // Read timing of one job
  typedef struct {
    int unsigned min_latency;
    int unsigned max_latency;
    int unsigned gap_percent;
    int unsigned hold_percent;
    int unsigned line_offset;
    bit garbage;
  } reader_t;

  typedef struct {
    int unsigned first;
    int unsigned len;
    longint unsigned due;
  } burst_t;

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic start_i = 1'b0;
  bdl_hash_job_t job_i = '0;
  logic clear_i = 1'b0;
  logic beat_valid_i = 1'b0;
  word_t beat_i = '0;
  logic [HASH_SPACE_W-1:0] space_o;
  logic claim_i = 1'b0;
  logic [3:0] claim_len_i = '0;
  logic work_o;
  logic done_o;
  key_t digest_o;
  logic fault_o;

  bdl_hash dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .job_i       (job_i),
      .clear_i     (clear_i),
      .beat_valid_i(beat_valid_i),
      .beat_i      (beat_i),
      .space_o     (space_o),
      .claim_i     (claim_i),
      .claim_len_i (claim_len_i),
      .work_o      (work_o),
      .done_o      (done_o),
      .digest_o    (digest_o),
      .fault_o     (fault_o)
  );

  always #100 clk_i = ~clk_i;

  // Reset falls after time 0, so the flops take it before the first edge
  initial #1 rst_ni = 1'b0;

  // --------------------------------------------------------------------------
  // Reporting
  // --------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  function automatic void error(input string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
  endfunction

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) begin
      error(msg);
    end
  endfunction

  always @(posedge clk_i) cycle <= cycle + 1;

  // --------------------------------------------------------------------------
  // Vectors
  // --------------------------------------------------------------------------
  vector_t vectors[$];

  // The file lists bytes first to last, the unit takes little-endian numbers
  function automatic key_t reverse_bytes(input key_t value, input int unsigned bytes);
    key_t result;
    result = '0;
    for (int unsigned i = 0; i < bytes; i++) begin
      result[8*i+:8] = value[8*(bytes-1-i)+:8];
    end
    return result;
  endfunction

  task automatic read_vectors();
    string path = "dv/tests/cases/blake2b_vectors.txt";
    string line;
    int fd;
    int unsigned prefix;
    int unsigned length;
    logic [127:0] person;
    key_t key;
    logic [31:0] seed;
    key_t digest;
    vector_t v;
    void'($value$plusargs("vectors=%s", path));
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL tb_hash: cannot open %s", path);
      $fatal(1);
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d %h %h %h %h", prefix, length, person, key, seed, digest) != 6) begin
        error($sformatf("bad vector line: %s", line));
        continue;
      end
      v.prefix = prefix;
      v.length = length;
      v.person = 128'(reverse_bytes(key_t'(person), 16));
      v.key    = reverse_bytes(key, 64);
      v.seed   = seed;
      v.digest = reverse_bytes(digest, 64);
      vectors.push_back(v);
    end
    $fclose(fd);
    if (vectors.size() == 0) begin
      $display("FAIL tb_hash: %s holds no vectors", path);
      $fatal(1);
    end
  endtask

  function automatic int find_vector(input int unsigned prefix, input int unsigned length);
    foreach (vectors[i]) begin
      if (vectors[i].prefix == prefix && vectors[i].length == length) begin
        return i;
      end
    end
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Job figures
  // --------------------------------------------------------------------------
  function automatic int unsigned msg_beats(input int unsigned length);
    return (length + 7) / 8;
  endfunction

  function automatic int unsigned job_blocks(input int unsigned prefix, input int unsigned length);
    int unsigned total = prefix + length;
    return (total == 0) ? 1 : (total + 127) / 128;
  endfunction

  function automatic prefix_e prefix_code(input int unsigned prefix);
    return (prefix == 64) ? PREFIX_64 : ((prefix == 32) ? PREFIX_32 : PREFIX_NONE);
  endfunction

  // --------------------------------------------------------------------------
  // Message reader
  // --------------------------------------------------------------------------
  // Claims up to a line's worth of beats where space_o allows, with at most two
  // claims outstanding, and returns each burst after its own latency, in order
  // and with random gaps between beats.
  byte unsigned message[];
  int unsigned msg_len = 0;
  int unsigned total_beats = 0;
  int unsigned claimed_beats = 0;
  bit reader_on = 1'b0;
  reader_t reader;
  burst_t bursts[$];
  int unsigned burst_pos = 0;
  int unsigned stale_beats = 0;

  function automatic void make_message(input logic [31:0] seed, input int unsigned length);
    message = new[length];
    for (int unsigned i = 0; i < length; i++) begin
      message[i] = 8'((int'(seed[8*(i%4)+:8]) + 131 * i + 7 * (i >> 8)) % 256);
    end
    msg_len = length;
  endfunction

  // Bytes past the message end carry garbage, as the bus may return
  function automatic word_t beat_word(input int unsigned index);
    word_t word;
    for (int unsigned k = 0; k < 8; k++) begin
      if (8 * index + k < msg_len) begin
        word[8*k+:8] = message[8*index+k];
      end else begin
        word[8*k+:8] = reader.garbage ? 8'($urandom()) : 8'h00;
      end
    end
    return word;
  endfunction

  function automatic reader_t random_reader();
    reader_t r;
    r.min_latency = $urandom_range(MaxLatency, 1);
    r.max_latency = $urandom_range(MaxLatency, r.min_latency);
    r.gap_percent = $urandom_range(3) * 15;
    r.hold_percent = $urandom_range(2) * 20;
    r.line_offset = $urandom_range(LineBeats - 1);
    r.garbage = 1'b1;
    return r;
  endfunction

  // Mostly gaps, so the core waits for blocks
  function automatic reader_t slow_reader();
    reader_t r;
    r = random_reader();
    r.min_latency = MaxLatency;
    r.max_latency = MaxLatency;
    r.gap_percent = $urandom_range(SlowGapMax, SlowGapMin);
    return r;
  endfunction

  function automatic reader_t fixed_reader(input int unsigned latency, input int unsigned offset);
    reader_t r;
    r.min_latency = latency;
    r.max_latency = latency;
    r.gap_percent = 0;
    r.hold_percent = 0;
    r.line_offset = offset;
    r.garbage = 1'b1;
    return r;
  endfunction

  // Outstanding bursts, sampled just before each edge
  always @(negedge clk_i) begin
    int unsigned len;
    burst_t b;
    claim_i      = 1'b0;
    claim_len_i  = '0;
    beat_valid_i = 1'b0;
    beat_i       = '0;
    if (reader_on) begin
      if (bursts.size() < MaxOutstanding && claimed_beats < total_beats && $urandom_range(
              99
          ) >= reader.hold_percent) begin
        len = LineBeats - (reader.line_offset + claimed_beats) % LineBeats;
        if (len > total_beats - claimed_beats) len = total_beats - claimed_beats;
        if (len > MaxBurst) len = MaxBurst;
        if (len <= int'(space_o)) begin
          claim_i     = 1'b1;
          claim_len_i = 4'(len);
          b.first     = claimed_beats;
          b.len       = len;
          b.due       = cycle + longint'($urandom_range(reader.max_latency, reader.min_latency));
          bursts.push_back(b);
          claimed_beats += len;
        end
      end
      if (bursts.size() != 0 && bursts[0].due <= cycle && $urandom_range(
              99
          ) >= reader.gap_percent) begin
        beat_valid_i = 1'b1;
        beat_i       = beat_word(bursts[0].first + burst_pos);
        burst_pos++;
        if (burst_pos == bursts[0].len) begin
          void'(bursts.pop_front());
          burst_pos = 0;
        end
      end
    end else if (stale_beats != 0) begin
      beat_valid_i = 1'b1;
      beat_i       = word_t'({$urandom(), $urandom()});
      stale_beats--;
    end
  end

  task automatic reader_start(input reader_t r, input int unsigned length);
    reader        = r;
    total_beats   = msg_beats(length);
    claimed_beats = 0;
    burst_pos     = 0;
    bursts.delete();
    reader_on = 1'b1;
  endtask

  // Outstanding reads are dropped, as the context drains them
  task automatic reader_stop();
    reader_on = 1'b0;
    bursts.delete();
    burst_pos = 0;
  endtask

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------
  // Follows the buffer from the edges alone: claims, beats and the end of each
  // 50-cycle block. space_o after an edge must be 48 less the stored and the
  // claimed beats while the job runs, and 0 once its last block is done.
  bit job_live = 1'b0;
  int unsigned mon_blocks = 0;
  int unsigned mon_prefix_beats = 0;
  int unsigned mon_beats = 0;
  int unsigned mon_stored = 0;
  int unsigned mon_pending = 0;
  int unsigned mon_in_block = 0;
  int unsigned mon_done_blocks = 0;
  int unsigned mon_work = 0;
  int unsigned exp_space = BufBeats;

  always @(posedge clk_i) begin
    int unsigned needed;
    if (rst_ni && job_live) begin
      if (work_o) begin
        mon_work++;
        if (mon_in_block == 0) begin
          needed = (mon_done_blocks + 1) * BlockBeats;
          if (needed > mon_prefix_beats + total_beats) needed = mon_prefix_beats + total_beats;
          check(mon_prefix_beats + mon_beats >= needed, $sformatf(
                "block %0d started with %0d of its %0d beats",
                mon_done_blocks,
                mon_prefix_beats + mon_beats,
                needed
                ));
        end
        mon_in_block++;
        if (mon_in_block == HASH_BLOCK_CYCLES) begin
          mon_in_block = 0;
          mon_done_blocks++;
          mon_stored = (mon_done_blocks == mon_blocks) ? 0 : mon_stored - BlockBeats;
        end
      end else begin
        check(mon_in_block == 0, $sformatf(
              "work stopped %0d cycles into block %0d", mon_in_block, mon_done_blocks));
      end
      if (claim_i) mon_pending += claim_len_i;
      if (beat_valid_i) begin
        check(mon_pending != 0, "beat delivered without a claim");
        mon_pending--;
        mon_stored++;
        mon_beats++;
      end
      exp_space = BufBeats - mon_stored - mon_pending;
    end
  end

  always @(negedge clk_i) begin
    if (rst_ni) begin
      // Once the last block is done the unit offers no space
      if (job_live) begin
        check(int'(space_o) == ((mon_done_blocks == mon_blocks) ? 0 : exp_space), $sformatf(
              "space_o %0d, expected %0d", space_o, exp_space));
      end
      if (!done_o) begin
        check(digest_o == '0, "digest shown before done");
      end
    end
  end

  task automatic monitor_start(input int unsigned prefix, input int unsigned length);
    mon_blocks       = job_blocks(prefix, length);
    mon_prefix_beats = prefix / 8;
    mon_beats        = 0;
    mon_stored       = prefix / 8;
    mon_pending      = 0;
    mon_in_block     = 0;
    mon_done_blocks  = 0;
    mon_work         = 0;
    exp_space        = BufBeats - prefix / 8;
    job_live         = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Job steps
  // --------------------------------------------------------------------------
  // Inputs change on the falling edge
  task automatic start_job(input vector_t v, input reader_t r);
    make_message(v.seed, v.length);
    job_i.person     = v.person;
    job_i.msg_len    = HASH_LEN_W'(v.length);
    job_i.prefix     = prefix_code(v.prefix);
    job_i.prefix_key = v.key;
    start_i          = 1'b1;
    @(negedge clk_i);
    start_i = 1'b0;
    job_i   = '0;
    monitor_start(v.prefix, v.length);
    reader_start(r, v.length);
  endtask

  task automatic pulse_clear();
    clear_i = 1'b1;
    @(negedge clk_i);
    clear_i = 1'b0;
  endtask

  // Every secret and count zero, the unit idle
  task automatic check_zeroized(input string what);
    check(dut.state_q == StIdle, $sformatf("%s: state %b, not idle", what, dut.state_q));
    check(dut.h_q == '0 && dut.v_q == '0 && dut.msg_q == '0 && dut.buffer_q == '0, $sformatf(
          "%s: h, v, message words or buffer not zero", what));
    check(dut.t_q == '0 && dut.total_q == '0 && dut.tail_q == '0 && dut.final_beats_q == '0,
          $sformatf("%s: byte counts not zero", what));
    check(
        dut.blocks_left_q == '0 && dut.beats_left_q == '0 && dut.cycle_q == '0 &&
          dut.stored_q == '0 && dut.rd_block_q == '0 && dut.wr_block_q == '0 &&
          dut.wr_word_q == '0,
        $sformatf("%s: counters not zero", what));
    check(!work_o && !done_o && !fault_o && digest_o == '0 && space_o == '0, $sformatf(
          "%s: outputs work %b done %b fault %b space %0d", what, work_o, done_o, fault_o, space_o
          ));
  endtask

  // Runs one vector to its digest, then clears the unit
  task automatic run_vector(input vector_t v, input reader_t r, input string what,
                            output longint unsigned span);
    longint unsigned started;
    int unsigned blocks;
    blocks  = job_blocks(v.prefix, v.length);
    started = cycle;
    start_job(v, r);
    while (!done_o && !fault_o && cycle - started < JobCycleLimit) @(negedge clk_i);
    span = cycle - started;
    check(done_o && !fault_o, $sformatf("%s: no digest after %0d cycles", what, span));
    check(digest_o == v.digest, $sformatf(
          "%s: digest\n  %h\nexpected\n  %h", what, digest_o, v.digest));
    check(mon_work == blocks * HASH_BLOCK_CYCLES, $sformatf(
          "%s: %0d work cycles for %0d blocks", what, mon_work, blocks));
    check(mon_done_blocks == blocks && mon_in_block == 0, $sformatf(
          "%s: %0d whole blocks of %0d", what, mon_done_blocks, blocks));
    check(claimed_beats == total_beats && bursts.size() == 0, $sformatf(
          "%s: %0d of %0d beats read", what, claimed_beats, total_beats));
    check(dut.v_q == '0 && dut.msg_q == '0 && dut.buffer_q == '0, $sformatf(
          "%s: working state left beside the digest", what));

    // The digest holds until clear
    repeat ($urandom_range(
        4
    )) begin
      @(negedge clk_i);
      check(done_o && digest_o == v.digest && !work_o, $sformatf("%s: digest not held", what));
    end
    reader_stop();
    job_live = 1'b0;
    pulse_clear();
    check_zeroized($sformatf("%s, clear after done", what));
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  // Every third vector, none of the longest, has a slow reader
  task automatic test_vectors();
    longint unsigned span;
    reader_t r;
    foreach (vectors[i]) begin
      r = (i % SlowEvery == SlowEvery - 1 && vectors[i].length < MaxLength) ? slow_reader() :
          random_reader();
      run_vector(vectors[i], r, $sformatf(
                 "vector %0d (prefix %0d, L %0d)", i, vectors[i].prefix, vectors[i].length), span);
    end
  endtask

  // Without gaps, at the read latency of the span budget, with the message
  // on and off a line boundary
  task automatic test_span();
    longint unsigned span;
    int index;
    int unsigned blocks;
    index = find_vector(0, MaxLength);
    if (index < 0) begin
      error("no vector of 65,535 bytes");
      return;
    end
    blocks = job_blocks(0, MaxLength);
    for (int unsigned offset = 0; offset <= LineBeats / 2; offset += LineBeats / 2) begin
      run_vector(vectors[index], fixed_reader(SpanLatency, offset), $sformatf(
                 "span at latency %0d, offset %0d", SpanLatency, offset), span);
      $display(
          "MEASURED span of %0d blocks at latency %0d, line offset %0d beats: %0d cycles, %0d over the compute count",
          blocks, SpanLatency, offset, span, span - blocks * HASH_BLOCK_CYCLES);
      check(span <= blocks * HASH_BLOCK_CYCLES + SpanAllowance, $sformatf(
            "span %0d exceeds %0d compute cycles plus %0d",
            span,
            blocks * HASH_BLOCK_CYCLES,
            SpanAllowance
            ));
    end
  endtask

  // Clear at a random cycle of a five-block job, before its first block or
  // inside a block, then stale beats of drained reads, which the idle unit
  // ignores
  task automatic test_clear();
    longint unsigned span;
    int index;
    int unsigned target;
    int unsigned mid_block = 0;
    int unsigned mid_stream = 0;
    index = find_vector(32, 561);
    if (index < 0) begin
      error("no vector of 561 bytes after a 32-byte prefix");
      return;
    end
    for (int unsigned n = 0; n < ClearCases; n++) begin
      start_job(vectors[index], random_reader());
      if (n % 2 == 0) begin
        repeat ($urandom_range(10)) @(negedge clk_i);
      end else begin
        target = HASH_BLOCK_CYCLES * $urandom_range(3) + $urandom_range(HASH_BLOCK_CYCLES - 2, 2);
        while (mon_work < target && !done_o) @(negedge clk_i);
      end
      if (work_o) begin
        mid_block++;
      end else begin
        mid_stream++;
      end
      job_live = 1'b0;
      clear_i  = 1'b1;
      @(negedge clk_i);
      clear_i = 1'b0;
      reader_stop();
      check_zeroized($sformatf("clear case %0d", n));
      stale_beats = StaleBeats;
      repeat (StaleBeats + 1) @(negedge clk_i);
      check_zeroized($sformatf("clear case %0d, stale beats", n));
    end
    $display("clear cases: %0d in a block, %0d while beats arrived", mid_block, mid_stream);
    check(mid_block != 0 && mid_stream != 0, "clear cases missed a block or the stream");
    run_vector(vectors[index], random_reader(), "after the clears", span);
  endtask

  // Reset in the middle of a job
  task automatic test_reset();
    longint unsigned span;
    int index;
    int unsigned target;
    index  = find_vector(0, 256);
    target = $urandom_range(HASH_BLOCK_CYCLES - 2, 2);
    start_job(vectors[index], random_reader());
    while (mon_work < target) @(negedge clk_i);
    job_live = 1'b0;
    reader_stop();
    rst_ni = 1'b0;
    @(negedge clk_i);
    check_zeroized("reset in a block");
    rst_ni = 1'b1;
    @(negedge clk_i);
    run_vector(vectors[index], random_reader(), "after the reset", span);
  endtask

  // --------------------------------------------------------------------------
  // Illegal states, forced for one clock edge
  // --------------------------------------------------------------------------
  logic [3:0] forced_state;
  logic [1:0] forced_block;
  logic [5:0] forced_cycle;

  task automatic force_state(input logic [3:0] code);
    forced_state = code;
    force dut.state_q = forced_state;
    #1;
    release dut.state_q;
  endtask

  task automatic force_rd_block(input logic [1:0] code);
    forced_block = code;
    force dut.rd_block_q = forced_block;
    #1;
    release dut.rd_block_q;
  endtask

  task automatic force_cycle(input logic [5:0] code);
    forced_cycle = code;
    force dut.cycle_q = forced_cycle;
    #1;
    release dut.cycle_q;
  endtask

  // kind 0: an illegal state code, 1: a flipped bit of the round state,
  // 2: a read block past the ring, 3: a round cycle past the rounds while
  // waiting for beats
  task automatic fault_case(input int unsigned kind);
    longint unsigned span;
    int index;
    string what;
    int unsigned target;
    what  = $sformatf("fault case %0d", kind);
    index = find_vector(32, 561);
    if (index < 0) index = 0;
    start_job(vectors[index], random_reader());
    if (kind == 3) begin
      while (dut.state_q != StWait) @(negedge clk_i);
    end else begin
      target = $urandom_range(HASH_BLOCK_CYCLES * 3, 2);
      while (mon_work < target || dut.state_q != StRound) @(negedge clk_i);
    end
    job_live = 1'b0;
    reader_stop();
    case (kind)
      0: force_state(4'b1111);
      1: force_state(StRound ^ 4'b0001);
      2: force_rd_block(2'd3);
      default: force_cycle(6'd63);
    endcase
    @(negedge clk_i);
    check(fault_o && !work_o && !done_o, $sformatf(
          "%s: fault %b work %b done %b", what, fault_o, work_o, done_o));
    // Stopped and wiped, beats ignored, until clear
    repeat (FaultHold) begin
      check(fault_o && dut.state_q == StHalt && !work_o && digest_o == '0, $sformatf(
            "%s: unit did not stop", what));
      check(dut.h_q == '0 && dut.v_q == '0 && dut.msg_q == '0 && dut.buffer_q == '0, $sformatf(
            "%s: secrets left after the fault", what));
      @(negedge clk_i);
    end
    pulse_clear();
    check_zeroized($sformatf("%s, clear", what));
    run_vector(vectors[index], random_reader(), $sformatf("%s, next job", what), span);
  endtask

  task automatic test_faults();
    for (int unsigned kind = 0; kind < 4; kind++) begin
      fault_case(kind);
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    read_vectors();
    repeat (ResetCycles) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);
    check_zeroized("after reset");

    test_vectors();
    test_clear();
    test_faults();
    test_reset();
    test_span();

    $display("%0d vectors, %0d checks", vectors.size(), checks);
    if (errors == 0) begin
      $display("PASS tb_hash");
      $finish;
    end else begin
      $display("FAIL tb_hash: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk_i);
    $display("FAIL tb_hash: watchdog expired");
    $fatal(1);
  end

endmodule
