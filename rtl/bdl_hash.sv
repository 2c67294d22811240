// ============================================================================
// bdl_hash.sv : BLAKE2b-512 core and its message buffer
// ============================================================================

module bdl_hash
  import bdl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // the digest is the same on every build
    parameter bdl_cfg_t Cfg = bdl_pkg::BDL_CFG_DEFAULT
    /* verilator lint_on UNUSEDPARAM */
) (
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
    input  logic                             clk_i,
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Job
    input  logic                             start_i,
    input  bdl_hash_job_t                    job_i,
    input  logic                             clear_i,
    // Message beats
    input  logic                             beat_valid_i,
    input  word_t                            beat_i,
    output logic          [HASH_SPACE_W-1:0] space_o,
    input  logic                             claim_i,
    input  logic          [             3:0] claim_len_i,
    // Results
    output logic                             work_o,
    output logic                             done_o,
    output key_t                             digest_o,
    output logic                             fault_o
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned Lanes = 4;
  localparam int unsigned Rows = 4;
  localparam int unsigned ChainWords = 8;
  localparam int unsigned BlockWords = HASH_BLOCK_BEATS;
  localparam int unsigned WordIdxW = $clog2(BlockWords);
  localparam int unsigned BlockIdxW = 2;
  localparam int unsigned RoundCycles = 4 * HASH_ROUNDS;
  localparam int unsigned CycleW = $clog2(RoundCycles);
  localparam int unsigned SigmaRounds = 10;
  localparam int unsigned BeatsW = HASH_BEATS_W + 1;
  localparam int unsigned BytesW = HASH_LEN_W + 1;
  localparam int unsigned TailW = 3;
  localparam int unsigned FinalW = WordIdxW + 1;
  localparam int unsigned PrefixWords = KEY_W / WORD_W;
  localparam int unsigned BlockBytes = 8 * BlockWords;
  localparam int unsigned ByteLanes = WORD_W / 8;

  typedef logic [CycleW-1:0] cycle_t;
  typedef logic [WordIdxW-1:0] word_idx_t;
  typedef logic [BlockIdxW-1:0] block_idx_t;
  typedef logic [BeatsW-1:0] beats_t;
  typedef logic [BytesW-1:0] bytes_t;
  typedef logic [HASH_SPACE_W-1:0] space_t;
  typedef logic [FinalW-1:0] final_t;
  typedef word_idx_t [Lanes-1:0] lane_words_t;
  typedef lane_words_t [2**CycleW-1:0] word_table_t;
  typedef word_t [Lanes-1:0] row_t;

  // Elaboration checks
  if (HASH_BLOCK_CYCLES != RoundCycles + 2) begin : g_bad_block_cycles
    $error("HASH_BLOCK_CYCLES is not the set-up, the rounds and the feed-forward");
  end
  if (HASH_BUF_BLOCKS != 3 || HASH_BUF_BEATS >= 2 ** HASH_SPACE_W) begin : g_bad_buffer
    $error("the buffer ring is written for three blocks counted in HASH_SPACE_W bits");
  end

  // --------------------------------------------------------------------------
  // BLAKE2b constants
  // --------------------------------------------------------------------------
  localparam word_t Iv[ChainWords] = '{
      64'h6a09e667f3bcc908,
      64'hbb67ae8584caa73b,
      64'h3c6ef372fe94f82b,
      64'ha54ff53a5f1d36f1,
      64'h510e527fade682d1,
      64'h9b05688c2b3e6c1f,
      64'h1f83d9abfb41bd6b,
      64'h5be0cd19137e2179
  };

  // Parameter word 0: digest length 64, no key, fanout 1, depth 1
  localparam word_t ParamWord0 = 64'h0000_0000_0101_0040;

  localparam int unsigned Sigma[SigmaRounds][BlockWords] = '{
      '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15},
      '{14, 10, 4, 8, 9, 15, 13, 6, 1, 12, 0, 2, 11, 7, 5, 3},
      '{11, 8, 12, 0, 5, 2, 15, 13, 10, 14, 3, 6, 7, 1, 9, 4},
      '{7, 9, 3, 1, 13, 12, 11, 14, 2, 6, 5, 10, 4, 0, 15, 8},
      '{9, 0, 5, 7, 2, 4, 10, 15, 14, 1, 11, 12, 6, 8, 3, 13},
      '{2, 12, 6, 10, 0, 11, 8, 3, 4, 13, 7, 5, 15, 14, 1, 9},
      '{12, 5, 1, 15, 14, 13, 4, 10, 0, 7, 6, 3, 9, 2, 8, 11},
      '{13, 11, 7, 14, 12, 1, 3, 9, 5, 0, 15, 4, 8, 6, 2, 10},
      '{6, 15, 14, 9, 11, 3, 0, 8, 12, 2, 13, 7, 1, 4, 10, 5},
      '{10, 2, 8, 4, 7, 6, 1, 5, 15, 11, 9, 14, 3, 12, 13, 0}
  };

  // Message word of each lane in each round cycle. Cycles 0 and 1 of a round
  // are the two halves of G on the columns, 2 and 3 on the diagonals, and a
  // half takes word 2i or 2i + 1 of sigma for its G function i. Entries past
  // the last cycle are zero.
  function automatic word_table_t word_table();
    word_table_t table_words;
    int unsigned g_index;
    table_words = '0;
    for (int unsigned c = 0; c < RoundCycles; c++) begin
      for (int unsigned j = 0; j < Lanes; j++) begin
        g_index = (c % 4 >= 2) ? j + Lanes : j;
        table_words[c][j] = WordIdxW'(Sigma[(c/4)%SigmaRounds][2*g_index+(c%2)]);
      end
    end
    return table_words;
  endfunction

  localparam word_table_t WordTable = word_table();

  // --------------------------------------------------------------------------
  // Control state
  // --------------------------------------------------------------------------
  localparam int unsigned StateW = 4;

  // Even-weight codes, so any single flipped bit lands on an illegal state
  typedef enum logic [StateW-1:0] {
    HASH_IDLE  = 4'b0000,
    HASH_WAIT  = 4'b0011,
    HASH_SETUP = 4'b0101,
    HASH_ROUND = 4'b0110,
    HASH_FEED  = 4'b1001,
    HASH_DONE  = 4'b1010,
    HASH_HALT  = 4'b1100
  } hash_state_e;

  // The state flop is a plain vector so that any code, legal or not, can be
  // held and then detected by the decode below.
  logic        [      StateW-1:0] state_q;
  hash_state_e                    state_d;
  hash_state_e                    state_next;
  logic                           work_q;
  logic                           done_q;
  logic                           fault_q;
  cycle_t                         cycle_q;
  logic        [HASH_BEATS_W-1:0] blocks_left_q;
  beats_t                         beats_left_q;
  logic        [       TailW-1:0] tail_q;
  final_t                         final_beats_q;
  bytes_t                         total_q;
  bytes_t                         t_q;
  space_t                         stored_q;
  space_t                         space_q;
  block_idx_t                     rd_block_q;
  block_idx_t                     wr_block_q;
  word_idx_t                      wr_word_q;

  logic                           state_illegal;
  logic                           count_illegal;
  logic                           fault;
  logic                           wipe;
  logic                           start;
  logic                           active;
  logic                           final_block;
  logic                           last_cycle;
  logic                           block_ready;
  logic                           next_ready;
  logic                           setup;
  logic                           round;
  logic                           feed;
  logic                           beat_take;
  logic                           all_in;
  space_t                         stored_next;

  assign final_block = (blocks_left_q == HASH_BEATS_W'(1));
  assign last_cycle  = (cycle_q == CycleW'(RoundCycles - 1));

  // A beat taken in this cycle is in the buffer by the set-up cycle, so it
  // counts toward the block that it completes
  assign stored_next = stored_q + space_t'(beat_take);
  assign block_ready = (stored_next >= space_t'(BlockWords)) || all_in;
  assign next_ready  = (stored_next >= space_t'(2 * BlockWords)) || all_in;

  // Plain case so that synthesis keeps the default branch for illegal codes
  always_comb begin
    state_d       = HASH_HALT;
    state_illegal = 1'b0;
    case (state_q)
      HASH_IDLE:  state_d = start_i ? HASH_WAIT : HASH_IDLE;
      HASH_WAIT:  state_d = block_ready ? HASH_SETUP : HASH_WAIT;
      HASH_SETUP: state_d = HASH_ROUND;
      HASH_ROUND: state_d = last_cycle ? HASH_FEED : HASH_ROUND;
      HASH_FEED: begin
        if (final_block) begin
          state_d = HASH_DONE;
        end else if (next_ready) begin
          state_d = HASH_SETUP;
        end else begin
          state_d = HASH_WAIT;
        end
      end
      HASH_DONE:  state_d = HASH_DONE;
      HASH_HALT:  state_d = HASH_HALT;
      default: begin
        state_illegal = 1'b1;
      end
    endcase
  end

  // Counters outside their ranges are illegal as well
  assign count_illegal = (cycle_q >= CycleW'(RoundCycles)) ||
      (rd_block_q >= BlockIdxW'(HASH_BUF_BLOCKS)) || (wr_block_q >= BlockIdxW'(HASH_BUF_BLOCKS)) ||
      ({1'b0, stored_q} + {1'b0, space_q} > (HASH_SPACE_W + 1)'(HASH_BUF_BEATS));

  assign fault = state_illegal || count_illegal;
  assign wipe = clear_i || fault;
  assign state_next = clear_i ? HASH_IDLE : (fault ? HASH_HALT : state_d);

  assign start = (state_q == HASH_IDLE) && start_i && !wipe;
  assign setup = (state_q == HASH_SETUP);
  assign round = (state_q == HASH_ROUND);
  assign feed = (state_q == HASH_FEED);
  assign active = (state_q == HASH_WAIT) || setup || round || feed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= HASH_IDLE;
      work_q  <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      state_q <= state_next;
      work_q  <= (state_next == HASH_SETUP) || (state_next == HASH_ROUND) ||
          (state_next == HASH_FEED);
      done_q <= (state_next == HASH_DONE);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= 1'b0;
    end else if (clear_i) begin
      fault_q <= 1'b0;
    end else if (fault) begin
      fault_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else if (wipe || setup) begin
      cycle_q <= '0;
    end else if (round && !last_cycle) begin
      cycle_q <= cycle_q + CycleW'(1);
    end else if (round) begin
      cycle_q <= '0;
    end
  end

  // --------------------------------------------------------------------------
  // Job counts
  // --------------------------------------------------------------------------
  logic   [    WordIdxW-1:0] prefix_words;
  bytes_t                    prefix_bytes;
  beats_t                    total_beats;
  logic   [HASH_BEATS_W-1:0] job_blocks;
  bytes_t                    job_bytes;
  final_t                    job_final_beats;

  always_comb begin
    unique case (job_i.prefix)
      PREFIX_32: prefix_words = WordIdxW'(PrefixWords / 2);
      PREFIX_64: prefix_words = WordIdxW'(PrefixWords);
      default:   prefix_words = '0;
    endcase
  end

  assign prefix_bytes = bytes_t'({prefix_words, 3'b000});
  assign total_beats = hash_msg_beats(job_i.msg_len) + beats_t'(prefix_words);
  assign job_blocks = hash_blocks(job_i.prefix, job_i.msg_len);
  assign job_bytes = bytes_t'(job_i.msg_len) + prefix_bytes;

  // Beats of the final block: 16 when the count is a whole number of blocks
  assign job_final_beats = (total_beats[WordIdxW-1:0] != '0) ?
      final_t'(total_beats[WordIdxW-1:0]) : ((total_beats == '0) ? '0 : final_t'(BlockWords));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocks_left_q <= '0;
      beats_left_q  <= '0;
      tail_q        <= '0;
      final_beats_q <= '0;
      total_q       <= '0;
      t_q           <= '0;
    end else if (wipe) begin
      blocks_left_q <= '0;
      beats_left_q  <= '0;
      tail_q        <= '0;
      final_beats_q <= '0;
      total_q       <= '0;
      t_q           <= '0;
    end else if (start) begin
      blocks_left_q <= job_blocks;
      beats_left_q  <= hash_msg_beats(job_i.msg_len);
      tail_q        <= job_i.msg_len[TailW-1:0];
      final_beats_q <= job_final_beats;
      total_q       <= job_bytes;
      t_q           <= (job_blocks == HASH_BEATS_W'(1)) ? job_bytes : bytes_t'(BlockBytes);
    end else begin
      if (beat_take) begin
        beats_left_q <= beats_left_q - beats_t'(1);
      end
      if (feed) begin
        blocks_left_q <= blocks_left_q - HASH_BEATS_W'(1);
        t_q <= (blocks_left_q == HASH_BEATS_W'(2)) ? total_q : t_q + bytes_t'(BlockBytes);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Buffer ring
  // --------------------------------------------------------------------------
  // Beats are written in message order, the prefix first, and a block is
  // freed by its feed-forward. The final feed-forward also wipes the ring.
  logic                                         last_beat;
  word_t                                        beat_data;
  space_t                                       claimed;
  space_t                                       freed;
  word_t  [HASH_BUF_BLOCKS-1:0][BlockWords-1:0] buffer_q;

  assign beat_take = beat_valid_i && active && (beats_left_q != '0) && !wipe;
  assign last_beat = (beats_left_q == beats_t'(1));
  assign all_in    = (beats_left_q == '0) || (beat_take && last_beat);
  assign claimed   = claim_i ? space_t'(claim_len_i) : '0;

  // Bytes of the last beat past the message end read as zero
  always_comb begin
    for (int unsigned k = 0; k < ByteLanes; k++) begin
      beat_data[8*k+:8] = (last_beat && (tail_q != '0) && (TailW'(k) >= tail_q)) ? 8'h00 :
          beat_i[8*k+:8];
    end
  end

  always_comb begin
    freed = '0;
    if (feed) begin
      freed = final_block ? stored_q : space_t'(BlockWords);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q   <= '0;
      space_q    <= space_t'(HASH_BUF_BEATS);
      wr_block_q <= '0;
      wr_word_q  <= '0;
      rd_block_q <= '0;
    end else if (wipe) begin
      stored_q   <= '0;
      space_q    <= space_t'(HASH_BUF_BEATS);
      wr_block_q <= '0;
      wr_word_q  <= '0;
      rd_block_q <= '0;
    end else if (start) begin
      stored_q  <= space_t'(prefix_words);
      space_q   <= space_t'(HASH_BUF_BEATS) - space_t'(prefix_words);
      wr_word_q <= prefix_words;
    end else begin
      stored_q <= stored_q + space_t'(beat_take) - freed;
      space_q  <= space_q - claimed + freed;
      if (beat_take) begin
        wr_word_q <= wr_word_q + WordIdxW'(1);
        if (wr_word_q == WordIdxW'(BlockWords - 1)) begin
          wr_block_q <= (wr_block_q == BlockIdxW'(HASH_BUF_BLOCKS - 1)) ? '0 :
              wr_block_q + BlockIdxW'(1);
        end
      end
      if (feed) begin
        rd_block_q <= (rd_block_q == BlockIdxW'(HASH_BUF_BLOCKS - 1)) ? '0 :
            rd_block_q + BlockIdxW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_q <= '0;
    end else if (wipe || (feed && final_block)) begin
      buffer_q <= '0;
    end else if (start) begin
      for (int unsigned i = 0; i < PrefixWords; i++) begin
        buffer_q[0][i] <= (WordIdxW'(i) < prefix_words) ? job_i.prefix_key[WORD_W*i+:WORD_W] : '0;
      end
    end else if (beat_take) begin
      buffer_q[wr_block_q][wr_word_q] <= beat_data;
    end
  end

  // --------------------------------------------------------------------------
  // Message words
  // --------------------------------------------------------------------------
  // The words of the next cycle are picked a cycle ahead into a register, so
  // that the buffer select stays off the adder path. Words of the final block
  // past its last beat are the zero padding.
  cycle_t fetch_cycle;
  row_t   msg_next;
  row_t   msg_q;

  assign fetch_cycle = setup ? '0 : cycle_q + CycleW'(1);

  always_comb begin
    word_idx_t index;
    for (int unsigned j = 0; j < Lanes; j++) begin
      index = WordTable[fetch_cycle][j];
      unique case (rd_block_q)
        2'd0:    msg_next[j] = buffer_q[0][index];
        2'd1:    msg_next[j] = buffer_q[1][index];
        2'd2:    msg_next[j] = buffer_q[2][index];
        default: msg_next[j] = '0;
      endcase
      if (final_block && (final_t'(index) >= final_beats_q)) begin
        msg_next[j] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_q <= '0;
    end else if (wipe || (round && last_cycle)) begin
      msg_q <= '0;
    end else if (setup || round) begin
      msg_q <= msg_next;
    end
  end

  // --------------------------------------------------------------------------
  // Half-G datapath
  // --------------------------------------------------------------------------
  // Lane j works on column j of the rows. After the column G the rows 1 to 3
  // are rotated by 1, 2 and 3 words, so that the diagonals stand in the
  // columns, and after the diagonal G they are rotated back.
  row_t [Rows-1:0] v_q;
  row_t            a_new;
  row_t            b_new;
  row_t            c_new;
  row_t            d_new;
  logic            second_half;
  logic            to_diagonal;
  logic            to_column;

  assign second_half = cycle_q[0];
  assign to_diagonal = (cycle_q[1:0] == 2'd1);
  assign to_column   = (cycle_q[1:0] == 2'd3);

  for (genvar j = 0; j < Lanes; j++) begin : g_lane
    word_t d_mix;
    word_t b_mix;

    assign a_new[j] = v_q[0][j] + v_q[1][j] + msg_q[j];
    assign d_mix    = v_q[3][j] ^ a_new[j];
    assign d_new[j] = second_half ? {d_mix[15:0], d_mix[63:16]} : {d_mix[31:0], d_mix[63:32]};
    assign c_new[j] = v_q[2][j] + d_new[j];
    assign b_mix    = v_q[1][j] ^ c_new[j];
    assign b_new[j] = second_half ? {b_mix[62:0], b_mix[63]} : {b_mix[23:0], b_mix[63:24]};
  end

  // --------------------------------------------------------------------------
  // Working vector and chaining value
  // --------------------------------------------------------------------------
  word_t [ChainWords-1:0] h_q;
  row_t  [      Rows-1:0] v_setup;
  row_t  [      Rows-1:0] v_round;
  word_t                  t_low;
  word_t [ChainWords-1:0] h_start;

  assign t_low = word_t'(t_q);

  // Parameter words 1 to 5 (lengths, offsets and salt) are zero
  always_comb begin
    for (int unsigned i = 0; i < ChainWords; i++) begin
      h_start[i] = Iv[i];
    end
    h_start[0] = Iv[0] ^ ParamWord0;
    h_start[6] = Iv[6] ^ job_i.person[WORD_W-1:0];
    h_start[7] = Iv[7] ^ job_i.person[2*WORD_W-1:WORD_W];
  end

  always_comb begin
    v_setup[0] = h_q[3:0];
    v_setup[1] = h_q[7:4];
    v_setup[2] = {Iv[3], Iv[2], Iv[1], Iv[0]};
    v_setup[3] = {Iv[7], final_block ? ~Iv[6] : Iv[6], Iv[5], Iv[4] ^ t_low};
  end

  always_comb begin
    for (int unsigned j = 0; j < Lanes; j++) begin
      v_round[0][j] = a_new[j];
      v_round[2][j] = second_half ? c_new[(j+2)%Lanes] : c_new[j];
      if (to_diagonal) begin
        v_round[1][j] = b_new[(j+1)%Lanes];
        v_round[3][j] = d_new[(j+3)%Lanes];
      end else if (to_column) begin
        v_round[1][j] = b_new[(j+3)%Lanes];
        v_round[3][j] = d_new[(j+1)%Lanes];
      end else begin
        v_round[1][j] = b_new[j];
        v_round[3][j] = d_new[j];
      end
    end
  end

  // v is zeroed by the feed-forward, which is its last use in a block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_q <= '0;
    end else if (wipe || feed) begin
      v_q <= '0;
    end else if (setup) begin
      v_q <= v_setup;
    end else if (round) begin
      v_q <= v_round;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_q <= '0;
    end else if (wipe) begin
      h_q <= '0;
    end else if (start) begin
      h_q <= h_start;
    end else if (feed) begin
      h_q <= h_q ^ {v_q[1], v_q[0]} ^ {v_q[3], v_q[2]};
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  // An idle, done or halted unit offers no space, so the ring reads no
  // further message for a job that has ended
  assign space_o  = active ? space_q : '0;
  assign work_o   = work_q;
  assign done_o   = done_q;
  assign fault_o  = fault_q;
  assign digest_o = done_q ? key_t'(h_q) : '0;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  space_t pending;

  assign pending = space_t'(HASH_BUF_BEATS) - stored_q - space_q;

  a_zeroized :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |=> (state_q == HASH_IDLE) && (h_q == '0) && (v_q == '0) && (msg_q == '0) &&
      (buffer_q == '0) && (t_q == '0) && (total_q == '0) && (tail_q == '0) &&
      (final_beats_q == '0) && (blocks_left_q == '0) && (beats_left_q == '0) &&
      (cycle_q == '0) && (stored_q == '0) && (space_q == space_t'(HASH_BUF_BEATS)) &&
      !work_o && !done_o && !fault_o && (digest_o == '0))
  else $error("hash unit holds data after clear");

  a_done_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o |-> (v_q == '0) && (msg_q == '0) && (buffer_q == '0) && !work_o)
  else $error("working state left beside the digest");

  a_done_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o && !clear_i |=> done_o && $stable(
      digest_o
  ))
  else $error("digest changed before clear");

  a_digest_gated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !done_o |-> digest_o == '0)
  else $error("digest shown before it is ready");

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == HASH_IDLE)
  else $error("hash started while busy");

  a_space_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      {1'b0, stored_q} + {1'b0, space_q} <= (HASH_SPACE_W + 1)'(HASH_BUF_BEATS))
  else $error("buffer holds more beats than it has");

  a_claim_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      claim_i |-> (claim_len_i != '0) && (claim_len_i <= 4'd8))
  else $error("claim length outside 1 to 8");

  // A claim reaches the unit a cycle after its read was granted, so it can
  // meet the clear of the cycle before, or a fault and the halt after it
  a_claim_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      claim_i |-> ((active || fault || (state_q == HASH_HALT)) &&
      (space_t'(claim_len_i) <= space_q)) || $past(
      clear_i
  ))
  else $error("read claimed past the free buffer space");

  a_space_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active |-> space_o == '0)
  else $error("space offered outside a job");

  a_beat_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_i && active |-> (pending != '0) && (beats_left_q != '0))
  else $error("message beat without a claim");

  a_work_decode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !state_illegal |-> work_o == (setup || round || feed))
  else $error("work flag does not follow the core");

  a_block_cycles :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i || fault)
      setup |=> round [* RoundCycles] ##1 feed)
  else $error("block does not take the set-up, 48 round cycles and the feed-forward");

  a_block_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |-> block_ready)
  else $error("block started before its beats arrived");

  a_illegal_faults :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fault && !clear_i |=> fault_o && (state_q == HASH_HALT) && (h_q == '0) && (v_q == '0) &&
      (buffer_q == '0))
  else $error("illegal state did not stop the unit");

  a_fault_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_o && !clear_i |=> fault_o)
  else $error("hash fault dropped without clear");
`endif

endmodule
