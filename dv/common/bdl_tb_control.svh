// ============================================================================
// bdl_tb_control.svh : run control and register access of the testbenches
// ============================================================================

  // The including module declares TbName, WatchdogCycles, clk, rst_n, cycle
  // and the register host u_host.

  // ==========================================================================
  // Run control
  // ==========================================================================
  string           test_name      = "none";
  int unsigned     seed           = 1;
  longint unsigned watchdog_limit = WatchdogCycles;

  task automatic fail(input string msg);
    $fatal(1, "FAIL %s %s: %s (cycle %0d)", TbName, test_name, msg, cycle);
  endtask

  task automatic measured(input string name, input longint value);
    $display("MEASURED %s %0d", name, value);
  endtask

  initial begin
    longint unsigned limit;
    if ($value$plusargs("watchdog=%d", limit)) watchdog_limit = limit;
    wait (cycle >= watchdog_limit);
    fail($sformatf("watchdog expired after %0d cycles", watchdog_limit));
  end

  // ==========================================================================
  // Register access
  // ==========================================================================
  bit              reg_lock  = 1'b0;
  longint unsigned reg_start = 0;

  task automatic reg_access_begin();
    while (reg_lock) @(posedge clk);
    reg_lock  = 1'b1;
    reg_start = cycle;
  endtask

  // A register port that never answers ends the test early
  always @(posedge clk) begin
    if (reg_lock && rst_n && cycle - reg_start > 5000) fail("register port gave no response");
  end

  task automatic reg_write_resp(input logic [11:0] addr, input logic [31:0] data,
                                input logic [3:0] strb, output logic [1:0] resp);
    bit ok;
    reg_access_begin();
    u_host.write({20'd0, addr}, data, strb, resp, ok);
    reg_lock = 1'b0;
    if (!ok) fail($sformatf("register write %h cut by reset", addr));
  endtask

  task automatic reg_read_resp(input logic [11:0] addr, output logic [31:0] data,
                               output logic [1:0] resp);
    bit ok;
    reg_access_begin();
    u_host.read({20'd0, addr}, data, resp, ok);
    reg_lock = 1'b0;
    if (!ok) fail($sformatf("register read %h cut by reset", addr));
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    reg_write_resp(addr, data, 4'hf, resp);
    if (resp != AXI_RESP_OKAY) fail($sformatf("register write %h got response %0d", addr, resp));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    reg_read_resp(addr, data, resp);
    if (resp != AXI_RESP_OKAY) fail($sformatf("register read %h got response %0d", addr, resp));
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] value,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) != (value & mask)) begin
      fail($sformatf("register %h reads %h, expected %h under mask %h", addr, data, value, mask));
    end
  endtask

  function automatic logic [11:0] ctx_reg(input int k, input logic [11:0] offset);
    return REG_CTX_BASE + REG_CTX_STRIDE * 12'(k) + offset;
  endfunction
