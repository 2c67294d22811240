// ============================================================================
// bdl_pseq.sv : microcode sequencer of one context
// ============================================================================

module bdl_pseq
  import bdl_pkg::*;
#(
    parameter int unsigned MulSrcCopies = 4,
    localparam int unsigned PcW = UCODE_AW,
    localparam int unsigned CountW = 8,
    localparam int unsigned NumCounters = 3
) (
    input  logic                                       clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
    input  logic                                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                       start_i,
    input  logic        [         PcW-1:0]             entry_i,
    input  base_idx_t                                  num_bases_i,
    input  logic                                       abort_i,
    input  logic                                       issue_i,
    output logic        [         PcW-1:0]             rom_addr_o,
    input  uop_t                                       rom_word_i,
    input  bdl_sb_req_t                                rom_sb_i,
    input  logic                                       rom_illegal_i,
    output uop_mul_t                                   mul_o,
    output src_t        [MulSrcCopies-1:0]             mul_a_copy_o,
    output src_t        [MulSrcCopies-1:0]             mul_b_copy_o,
    output uop_alu_t                                   alu_o,
    output bdl_sb_req_t                                sb_o,
    output logic        [ NumCounters-1:0][CountW-1:0] loop_cnt_o,
    output base_idx_t                                  base_o,
    output logic                                       busy_o,
    output logic                                       done_o,
    output logic                                       fault_o
);

  // --------------------------------------------------------------------------
  // Types and widths
  // --------------------------------------------------------------------------
  localparam int unsigned LoopDepth = 3;
  localparam int unsigned CallDepth = 4;
  localparam int unsigned LoopLevelW = $clog2(LoopDepth + 1);
  localparam int unsigned CallLevelW = $clog2(CallDepth + 1);
  localparam int unsigned CounterIdxW = $clog2(NumCounters);
  localparam int unsigned RepW = 5;
  localparam int unsigned DrainW = $clog2(L_MUL);
  localparam int unsigned FlagBase = BANK_DEPTH;
  localparam int unsigned DigitBase = BANK_DEPTH + NUM_FLAGS;

  typedef enum logic [1:0] {
    SEQ_IDLE  = 2'd0,
    SEQ_RUN   = 2'd1,
    SEQ_DRAIN = 2'd2
  } seq_state_e;

  typedef enum logic [1:0] {
    FETCH_NEXT   = 2'd0,
    FETCH_LOOP   = 2'd1,
    FETCH_TARGET = 2'd2,
    FETCH_RET    = 2'd3
  } fetch_e;

  typedef struct packed {
    logic                   batch;
    logic [CounterIdxW-1:0] counter;
    logic [PcW-1:0]         body;
  } loop_frame_t;

  typedef struct packed {
    logic [LoopLevelW-1:0] loops;
    logic [PcW-1:0]        ret;
  } call_frame_t;

  // --------------------------------------------------------------------------
  // Scoreboard mask of a word
  // --------------------------------------------------------------------------
  function automatic logic is_eb(input logic [6:2] group);
    return group == SRC_EB[6:2];
  endfunction

  function automatic logic [SB_RES-1:0] bank_bit(input src_t src);
    return (src[6:4] == SRC_BANK[6:4]) ? SB_RES'(1) << src[3:0] : '0;
  endfunction

  function automatic logic [SB_RES-1:0] flag_bit(input logic [2:0] flag);
    return SB_RES'(1) << (FlagBase + 32'(flag));
  endfunction

  function automatic logic [SB_RES-1:0] digit_bit(input logic [2:0] digit);
    return SB_RES'(1) << (DigitBase + 32'(digit));
  endfunction

  function automatic logic writes_bank(input alu_op_e op);
    logic result;
    unique case (op)
      A_ADD, A_SUB, A_CNEG, A_CSEL, A_MOV, A_CLR255, A_LUT: result = 1'b1;
      default: result = 1'b0;
    endcase
    return result;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the order bits do not enter the mask
  function automatic bdl_sb_req_t sb_of(input uop_mul_t mul, input uop_alu_t alu);
    /* verilator lint_on UNUSEDSIGNAL */
    bdl_sb_req_t sb;
    logic        use_a;
    logic        use_b;
    logic        sdig;

    use_a = alu_reads_a(alu.op);
    use_b = alu_reads_b(alu.op);
    sdig  = amode_e'(alu.imm[IMM_W-1:IMM_W-3]) == AM_SDIG;
    sb    = '0;

    // Multiply field
    if (mul.en) begin
      sb.rd      = bank_bit(mul.a) | bank_bit(mul.b);
      sb.eb_rd   = is_eb(mul.a[6:2]) || is_eb(mul.b[6:2]);
      sb.mul_en  = 1'b1;
      sb.mul_dst = 5'(mul.dst);
    end

    // ALU sources
    if (use_a) begin
      sb.rd |= bank_bit(alu.a);
      sb.eb_rd |= is_eb(alu.a[6:2]);
    end
    if (use_b) begin
      sb.rd |= bank_bit(alu.b);
      sb.eb_rd |= is_eb(alu.b[6:2]);
    end

    // Flags and digits read
    unique case (alu.op)
      A_CNEG, A_CSEL, S_RES, S_VERD: sb.rd |= flag_bit(alu.flag);
      A_FLOP:                        sb.rd |= flag_bit(alu.imm[2:0]) | flag_bit(alu.imm[5:3]);
      A_LUT:                         sb.rd |= digit_bit(alu.imm[2:0]);
      M_RD, M_WR:                    sb.rd |= sdig ? digit_bit(3'd0) : '0;
      S_TB:                          sb.rd |= (alu.imm[1:0] != 2'd0) ? flag_bit(alu.flag) : '0;
      default:                       ;
    endcase

    // ALU destinations
    if (writes_bank(alu.op)) begin
      sb.alu_wr = SB_RES'(1) << alu.dst;
    end
    unique case (alu.op)
      A_EQ, A_LTM, A_BIT, A_FLOP, A_FSET: sb.alu_wr |= flag_bit(alu.flag);
      A_ROOT16: sb.alu_wr |= flag_bit(alu.flag) | digit_bit(alu.imm[2:0]);
      S_DIG: sb.alu_wr |= flag_bit(alu.flag) | digit_bit(3'd0);
      S_TB: sb.alu_wr |= (alu.imm[1:0] == 2'd0) ? flag_bit(alu.flag) : '0;
      default: ;
    endcase

    sb.ram = (alu.op == M_RD) || (alu.op == M_WR);
    return sb;
  endfunction

  // Source of the fetch address after a word
  function automatic fetch_e fetch_of(input ctl_op_e op);
    fetch_e fetch;
    unique case (op)
      C_ENDL:         fetch = FETCH_LOOP;
      C_CALL, C_JUMP: fetch = FETCH_TARGET;
      C_RET:          fetch = FETCH_RET;
      default:        fetch = FETCH_NEXT;
    endcase
    return fetch;
  endfunction

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  // Both stacks shift, so the top frame is always entry 0.
  seq_state_e state_q;
  logic [PcW-1:0] pc_next_q;
  uop_t word_q;
  (* keep *) src_t [MulSrcCopies-1:0] mul_a_copy_q;
  (* keep *) src_t [MulSrcCopies-1:0] mul_b_copy_q;
  fetch_e fetch_q;
  bdl_sb_req_t sb_q;
  logic [RepW-1:0] rep_q;
  logic [NumCounters-1:0][CountW-1:0] count_q;
  logic [NumCounters-1:0] count_zero_q;
  loop_frame_t [LoopDepth-1:0] loop_q;
  logic [LoopLevelW-1:0] loop_level_q;
  call_frame_t [CallDepth-1:0] call_q;
  logic [CallLevelW-1:0] call_level_q;
  logic [DrainW-1:0] drain_q;
  logic fault_q;

  logic running;
  logic last_issue;
  loop_frame_t loop_top;
  logic [CountW-1:0] top_count;
  call_frame_t call_top;
  logic [PcW-1:0] pc_next;
  logic loop_exit;
  logic [CountW-1:0] loop_count;
  logic batch_loop;
  logic batch_sets_base;

  assign running = (state_q == SEQ_RUN);
  assign last_issue = running && issue_i && (rep_q == '0);
  assign pc_next = pc_next_q;
  assign loop_top = loop_q[0];
  assign call_top = call_q[0];
  // A loop never opens on counter 3 (that word faults), so the select only
  // covers the counters that exist
  always_comb begin
    top_count = '0;
    loop_exit = 1'b1;
    for (int unsigned k = 0; k < NumCounters; k++) begin
      if (loop_top.counter == CounterIdxW'(k)) begin
        top_count = count_q[k];
        loop_exit = count_zero_q[k];
      end
    end
  end

  // Batch loops count groups of 2^s padded bases, s = target[1:0]
  assign batch_loop = word_q.ctl.nbase && word_q.ctl.target[3];
  assign batch_sets_base = batch_loop && (word_q.ctl.cnt == 2'd1);

  always_comb begin
    if (batch_loop) begin
      loop_count = CountW'(batch_padded(num_bases_i) >> word_q.ctl.target[1:0]);
    end else if (word_q.ctl.nbase) begin
      loop_count = CountW'(num_bases_i);
    end else begin
      loop_count = word_q.ctl.target[CountW-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Next fetch address
  // --------------------------------------------------------------------------
  // The address assumes that the current word issues for the last time. The
  // ROM word is registered only then, so a stall just repeats the lookup.
  // The lookup fills most of the cycle, so the address is chosen among
  // registers alone: the next PC, a zero flag beside each counter and the
  // source of the address, decoded as the word is loaded.
  always_comb begin
    rom_addr_o = '0;
    unique case (state_q)
      SEQ_IDLE: rom_addr_o = entry_i;
      SEQ_RUN: begin
        unique case (fetch_q)
          FETCH_LOOP:   rom_addr_o = loop_exit ? pc_next : loop_top.body;
          FETCH_TARGET: rom_addr_o = word_q.ctl.target;
          FETCH_RET:    rom_addr_o = call_top.ret;
          default:      rom_addr_o = pc_next;
        endcase
      end
      default:  ;
    endcase
  end

  // --------------------------------------------------------------------------
  // Control checks
  // --------------------------------------------------------------------------
  logic load;
  logic word_bad;
  logic ctl_bad;
  logic state_bad;
  logic fault_d;

  assign load = (state_q == SEQ_IDLE && start_i) || (last_issue && word_q.ctl.op != C_END);
  assign word_bad = rom_illegal_i || (rom_word_i.ctl.op > C_END);

  always_comb begin
    ctl_bad = 1'b0;
    if (last_issue) begin
      unique case (word_q.ctl.op)
        C_LOOP: begin
          ctl_bad = (loop_level_q == LoopLevelW'(LoopDepth)) || (word_q.ctl.cnt >= 2'(NumCounters)) ||
              (loop_count == '0) || (batch_loop && word_q.ctl.target[1:0] == 2'd3);
        end
        C_ENDL: begin
          ctl_bad = (loop_level_q == '0) || (word_q.ctl.cnt != 2'(loop_top.counter));
        end
        C_CALL:  ctl_bad = (call_level_q == CallLevelW'(CallDepth));
        C_RET:   ctl_bad = (call_level_q == '0) || (call_top.loops != loop_level_q);
        default: ;
      endcase
    end
  end

  assign state_bad = !(state_q inside {SEQ_IDLE, SEQ_RUN, SEQ_DRAIN});
  assign fault_d   = state_bad || ctl_bad || (load && word_bad);

  // --------------------------------------------------------------------------
  // Sequencer state
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEQ_IDLE;
      drain_q <= '0;
      fault_q <= 1'b0;
    end else begin
      fault_q <= fault_d;
      if (abort_i || fault_d) begin
        state_q <= SEQ_IDLE;
        drain_q <= '0;
      end else begin
        unique case (state_q)
          SEQ_IDLE: begin
            if (start_i) begin
              state_q <= SEQ_RUN;
            end
          end
          SEQ_RUN: begin
            if (last_issue && word_q.ctl.op == C_END) begin
              state_q <= SEQ_DRAIN;
              drain_q <= DrainW'(L_MUL - 1);
            end
          end
          SEQ_DRAIN: begin
            if (drain_q == '0) begin
              state_q <= SEQ_IDLE;
            end else begin
              drain_q <= drain_q - DrainW'(1);
            end
          end
          default: state_q <= SEQ_IDLE;
        endcase
      end
    end
  end

  // Current word. The scoreboard mask is stored in the ROM beside the word,
  // since its decode after the lookup does not fit the cycle; sb_of only
  // checks it. The sources of the multiply field also load into kept copies,
  // one per slice of the multiplier operands. Decoded from the word alone,
  // they fanned out over all 256 bits of each operand mux, and the buffers of
  // that net set the path to the multiplier port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_next_q <= PcW'(1);
      word_q <= '0;
      mul_a_copy_q <= '0;
      mul_b_copy_q <= '0;
      fetch_q <= FETCH_NEXT;
      sb_q <= '0;
      rep_q <= '0;
    end else if (load) begin
      pc_next_q <= rom_addr_o + PcW'(1);
      word_q <= rom_word_i;
      mul_a_copy_q <= {MulSrcCopies{rom_word_i.mul.a}};
      mul_b_copy_q <= {MulSrcCopies{rom_word_i.mul.b}};
      fetch_q <= fetch_of(rom_word_i.ctl.op);
      sb_q <= rom_sb_i;
      rep_q <= rom_word_i.ctl.rep;
    end else if (running && issue_i && rep_q != '0) begin
      rep_q <= rep_q - RepW'(1);
    end
  end

  // Loop and call stacks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      count_zero_q <= '1;
      loop_q       <= '0;
      loop_level_q <= '0;
      call_q       <= '0;
      call_level_q <= '0;
    end else if (state_q == SEQ_IDLE) begin
      if (start_i) begin
        count_q      <= '0;
        count_zero_q <= '1;
        loop_level_q <= '0;
        call_level_q <= '0;
      end
    end else if (last_issue && !ctl_bad) begin
      unique case (word_q.ctl.op)
        C_LOOP: begin
          count_q[word_q.ctl.cnt[CounterIdxW-1:0]] <= loop_count - CountW'(1);
          count_zero_q[word_q.ctl.cnt[CounterIdxW-1:0]] <= (loop_count == CountW'(1));
          loop_q <= {
            loop_q[LoopDepth-2:0],
            loop_frame_t'{batch_sets_base, word_q.ctl.cnt[CounterIdxW-1:0], pc_next}
          };
          loop_level_q <= loop_level_q + LoopLevelW'(1);
        end
        C_ENDL: begin
          if (loop_exit) begin
            loop_q       <= {loop_frame_t'('0), loop_q[LoopDepth-1:1]};
            loop_level_q <= loop_level_q - LoopLevelW'(1);
          end else begin
            count_q[loop_top.counter] <= top_count - CountW'(1);
            count_zero_q[loop_top.counter] <= (top_count == CountW'(1));
          end
        end
        C_CALL: begin
          call_q       <= {call_q[CallDepth-2:0], call_frame_t'{loop_level_q, pc_next}};
          call_level_q <= call_level_q + CallLevelW'(1);
        end
        C_RET: begin
          call_q       <= {call_frame_t'('0), call_q[CallDepth-1:1]};
          call_level_q <= call_level_q - CallLevelW'(1);
        end
        default: ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Batch base
  // --------------------------------------------------------------------------
  // The base steps with counter 1 instead of being derived from it, so the
  // memory-op unit gets it straight from a register. The base is cleared
  // without the check of the ROM word, which arrives late in the cycle. A
  // base stepped by a word that faults is cleared once the sequencer idles.
  logic base_clear;
  logic base_up_q;
  logic [1:0] base_shift_q;
  base_idx_t base_q;
  base_idx_t base_step;
  base_idx_t base_first;

  assign base_clear = abort_i || state_bad || ctl_bad || (state_q == SEQ_IDLE);
  assign base_step  = base_idx_t'(1) << base_shift_q;
  assign base_first = base_idx_t'(loop_count - CountW'(1)) << word_q.ctl.target[1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_up_q    <= 1'b0;
      base_shift_q <= '0;
      base_q       <= '0;
    end else if (base_clear) begin
      base_up_q    <= 1'b0;
      base_shift_q <= '0;
      base_q       <= '0;
    end else if (last_issue) begin
      if (word_q.ctl.op == C_LOOP && batch_sets_base) begin
        base_up_q    <= word_q.ctl.target[2];
        base_shift_q <= word_q.ctl.target[1:0];
        base_q       <= word_q.ctl.target[2] ? '0 : base_first;
      end else if (word_q.ctl.op == C_ENDL && loop_top.batch) begin
        if (loop_exit) begin
          base_up_q    <= 1'b0;
          base_shift_q <= '0;
          base_q       <= '0;
        end else begin
          base_q <= base_up_q ? base_q + base_step : base_q - base_step;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  always_comb begin
    sb_o       = sb_q;
    sb_o.valid = running;
  end

  assign mul_o        = word_q.mul;
  assign mul_a_copy_o = mul_a_copy_q;
  assign mul_b_copy_o = mul_b_copy_q;
  assign alu_o        = word_q.alu;
  assign loop_cnt_o   = count_q;
  assign base_o       = base_q;
  assign busy_o       = (state_q != SEQ_IDLE);
  assign done_o       = (state_q == SEQ_DRAIN) && (drain_q == '0);
  assign fault_o      = fault_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_issue_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> running)
  else $error("issue without a valid word");

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == SEQ_IDLE)
  else $error("start while the sequencer is busy");

  a_call_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) call_level_q <= CallLevelW'(CallDepth))
  else $error("call stack level out of range");

  a_drain_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
      last_issue && word_q.ctl.op == C_END |-> ##L_MUL done_o)
  else $error("done not exactly L_MUL cycles after the last issue");

  a_fetch_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_q == fetch_of(word_q.ctl.op))
  else $error("fetch source out of step with the word");

  a_mul_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mul_a_copy_q == {MulSrcCopies{word_q.mul.a}} && mul_b_copy_q == {MulSrcCopies{word_q.mul.b}})
  else $error("copy of a multiply source differs from the word");

  a_stored_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sb_q == sb_of(word_q.mul, word_q.alu))
  else $error("stored scoreboard mask differs from the decode of the word");

  for (genvar k = 0; k < NumCounters; k++) begin : g_count_zero_a
    a_count_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_zero_q[k] == (count_q[k] == '0))
    else $error("counter zero flag out of step");
  end

  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o)
  else $error("done longer than one cycle");

  // Batch base against counter 1 and the count of its loop
  logic base_on_q;
  logic [CountW-1:0] base_count;
  logic [CountW-1:0] base_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_on_q <= 1'b0;
    end else if (base_clear) begin
      base_on_q <= 1'b0;
    end else if (last_issue) begin
      if (word_q.ctl.op == C_LOOP && batch_sets_base) begin
        base_on_q <= 1'b1;
      end else if (word_q.ctl.op == C_ENDL && loop_top.batch && loop_exit) begin
        base_on_q <= 1'b0;
      end
    end
  end

  assign base_count = CountW'(batch_padded(num_bases_i) >> base_shift_q);
  assign base_index = base_up_q ? base_count - CountW'(1) - count_q[1] : count_q[1];

  a_base_counter :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      base_on_q |-> 32'(base_q) == (32'(base_index) << base_shift_q))
  else $error("batch base out of step with counter 1");

  a_base_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      base_on_q |-> 32'(base_q) < 32'(batch_padded(
      num_bases_i
  )))
  else $error("batch base beyond the padded base count");

  a_base_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !base_on_q |-> base_q == '0)
  else $error("batch base set outside a batch loop");

  a_base_loop_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      base_on_q |-> loop_q[0].batch || loop_q[1].batch || loop_q[2].batch)
  else $error("batch base without its loop");
`endif

endmodule
