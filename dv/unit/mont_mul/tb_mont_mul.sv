// ============================================================================
// tb_mont_mul.sv : Montgomery multiplier unit testbench
// ============================================================================

module tb_mont_mul;
  import bdl_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam logic MulIdx = 1'b0;
  localparam int unsigned NumMods = NUM_ORDERS * NUM_CURVES;
  localparam int unsigned MaxCycles = 400_000;
  localparam int unsigned HistLen = 64;
  localparam int unsigned RandomFull = 16000;
  localparam int unsigned RandomGaps = 12000;
  localparam int unsigned KillCycles = 12000;
  localparam int unsigned Resets = 6;
  localparam int unsigned MaxShown = 10;
  localparam int unsigned Chunks = FE_W / WORD_W;
  localparam int unsigned SumW = FE_W + 2;
  localparam int unsigned ResolveCases = 20000;
  localparam int unsigned MixRounds = 600;

  typedef logic [2*FE_W-1:0] wide_t;
  typedef logic [SumW-1:0] sum_t;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------
  logic               clk;
  logic               rst_n = 1'b1;
  bdl_mul_req_t       req;
  logic         [1:0] kill;
  bdl_mul_rsp_t       rsp;

  bdl_mont_mul #(
      .Cfg(BDL_CFG_DEFAULT)
  ) u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (req),
      .kill_i(kill),
      .rsp_o (rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reset falls after time 0, so the flops take it before the first edge
  initial #1 rst_n = 1'b0;

  // Carry resolver on its own, because random products reach its carry
  // chains between chunks only by chance
  sum_t              resolve_chunks;
  logic [Chunks-1:0] resolve_carries;
  sum_t              resolve_sum;

  bdl_mont_resolve #(
      .ChunkW(WORD_W),
      .Chunks(Chunks),
      .TopW  (SumW - FE_W)
  ) u_resolve (
      .chunks_i (resolve_chunks),
      .carries_i(resolve_carries),
      .sum_o    (resolve_sum)
  );

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  // Moduli by index, p of each curve first, then the group orders
  mod_sel_t mod_sels[NumMods];
  fe_t      modulus [NumMods];
  fe_t      r_inv   [NumMods];
  word_t    ninv    [NumMods];

  // 2^-1 mod M is (M + 1) / 2, so 2^-256 comes from halving 1 that often.
  function automatic fe_t inverse_of_r(input fe_t m);
    logic [FE_W:0] x;
    x = 1;
    for (int i = 0; i < FE_W; i++) begin
      x = x[0] ? (x + {1'b0, m}) >> 1 : x >> 1;
    end
    return x[FE_W-1:0];
  endfunction

  function automatic fe_t mont_ref(input fe_t a, input fe_t b, input int unsigned sel);
    wide_t product;
    product = (wide_t'(a) * wide_t'(b)) % wide_t'(modulus[sel]);
    product = (product * wide_t'(r_inv[sel])) % wide_t'(modulus[sel]);
    return product[FE_W-1:0];
  endfunction

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  typedef struct {
    logic        valid;
    mul_tag_t    tag;
    fe_t         res;
    int unsigned sel;
    fe_t         a;
    fe_t         b;
  } expect_t;

  expect_t     expected          [HistLen];
  logic        alive             [HistLen];
  logic        alive_ctx         [HistLen];
  int unsigned cycle;
  int unsigned errors;
  int unsigned checked;
  int unsigned killed;
  int unsigned issued;
  int unsigned limit_cases;
  int unsigned mixed_cases;
  int unsigned kill_pulses;
  int unsigned resets_done;
  int unsigned after_kill        [      2];
  int unsigned per_mod           [NumMods];
  int unsigned first_after_reset;
  int unsigned resolver_checks;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= MaxShown) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // Products taken per loop slot and modulus
  int unsigned per_slot_mod[FRAME_LEN][NumMods];

  function automatic void clear_scoreboard();
    for (int i = 0; i < HistLen; i++) begin
      expected[i].valid = 1'b0;
      alive[i]          = 1'b0;
      alive_ctx[i]      = 1'b0;
    end
  endfunction

  function automatic logic phase_ctx();
    return slot_owner(MulIdx, phase_t'(cycle));
  endfunction

  // A loop slot is taken by a product issued 4, 8 or 12 cycles ago and alive.
  function automatic logic slot_free();
    for (int d = 4; d < MUL_SLOT; d += 4) begin
      if (cycle >= d && alive[(cycle-d)%HistLen]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The response of cycle `cycle` against the request of cycle - L_MUL
  function automatic void check_response();
    expect_t e;
    e = expected[cycle%HistLen];
    if (cycle >= L_MUL && e.valid) begin
      expected[cycle%HistLen].valid = 1'b0;
      if (!rsp.valid) begin
        fail($sformatf("missing response, tag %0d:%0d", e.tag.ctx, e.tag.dst));
      end else if (rsp.tag != e.tag || rsp.res != e.res) begin
        fail($sformatf(
             "mod_sel %0d a %h b %h: got %h tag %0d:%0d, expected %h tag %0d:%0d",
             mod_sels[e.sel],
             e.a,
             e.b,
             rsp.res,
             rsp.tag.ctx,
             rsp.tag.dst,
             e.res,
             e.tag.ctx,
             e.tag.dst
             ));
      end else begin
        checked++;
        after_kill[e.tag.ctx]++;
      end
    end else if (rsp != '0) begin
      fail($sformatf("unexpected response or idle data, valid %0b", rsp.valid));
    end
  endfunction

  // Kill in this cycle cancels every product due in the next L_MUL cycles.
  function automatic void apply_kill(input logic [1:0] k);
    for (int d = 1; d <= L_MUL; d++) begin
      int unsigned idx;
      idx = (cycle + d) % HistLen;
      if (expected[idx].valid && k[expected[idx].tag.ctx]) begin
        expected[idx].valid = 1'b0;
        killed++;
      end
    end
    for (int d = 1; d < MUL_SLOT; d++) begin
      int unsigned idx;
      idx = (cycle - d) % HistLen;
      if (cycle >= d && alive[idx] && k[alive_ctx[idx]]) alive[idx] = 1'b0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------
  function automatic fe_t random_fe();
    fe_t x;
    for (int i = 0; i < FE_W / 32; i++) x[32*i+:32] = $urandom;
    return x;
  endfunction

  function automatic fe_t random_below(input fe_t m);
    return fe_t'(wide_t'(random_fe()) % wide_t'(m));
  endfunction

  // One cycle: check the response, then drive the request and kill.
  // Drive the request and kill of this cycle.
  function automatic logic drive(input logic want, input int unsigned sel, input fe_t a,
                                 input fe_t b, input logic [1:0] k);
    int unsigned idx;
    logic        taken;
    taken = want && slot_free();
    req   = '0;
    kill  = k;
    if (taken) begin
      req.valid = 1'b1;
      req.mod_sel = mod_sels[sel];
      req.a = a;
      req.b = b;
      req.tag.ctx = phase_ctx();
      req.tag.dst = 4'($urandom);
      idx = (cycle + L_MUL) % HistLen;
      expected[idx] = '{
          valid: 1'b1,
          tag: req.tag,
          res: mont_ref(a, b, sel),
          sel: sel,
          a: a,
          b: b
      };
      alive[cycle%HistLen] = 1'b1;
      alive_ctx[cycle%HistLen] = req.tag.ctx;
      issued++;
      per_mod[sel]++;
      per_slot_mod[cycle%FRAME_LEN][sel]++;
    end else begin
      alive[cycle%HistLen] = 1'b0;
    end
    if (k != '0) begin
      apply_kill(k);
      kill_pulses++;
    end
    return taken;
  endfunction

  // One cycle: check the response, then drive.
  task automatic step(input logic want, input int unsigned sel, input fe_t a, input fe_t b,
                      input logic [1:0] k, output logic taken);
    @(negedge clk);
    check_response();
    taken = drive(want, sel, a, b, k);
  endtask

  // Random operands, issued with the given chance in percent
  task automatic random_traffic(input int unsigned cycles, input int unsigned issue_pct,
                                input int unsigned kill_pct);
    logic              taken;
    logic        [1:0] k;
    int unsigned       sel;
    fe_t               a;
    fe_t               b;
    for (int unsigned i = 0; i < cycles; i++) begin
      sel = $urandom_range(NumMods - 1);
      a   = ($urandom_range(3) == 0) ? random_fe() : random_below(modulus[sel]);
      b   = random_below(modulus[sel]);
      k   = '0;
      if ($urandom_range(99) < kill_pct) k[$urandom_range(1)] = 1'b1;
      step($urandom_range(99) < issue_pct, sel, a, b, k, taken);
    end
  endtask

  task automatic idle(input int unsigned cycles);
    logic taken;
    repeat (cycles) step(1'b0, 0, '0, '0, '0, taken);
  endtask

  // Operand limits on every modulus, issued at the full rate
  task automatic limit_traffic();
    fe_t  a_list[$];
    fe_t  b_list[$];
    logic taken;
    for (int unsigned sel = 0; sel < NumMods; sel++) begin
      fe_t m;
      m      = modulus[sel];
      a_list = '{'0, fe_t'(1), fe_t'(2), m - 1, m, m + 1, '1, fe_t'(1) << (FE_W - 1), random_fe()};
      b_list = '{'0, fe_t'(1), m - 1, m - 2, m >> 1, random_below(m)};
      foreach (a_list[i]) begin
        foreach (b_list[j]) begin
          taken = 1'b0;
          while (!taken) step(1'b1, sel, a_list[i], b_list[j], '0, taken);
          limit_cases++;
        end
      end
    end
  endtask

  // Each loop slot takes the moduli in turn, one step on every 16 cycles, so
  // the four products in flight always use four different moduli.
  task automatic mixed_traffic(input int unsigned rounds);
    logic        taken;
    fe_t         m;
    fe_t         a;
    fe_t         b;
    int unsigned sel;
    int unsigned a_kind;
    int unsigned b_kind;
    for (int unsigned i = 0; i < rounds * MUL_SLOT; i++) begin
      sel    = ((cycle % FRAME_LEN) + (cycle / MUL_SLOT)) % NumMods;
      m      = modulus[sel];
      a_kind = $urandom_range(5);
      b_kind = $urandom_range(4);
      unique case (a_kind)
        0: a = '0;
        1: a = fe_t'(1);
        2: a = m - 1;
        3: a = '1;
        4: a = random_below(m);
        default: a = random_fe();
      endcase
      unique case (b_kind)
        0: b = '0;
        1: b = fe_t'(1);
        2: b = m - 1;
        default: b = random_below(m);
      endcase
      step(1'b1, sel, a, b, '0, taken);
      if (taken) mixed_cases++;
    end
  endtask

  // Reset in mid-traffic, then a request in the first cycle after it
  task automatic reset_in_traffic();
    logic taken;
    random_traffic($urandom_range(20, 60), 80, 0);
    @(negedge clk);
    rst_n = 1'b0;
    req   = '0;
    kill  = '0;
    clear_scoreboard();
    repeat (3) begin
      @(negedge clk);
      if (rsp != '0) fail("response during reset");
    end
    rst_n = 1'b1;
    taken = drive(1'b1, $urandom_range(NumMods - 1), fe_t'(3), fe_t'(5), '0);
    if (!taken) fail("first request after reset not taken");
    first_after_reset++;
    random_traffic(40, 80, 0);
    resets_done++;
  endtask

  // Chunks near all ones, with boundary carries
  task automatic resolver_corners();
    sum_t expect_sum;
    for (int unsigned i = 0; i < ResolveCases; i++) begin
      for (int unsigned k = 0; k < Chunks; k++) begin
        unique case ($urandom_range(
            4
        ))
          0: resolve_chunks[k*WORD_W+:WORD_W] = '1;
          1: resolve_chunks[k*WORD_W+:WORD_W] = word_t'('1) - word_t'(1);
          2: resolve_chunks[k*WORD_W+:WORD_W] = '0;
          3: resolve_chunks[k*WORD_W+:WORD_W] = word_t'(1);
          default: resolve_chunks[k*WORD_W+:WORD_W] = {$urandom, $urandom};
        endcase
      end
      resolve_chunks[SumW-1:FE_W] = 2'($urandom);
      resolve_carries = Chunks'($urandom);
      expect_sum = resolve_chunks;
      for (int unsigned k = 0; k < Chunks; k++) begin
        expect_sum += sum_t'(resolve_carries[k]) << ((k + 1) * WORD_W);
      end
      #1;
      if (resolve_sum != expect_sum) begin
        fail($sformatf(
             "resolver: chunks %h carries %b gave %h, expected %h",
             resolve_chunks,
             resolve_carries,
             resolve_sum,
             expect_sum
             ));
      end
      resolver_checks++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Cycle count and watchdog
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $display("FAIL tb_mont_mul: watchdog expired");
    $fatal(1);
  end

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    bdl_mod_t    mod;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    errors = 0;
    checked = 0;
    killed = 0;
    issued = 0;
    limit_cases = 0;
    mixed_cases = 0;
    kill_pulses = 0;
    resets_done = 0;
    first_after_reset = 0;
    resolver_checks = 0;
    after_kill = '{0, 0};
    for (int unsigned sel = 0; sel < NumMods; sel++) begin
      mod_sels[sel] = mod_sel(sel >= NUM_CURVES, curve_e'(sel % NUM_CURVES));
      mod           = cfg_mod(BDL_CFG_DEFAULT, mod_sels[sel]);
      modulus[sel]  = mod.modulus;
      ninv[sel]     = mod.ninv;
      r_inv[sel]    = inverse_of_r(mod.modulus);
      per_mod[sel]  = 0;
      for (int unsigned slot = 0; slot < FRAME_LEN; slot++) per_slot_mod[slot][sel] = 0;
      if (((wide_t'(r_inv[sel]) << FE_W) % wide_t'(modulus[sel])) != wide_t'(1)) begin
        fail($sformatf("model: 2^-256 mod M wrong for modulus %0d", sel));
      end
      if (word_t'(modulus[sel] * fe_t'(ninv[sel])) != '1) begin
        fail($sformatf("config: ninv of modulus %0d is not -M^-1 mod 2^64", sel));
      end
    end

    clear_scoreboard();
    req   = '0;
    kill  = '0;
    resolver_corners();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    limit_traffic();
    idle(L_MUL + 2);

    mixed_traffic(MixRounds);
    idle(L_MUL + 2);

    random_traffic(RandomFull, 100, 0);
    idle(L_MUL + 2);

    random_traffic(RandomGaps, 35, 0);
    idle(L_MUL + 2);

    after_kill = '{0, 0};
    random_traffic(KillCycles, 100, 2);
    idle(L_MUL + 2);
    if (after_kill[0] == 0 || after_kill[1] == 0) fail("kill test completed no products");

    for (int unsigned i = 0; i < Resets; i++) reset_in_traffic();
    idle(L_MUL + 2);

    for (int unsigned sel = 0; sel < NumMods; sel++) begin
      for (int unsigned slot = 0; slot < FRAME_LEN; slot++) begin
        if (per_slot_mod[slot][sel] == 0) begin
          fail($sformatf("no product on mod_sel %0d in loop slot %0d", mod_sels[sel], slot));
        end
      end
    end
    $display("tb_mont_mul: %0d issued, %0d checked, %0d killed, %0d kill pulses, %0d limit cases",
             issued, checked, killed, kill_pulses, limit_cases);
    $display("tb_mont_mul: %0d mixed cases, %0d resets, %0d resolver cases", mixed_cases,
             resets_done, resolver_checks);
    for (int unsigned sel = 0; sel < NumMods; sel++) begin
      $display("tb_mont_mul: mod_sel %0d, %0d products", mod_sels[sel], per_mod[sel]);
    end
    if (errors == 0) begin
      $display("PASS tb_mont_mul");
      $finish;
    end else begin
      $display("FAIL tb_mont_mul: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
