// ============================================================================
// bdl_axil_host.sv : AXI4-Lite host bus-functional model
// ============================================================================

module bdl_axil_host
  import bdl_pkg::*;
#(
    parameter type axil_req_t = bdl_axil_req_t,
    parameter type axil_rsp_t = bdl_axil_rsp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    output axil_req_t axil_req_o,
    input  axil_rsp_t axil_rsp_i
);

  // Random handshake delays are drawn from 0 .. max_delay cycles
  int unsigned        max_delay;

  // Writes started address first, data first and both together
  int unsigned        writes_aw_first;
  int unsigned        writes_w_first;
  int unsigned        writes_together;

  logic               aw_valid;
  logic        [31:0] aw_addr;
  logic               w_valid;
  logic        [31:0] w_data;
  logic        [ 3:0] w_strb;
  logic               b_ready;
  logic               ar_valid;
  logic        [31:0] ar_addr;
  logic               r_ready;

  initial begin
    max_delay = 3;
    writes_aw_first = 0;
    writes_w_first = 0;
    writes_together = 0;
    aw_valid  = 1'b0;
    aw_addr   = '0;
    w_valid   = 1'b0;
    w_data    = '0;
    w_strb    = '0;
    b_ready   = 1'b0;
    ar_valid  = 1'b0;
    ar_addr   = '0;
    r_ready   = 1'b0;
  end

  always_comb begin
    axil_req_o         = '0;
    axil_req_o.awaddr  = aw_addr;
    axil_req_o.awvalid = aw_valid;
    axil_req_o.wdata   = w_data;
    axil_req_o.wstrb   = w_strb;
    axil_req_o.wvalid  = w_valid;
    axil_req_o.bready  = b_ready;
    axil_req_o.araddr  = ar_addr;
    axil_req_o.arvalid = ar_valid;
    axil_req_o.rready  = r_ready;
  end

  // --------------------------------------------------------------------------
  // Channel tasks
  // --------------------------------------------------------------------------
  function automatic int unsigned draw_delay();
    return (max_delay == 0) ? 0 : $urandom_range(0, max_delay);
  endfunction

  task automatic set_max_delay(input int unsigned cycles);
    max_delay = cycles;
  endtask

  // Each wait ends early, with ok cleared, when reset is seen at a clock edge
  task automatic send_aw(input logic [31:0] addr, input int unsigned cycles, output bit ok);
    repeat (cycles) @(posedge clk_i);
    aw_addr  <= addr;
    aw_valid <= 1'b1;
    do @(posedge clk_i); while (rst_ni && !axil_rsp_i.awready);
    aw_valid <= 1'b0;
    aw_addr  <= '0;
    ok = rst_ni;
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb, input int unsigned cycles,
                        output bit ok);
    repeat (cycles) @(posedge clk_i);
    w_data  <= data;
    w_strb  <= strb;
    w_valid <= 1'b1;
    do @(posedge clk_i); while (rst_ni && !axil_rsp_i.wready);
    w_valid <= 1'b0;
    w_data  <= '0;
    w_strb  <= '0;
    ok = rst_ni;
  endtask

  task automatic take_b(input int unsigned cycles, output logic [1:0] resp, output bit ok);
    repeat (cycles) @(posedge clk_i);
    b_ready <= 1'b1;
    do @(posedge clk_i); while (rst_ni && !axil_rsp_i.bvalid);
    resp = axil_rsp_i.bresp;
    b_ready <= 1'b0;
    ok = rst_ni;
  endtask

  // --------------------------------------------------------------------------
  // Transactions
  // --------------------------------------------------------------------------
  // AW and W start after independent delays, so either may lead
  task automatic write(input logic [31:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [1:0] resp, output bit ok);
    int unsigned aw_delay;
    int unsigned w_delay;
    bit          aw_ok;
    bit          w_ok;
    aw_delay = draw_delay();
    w_delay  = draw_delay();
    if (aw_delay < w_delay) writes_aw_first++;
    else if (aw_delay > w_delay) writes_w_first++;
    else writes_together++;
    fork
      send_aw(addr, aw_delay, aw_ok);
      send_w(data, strb, w_delay, w_ok);
    join
    resp = 2'bxx;
    ok   = 1'b0;
    if (aw_ok && w_ok) begin
      take_b(draw_delay(), resp, ok);
    end
  endtask

  task automatic read(input logic [31:0] addr, output logic [31:0] data, output logic [1:0] resp,
                      output bit ok);
    repeat (draw_delay()) @(posedge clk_i);
    ar_addr  <= addr;
    ar_valid <= 1'b1;
    do @(posedge clk_i); while (rst_ni && !axil_rsp_i.arready);
    ar_valid <= 1'b0;
    ar_addr  <= '0;
    data = 'x;
    resp = 2'bxx;
    ok   = 1'b0;
    if (rst_ni) begin
      repeat (draw_delay()) @(posedge clk_i);
      r_ready <= 1'b1;
      do @(posedge clk_i); while (rst_ni && !axil_rsp_i.rvalid);
      data = axil_rsp_i.rdata;
      resp = axil_rsp_i.rresp;
      r_ready <= 1'b0;
      ok = rst_ni;
    end
  endtask

  // --------------------------------------------------------------------------
  // Subordinate rules
  // --------------------------------------------------------------------------
  a_b_stable :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    axil_rsp_i.bvalid && !b_ready |=> axil_rsp_i.bvalid && $stable(
      axil_rsp_i.bresp
  ));

  a_r_stable :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    axil_rsp_i.rvalid && !r_ready |=> axil_rsp_i.rvalid && $stable(
      axil_rsp_i.rdata
  ) && $stable(
      axil_rsp_i.rresp
  ));

  a_ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !axil_rsp_i.awready && !axil_rsp_i.wready &&
                   !axil_rsp_i.arready && !axil_rsp_i.bvalid && !axil_rsp_i.rvalid);

endmodule
