// ============================================================================
// test_regs_b_held.svh : second register write behind a held response
// ============================================================================

  // AW and W of one write, each after its own delay
  static task automatic b_held_send(input logic [11:0] addr, input logic [31:0] data,
                             input int unsigned aw_delay, input int unsigned w_delay,
                             output bit ok);
    bit aw_ok;
    bit w_ok;
    fork
      u_host.send_aw({20'd0, addr}, aw_delay, aw_ok);
      u_host.send_w(data, 4'hf, w_delay, w_ok);
    join
    ok = aw_ok && w_ok;
  endtask

  // The first write's response is held with BREADY low while the second
  // write is offered. Both responses must come back in order, each once.
  static task automatic b_held_pair(input logic [11:0] first_addr, input logic [31:0] first_data,
                             input logic [1:0] first_resp, input logic [11:0] second_addr,
                             input logic [31:0] second_data, input logic [1:0] second_resp,
                             input int unsigned hold);
    bit ok;
    bit second_ok = 1'b0;
    bit second_sent = 1'b0;
    logic [1:0] resp;
    logic [31:0] value;
    longint unsigned start;

    reg_access_begin();
    b_held_send(first_addr, first_data, $urandom_range(0, 2), $urandom_range(0, 2), ok);
    if (!ok) fail("first write cut by reset");
    start = cycle;
    while (!axil_rsp.bvalid) begin
      @(posedge clk);
      if (cycle - start > 100) fail("no response to the first write");
    end

    fork
      begin
        b_held_send(second_addr, second_data, $urandom_range(0, 3), $urandom_range(0, 3),
                    second_ok);
        second_sent = 1'b1;
      end
    join_none

    // Reads go on while the write response is held
    repeat (hold) begin
      @(posedge clk);
      if (!axil_rsp.bvalid || axil_rsp.bresp != first_resp) begin
        fail($sformatf("held response changed to valid %b resp %0d", axil_rsp.bvalid,
                       axil_rsp.bresp));
      end
    end
    u_host.read({20'd0, REG_ID}, value, resp, ok);
    if (!ok || resp != AXI_RESP_OKAY || value != BDL_ID_VALUE) begin
      fail($sformatf("ID read behind a held write response: %h, response %0d", value, resp));
    end

    u_host.take_b(0, resp, ok);
    if (!ok) fail("first response cut by reset");
    expect_resp(resp, first_resp, "first write");
    wait (second_sent);
    if (!second_ok) fail("second write cut by reset");
    u_host.take_b($urandom_range(0, 3), resp, ok);
    if (!ok) fail("second response cut by reset");
    expect_resp(resp, second_resp, "second write");

    // No third response
    repeat (20) begin
      @(posedge clk);
      if (axil_rsp.bvalid) fail("a write response with no write outstanding");
    end
    reg_lock = 1'b0;
  endtask

  static task automatic test_regs_b_held();
    logic [11:0] unmapped = 12'h02C;
    int unsigned hold;

    reg_write(ctx_reg(0, CTX_CTRL), 32'd0);
    reg_write(ctx_reg(1, CTX_CTRL), 32'd0);
    for (int round = 0; round < 8; round++) begin
      hold = (round < 4) ? $urandom_range(1, 8) : $urandom_range(20, 300);

      // One register twice: the later value stays
      b_held_pair(REG_IRQ_ENABLE, 32'h0000_0013, AXI_RESP_OKAY, REG_IRQ_ENABLE, 32'h0000_000c,
                  AXI_RESP_OKAY, hold);
      reg_expect(REG_IRQ_ENABLE, 32'h0000_000c);

      // OKAY then SLVERR, and SLVERR then OKAY
      b_held_pair(ctx_reg(round % 2, CTX_RING_HI), 32'(round) << 8 | 32'h5a, AXI_RESP_OKAY,
                  unmapped, '1, AXI_RESP_SLVERR, hold);
      reg_expect(ctx_reg(round % 2, CTX_RING_HI), 32'(round) << 8 | 32'h5a);
      b_held_pair(unmapped, '1, AXI_RESP_SLVERR, REG_IRQ_ENABLE, 32'(round + 1), AXI_RESP_OKAY,
                  hold);
      reg_expect(REG_IRQ_ENABLE, 32'(round + 1));

      // Two registers of one context
      b_held_pair(ctx_reg(1, CTX_PROD), 32'(round + 7), AXI_RESP_OKAY, ctx_reg(1, CTX_RING_SIZE),
                  32'd4, AXI_RESP_OKAY, hold);
      reg_expect(ctx_reg(1, CTX_PROD), 32'(round + 7), 32'h0000_ffff);
      reg_expect(ctx_reg(1, CTX_RING_SIZE), 32'd4, 32'h0000_000f);
    end
    reg_write(REG_IRQ_ENABLE, 32'd0);
  endtask
