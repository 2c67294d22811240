// ============================================================================
// bdl_ring_fetch.sv : descriptor and operand reads of one ring
// ============================================================================

module bdl_ring_fetch
  import bdl_pkg::*;
#(
    parameter bdl_cfg_t    Cfg    = bdl_pkg::BDL_CFG_DEFAULT,
    parameter int unsigned CountW = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Ring control
    input  logic      [63:0] ring_base_i,
    input  logic      [15:0] entry_i,
    input  logic             start_i,
    input  logic             load_i,
    input  logic             desc_req_i,
    input  logic             desc_data_i,
    input  logic             job_i,
    input  logic             state_illegal_i,
    input  logic             abort_i,
    input  logic             done_fire_i,
    input  logic             aborted_i,
    input  mode_e            job_mode_i,
    input  base_idx_t        job_bases_i,
    input  logic      [63:0] job_opnd_addr_i,
    input  logic      [15:0] job_msg_len_i,
    input  logic             job_dest_i,
    input  logic             job_commit_i,
    input  logic             job_key_r_i,
    output logic             job_result_o,

    // Descriptor
    output logic      beat_o,
    output logic      beat_err_o,
    output logic      desc_err_o,
    output bdl_desc_t desc_o,
    output logic      desc_bad_o,
    output logic      status_addr_bad_o,

    // Context operand interface
    input  logic           fetch_i,
    output bdl_opnd_beat_t opnd_o,
    output logic           opnd_done_o,
    output logic           opnd_err_o,

    // Hash unit message stream
    input  logic  [HASH_SPACE_W-1:0] hash_space_i,
    output logic                     hash_claim_o,
    output logic  [             3:0] hash_claim_len_o,
    output logic                     hash_beat_valid_o,
    output word_t                    hash_beat_o,

    // Manager read side
    output logic               rd_req_valid_o,
    output logic  [      63:0] rd_req_addr_o,
    output logic  [       7:0] rd_req_len_o,
    input  logic               rd_req_ready_i,
    output logic               rd_drop_o,
    input  logic               rd_valid_i,
    input  word_t              rd_data_i,
    input  logic  [       1:0] rd_resp_i,
    input  logic  [CountW-1:0] rd_count_i
);

  // --------------------------------------------------------------------------
  // Types and constants
  // --------------------------------------------------------------------------
  localparam logic [7:0] DescLen = 8'(DESC_BEATS - 1);
  localparam int unsigned LineBeats = 8;
  localparam int unsigned PageW = 12;
  localparam int unsigned DescShift = 6;
  localparam int unsigned EntryW = 16;
  localparam int unsigned DescSplit = DescShift + EntryW;

  // Wide increments are built from 16-bit blocks, each of which takes its
  // carry from the blocks below being all ones, so no carry ripples through.
  function automatic logic [63:0] increment(input logic [63:0] value);
    logic [63:0] sum;
    logic        carry;
    carry = 1'b1;
    for (int unsigned block = 0; block < 4; block++) begin
      sum[block*16+:16] = value[block*16+:16] + 16'(carry);
      carry             = carry && (&value[block*16+:16]);
    end
    return sum;
  endfunction

  // A HASH into a key slot writes no result
  function automatic logic writes_result(input mode_e mode, input logic dest);
    return (mode == MODE_COMMIT2) || (mode == MODE_COMMITN) || (mode == MODE_VARMUL) ||
        (mode == MODE_REDUCE) || (mode == MODE_BATCH) || (mode == MODE_PEDHASH) ||
        ((mode == MODE_HASH) && !dest);
  endfunction

  // Operand beats count to the longest HASH message
  typedef logic [HASH_BEATS_W:0] fetch_count_t;

  // ==========================================================================
  // Registers
  // ==========================================================================
  logic         [          63:0] desc_addr_q;
  desc_raw_t                     desc_raw_q;
  logic         [           2:0] desc_beat_q;
  logic                          desc_err_q;
  logic                          dropping_q;

  logic                          opnd_active_q;
  logic         [          63:0] opnd_addr_q;
  fetch_count_t                  opnd_req_left_q;
  fetch_count_t                  opnd_rx_left_q;
  logic         [BEAT_IDX_W-1:0] opnd_idx_q;
  logic                          opnd_err_q;
  logic                          opnd_done_q;
  logic                          opnd_done_err_q;
  logic                          claim_q;
  logic         [           3:0] claim_len_q;

  // ==========================================================================
  // Read beats
  // ==========================================================================
  logic                          rd_beat;
  logic                          rd_err;

  assign rd_beat = rd_valid_i && !dropping_q;
  assign rd_err  = (rd_resp_i == AXI_RESP_SLVERR) || (rd_resp_i == AXI_RESP_DECERR);

  // ==========================================================================
  // Descriptor decode
  // ==========================================================================
  logic      [  7:0][7:0] dword0;
  logic      [  7:0][7:0] slot_bytes;
  logic      [  7:0][7:0] key_bytes;
  logic      [ 63:0]      opnd_addr_raw;
  logic      [ 63:0]      result_addr_raw;
  logic      [ 63:0]      status_addr_raw;
  logic      [127:0]      tail_raw;
  logic                   hash;
  logic                   hash_dest;
  logic                   ped;
  logic      [ 15:0]      ped_len;
  logic      [  3:0]      ped_segs;
  logic      [  3:0]      used_bases;
  logic      [  3:0]      scalar_count;
  logic                   desc_bad;
  logic                   bad_status_addr;
  bdl_desc_t              desc_dec;

  assign dword0          = desc_raw_q[0*WORD_W+:WORD_W];
  assign slot_bytes      = desc_raw_q[1*WORD_W+:WORD_W];
  assign key_bytes       = desc_raw_q[2*WORD_W+:WORD_W];
  assign opnd_addr_raw   = desc_raw_q[3*WORD_W+:WORD_W];
  assign result_addr_raw = desc_raw_q[4*WORD_W+:WORD_W];
  assign status_addr_raw = desc_raw_q[5*WORD_W+:WORD_W];
  assign tail_raw        = desc_raw_q[6*WORD_W+:2*WORD_W];
  assign hash            = (dword0[0] == 8'(MODE_HASH));
  assign hash_dest       = hash && key_bytes[2][7];
  assign ped             = (dword0[0] == 8'(MODE_PEDHASH));
  assign ped_len         = {key_bytes[5], key_bytes[4]};
  assign ped_segs        = ped_segments(ped_len_t'(ped_len));

  // No status word can be written to this address, so the ring halts instead
  assign bad_status_addr = (status_addr_raw[2:0] != 3'd0);

  always_comb begin
    // Bases and scalars of the mode
    unique case (dword0[0])
      8'(MODE_COMMIT2): begin
        used_bases   = 4'd2;
        scalar_count = 4'd2;
      end
      8'(MODE_COMMITN), 8'(MODE_PEDHASH): begin
        used_bases   = dword0[2][3:0];
        scalar_count = dword0[2][3:0];
      end
      8'(MODE_VARMUL): begin
        used_bases   = 4'd0;
        scalar_count = 4'd1;
      end
      default: begin
        used_bases   = 4'd0;
        scalar_count = 4'd0;
      end
    endcase

    // Checks
    desc_bad = 1'b0;
    if (dword0[0] > 8'(MODE_PEDHASH)) desc_bad = 1'b1;
    if (dword0[1] > 8'(CURVE_PALLAS)) desc_bad = 1'b1;
    if (!curve_mode_ok(mode_e'(dword0[0]), curve_e'(dword0[1][1:0]))) desc_bad = 1'b1;
    if ((dword0[0] == 8'(MODE_COMMIT2)) && (dword0[2] != 8'd2)) desc_bad = 1'b1;
    if (((dword0[0] == 8'(MODE_COMMITN)) || ped) &&
        ((dword0[2] == 8'd0) || (dword0[2] > 8'(MAX_BASES)))) begin
      desc_bad = 1'b1;
    end
    if ((dword0[0] == 8'(MODE_BATCH)) && ((dword0[2] == 8'd0) || (dword0[2] > 8'(BATCH_MAX)))) begin
      desc_bad = 1'b1;
    end
    if ((dword0[0] == 8'(MODE_BATCH)) && (key_bytes[0][7] || key_bytes[2][7])) desc_bad = 1'b1;
    for (int base = 0; base < MAX_BASES; base++) begin
      if ((base < int'(used_bases)) && (slot_bytes[base] >= 8'(Cfg.num_slots))) desc_bad = 1'b1;
    end
    if ((dword0[0] == 8'(MODE_BUILD)) && (dword0[3] >= 8'(Cfg.num_slots))) desc_bad = 1'b1;
    for (int sel = 0; sel < 2; sel++) begin
      if (key_bytes[2*sel][6:3] != 4'd0) desc_bad = 1'b1;
      if (!hash && key_bytes[2*sel][7] && (key_bytes[2*sel+1] >= 8'(scalar_count))) begin
        desc_bad = 1'b1;
      end
    end
    if (!hash && key_bytes[0][7] && key_bytes[2][7] && (key_bytes[1] == key_bytes[3])) begin
      desc_bad = 1'b1;
    end
    if (!ped && (key_bytes[7:6] != '0)) desc_bad = 1'b1;
    if (dword0[7:6] != '0) desc_bad = 1'b1;
    if (opnd_addr_raw[2:0] != 3'd0) desc_bad = 1'b1;
    if (writes_result(mode_e'(dword0[0]), hash_dest) && (result_addr_raw[4:0] != 5'd0)) begin
      desc_bad = 1'b1;
    end

    // HASH: select 0 the prefix, select 1 the destination, byte 17 the
    // prefix length. A prefix needs a destination, so no key leaves the block.
    if (hash) begin
      if ((dword0[2] != 8'd0) || (dword0[3] != 8'd0) || (slot_bytes != '0)) desc_bad = 1'b1;
      if ((key_bytes[1] > 8'd1) || (!key_bytes[0][7] && (key_bytes[1] != 8'd0))) desc_bad = 1'b1;
      if (key_bytes[3] != 8'd0) desc_bad = 1'b1;
      if (key_bytes[0][7] && !key_bytes[2][7]) desc_bad = 1'b1;
    end else begin
      if (!ped && (key_bytes[5:4] != '0)) desc_bad = 1'b1;
      if (tail_raw != '0) desc_bad = 1'b1;
    end

    // PEDHASH: N bits in S = ceil(N / 189) segments over bases 0 to S - 1,
    // and r in base S for a commitment, where key select 0 can replace it
    if (ped) begin
      if ((ped_len == 16'd0) || (ped_len > 16'(PED_BITS_MAX))) desc_bad = 1'b1;
      if ((key_bytes[6] > 8'd1) || (key_bytes[7] > 8'd1)) desc_bad = 1'b1;
      if (dword0[2] != 8'(ped_segs) + 8'(key_bytes[6][0])) desc_bad = 1'b1;
      if (dword0[3] != 8'd0) desc_bad = 1'b1;
      if (key_bytes[0][7] && !key_bytes[6][0]) desc_bad = 1'b1;
      if (key_bytes[3:1] != '0) desc_bad = 1'b1;
    end

    // Decoded fields, unused ones zero
    desc_dec = '0;
    desc_dec.mode = mode_e'(dword0[0]);
    desc_dec.curve = curve_e'(dword0[1][1:0]);
    desc_dec.num_bases = ((dword0[0] == 8'(MODE_COMMITN)) || (dword0[0] == 8'(MODE_BATCH)) || ped) ?
        dword0[2][BASES_W-1:0] : (dword0[0] == 8'(MODE_COMMIT2)) ? BASES_W'(2) : BASES_W'(1);
    desc_dec.build_slot = (dword0[0] == 8'(MODE_BUILD)) ? dword0[3][2:0] : 3'd0;
    desc_dec.tag = {dword0[5], dword0[4]};
    for (int base = 0; base < MAX_BASES; base++) begin
      desc_dec.slots[base] = (base < int'(used_bases)) ? slot_bytes[base][2:0] : 3'd0;
    end
    for (int sel = 0; sel < 2; sel++) begin
      desc_dec.key_sel[sel].en     = key_bytes[2*sel][7];
      desc_dec.key_sel[sel].slot   = key_bytes[2*sel][7] ? key_bytes[2*sel][2:0] : 3'd0;
      desc_dec.key_sel[sel].scalar = key_bytes[2*sel][7] ? key_bytes[2*sel+1][2:0] : 3'd0;
    end
    desc_dec.opnd_addr   = opnd_addr_raw;
    desc_dec.result_addr = writes_result(mode_e'(dword0[0]), hash_dest) ? result_addr_raw : 64'd0;
    desc_dec.status_addr = status_addr_raw;
    desc_dec.msg_len     = (hash || ped) ? {key_bytes[5], key_bytes[4]} : 16'd0;
    desc_dec.person      = hash ? tail_raw : 128'd0;
    desc_dec.ped_commit  = ped && key_bytes[6][0];
    desc_dec.ped_u       = ped && key_bytes[7][0];
  end

  // ==========================================================================
  // Descriptor address
  // ==========================================================================
  // The entry only reaches bit 21, so the base above takes a carry alone,
  // from an increment that does not wait for the entry.
  logic [    EntryW:0] desc_low;
  logic [63:DescSplit] desc_high_inc;
  logic [        63:0] desc_addr_next;

  assign desc_low = {1'b0, ring_base_i[DescSplit-1:DescShift]} + {1'b0, entry_i};
  assign desc_high_inc = (64 - DescSplit)'(increment(64'(ring_base_i[63:DescSplit])));
  assign desc_addr_next = {
    desc_low[EntryW] ? desc_high_inc : ring_base_i[63:DescSplit],
    desc_low[EntryW-1:0],
    ring_base_i[DescShift-1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_addr_q <= '0;
      desc_beat_q <= '0;
      desc_err_q  <= 1'b0;
    end else if (start_i) begin
      desc_addr_q <= desc_addr_next;
      desc_beat_q <= '0;
      desc_err_q  <= 1'b0;
    end else if (desc_data_i && !abort_i && rd_beat) begin
      desc_beat_q <= desc_beat_q + 1'b1;
      desc_err_q  <= desc_err_q || rd_err;
    end
  end

  // ==========================================================================
  // Descriptor beats
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_raw_q <= '0;
    end else if (desc_data_i && rd_beat) begin
      desc_raw_q[desc_beat_q*WORD_W+:WORD_W] <= rd_data_i;
    end
  end

  // ==========================================================================
  // Operand requests
  // ==========================================================================
  logic [3:0] opnd_line_left;
  logic [3:0] opnd_chunk;
  logic [PageW-3:0] opnd_beat_next;
  logic [63:PageW] next_page_q;
  logic opnd_start;
  logic hash_job;
  logic hash_room;
  logic ped_job;
  logic ped_skip_r;
  logic [BEAT_IDX_W-1:0] first_beat;
  logic [PageW-3:0] opnd_first;
  logic page_fix_q;
  logic page_step;
  fetch_count_t fetch_beats;

  // Bursts stop at 64-byte lines, so none crosses 4 KiB
  assign opnd_line_left = 4'(LineBeats) - {1'b0, opnd_addr_q[5:3]};
  assign opnd_chunk     = (opnd_req_left_q < fetch_count_t'(opnd_line_left)) ?
      opnd_req_left_q[3:0] : opnd_line_left;

  // The counts and the address are loaded when the context takes the job,
  // so the first read leaves in the cycle that the context starts the fetch
  assign opnd_start = job_i && fetch_i && !opnd_active_q && !aborted_i && !abort_i;

  // A message read asks only for buffer space that the hash unit has free.
  // Its claim reaches the unit a cycle after the grant, and the unit shows
  // it in its space a cycle later, so the claim in flight is taken off here.
  assign hash_job = (job_mode_i == MODE_HASH);
  assign hash_room      = ({1'b0, hash_space_i} >= (HASH_SPACE_W + 1)'(claim_q ? claim_len_q : 4'd0)
                                                 + (HASH_SPACE_W + 1)'(opnd_chunk));

  // A PEDHASH reads r (beats 0 to 3) only for a commitment whose r is not
  // taken from key select 0, and its message from beat 4 on. The beats keep
  // their indices in the operand area.
  assign ped_job = (job_mode_i == MODE_PEDHASH);
  assign ped_skip_r = ped_job && (!job_commit_i || job_key_r_i);
  assign first_beat = ped_skip_r ? BEAT_IDX_W'(PED_MSG_BEAT) : '0;

  always_comb begin
    if (hash_job) begin
      fetch_beats = fetch_count_t'(hash_msg_beats(job_msg_len_i));
    end else if (ped_job) begin
      fetch_beats = fetch_count_t'(ped_msg_beats(ped_len_t'(job_msg_len_i))) +
          (ped_skip_r ? '0 : fetch_count_t'(PED_MSG_BEAT));
    end else begin
      fetch_beats = fetch_count_t'(opnd_beats(job_mode_i, job_bases_i));
    end
  end

  // A fetch that starts past the operand address can start in the next
  // page. The page then steps in the cycle after the load, which is never
  // a fetch cycle.
  assign opnd_first = {1'b0, job_opnd_addr_i[PageW-1:3]} + (PageW - 2)'(first_beat);

  // The beat address within the 4 KiB page steps by the chunk, and its carry
  // takes the next page number, kept ready in a register.
  assign opnd_beat_next = {1'b0, opnd_addr_q[PageW-1:3]} + (PageW - 2)'(opnd_chunk);
  assign page_step = page_fix_q || (rd_req_ready_i && job_i && opnd_beat_next[PageW-3]);

  always_comb begin
    rd_req_valid_o = 1'b0;
    rd_req_addr_o  = '0;
    rd_req_len_o   = '0;
    if (desc_req_i) begin
      rd_req_valid_o = 1'b1;
      rd_req_addr_o  = desc_addr_q;
      rd_req_len_o   = DescLen;
    end else if (job_i && (opnd_active_q || opnd_start) && (opnd_req_left_q != '0) &&
                 (!hash_job || hash_room)) begin
      rd_req_valid_o = 1'b1;
      rd_req_addr_o  = opnd_addr_q;
      rd_req_len_o   = 8'(opnd_chunk) - 8'd1;
    end
  end

  // ==========================================================================
  // Operand fetch
  // ==========================================================================
  logic opnd_beat;
  logic opnd_stop;

  assign opnd_beat = job_i && opnd_active_q && rd_beat;

  // An abort or an early end leaves the remaining beats to be dropped
  assign opnd_stop = opnd_active_q && ((abort_i && job_i) || done_fire_i || state_illegal_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opnd_active_q   <= 1'b0;
      opnd_addr_q     <= '0;
      next_page_q     <= (64 - PageW)'(1);
      page_fix_q      <= 1'b0;
      opnd_req_left_q <= '0;
      opnd_rx_left_q  <= '0;
      opnd_idx_q      <= '0;
      opnd_err_q      <= 1'b0;
      opnd_done_q     <= 1'b0;
      opnd_done_err_q <= 1'b0;
      claim_q         <= 1'b0;
      claim_len_q     <= '0;
    end else begin
      opnd_done_q     <= 1'b0;
      opnd_done_err_q <= 1'b0;
      page_fix_q      <= 1'b0;
      claim_q         <= rd_req_ready_i && job_i && hash_job && !opnd_stop;
      claim_len_q     <= (rd_req_ready_i && job_i && hash_job && !opnd_stop) ? opnd_chunk : 4'd0;
      if (opnd_stop) begin
        opnd_active_q   <= 1'b0;
        opnd_req_left_q <= '0;
        opnd_rx_left_q  <= '0;
        opnd_idx_q      <= '0;
        opnd_err_q      <= 1'b0;
      end else if (load_i) begin
        opnd_addr_q     <= {job_opnd_addr_i[63:PageW], opnd_first[PageW-4:0], job_opnd_addr_i[2:0]};
        next_page_q     <= (64 - PageW)'(increment(64'(job_opnd_addr_i[63:PageW])));
        page_fix_q      <= opnd_first[PageW-3];
        opnd_req_left_q <= fetch_beats;
        opnd_rx_left_q  <= fetch_beats;
        opnd_idx_q      <= first_beat;
        opnd_err_q      <= 1'b0;
      end else begin
        // An empty HASH message reads nothing and is in at once
        if (opnd_start) begin
          opnd_active_q <= (opnd_rx_left_q != '0);
          opnd_done_q   <= (opnd_rx_left_q == '0);
        end
        if (page_step) begin
          opnd_addr_q[63:PageW] <= next_page_q;
          next_page_q           <= (64 - PageW)'(increment(64'(next_page_q)));
        end
        if (rd_req_ready_i && job_i) begin
          opnd_req_left_q <= opnd_req_left_q - fetch_count_t'(opnd_chunk);

          opnd_addr_q[PageW-1:3] <= opnd_beat_next[PageW-4:0];
        end
        if (opnd_beat) begin
          opnd_idx_q     <= opnd_idx_q + 1'b1;
          opnd_rx_left_q <= opnd_rx_left_q - 1'b1;
          opnd_err_q     <= opnd_err_q || rd_err;
          if (opnd_rx_left_q == fetch_count_t'(1)) begin
            opnd_active_q   <= 1'b0;
            opnd_idx_q      <= '0;
            opnd_err_q      <= 1'b0;
            opnd_done_q     <= 1'b1;
            opnd_done_err_q <= opnd_err_q || rd_err;
          end
        end
      end
    end
  end

  // Message beats go to the hash unit in order, the others to the context
  always_comb begin
    opnd_o = '0;
    if (opnd_beat && !hash_job) begin
      opnd_o.valid = 1'b1;
      opnd_o.idx   = opnd_idx_q;
      opnd_o.data  = rd_data_i;
    end
  end

  assign hash_beat_valid_o = opnd_beat && hash_job;
  assign hash_beat_o       = (opnd_beat && hash_job) ? rd_data_i : '0;
  assign hash_claim_o      = claim_q;
  assign hash_claim_len_o  = claim_len_q;

  assign opnd_done_o       = opnd_done_q;
  assign opnd_err_o        = opnd_done_err_q;

  // Read data still owed to an abandoned fetch is dropped until it drains
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropping_q <= 1'b0;
    end else if (opnd_stop || state_illegal_i || (abort_i && (desc_req_i || desc_data_i))) begin
      dropping_q <= 1'b1;
    end else if (rd_count_i == '0) begin
      dropping_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign job_result_o      = writes_result(job_mode_i, job_dest_i);
  assign beat_o            = rd_beat;
  assign beat_err_o        = rd_err;
  assign desc_err_o        = desc_err_q;
  assign desc_o            = desc_dec;
  assign desc_bad_o        = desc_bad;
  assign status_addr_bad_o = bad_status_addr;
  assign rd_drop_o         = dropping_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // The assertions sample the reset that the flops use asynchronously.
  /* verilator lint_off SYNCASYNCNET */
  a_next_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      next_page_q == opnd_addr_q[63:PageW] + 1'b1);

  // Operand bursts stay inside one 64-byte line, so a record takes at most
  // eight beats and no burst crosses 4 KiB
  a_opnd_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o && !desc_req_i
      |-> (rd_req_len_o < 8'(LineBeats)) &&
          ({1'b0, rd_req_addr_o[5:3]} + rd_req_len_o[3:0] < 4'(LineBeats)));

  a_opnd_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      opnd_o.valid |-> (beat_count_t'(opnd_o.idx) < opnd_beats(
      job_mode_i, job_bases_i
  )));

  a_opnd_left :
  assert property (@(posedge clk_i) disable iff (!rst_ni) opnd_req_left_q <= opnd_rx_left_q);

  // A fetch starts from the counts loaded with its job
  a_opnd_start_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      opnd_start |-> (opnd_req_left_q == fetch_beats) && (opnd_rx_left_q == fetch_beats) &&
      (opnd_idx_q == first_beat));

  a_page_fix_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) page_fix_q |-> !opnd_active_q && !opnd_start);

  // PEDHASH beats lie in r and the message, r only when it is read
  a_ped_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      opnd_o.valid && ped_job |-> (opnd_o.idx >= first_beat) &&
      (beat_count_t'(opnd_o.idx) < beat_count_t'(PED_MSG_BEAT) + ped_msg_beats(
      ped_len_t'(job_msg_len_i)
  )));

  // Message reads fit the space that the hash unit has not yet given out
  a_hash_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o && !desc_req_i && hash_job
      |-> {1'b0, hash_space_i} >= (HASH_SPACE_W + 1)'(claim_len_q) + (HASH_SPACE_W + 1)'(rd_req_len_o) + 1);

  a_hash_claim_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hash_claim_o |-> (hash_claim_len_o != '0) && (hash_claim_len_o <= 4'(LineBeats)));

  a_hash_no_opnd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hash_job |-> !opnd_o.valid);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
