// ============================================================================
// tb_pseq.sv : sequencer testbench with a local program image
// ============================================================================

module tb_pseq;
  import bdl_pkg::*;

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  localparam int unsigned RomDepth = 200;
  localparam int unsigned ImageDepth = 4096;
  localparam int unsigned Watchdog = 3000000;
  localparam int unsigned NumCounters = 3;

  localparam int unsigned ProgMain = 0;
  localparam int unsigned ProgMask = 100;
  localparam int unsigned ProgCallOver = 120;
  localparam int unsigned ProgLoopOver = 130;
  localparam int unsigned ProgEndlUnder = 140;
  localparam int unsigned ProgRetUnder = 145;
  localparam int unsigned ProgBadOp = 150;
  localparam int unsigned ProgBadPc = 155;
  localparam int unsigned ProgZeroCount = 160;
  localparam int unsigned ProgEndlMismatch = 165;
  localparam int unsigned ProgRetLoop = 170;
  localparam int unsigned ProgBatch = 175;
  localparam int unsigned ProgBatchShift = 182;
  localparam int unsigned ProgMaskBatch = 185;
  localparam int unsigned ProgWindows = 193;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic start_i = 1'b0;
  logic [12:0] entry_i = '0;
  base_idx_t num_bases_i = 7'd3;
  logic abort_i = 1'b0;
  logic issue_i;
  logic [12:0] rom_addr_o;
  uop_t rom_word_i;
  bdl_sb_req_t rom_sb_i;
  logic rom_illegal_i;
  uop_mul_t mul_o;
  uop_alu_t alu_o;
  bdl_sb_req_t sb_o;
  logic [NumCounters-1:0][7:0] loop_cnt_o;
  base_idx_t base_o;
  logic busy_o;
  logic done_o;
  logic fault_o;

  bdl_pseq dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .entry_i      (entry_i),
      .num_bases_i  (num_bases_i),
      .abort_i      (abort_i),
      .issue_i      (issue_i),
      .rom_addr_o   (rom_addr_o),
      .rom_word_i   (rom_word_i),
      .rom_sb_i     (rom_sb_i),
      .rom_illegal_i(rom_illegal_i),
      .mul_o        (mul_o),
      .alu_o        (alu_o),
      .sb_o         (sb_o),
      .loop_cnt_o   (loop_cnt_o),
      .base_o       (base_o),
      .busy_o       (busy_o),
      .done_o       (done_o),
      .fault_o      (fault_o)
  );

  always #5 clk_i = ~clk_i;

  // Reset falls after time 0, so the flops take it before the first edge
  initial #1 rst_ni = 1'b0;

  // --------------------------------------------------------------------------
  // Program image
  // --------------------------------------------------------------------------
  uop_t image[ImageDepth];
  bdl_sb_req_t mask_expect[ImageDepth];

  assign rom_illegal_i = (32'(rom_addr_o) >= RomDepth);
  assign rom_word_i    = rom_illegal_i ? '0 : image[rom_addr_o];

  // Stored masks as the ROM holds them, valid clear
  always_comb begin
    rom_sb_i       = rom_illegal_i ? '0 : mask_expect[rom_addr_o];
    rom_sb_i.valid = 1'b0;
  end

  // Each placed word carries its address in the unused multiply field.
  function automatic uop_t blank_word(input int unsigned addr);
    uop_t word;
    word       = '0;
    word.mul.a = 7'(addr >> 7);
    word.mul.b = 7'(addr);
    return word;
  endfunction

  task automatic place(input int unsigned addr, input ctl_op_e op, input int unsigned cnt = 0,
                       input bit nbase = 1'b0, input int unsigned rep = 0,
                       input int unsigned target = 0);
    uop_t word;
    word            = blank_word(addr);
    word.ctl.op     = op;
    word.ctl.cnt    = 2'(cnt);
    word.ctl.nbase  = nbase;
    word.ctl.rep    = 5'(rep);
    word.ctl.target = 13'(target);
    image[addr]     = word;
  endtask

  task automatic place_mask(input int unsigned addr, input uop_mul_t mul, input uop_alu_t alu,
                            input bdl_sb_req_t expect_sb);
    image[addr].ctl   = '0;
    image[addr].mul   = mul;
    image[addr].alu   = alu;
    mask_expect[addr] = expect_sb;
  endtask

  function automatic uop_alu_t alu_word(input alu_op_e op, input int unsigned a,
                                        input int unsigned b, input int unsigned dst,
                                        input int unsigned flag, input int unsigned imm);
    uop_alu_t alu;
    alu      = '0;
    alu.op   = op;
    alu.a    = 7'(a);
    alu.b    = 7'(b);
    alu.dst  = 4'(dst);
    alu.flag = 3'(flag);
    alu.imm  = 12'(imm);
    return alu;
  endfunction

  function automatic bdl_sb_req_t mask(input logic [31:0] rd, input logic [31:0] alu_wr,
                                       input bit eb_rd, input bit ram, input bit mul_en = 0,
                                       input int unsigned mul_dst = 0);
    bdl_sb_req_t sb;
    sb.valid   = 1'b1;
    sb.rd      = rd;
    sb.alu_wr  = alu_wr;
    sb.eb_rd   = eb_rd;
    sb.ram     = ram;
    sb.mul_en  = mul_en;
    sb.mul_dst = 5'(mul_dst);
    return sb;
  endfunction

  function automatic logic [31:0] bits(input int unsigned b0, input int unsigned b1 = 99,
                                       input int unsigned b2 = 99);
    logic [31:0] value;
    value = '0;
    if (b0 < 32) value[b0] = 1'b1;
    if (b1 < 32) value[b1] = 1'b1;
    if (b2 < 32) value[b2] = 1'b1;
    return value;
  endfunction

  task automatic build_image();
    uop_mul_t mul;
    for (int unsigned i = 0; i < ImageDepth; i++) begin
      image[i]       = blank_word(i);
      mask_expect[i] = mask('0, '0, 0, 0);
    end

    // Main program: rep, nested loops, calls and a jump
    place(0, C_NEXT, 0, 0, 2);
    place(1, C_LOOP, 0, 0, 0, 3);
    place(2, C_NEXT);
    place(3, C_LOOP, 1, 1);
    place(4, C_LOOP, 2, 0, 0, 2);
    place(5, C_ENDL, 2, 0, 1);
    place(6, C_ENDL, 1);
    place(7, C_CALL, 0, 0, 0, 40);
    place(8, C_ENDL, 0);
    place(9, C_JUMP, 0, 0, 0, 12);
    place(12, C_CALL, 0, 0, 0, 50);
    place(13, C_LOOP, 2, 0, 0, 1);
    place(14, C_ENDL, 2);
    place(15, C_LOOP, 0, 0, 3, 5);
    place(16, C_NEXT);
    place(17, C_ENDL, 0, 0, 2);
    place(18, C_END, 0, 0, 1);
    place(40, C_NEXT, 0, 0, 1);
    place(41, C_LOOP, 2, 0, 0, 2);
    place(42, C_CALL, 0, 0, 0, 60);
    place(43, C_ENDL, 2);
    place(44, C_RET);
    place(50, C_CALL, 0, 0, 0, 55);
    place(51, C_RET);
    place(55, C_CALL, 0, 0, 0, 60);
    place(56, C_RET);
    place(60, C_CALL, 0, 0, 0, 65);
    place(61, C_RET);
    place(65, C_RET, 0, 0, 1);

    // Scoreboard masks
    mul = '{en: 1'b1, order: 1'b0, dst: 4'd5, a: SRC_BANK + 7'd3, b: SRC_EB + 7'd1};
    place_mask(100, mul, '0, mask(bits(3), '0, 1, 0, 1, 5));
    place_mask(101, '0, alu_word(A_ADD, 2, 7, 9, 0, 0), mask(bits(2, 7), bits(9), 0, 0));
    place_mask(102, '0, alu_word(A_CSEL, 32'(SRC_K), 12, 1, 3, 0), mask(bits(12, 19), bits(1), 0, 0
               ));
    place_mask(103, '0, alu_word(A_FLOP, 0, 0, 0, 2, 'h131), mask(bits(17, 22), bits(18), 0, 0));
    place_mask(104, '0, alu_word(S_DIG, 0, 0, 0, 4, 1), mask('0, bits(20, 24), 0, 0));
    place_mask(105, '0, alu_word(A_ROOT16, 10, 0, 0, 0, 5), mask(bits(10), bits(16, 29), 0, 0));
    place_mask(106, '0, alu_word(A_LUT, 5, 0, 14, 0, 'h023), mask(bits(27), bits(14), 0, 0));
    place_mask(107, '0, alu_word(M_RD, 0, 0, 0, 0, 'h403), mask(bits(24), '0, 0, 1));
    place_mask(108, '0, alu_word(M_WR, 1, 0, 0, 0, 'h205), mask(bits(1), '0, 0, 1));
    place_mask(109, '0, alu_word(S_TB, 0, 0, 0, 6, 0), mask('0, bits(22), 0, 0));
    place_mask(110, '0, alu_word(S_TB, 0, 0, 0, 6, 2), mask(bits(22), '0, 0, 0));
    place_mask(111, '0, '0, mask('0, '0, 0, 0));
    place_mask(112, '0, alu_word(A_MOV, 32'(SRC_EB) + 2, 0, 0, 0, 0), mask('0, bits(0), 1, 0));
    place_mask(113, '0, alu_word(S_RES, 4, 0, 0, 7, 0), mask(bits(4, 23), '0, 0, 0));
    place_mask(114, '0, alu_word(A_EQ, 32'(SRC_EB) + 3, 32'(SRC_K) + 1, 0, 1, 0), mask(
               '0, bits(17), 1, 0));
    place_mask(115, '0, alu_word(S_SCL, 15, 3, 0, 0, 0), mask(bits(15), '0, 0, 0));
    place_mask(116, '0, alu_word(S_VERD, 0, 0, 0, 5, 0), mask(bits(21), '0, 0, 0));
    place(117, C_END);

    // Batch address modes read no digit, verdicts of every kind read their flag
    place_mask(ProgMaskBatch + 0, '0, alu_word(M_RD, 0, 0, 0, 3, 'hbff), mask('0, '0, 0, 1));
    place_mask(ProgMaskBatch + 1, '0, alu_word(M_RD, 0, 0, 0, 3, 'h980), mask('0, '0, 0, 1));
    place_mask(ProgMaskBatch + 2, '0, alu_word(M_WR, 6, 0, 0, 0, 'h819), mask(bits(6), '0, 0, 1));
    place_mask(ProgMaskBatch + 3, '0, alu_word(M_RD, 0, 0, 0, 0, 'h5ff), mask(bits(24), '0, 0, 1));
    place_mask(ProgMaskBatch + 4, '0, alu_word(S_VERD, 0, 0, 0, 2, 'h181), mask(bits(18), '0, 0, 0
               ));
    place_mask(ProgMaskBatch + 5, '0, alu_word(S_VERD, 0, 0, 0, 6, 'h182), mask(bits(22), '0, 0, 0
               ));
    place_mask(ProgMaskBatch + 6, '0, alu_word(S_VERD, 0, 0, 0, 0, 'h000), mask(bits(16), '0, 0, 0
               ));
    place(ProgMaskBatch + 7, C_END);

    // Existing window loops of 96 around a batch loop on counter 1
    place(ProgWindows + 0, C_LOOP, 0, 0, 0, 96);
    place(ProgWindows + 1, C_LOOP, 1, 1, 0, 'h0e);
    place(ProgWindows + 2, C_ENDL, 1);
    place(ProgWindows + 3, C_ENDL, 0);
    place(ProgWindows + 4, C_END);

    // A batch loop with s = 3, and one with no bases
    place(ProgBatchShift, C_LOOP, 1, 1, 0, 'h0b);
    place(ProgBatchShift + 1, C_ENDL, 1);
    place(ProgBatchShift + 2, C_END);

    // Faulting programs
    for (int unsigned i = 0; i < 5; i++) begin
      place(ProgCallOver + i, C_CALL, 0, 0, 0, ProgCallOver + i + 1);
    end
    place(ProgLoopOver + 0, C_LOOP, 0, 0, 0, 2);
    place(ProgLoopOver + 1, C_LOOP, 1, 0, 0, 2);
    place(ProgLoopOver + 2, C_LOOP, 2, 0, 0, 2);
    place(ProgLoopOver + 3, C_LOOP, 0, 0, 0, 2);
    place(ProgEndlUnder, C_ENDL, 0);
    place(ProgRetUnder, C_RET);
    place(ProgBadOp, C_NEXT);
    image[ProgBadOp+1].ctl.op = ctl_op_e'(3'd7);
    place(ProgBadPc, C_JUMP, 0, 0, 0, 250);
    place(ProgZeroCount, C_LOOP, 0, 0, 0, 0);
    place(ProgEndlMismatch, C_LOOP, 0, 0, 0, 2);
    place(ProgEndlMismatch + 1, C_ENDL, 1);
    place(ProgRetLoop, C_CALL, 0, 0, 0, ProgRetLoop + 2);
    place(ProgRetLoop + 1, C_END);
    place(ProgRetLoop + 2, C_LOOP, 0, 0, 0, 2);
    place(ProgRetLoop + 3, C_RET);
  endtask

  // Batch program: a batch loop on counter 1 (s, direction) around a batch
  // loop on counter 2, and a base-count or fixed loop on counter 0 inside both
  task automatic place_batch(input int unsigned shift, input bit up, input int unsigned inner,
                             input bit plain);
    place(ProgBatch + 0, C_LOOP, 1, 1, 0, 'h8 | (up ? 'h4 : 0) | shift);
    place(ProgBatch + 1, C_LOOP, 2, 1, 0, 'h8 | inner);
    place(ProgBatch + 2, C_LOOP, 0, plain, 0, plain ? 0 : 2);
    place(ProgBatch + 3, C_ENDL, 0);
    place(ProgBatch + 4, C_ENDL, 2);
    place(ProgBatch + 5, C_ENDL, 1, 0, 1);
    place(ProgBatch + 6, C_END);
  endtask

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned m_pc;
  int unsigned m_rep;
  logic [7:0] m_count[NumCounters];
  int unsigned m_loop_counter[3];
  int unsigned m_loop_body[3];
  bit m_loop_batch[3];
  int unsigned m_loop_total[3];
  int unsigned m_loop_shift[3];
  bit m_loop_up[3];
  int unsigned batch_loops;
  int unsigned base_checks;
  int unsigned m_loop_level;
  int unsigned m_call_ret[4];
  int unsigned m_call_loops[4];
  int unsigned m_call_level;
  bit m_running;
  bit m_end;
  bit m_fault;
  int unsigned m_end_cycle;
  int unsigned m_fault_cycle;
  int unsigned m_start_cycle;
  int unsigned m_issues;
  int unsigned dones;
  int unsigned faults;
  bit go;
  bit always_go = 1'b1;

  assign issue_i = sb_o.valid && go;

  task automatic error(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  task automatic m_load(input int unsigned pc);
    m_pc = pc;
    if (pc >= RomDepth || image[pc].ctl.op > C_END) begin
      m_fault       = 1'b1;
      m_running     = 1'b0;
      m_fault_cycle = cycle;
    end else begin
      m_rep = 32'(image[pc].ctl.rep);
    end
  endtask

  // Bases a batch computes on, n rounded up to groups of four
  function automatic int unsigned padded(input int unsigned n);
    return ((n + 3) / 4) * 4;
  endfunction

  // Base of the open batch loop on counter 1, zero without one
  function automatic int unsigned m_base();
    int unsigned index;
    for (int unsigned level = 0; level < m_loop_level; level++) begin
      if (m_loop_batch[level]) begin
        index = m_loop_up[level] ? m_loop_total[level] - 1 - 32'(m_count[1]) : 32'(m_count[1]);
        return index << m_loop_shift[level];
      end
    end
    return 0;
  endfunction

  task automatic m_fail();
    m_fault       = 1'b1;
    m_running     = 1'b0;
    m_fault_cycle = cycle;
  endtask

  task automatic m_start(input int unsigned entry);
    m_loop_level  = 0;
    m_call_level  = 0;
    m_running     = 1'b1;
    m_end         = 1'b0;
    m_fault       = 1'b0;
    m_issues      = 0;
    m_start_cycle = cycle;
    for (int unsigned i = 0; i < NumCounters; i++) m_count[i] = '0;
    m_load(entry);
  endtask

  task automatic m_issue();
    uop_ctl_t ctl;
    int unsigned count;
    int unsigned top;

    if (!m_running) begin
      error("issue while the model is not running");
      return;
    end
    if (mul_o !== image[m_pc].mul || alu_o !== image[m_pc].alu) begin
      error($sformatf("issued word is not the word at pc %0d", m_pc));
    end
    if (sb_o !== mask_expect[m_pc]) begin
      error($sformatf("pc %0d mask %h, expected %h", m_pc, sb_o, mask_expect[m_pc]));
    end
    for (int unsigned i = 0; i < NumCounters; i++) begin
      if (loop_cnt_o[i] !== m_count[i]) begin
        error($sformatf("pc %0d counter %0d = %0d, expected %0d", m_pc, i, loop_cnt_o[i], m_count[i]
              ));
      end
    end
    if (32'(base_o) !== m_base()) begin
      error($sformatf("pc %0d batch base %0d, expected %0d", m_pc, base_o, m_base()));
    end
    base_checks++;
    m_issues++;

    if (m_rep != 0) begin
      m_rep--;
      return;
    end

    ctl = image[m_pc].ctl;
    unique case (ctl.op)
      C_NEXT:  m_load(m_pc + 1);
      C_LOOP: begin
        if (!ctl.nbase) count = 32'(ctl.target[7:0]);
        else if (!ctl.target[3]) count = 32'(num_bases_i);
        else count = padded(32'(num_bases_i)) >> ctl.target[1:0];
        if (m_loop_level == 3 || ctl.cnt == 3 || count == 0 ||
            (ctl.nbase && ctl.target[3] && ctl.target[1:0] == 2'd3)) begin
          m_fail();
        end else begin
          m_loop_counter[m_loop_level] = 32'(ctl.cnt);
          m_loop_body[m_loop_level]    = m_pc + 1;
          m_loop_batch[m_loop_level]   = ctl.nbase && ctl.target[3] && ctl.cnt == 1;
          m_loop_total[m_loop_level]   = count;
          m_loop_shift[m_loop_level]   = 32'(ctl.target[1:0]);
          m_loop_up[m_loop_level]      = ctl.target[2];
          if (m_loop_batch[m_loop_level]) batch_loops++;
          m_loop_level++;
          m_count[ctl.cnt] = 8'(count - 1);
          m_load(m_pc + 1);
        end
      end
      C_ENDL: begin
        if (m_loop_level == 0) begin
          m_fail();
        end else begin
          top = m_loop_counter[m_loop_level-1];
          if (top != 32'(ctl.cnt)) begin
            m_fail();
          end else if (m_count[top] == 0) begin
            m_loop_level--;
            m_load(m_pc + 1);
          end else begin
            m_count[top]--;
            m_load(m_loop_body[m_loop_level-1]);
          end
        end
      end
      C_CALL: begin
        if (m_call_level == 4) begin
          m_fail();
        end else begin
          m_call_ret[m_call_level]   = m_pc + 1;
          m_call_loops[m_call_level] = m_loop_level;
          m_call_level++;
          m_load(32'(ctl.target));
        end
      end
      C_RET: begin
        if (m_call_level == 0 || m_call_loops[m_call_level-1] != m_loop_level) begin
          m_fail();
        end else begin
          m_call_level--;
          m_load(m_call_ret[m_call_level]);
        end
      end
      C_JUMP:  m_load(32'(ctl.target));
      C_END: begin
        m_running   = 1'b0;
        m_end       = 1'b1;
        m_end_cycle = cycle;
      end
      default: m_fail();
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (done_o) begin
        dones++;
        if (!m_end || cycle != m_end_cycle + L_MUL) begin
          error("done_o not L_MUL cycles after C_END");
        end
      end
      if (fault_o) begin
        faults++;
        if (!m_fault || cycle != m_fault_cycle + 1) begin
          error("unexpected fault_o");
        end
      end
      if (m_running && cycle > m_start_cycle && !sb_o.valid) begin
        error("no word presented while the routine runs");
      end
      if (always_go && m_running && cycle > m_start_cycle && !issue_i) begin
        error("bubble in back-to-back issue");
      end
      if (issue_i) begin
        m_issue();
      end
    end
    cycle++;
  end

  always @(negedge clk_i) begin
    go <= always_go || ($urandom_range(99) < 55);
  end

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic run(input int unsigned entry, input bit back_to_back, input bit expect_fault);
    int unsigned dones_before;
    int unsigned faults_before;
    int unsigned wait_cycles;

    dones_before  = dones;
    faults_before = faults;
    always_go     = back_to_back;
    @(negedge clk_i);
    entry_i = 13'(entry);
    start_i = 1'b1;
    m_start(entry);
    @(negedge clk_i);
    start_i = 1'b0;
    wait_cycles = 0;
    while (busy_o && wait_cycles < 20000) begin
      @(negedge clk_i);
      wait_cycles++;
    end
    repeat (3) @(negedge clk_i);
    if (expect_fault) begin
      if (faults != faults_before + 1 || dones != dones_before) begin
        error($sformatf("program at %0d: expected one fault and no done", entry));
      end
    end else begin
      if (dones != dones_before + 1 || faults != faults_before) begin
        error($sformatf("program at %0d: expected one done and no fault", entry));
      end
      if (back_to_back && m_end_cycle - m_start_cycle != m_issues) begin
        error(
            $sformatf(
            "program at %0d: %0d issues in %0d cycles", entry, m_issues, m_end_cycle - m_start_cycle
            ));
      end
    end
    if (busy_o) error("sequencer still busy");
    if (base_o != '0) error("batch base left set after the routine");
  endtask

  task automatic run_abort(input int unsigned entry, input int unsigned after);
    int unsigned dones_before;
    dones_before = dones;
    always_go    = 1'b0;
    @(negedge clk_i);
    entry_i = 13'(entry);
    start_i = 1'b1;
    m_start(entry);
    @(negedge clk_i);
    start_i = 1'b0;
    repeat (after) @(negedge clk_i);
    abort_i = 1'b1;
    @(negedge clk_i);
    abort_i   = 1'b0;
    m_running = 1'b0;
    if (busy_o || sb_o.valid) error("abort did not stop the sequencer");
    if (base_o != '0) error("batch base survives the abort");
    repeat (L_MUL + 4) @(negedge clk_i);
    if (dones != dones_before) error("done after abort");
  endtask

  int unsigned seed = 1;

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($urandom(seed));
    build_image();

    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    run(ProgMain, 1'b1, 1'b0);
    num_bases_i = 7'd5;
    run(ProgMain, 1'b1, 1'b0);
    for (int i = 0; i < 20; i++) begin
      num_bases_i = 7'(1 + $urandom_range(7));
      run(ProgMain, 1'b0, 1'b0);
    end
    run(ProgMask, 1'b1, 1'b0);
    run(ProgMask, 1'b0, 1'b0);
    run(ProgMaskBatch, 1'b1, 1'b0);

    // Batch loops for every n, s and direction
    for (int unsigned n = 1; n <= BATCH_MAX; n++) begin
      num_bases_i = 7'(n);
      for (int unsigned shift = 0; shift < 3; shift++) begin
        for (int unsigned up = 0; up < 2; up++) begin
          place_batch(shift, 1'(up), (n > 16) ? 2 : $urandom_range(2), n <= 12);
          run(ProgBatch, (n % 5) != 0, 1'b0);
        end
      end
    end
    if (batch_loops < 6 * BATCH_MAX) error("batch loops not opened");
    num_bases_i = 7'd64;
    run(ProgWindows, 1'b1, 1'b0);
    num_bases_i = 7'd9;
    run_abort(ProgWindows, 200);
    run(ProgBatchShift, 1'b1, 1'b1);
    num_bases_i = 7'd0;
    place_batch(0, 1'b0, 0, 1'b0);
    run(ProgBatch, 1'b1, 1'b1);
    num_bases_i = 7'd5;

    run(ProgCallOver, 1'b1, 1'b1);
    run(ProgLoopOver, 1'b0, 1'b1);
    run(ProgEndlUnder, 1'b1, 1'b1);
    run(ProgRetUnder, 1'b1, 1'b1);
    run(ProgBadOp, 1'b0, 1'b1);
    run(ProgBadPc, 1'b1, 1'b1);
    run(ProgZeroCount, 1'b1, 1'b1);
    run(ProgEndlMismatch, 1'b1, 1'b1);
    run(ProgRetLoop, 1'b0, 1'b1);
    run(250, 1'b1, 1'b1);

    run_abort(ProgMain, 10);
    run_abort(ProgMain, 1);
    run(ProgMain, 1'b1, 1'b0);

    if (errors == 0) begin
      $display("cycles %0d dones %0d faults %0d issues %0d batch loops %0d base checks %0d", cycle,
               dones, faults, m_issues, batch_loops, base_checks);
      $display("PASS tb_pseq");
      $finish;
    end else begin
      $display("FAIL tb_pseq: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    repeat (Watchdog) @(posedge clk_i);
    $display("FAIL tb_pseq: watchdog expired");
    $fatal(1);
  end

endmodule
