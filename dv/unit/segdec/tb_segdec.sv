// ============================================================================
// tb_segdec.sv : PEDHASH segment decoder testbench
// ============================================================================

module tb_segdec;
  import bdl_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int unsigned ClkHalf = 5;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned RandomCases = 400;
  localparam int unsigned FetchCyclesMax = 5;
  localparam int unsigned HoldCycles = 3;
  localparam int unsigned WipeCases = 40;
  localparam int unsigned MessagesMax = 20;
  localparam int unsigned SkipWipePercent = 10;

  localparam int unsigned ByteW = 8;
  localparam int unsigned LaneBytes = FE_W / ByteW;
  localparam int unsigned OpndBytes = LaneBytes * MAX_BASES;
  localparam int unsigned MsgByte = 32;
  localparam int unsigned ChunkBits = 3;
  localparam int unsigned SegChunks = 63;
  localparam int unsigned SegBits = ChunkBits * SegChunks;
  localparam int unsigned MaxSegments = 8;
  localparam int unsigned MaxBits = SegBits * MaxSegments;
  localparam int unsigned FieldW = 4;
  localparam int unsigned WideW = FE_W + 8;
  localparam int unsigned ModW = 2 * FE_W + 1;
  localparam int unsigned NumCurves = 2;
  localparam int unsigned FixedCount = 12;

  localparam int unsigned FixedLengths[FixedCount] = '{
      1,
      2,
      3,
      4,
      8,
      188,
      189,
      190,
      378,
      1323,
      1324,
      1512
  };

  typedef enum int unsigned {
    FILL_ONES,
    FILL_RANDOM,
    FILL_ZERO
  } fill_e;

  typedef logic signed [WideW-1:0] wide_t;
  typedef logic [ModW-1:0] mod_t;

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b1;
  logic                      load = 1'b0;
  ped_len_t                  bit_len = '0;
  base_idx_t                 num_bases = '0;
  logic                      commit = 1'b0;
  logic                      decode = 1'b0;
  logic                      wipe = 1'b0;
  fe_t       [MAX_BASES-1:0] lanes_in = '0;
  fe_t       [MAX_BASES-1:0] lanes_out;

  bdl_segdec dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .load_i     (load),
      .bit_len_i  (bit_len),
      .num_bases_i(num_bases),
      .commit_i   (commit),
      .decode_i   (decode),
      .wipe_i     (wipe),
      .lanes_i    (lanes_in),
      .lanes_o    (lanes_out)
  );

  initial forever #(ClkHalf) clk = ~clk;

  // Reset falls after time 0, so the flops take it before the first edge
  initial #1 rst_n = 1'b0;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  // Messages are formatted on a failure only, so a pass costs a compare
  int unsigned errors;
  int unsigned checks;
  int unsigned cases;

  task automatic report_error(input string what);
    errors++;
    if (errors <= MessagesMax) $display("ERROR %0t: %s", $time, what);
  endtask

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------
  // The operand area as the host writes it: r in bytes 0-31, the message
  // from byte 32, bit k in bit k mod 8 of byte 32 + k / 8.
  logic        [ByteW-1:0] opnd    [OpndBytes];
  bit                      msg     [  MaxBits];
  int unsigned             job_len;

  function automatic int unsigned segments_of(input int unsigned len);
    return (len + SegBits - 1) / SegBits;
  endfunction

  task automatic make_operands(input int unsigned len, input fill_e fill);
    for (int unsigned i = 0; i < OpndBytes; i++) begin
      case (fill)
        FILL_ONES:   opnd[i] = 8'hff;
        FILL_RANDOM: opnd[i] = 8'($urandom);
        default:     opnd[i] = 8'h00;
      endcase
    end
    for (int unsigned i = 0; i < MsgByte; i++) begin
      opnd[i] = 8'($urandom);
    end
    for (int unsigned k = 0; k < MaxBits; k++) begin
      msg[k] = (k < len) ? 1'($urandom) : 1'b0;
      if (k < len) begin
        opnd[MsgByte+k/ByteW][k%ByteW] = msg[k];
      end
    end
  endtask

  function automatic fe_t [MAX_BASES-1:0] operand_lanes();
    fe_t [MAX_BASES-1:0] lanes;
    for (int unsigned i = 0; i < OpndBytes; i++) begin
      lanes[i/LaneBytes][(i%LaneBytes)*ByteW+:ByteW] = opnd[i];
    end
    return lanes;
  endfunction

  function automatic fe_t [MAX_BASES-1:0] random_lanes();
    fe_t [MAX_BASES-1:0] lanes;
    for (int unsigned w = 0; w < FE_W * MAX_BASES / 32; w++) begin
      lanes[w/(FE_W/32)][(w%(FE_W/32))*32+:32] = $urandom;
    end
    return lanes;
  endfunction

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------
  // The message is padded with zeros to a multiple of 3 bits. Chunk
  // (s0, s1, s2) has the value (1 - 2 s2)(1 + s0 + 2 s1), and segment i the
  // sum of e_j 16^j over its chunks. A chunk past the padded message is
  // missing and adds nothing.
  localparam int unsigned MaxChunks = MaxBits / ChunkBits;

  bit                    ref_present[  MaxChunks];
  int                    ref_value  [  MaxChunks];
  wide_t                 ref_segment[MaxSegments];
  fe_t   [MAX_BASES-1:0] exp_lanes;

  function automatic bit padded_bit(input int unsigned len, input int unsigned k);
    return (k < len) ? msg[k] : 1'b0;
  endfunction

  task automatic make_reference(input int unsigned len, input bit with_commit, input fe_t r);
    int unsigned chunks;
    int unsigned segments;
    chunks   = (len + ChunkBits - 1) / ChunkBits;
    segments = segments_of(len);
    for (int unsigned g = 0; g < MaxChunks; g++) begin
      int s0;
      int s1;
      int s2;
      s0 = int'(padded_bit(len, ChunkBits * g));
      s1 = int'(padded_bit(len, ChunkBits * g + 1));
      s2 = int'(padded_bit(len, ChunkBits * g + 2));
      ref_present[g] = (g < chunks);
      ref_value[g] = ref_present[g] ? (1 - 2 * s2) * (1 + s0 + 2 * s1) : 0;
    end
    for (int unsigned i = 0; i < MaxSegments; i++) begin
      ref_segment[i] = '0;
      for (int j = SegChunks - 1; j >= 0; j--) begin
        ref_segment[i] = (ref_segment[i] <<< 4) + wide_t'(ref_value[i*SegChunks+j]);
      end
    end

    // Field j of a present segment is e_j + 4 for a present chunk and 4 for
    // a missing one
    exp_lanes = '0;
    for (int unsigned i = 0; i < segments; i++) begin
      for (int unsigned j = 0; j < SegChunks; j++) begin
        exp_lanes[i][j*FieldW+:FieldW] = FieldW'(ref_value[i*SegChunks+j] + 4);
      end
    end
    if (with_commit) begin
      exp_lanes[segments] = r;
    end
  endtask

  // --------------------------------------------------------------------------
  // Output checks
  // --------------------------------------------------------------------------
  function automatic string field_diff(input string name, input fe_t [MAX_BASES-1:0] seen,
                                       input fe_t [MAX_BASES-1:0] expected);
    for (int unsigned b = 0; b < MAX_BASES; b++) begin
      for (int unsigned j = 0; j < FE_W / FieldW; j++) begin
        if (seen[b][j*FieldW+:FieldW] !== expected[b][j*FieldW+:FieldW]) begin
          return $sformatf(
              "%s lane %0d field %0d is %h, expected %h",
              name,
              b,
              j,
              seen[b][j*FieldW+:FieldW],
              expected[b][j*FieldW+:FieldW]
          );
        end
      end
    end
    return $sformatf("%s matches", name);
  endfunction

  // 4 in every field of a segment
  function automatic wide_t field_fill();
    wide_t value;
    value = '0;
    for (int unsigned j = 0; j < SegChunks; j++) value = value | (wide_t'(4) << (FieldW * j));
    return value;
  endfunction

  // Residue of a signed segment value mod l
  function automatic mod_t residue(input wide_t value, input mod_t l);
    mod_t magnitude;
    magnitude = (value < 0) ? mod_t'(-value) : mod_t'(value);
    magnitude = magnitude % l;
    return ((value < 0) && (magnitude != '0)) ? l - magnitude : magnitude;
  endfunction

  // P less the fill against the segment value as integers, then P + H 2^256
  // against it mod l on every curve, then every field
  task automatic check_decode(input string what);
    for (int unsigned i = 0; i < segments_of(job_len); i++) begin
      wide_t formed;
      formed = wide_t'({8'b0, lanes_out[i]}) - field_fill();
      checks++;
      if ($isunknown(lanes_out[i]) || formed != ref_segment[i]) begin
        report_error(
            $sformatf(
            "%s: P less the fill of segment %0d is %h, expected %h", what, i, formed, ref_segment[i]
            ));
      end
      for (int unsigned c = 0; c < NumCurves; c++) begin
        mod_t l;
        mod_t reduced;
        l       = mod_t'(BDL_CFG_DEFAULT.curve[c].l.modulus);
        reduced = {1'b0, BDL_CFG_DEFAULT.curve[c].ped_high, lanes_out[i]} % l;
        checks++;
        if (reduced != residue(ref_segment[i], l)) begin
          report_error(
              $sformatf(
              "%s: P + H 2^256 of segment %0d on curve %0d is not the segment mod l", what, i, c));
        end
      end
    end
    checks++;
    if (lanes_out !== exp_lanes) report_error({what, ": ", field_diff("P", lanes_out, exp_lanes)});
  endtask

  task automatic check_zero(input string what);
    checks++;
    if (lanes_out !== '0) begin
      report_error($sformatf("%s: lanes not zero (%0d bits set)", what, $countones(lanes_out)));
    end
  endtask

  // --------------------------------------------------------------------------
  // Job steps
  // --------------------------------------------------------------------------
  task automatic load_job(input int unsigned len, input bit with_commit);
    job_len = len;
    @(negedge clk);
    load      = 1'b1;
    bit_len   = ped_len_t'(len);
    num_bases = base_idx_t'(segments_of(len) + int'(with_commit));
    commit    = with_commit;
    // The descriptor fields are valid in the load cycle only
    @(negedge clk);
    load      = 1'b0;
    bit_len   = ped_len_t'($urandom);
    num_bases = base_idx_t'($urandom);
    commit    = 1'($urandom);
    // The masks follow one cycle after the load
    @(negedge clk);
  endtask

  task automatic wipe_job(input int unsigned cycles);
    @(negedge clk);
    wipe = 1'b1;
    repeat (cycles) @(negedge clk);
    wipe = 1'b0;
    #1;
    check_zero("after the wipe");
  endtask

  // One job: load, fetch cycles with other lane values, the decode cycle,
  // then the N registers held until the wipe
  task automatic run_case(input int unsigned len, input bit with_commit, input fill_e fill,
                          input bit do_wipe);
    string what;
    fe_t [MAX_BASES-1:0] lanes;
    what = $sformatf("N %0d c %0d fill %s", len, with_commit, fill.name());
    make_operands(len, fill);
    lanes = operand_lanes();
    make_reference(len, with_commit, lanes[0]);
    load_job(len, with_commit);
    repeat ($urandom_range(
        FetchCyclesMax
    )) begin
      lanes_in = random_lanes();
      @(negedge clk);
    end
    lanes_in = lanes;
    decode   = 1'b1;
    #1;
    check_decode($sformatf("%s, decode", what));
    @(negedge clk);
    decode   = 1'b0;
    lanes_in = random_lanes();
    repeat (HoldCycles) @(negedge clk);
    if (do_wipe) begin
      wipe_job(1 + $urandom_range(1));
    end
    cases++;
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  function automatic bit commit_allowed(input int unsigned len);
    return segments_of(len) < MaxSegments;
  endfunction

  function automatic fill_e random_fill();
    return fill_e'($urandom_range(2));
  endfunction

  task automatic test_fixed();
    for (int unsigned i = 0; i < FixedCount; i++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        if (c == 1 && !commit_allowed(FixedLengths[i])) continue;
        run_case(FixedLengths[i], c[0], FILL_ONES, 1'b1);
        run_case(FixedLengths[i], c[0], FILL_RANDOM, 1'b1);
        run_case(FixedLengths[i], c[0], FILL_ZERO, 1'b1);
      end
    end
  endtask

  // Every length once, with c and the fill drawn at random
  task automatic test_sweep();
    for (int unsigned len = 1; len <= MaxBits; len++) begin
      bit with_commit;
      with_commit = commit_allowed(len) ? 1'($urandom) : 1'b0;
      run_case(len, with_commit, random_fill(), ($urandom_range(99) >= SkipWipePercent));
    end
  endtask

  task automatic test_random();
    for (int unsigned i = 0; i < RandomCases; i++) begin
      int unsigned len;
      bit with_commit;
      len = $urandom_range(MaxBits, 1);
      with_commit = commit_allowed(len) ? 1'($urandom) : 1'b0;
      run_case(len, with_commit, random_fill(), ($urandom_range(99) >= SkipWipePercent));
    end
  endtask

  // A wipe or a reset between load and decode leaves nothing, whatever the
  // lanes hold, and the next job decodes in full
  task automatic test_wipe();
    for (int unsigned i = 0; i < WipeCases; i++) begin
      int unsigned len;
      bit with_commit;
      fe_t [MAX_BASES-1:0] lanes;
      len = (i % 2 == 0) ? MaxBits - $urandom_range(2) : $urandom_range(MaxBits, 1);
      with_commit = commit_allowed(len) ? 1'($urandom) : 1'b0;
      make_operands(len, FILL_RANDOM);
      lanes = operand_lanes();
      make_reference(len, with_commit, lanes[0]);
      load_job(len, with_commit);
      lanes_in = lanes;
      #1;
      check_decode("wipe case, loaded");
      if (i % 4 == 3) begin
        @(negedge clk);
        rst_n = 1'b0;
        #1;
        check_zero("in reset");
        @(negedge clk);
        rst_n = 1'b1;
        #1;
        check_zero("after reset");
      end else begin
        wipe_job(1 + (i % 3));
      end
      repeat ($urandom_range(
          3
      )) begin
        lanes_in = random_lanes();
        #1;
        check_zero("idle after the wipe");
        @(negedge clk);
      end
      run_case($urandom_range(MaxBits, 1), 1'b0, FILL_ONES, 1'b1);
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    lanes_in = random_lanes();
    #1;
    check_zero("after reset");

    test_fixed();
    test_sweep();
    test_random();
    test_wipe();

    $display("%0d cases, %0d checks", cases, checks);
    if (errors == 0) begin
      $display("PASS tb_segdec");
      $finish;
    end else begin
      $display("FAIL tb_segdec: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL tb_segdec: watchdog expired");
    $fatal(1);
  end

endmodule
