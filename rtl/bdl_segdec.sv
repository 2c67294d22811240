// ============================================================================
// bdl_segdec.sv : PEDHASH segment decoder of one context
// ============================================================================

module bdl_segdec
  import bdl_pkg::*;
(
    input  logic                      clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Job
    input  logic                      load_i,       // PEDHASH descriptor taken
    input  ped_len_t                  bit_len_i,
    input  base_idx_t                 num_bases_i,
    input  logic                      commit_i,
    input  logic                      decode_i,
    input  logic                      wipe_i,
    // Operand lanes
    input  fe_t       [MAX_BASES-1:0] lanes_i,
    output fe_t       [MAX_BASES-1:0] lanes_o
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned ChunkW = PED_CHUNK_BITS;
  localparam int unsigned SegChunks = PED_SEG_CHUNKS;
  localparam int unsigned Segments = PED_SEG_MAX;
  localparam int unsigned Chunks = SegChunks * Segments;
  localparam int unsigned DigitW = PED_DIGIT_W;
  localparam int unsigned LanesW = FE_W * MAX_BASES;
  localparam int unsigned MsgBase = FE_W;

  typedef logic [Chunks-1:0] chunk_mask_t;
  typedef logic [DigitW-1:0] digit_t;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  // One flop a chunk holds the chunk mask. The bit count of the last chunk
  // and the commitment flag add three flops, and the segment count is read
  // from the mask. The length is registered as the descriptor is taken and
  // expanded in the next cycle, because the descriptor arrives late in its
  // cycle.
  ped_len_t    length_q;
  logic        expand_q;
  chunk_mask_t chunk_q;
  logic        tail_two_q;  // last chunk holds bit 1
  logic        tail_three_q;  // last chunk holds bit 2
  logic        commit_q;

  // --------------------------------------------------------------------------
  // Length decode
  // --------------------------------------------------------------------------
  // N mod 3 by a residue per bit from the top, since 2 r + b stays below 6
  function automatic logic [1:0] residue3(input ped_len_t value);
    logic [2:0] residue;
    residue = '0;
    for (int i = PED_LEN_W - 1; i >= 0; i--) begin
      residue = {residue[1:0], value[i]};
      if (residue >= 3'd3) begin
        residue = residue - 3'd3;
      end
    end
    return residue[1:0];
  endfunction

  chunk_mask_t       chunk_d;
  logic        [1:0] len_residue;

  always_comb begin
    for (int unsigned g = 0; g < Chunks; g++) begin
      chunk_d[g] = (32'(length_q) > g * ChunkW);
    end
  end

  assign len_residue = residue3(length_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      length_q <= '0;
      expand_q <= 1'b0;
      commit_q <= 1'b0;
    end else if (wipe_i) begin
      length_q <= '0;
      expand_q <= 1'b0;
      commit_q <= 1'b0;
    end else begin
      expand_q <= load_i;
      if (load_i) begin
        length_q <= bit_len_i;
        commit_q <= commit_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_q      <= '0;
      tail_two_q   <= 1'b0;
      tail_three_q <= 1'b0;
    end else if (wipe_i) begin
      chunk_q      <= '0;
      tail_two_q   <= 1'b0;
      tail_three_q <= 1'b0;
    end else if (expand_q) begin
      chunk_q      <= chunk_d;
      tail_two_q   <= (len_residue != 2'd1);
      tail_three_q <= (len_residue == 2'd0);
    end
  end

  // --------------------------------------------------------------------------
  // Chunk digits
  // --------------------------------------------------------------------------
  // A chunk keeps bits 1 and 2 when the next chunk is present, and the last
  // chunk by its bit count. Digit e + 4 is 5 + s0 + 2 s1 or 3 - s0 - 2 s1.
  // A missing chunk of a present segment holds 4, so that every present
  // segment has all its fields and the segment scalar is P less a constant.
  /* verilator lint_off UNUSEDSIGNAL */  // lane 7 and the top of lane 6 hold no message bit
  logic        [LanesW-1:0] lane_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  chunk_mask_t              chunk_next;
  digit_t      [Chunks-1:0] digits;

  assign lane_bits  = lanes_i;
  assign chunk_next = chunk_q >> 1;

  for (genvar g = 0; g < Chunks; g++) begin : g_chunk
    localparam int unsigned First = (g / SegChunks) * SegChunks;

    logic   [ChunkW-1:0] chunk;
    logic                keep_one;
    logic                keep_two;
    digit_t              value;
    digit_t              filler;

    assign chunk     = lane_bits[MsgBase+g*ChunkW+:ChunkW];
    assign keep_one  = chunk_next[g] | tail_two_q;
    assign keep_two  = chunk_next[g] | tail_three_q;
    assign value     = digit_t'({chunk[1] & keep_one, chunk[0]});
    assign filler    = digit_t'({chunk_q[First], 2'b00});
    assign digits[g] = !chunk_q[g] ? filler : (chunk[2] & keep_two) ? 4'd3 - value : 4'd5 + value;
  end

  // --------------------------------------------------------------------------
  // Segment lanes
  // --------------------------------------------------------------------------
  logic [MAX_BASES-1:0] seg_present;
  logic [MAX_BASES-1:0] r_lane;
  fe_t  [MAX_BASES-1:0] pmag;

  for (genvar b = 0; b < MAX_BASES; b++) begin : g_segment
    assign seg_present[b] = chunk_q[b*SegChunks];
    assign pmag[b]        = fe_t'(digits[b*SegChunks+:SegChunks]);
  end

  // r goes to the lane after the last segment
  always_comb begin
    r_lane[0] = 1'b0;
    for (int unsigned b = 1; b < MAX_BASES; b++) begin
      r_lane[b] = commit_q & seg_present[b-1] & ~seg_present[b];
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < MAX_BASES; b++) begin
      lanes_o[b] = pmag[b] | (lanes_i[0] & {FE_W{r_lane[b]}});
    end
  end

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  logic     job_q;
  ped_len_t len_q;
  int       segments;
  int       chunks;
  int       last_bits;
  int       load_bases;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= 1'b0;
      len_q <= '0;
    end else if (wipe_i) begin
      job_q <= 1'b0;
      len_q <= '0;
    end else if (expand_q) begin
      job_q <= 1'b1;
      len_q <= length_q;
    end
  end

  function automatic logic fields_ok(input fe_t lane, input logic [SegChunks-1:0] present);
    logic ok;
    ok = (lane[FE_W-1:PED_MAG_W] == '0);
    for (int unsigned j = 0; j < SegChunks; j++) begin
      ok &= (lane[j*DigitW+:DigitW] <= 4'd8);
      ok &= ((lane[j*DigitW+:DigitW] == 4'd4) != present[j]);
    end
    return ok;
  endfunction

  assign segments  = $countones(seg_present);
  assign chunks    = $countones(chunk_q);
  assign last_bits = int'(len_q) - ChunkW * (chunks - 1);
  assign load_bases = int'(ped_segments(bit_len_i)) + int'(commit_i);

  a_load_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i |-> (bit_len_i != '0) && (32'(bit_len_i) <= PED_BITS_MAX) &&
               (int'(num_bases_i) == load_bases));

  a_load_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i |-> !wipe_i && !decode_i && !expand_q);

  a_decode_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decode_i |-> job_q && !wipe_i);

  a_wipe_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wipe_i |=> (chunk_q == '0) && !tail_two_q && !tail_three_q && !commit_q);

  a_idle_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !job_q |-> (lanes_o == '0));

  // No output shows the last chunk's bit counts while the mask is zero, so
  // they are checked here
  a_idle_registers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !job_q && !expand_q |-> (chunk_q == '0) && !tail_two_q && !tail_three_q && !commit_q &&
                            (length_q == '0));

  // The masks follow from the decoded length alone
  a_mask_thermometer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (chunk_q & (chunk_q + 1'b1)) == '0);

  a_mask_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_q |-> (chunks > 0) && (last_bits >= 1) && (last_bits <= ChunkW) &&
              (tail_two_q == (last_bits >= 2)) && (tail_three_q == (last_bits == 3)));

  for (genvar b = 0; b < MAX_BASES; b++) begin : g_lane_asserts
    a_lane_unused :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (b >= segments + int'(commit_q)) |-> (lanes_o[b] == '0));

    a_lane_r :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_q && commit_q && (b == segments) |-> (lanes_o[b] == lanes_i[0]));

    // A field of a present segment holds 4 exactly where its chunk is missing
    a_fields_present :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (b < segments) |-> fields_ok(
        lanes_o[b], chunk_q[b*SegChunks+:SegChunks]
    ));
  end
`endif

endmodule
