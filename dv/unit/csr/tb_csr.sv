// ============================================================================
// tb_csr.sv : register block, key slots and fault testbench
// ============================================================================

module tb_csr;
  import bdl_pkg::*;

  localparam bdl_cfg_t Cfg = BDL_CFG_DEFAULT;
  localparam int unsigned WatchdogCycles = 500_000;
  localparam int unsigned RandomOps = 4000;
  localparam logic [1:0] OKAY = AXI_RESP_OKAY;
  localparam logic [1:0] SLVERR = AXI_RESP_SLVERR;
  localparam int unsigned ReadPorts = NUM_CTX * 2;

  // ==========================================================================
  // Clock, reset and units
  // ==========================================================================
  logic clk;
  logic rst_raw_n;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  bdl_axil_req_t                      axil_req;
  bdl_axil_rsp_t                      axil_rsp;
  bdl_ring_cfg_t [  NUM_CTX-1:0]      ring_cfg;
  bdl_ring_sts_t [  NUM_CTX-1:0]      ring_sts;
  bdl_key_wr_t                        key_wr;
  logic          [ NUM_KEYS-1:0]      key_clear;
  logic          [ NUM_KEYS-1:0]      key_valid;
  slot_info_t    [MAX_SLOTS-1:0]      slot_info;
  logic                               alarm;
  logic          [  FAULT_W-1:0]      alarm_cause;
  logic                               alarm_clear;
  logic                               irq_done;
  logic                               irq_error;
  logic          [  FAULT_W-1:0]      fault;
  logic                               csr_fault;
  logic          [  FAULT_W-1:0]      fault_in;
  logic          [ReadPorts-1:0][2:0] rd_slot;
  key_t          [ReadPorts-1:0]      rd_data;
  logic          [ReadPorts-1:0]      rd_valid;
  bdl_key_res_t  [  NUM_CTX-1:0]      res;
  logic          [  NUM_CTX-1:0]      res_busy;
  logic          [  NUM_CTX-1:0]      res_end;
  logic          [  NUM_CTX-1:0]      res_write;
  key_t          [  NUM_CTX-1:0]      res_digest;
  logic          [  NUM_CTX-1:0]      res_commit;
  logic          [  NUM_CTX-1:0]      res_abort;
  logic          [  NUM_CTX-1:0]      res_intact;
  logic          [  NUM_CTX-1:0]      res_written;
  logic          [  NUM_CTX-1:0]      res_fault;

  bdl_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_raw_n),
      .rst_no(rst_n)
  );

  bdl_axil_host u_host (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .axil_req_o(axil_req),
      .axil_rsp_i(axil_rsp)
  );

  bdl_csr #(
      .Cfg(Cfg)
  ) u_csr (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .axil_req_i   (axil_req),
      .axil_rsp_o   (axil_rsp),
      .ring_cfg_o   (ring_cfg),
      .ring_sts_i   (ring_sts),
      .key_wr_o     (key_wr),
      .key_clear_o  (key_clear),
      .key_valid_i  (key_valid),
      .slot_info_i  (slot_info),
      .alarm_i      (alarm),
      .alarm_cause_i(alarm_cause),
      .alarm_clear_o(alarm_clear),
      .irq_done_o   (irq_done),
      .irq_error_o  (irq_error),
      .fault_o      (csr_fault)
  );

  bdl_keyslot u_keyslot (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .key_wr_i   (key_wr),
      .clear_i    (key_clear),
      .clear_all_i(alarm),
      .valid_o    (key_valid),
      .rd_slot_i    (rd_slot),
      .rd_data_o    (rd_data),
      .rd_valid_o   (rd_valid),
      .res_i        (res),
      .res_busy_o   (res_busy),
      .res_end_i    (res_end),
      .res_write_i  (res_write),
      .res_digest_i (res_digest),
      .res_commit_i (res_commit),
      .res_abort_i  (res_abort),
      .res_intact_o (res_intact),
      .res_written_o(res_written),
      .res_fault_o  (res_fault)
  );

  assign fault_in = fault | (FAULT_W'(csr_fault) << FAULT_CSR);

  bdl_fault #(
      .Causes(FAULT_W)
  ) u_fault (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .fault_i(fault_in),
      .clear_i(alarm_clear),
      .alarm_o(alarm),
      .cause_o(alarm_cause)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================
  int unsigned                errors;
  int unsigned                checks;

  logic        [         4:0] m_irq_enable;
  logic        [         4:0] m_irq_status;
  logic        [        63:0] m_base       [ NUM_CTX];
  logic        [         3:0] m_log2       [ NUM_CTX];
  logic        [        15:0] m_prod       [ NUM_CTX];
  logic                       m_run        [ NUM_CTX];
  int unsigned                m_aborts     [ NUM_CTX];
  int unsigned                m_cons_writes[ NUM_CTX];
  logic        [        15:0] m_cons_value [ NUM_CTX];
  logic        [         1:0] m_cons_strb  [ NUM_CTX];
  key_t                       m_key        [NUM_KEYS];
  logic        [        15:0] m_written    [NUM_KEYS];
  logic        [NUM_KEYS-1:0] m_valid;
  logic                       m_alarm;
  logic        [ FAULT_W-1:0] m_cause;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR at %0t: %s", $time, what);
    end
  endtask

  task automatic model_reset();
    m_irq_enable = '0;
    m_irq_status = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      m_base[ctx] = '0;
      m_log2[ctx] = '0;
      m_prod[ctx] = '0;
      m_run[ctx]  = 1'b0;
    end
    for (int slot = 0; slot < NUM_KEYS; slot++) begin
      m_key[slot]     = '0;
      m_written[slot] = '0;
    end
    m_valid = '0;
    m_alarm = 1'b0;
    m_cause = '0;
  endtask

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strb[lane] ? data[8*lane+:8] : old[8*lane+:8];
    end
    return result;
  endfunction

  // Register classes, by word address
  typedef enum int {
    K_NONE,
    K_GLOBAL,
    K_CTX,
    K_KEY
  } kind_e;

  function automatic kind_e kind_of(input logic [11:0] addr);
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    if (word >= 12'h800 && word < 12'hA00) return K_KEY;
    if (word >= 12'h100 && word < 12'h180) return (word[5:0] < 6'h20) ? K_CTX : K_NONE;
    if (word inside {12'h000, 12'h004, 12'h008, 12'h010, 12'h014, 12'h018, 12'h01C, 12'h020, 12'h024,
                     12'h028}) begin
      return K_GLOBAL;
    end
    return K_NONE;
  endfunction

  function automatic logic [31:0] expect_read(input logic [11:0] addr, output logic [1:0] resp);
    logic [11:0] word;
    int          ctx;
    word = {addr[11:2], 2'b00};
    ctx  = int'(word[6]);
    resp = OKAY;
    unique case (kind_of(
        addr
    ))
      K_NONE: begin
        resp = SLVERR;
        return '0;
      end
      K_KEY: return '0;
      K_CTX: begin
        unique case (word[5:0])
          6'h00:   return m_base[ctx][31:0];
          6'h04:   return m_base[ctx][63:32];
          6'h08:   return 32'(m_log2[ctx]);
          6'h0C:   return 32'(m_prod[ctx]);
          6'h10:   return 32'(ring_sts[ctx].cons_idx);
          6'h14:   return 32'(m_run[ctx]);
          6'h18: begin
            return {
              ring_sts[ctx].err_idx,
              8'(ring_sts[ctx].err_code),
              6'h0,
              ring_sts[ctx].halted,
              ring_sts[ctx].busy
            };
          end
          default: return ring_sts[ctx].last_cycles;
        endcase
      end
      default: begin
        unique case (word)
          12'h000: return 32'h4244_4C45;
          12'h004: return 32'h0001_0501;
          12'h008: return {16'h0, 8'd8, 4'd2, Cfg.num_slots};
          12'h010: return 32'(m_irq_status);
          12'h014: return 32'(m_irq_enable);
          12'h018: return {19'h0, m_cause, 3'b000, m_alarm};
          12'h01C: begin
            logic [31:0] value;
            for (int slot = 0; slot < 8; slot++) begin
              value[4*slot+:4] = {
                slot_info[slot].owner, slot_info[slot].curve[0], 2'(slot_info[slot].state)
              };
            end
            return value;
          end
          12'h020: return 32'(m_valid);
          // Two bits of curve per slot, 0 for an EMPTY slot whatever its curve field
          12'h028: begin
            logic [31:0] value;
            value = '0;
            for (int slot = 0; slot < 8; slot++) begin
              if (slot_info[slot].state != SLOT_EMPTY) value[2*slot+:2] = 2'(slot_info[slot].curve);
            end
            return value;
          end
          default: return '0;
        endcase
      end
    endcase
  endfunction

  // Applies a write to the model and returns the expected response
  function automatic logic [1:0] model_write(input logic [11:0] addr, input logic [31:0] data,
                                             input logic [3:0] strb);
    logic [11:0] word;
    int          ctx;
    logic        locked;
    logic [31:0] value;
    word = {addr[11:2], 2'b00};
    ctx  = int'(word[6]);
    unique case (kind_of(
        addr
    ))
      K_NONE: return SLVERR;
      K_KEY: begin
        int slot;
        int index;
        if (strb != 4'hF) return SLVERR;
        slot  = int'(word[8:6]);
        index = int'(word[5:2]);
        if (!m_alarm) begin
          m_key[slot][32*index+:32] = data;
          if (index == 0) m_written[slot] = 16'h0001;
          else m_written[slot][index] = 1'b1;
          m_valid[slot] = (index == 15 && m_written[slot] == 16'hFFFF);
          if (m_valid[slot]) m_written[slot] = '0;
        end
        return OKAY;
      end
      K_CTX: begin
        locked = m_run[ctx] || ring_sts[ctx].busy;
        unique case (word[5:0])
          6'h00:   if (!locked) m_base[ctx][31:0] = merge(m_base[ctx][31:0], data, strb) & ~32'h3F;
          6'h04:   if (!locked) m_base[ctx][63:32] = merge(m_base[ctx][63:32], data, strb);
          6'h08:   if (!locked && strb[0]) m_log2[ctx] = (data[3:0] > 12) ? 4'd12 : data[3:0];
          6'h0C: begin
            value = merge(32'(m_prod[ctx]), data, strb);
            m_prod[ctx] = value[15:0];
          end
          // Passed to the ring whatever RUN and busy are. The ring decides,
          // and merges the strobed bytes into its own index.
          6'h10: begin
            m_cons_writes[ctx]++;
            m_cons_value[ctx] = data[15:0];
            m_cons_strb[ctx]  = strb[1:0];
          end
          6'h14: begin
            if (strb != 4'hF) return SLVERR;
            m_run[ctx] = data[0];
            if (data[1]) m_aborts[ctx]++;
          end
          default: ;
        endcase
        return OKAY;
      end
      default: begin
        unique case (word)
          12'h010: if (strb[0]) m_irq_status = m_irq_status & ~data[4:0];
          12'h014: if (strb[0]) m_irq_enable = data[4:0];
          12'h018: begin
            if (strb[0] && data[0]) begin
              m_alarm = 1'b0;
              m_cause = '0;
            end
          end
          12'h024: begin
            if (strb[0]) begin
              for (int slot = 0; slot < NUM_KEYS; slot++) begin
                if (data[slot]) begin
                  m_key[slot]     = '0;
                  m_written[slot] = '0;
                  m_valid[slot]   = 1'b0;
                end
              end
            end
          end
          default: ;
        endcase
        return OKAY;
      end
    endcase
  endfunction

  task automatic model_fault(input logic [FAULT_W-1:0] causes);
    if (!m_alarm) m_irq_status[4] = 1'b1;
    m_alarm = 1'b1;
    m_cause = m_cause | causes;
    for (int slot = 0; slot < NUM_KEYS; slot++) begin
      m_key[slot]     = '0;
      m_written[slot] = '0;
    end
    m_valid = '0;
  endtask

  // Read selects as the key slots register them
  logic [ReadPorts-1:0][2:0] m_rd_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_rd_slot <= '0;
    end else begin
      m_rd_slot <= rd_slot;
    end
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================
  int unsigned cycle;
  int unsigned ar_cycle;
  int unsigned b_rise_cycle;
  int unsigned alarm_rise_cycle;
  int unsigned done_cycle       [NUM_CTX];
  int unsigned error_cycle      [NUM_CTX];
  int unsigned seen_aborts      [NUM_CTX];
  int unsigned seen_cons        [NUM_CTX];
  logic [15:0] seen_cons_value  [NUM_CTX];
  logic [ 1:0] seen_cons_strb   [NUM_CTX];
  int unsigned cons_cycle       [NUM_CTX];
  logic        b_seen;
  logic        alarm_seen;
  logic        copy_check;
  int unsigned copy_hits;
  logic        copy_old_valid;
  key_t        copy_old_key;

  initial begin
    cycle = 0;
    b_seen = 1'b0;
    alarm_seen = 1'b0;
    copy_check = 1'b0;
    copy_hits = 0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      seen_aborts[ctx] = 0;
      m_aborts[ctx] = 0;
      seen_cons[ctx] = 0;
      seen_cons_value[ctx] = '0;
      seen_cons_strb[ctx] = '0;
      m_cons_writes[ctx] = 0;
      m_cons_value[ctx] = '0;
      m_cons_strb[ctx] = '0;
    end
  end

  always @(posedge clk) begin
    if (axil_req.arvalid && axil_rsp.arready) ar_cycle = cycle;
    if (axil_rsp.bvalid && !b_seen) b_rise_cycle = cycle;
    b_seen = axil_rsp.bvalid;
    if (alarm && !alarm_seen) alarm_rise_cycle = cycle;
    alarm_seen = alarm;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (ring_sts[ctx].done_pulse) done_cycle[ctx] = cycle;
      if (ring_sts[ctx].error_pulse) error_cycle[ctx] = cycle;
      if (rst_n && ring_cfg[ctx].abort_req) seen_aborts[ctx]++;
      if (rst_n && ring_cfg[ctx].cons_write) begin
        seen_cons[ctx]++;
        seen_cons_value[ctx] = ring_cfg[ctx].cons_value;
        seen_cons_strb[ctx] = ring_cfg[ctx].cons_strb;
        cons_cycle[ctx] = cycle;
      end else if (ring_cfg[ctx].cons_value !== '0 || ring_cfg[ctx].cons_strb !== '0) begin
        fail($sformatf("CONS value %h, strobes %b offered to ring %0d without a write",
                       ring_cfg[ctx].cons_value, ring_cfg[ctx].cons_strb, ctx));
      end
    end

    // A copy in the word-0 cycle sees the slot as it was before the write
    if (copy_check && key_wr.valid && key_wr.word == 0 && key_wr.slot == m_rd_slot[0]) begin
      copy_hits++;
      if (rd_valid[0] !== copy_old_valid || rd_data[0] !== copy_old_key) begin
        fail("key copy in the word-0 cycle did not see the old slot");
      end
    end

    if (!rst_n && (axil_req.awvalid && axil_rsp.awready || axil_req.wvalid && axil_rsp.wready ||
                   axil_req.arvalid && axil_rsp.arready)) begin
      fail("transfer accepted in reset");
    end

    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_csr: watchdog after %0d cycles, %0d errors", cycle, errors + 1);
      $fatal(1);
    end
  end

  // ==========================================================================
  // Checks and bus helpers
  // ==========================================================================
  task automatic compare_outputs();
    checks++;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (ring_cfg[ctx].ring_base !== m_base[ctx] || ring_cfg[ctx].ring_log2 !== m_log2[ctx] ||
          ring_cfg[ctx].prod_idx !== m_prod[ctx] || ring_cfg[ctx].run !== m_run[ctx]) begin
        fail($sformatf("ring_cfg_o[%0d] differs from the model", ctx));
      end
      if (seen_cons[ctx] != m_cons_writes[ctx] || seen_cons_value[ctx] !== m_cons_value[ctx] ||
          seen_cons_strb[ctx] !== m_cons_strb[ctx]) begin
        fail($sformatf("ring %0d: %0d CONS writes, last %h/%b, expected %0d, last %h/%b", ctx,
                       seen_cons[ctx], seen_cons_value[ctx], seen_cons_strb[ctx],
                       m_cons_writes[ctx], m_cons_value[ctx], m_cons_strb[ctx]));
      end
    end
    if (irq_done !== |(m_irq_status[1:0] & m_irq_enable[1:0]) ||
        irq_error !== |(m_irq_status[4:2] & m_irq_enable[4:2])) begin
      fail("interrupt outputs differ from the model");
    end
    if (key_valid !== m_valid)
      fail($sformatf("key valid bits %h differ from the model %h", key_valid, m_valid));
    if (alarm !== m_alarm || alarm_cause !== m_cause) fail("alarm differs from the model");
    for (int port = 0; port < ReadPorts; port++) begin
      if (rd_data[port] !== m_key[m_rd_slot[port]] ||
          rd_valid[port] !== m_valid[m_rd_slot[port]]) begin
        fail($sformatf("key read port %0d differs from the model", port));
      end
    end
  endtask

  // Bus operations and output checks each run in one process of their own, so
  // the many call sites stay small after task inlining.
  logic        [11:0] write_addr_req;
  logic        [31:0] write_data_req;
  logic        [ 3:0] write_strb_req;
  logic        [11:0] read_addr_req;
  int unsigned        writes_posted;
  int unsigned        writes_done;
  int unsigned        reads_posted;
  int unsigned        reads_done;
  int unsigned        checks_posted;
  int unsigned        checks_done;

  initial begin
    writes_posted = 0;
    writes_done   = 0;
    reads_posted  = 0;
    reads_done    = 0;
    checks_posted = 0;
    checks_done   = 0;
  end

  task automatic write_check(input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strb = 4'hF);
    write_addr_req = addr;
    write_data_req = data;
    write_strb_req = strb;
    writes_posted++;
    wait (writes_done == writes_posted);
  endtask

  task automatic read_check(input logic [11:0] addr);
    read_addr_req = addr;
    reads_posted++;
    wait (reads_done == reads_posted);
  endtask

  task automatic check_outputs();
    checks_posted++;
    wait (checks_done == checks_posted);
  endtask

  initial begin : write_driver
    logic [1:0] resp;
    logic [1:0] want;
    bit         ok;
    forever begin
      wait (writes_posted != writes_done);
      u_host.write({20'h0, write_addr_req}, write_data_req, write_strb_req, resp, ok);
      if (!ok) begin
        fail($sformatf("write to %03h did not complete", write_addr_req));
      end else begin
        want = model_write(write_addr_req, write_data_req, write_strb_req);
        if (resp !== want) begin
          fail($sformatf("write %03h: resp %0d, expected %0d", write_addr_req, resp, want));
        end
      end
      writes_done++;
    end
  end

  initial begin : read_driver
    logic [31:0] data;
    logic [31:0] want;
    logic [ 1:0] resp;
    logic [ 1:0] want_resp;
    bit          ok;
    forever begin
      wait (reads_posted != reads_done);
      u_host.read({20'h0, read_addr_req}, data, resp, ok);
      if (!ok) begin
        fail($sformatf("read of %03h did not complete", read_addr_req));
      end else begin
        want = expect_read(read_addr_req, want_resp);
        if (resp !== want_resp || data !== want) begin
          fail($sformatf(
               "read %03h: %08h resp %0d, expected %08h resp %0d",
               read_addr_req,
               data,
               resp,
               want,
               want_resp
               ));
        end
      end
      reads_done++;
    end
  end

  initial begin : output_checker
    forever begin
      wait (checks_posted != checks_done);
      compare_outputs();
      checks_done++;
    end
  end

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic pulse_fault(input logic [FAULT_W-1:0] causes);
    fault <= causes;
    @(posedge clk);
    fault <= '0;
    model_fault(causes);
    idle(2);
  endtask

  task automatic randomize_inputs();
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ring_sts[ctx].cons_idx    <= 16'($urandom);
      ring_sts[ctx].busy        <= ($urandom_range(0, 3) == 0);
      ring_sts[ctx].halted      <= 1'($urandom);
      ring_sts[ctx].err_code    <= status_e'($urandom_range(0, 9));
      ring_sts[ctx].err_idx     <= 16'($urandom);
      ring_sts[ctx].last_cycles <= $urandom;
    end
    for (int slot = 0; slot < MAX_SLOTS; slot++) begin
      slot_info[slot] <= '{
          state: slot_state_e'($urandom_range(0, 2)),
          curve: curve_e'($urandom_range(0, 2)),
          owner: 1'($urandom)
      };
    end
    for (int port = 0; port < ReadPorts; port++) rd_slot[port] <= 3'($urandom);
    @(posedge clk);
  endtask

  // Addresses drawn by the random phase
  localparam logic [11:0] Globals[10] = '{
      12'h000,
      12'h004,
      12'h008,
      12'h010,
      12'h014,
      12'h018,
      12'h01C,
      12'h020,
      12'h024,
      12'h028
  };
  localparam logic [11:0] Unmapped[10] = '{
      12'h00C,
      12'h02C,
      12'h0FC,
      12'h120,
      12'h13C,
      12'h160,
      12'h180,
      12'h7FC,
      12'hA00,
      12'hFFC
  };

  function automatic logic [11:0] random_addr();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 25) return Globals[$urandom_range(0, 9)];
    if (pick < 65) return 12'h100 + 12'(64 * $urandom_range(0, 1)) + 12'(4 * $urandom_range(0, 7));
    if (pick < 90) return 12'h800 + 12'(64 * $urandom_range(0, 7)) + 12'(4 * $urandom_range(0, 15));
    if (pick < 95) return Unmapped[$urandom_range(0, 9)];
    return 12'($urandom) & 12'hFFC;
  endfunction

  function automatic logic [3:0] random_strb();
    return ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF;
  endfunction

  // Reads that a concurrent write cannot change
  function automatic bit independent(input logic [11:0] write_addr, input logic [11:0] read_addr);
    logic [11:0] read_word;
    read_word = {read_addr[11:2], 2'b00};
    return ({write_addr[11:2], 2'b00} != read_word) &&
           !(read_word inside {12'h010, 12'h018, 12'h020});
  endfunction

  task automatic write_key(input int slot, input key_t value);
    for (int index = 0; index < 16; index++) begin
      write_check(12'h800 + 12'(64 * slot) + 12'(4 * index), value[32*index+:32]);
    end
  endtask

  function automatic key_t random_key();
    key_t value;
    for (int index = 0; index < 16; index++) value[32*index+:32] = $urandom;
    return value;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_reset_values();
    for (int index = 0; index < 10; index++) read_check(Globals[index]);
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      for (int reg_index = 0; reg_index < 8; reg_index++) begin
        read_check(12'h100 + 12'(64 * ctx) + 12'(4 * reg_index));
      end
    end
    check_outputs();
  endtask

  task automatic test_unmapped();
    for (int index = 0; index < 10; index++) begin
      read_check(Unmapped[index]);
      write_check(Unmapped[index], $urandom);
      read_check(Unmapped[index]);
    end
    check_outputs();
  endtask

  task automatic test_read_only();
    logic [11:0] ro[9] = '{
        12'h000, 12'h004, 12'h008, 12'h01C, 12'h020, 12'h028, 12'h11C, 12'h118, 12'h15C
    };
    for (int index = 0; index < 9; index++) begin
      write_check(ro[index], 32'hFFFF_FFFF);
      read_check(ro[index]);
    end
    write_check(12'h024, 32'h0);
    read_check(12'h024);
    check_outputs();
  endtask

  // Slot states of each curve, with literal expectations for the model too
  task automatic slot_pattern(input slot_state_e state, input int curve_step,
                              input logic [31:0] want_state, input logic [31:0] want_curve);
    logic [1:0] resp;
    slot_info_t [MAX_SLOTS-1:0] pattern;
    for (int slot = 0; slot < MAX_SLOTS; slot++) begin
      pattern[slot] = '{
          state: state,
          curve: curve_e'((curve_step == 0) ? 2 : (slot % 3)),
          owner: (curve_step == 0) ? 1'b1 : 1'(slot % 2)
      };
    end
    slot_info <= pattern;
    @(posedge clk);
    if (expect_read(12'h01C, resp) !== want_state) fail("slot state model disagrees");
    if (expect_read(12'h028, resp) !== want_curve) fail("slot curve model disagrees");
    read_check(12'h01C);
    read_check(12'h028);
    write_check(12'h028, 32'hFFFF_FFFF);
    read_check(12'h028);
  endtask

  task automatic test_slot_curve();
    slot_pattern(SLOT_READY, 0, 32'hAAAA_AAAA, 32'h0000_AAAA);
    slot_pattern(SLOT_BUILDING, 0, 32'h9999_9999, 32'h0000_AAAA);
    slot_pattern(SLOT_EMPTY, 0, 32'h8888_8888, 32'h0000_0000);
    slot_pattern(SLOT_BUILDING, 1, 32'hD195_91D1, 32'h0000_4924);
    slot_pattern(SLOT_READY, 1, 32'hE2A6_A2E2, 32'h0000_4924);
    slot_info <= '0;
    @(posedge clk);
    read_check(12'h028);
    check_outputs();
  endtask

  task automatic test_read_write();
    for (int round = 0; round < 40; round++) begin
      logic [11:0] base;
      base = 12'h100 + 12'(64 * (round % 2));
      for (int reg_index = 0; reg_index < 4; reg_index++) begin
        write_check(base + 12'(4 * reg_index), $urandom, random_strb());
        read_check(base + 12'(4 * reg_index));
      end
      write_check(12'h014, $urandom, random_strb());
      read_check(12'h014);
      check_outputs();
    end

    // Size saturates at 12
    for (int value = 0; value < 16; value++) begin
      write_check(12'h108, 32'(value) | 32'hFFF0_0000);
      read_check(12'h108);
    end
    check_outputs();
  endtask

  task automatic test_ring_lock();
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      logic [11:0] base;
      base = 12'h100 + 12'(64 * ctx);
      write_check(base + 12'h14, 32'h1);
      write_check(base + 12'h00, 32'h1234_5678);
      write_check(base + 12'h04, 32'h9ABC_DEF0);
      write_check(base + 12'h08, 32'h5);
      write_check(base + 12'h0C, 32'h4321);
      for (int reg_index = 0; reg_index < 6; reg_index++) read_check(base + 12'(4 * reg_index));
      check_outputs();

      write_check(base + 12'h14, 32'h0);
      ring_sts[ctx].busy <= 1'b1;
      @(posedge clk);
      write_check(base + 12'h00, 32'hFFFF_FFC0);
      write_check(base + 12'h08, 32'h3);
      read_check(base + 12'h00);
      read_check(base + 12'h08);
      ring_sts[ctx].busy <= 1'b0;
      @(posedge clk);
      write_check(base + 12'h00, 32'hFFFF_FFFF);
      write_check(base + 12'h04, 32'h0000_0001);
      write_check(base + 12'h08, 32'h3);
      for (int reg_index = 0; reg_index < 6; reg_index++) read_check(base + 12'(4 * reg_index));
      check_outputs();
    end
  endtask

  // Each CONS write reaches its ring once, in the cycle before BVALID rises,
  // with its low half-word and byte strobes, whatever RUN and busy are
  task automatic test_cons_write();
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      logic [11:0] cons;
      logic [11:0] ctrl;
      logic [ 3:0] strb;
      cons = 12'h110 + 12'(64 * ctx);
      ctrl = 12'h114 + 12'(64 * ctx);
      write_check(ctrl, 32'h0);
      ring_sts[ctx].busy     <= 1'b0;
      ring_sts[ctx].cons_idx <= 16'ha55a;
      @(posedge clk);
      write_check(cons, 32'hdead_1234);
      idle(1);
      if (cons_cycle[ctx] != b_rise_cycle - 1) begin
        fail($sformatf("CONS write of ring %0d reached it %0d cycles before BVALID", ctx,
                       b_rise_cycle - cons_cycle[ctx]));
      end
      for (int pattern = 0; pattern < 16; pattern++) begin
        strb = 4'(pattern);
        ring_sts[ctx].cons_idx <= 16'($urandom);
        @(posedge clk);
        write_check(cons, $urandom, strb);
        read_check(cons);
      end
      write_check(ctrl, 32'h1);
      write_check(cons, 32'h0000_0042);
      write_check(ctrl, 32'h0);
      ring_sts[ctx].busy <= 1'b1;
      @(posedge clk);
      write_check(cons, 32'h0000_4200);
      ring_sts[ctx].busy <= 1'b0;
      @(posedge clk);
      read_check(cons);
      check_outputs();
    end
  endtask

  task automatic test_ctrl();
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      logic [11:0] ctrl;
      ctrl = 12'h114 + 12'(64 * ctx);
      write_check(ctrl, 32'h3);
      read_check(ctrl);
      write_check(ctrl, 32'h2);
      read_check(ctrl);
      for (int strb = 0; strb < 15; strb++) begin
        write_check(ctrl, 32'h3, 4'(strb));
        read_check(ctrl);
      end
      write_check(ctrl, 32'h1);
      write_check(ctrl, 32'h0);
      idle(2);
      if (seen_aborts[ctx] != m_aborts[ctx]) begin
        fail($sformatf(
             "abort pulses of context %0d: %0d, expected %0d", ctx, seen_aborts[ctx], m_aborts[ctx]
             ));
      end
      check_outputs();
    end
  endtask

  task automatic test_irq();
    write_check(12'h014, 32'h1F);
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ring_sts[ctx].done_pulse <= 1'b1;
      @(posedge clk);
      ring_sts[ctx].done_pulse <= 1'b0;
      m_irq_status[ctx] = 1'b1;
      @(posedge clk);
      check_outputs();
      ring_sts[ctx].error_pulse <= 1'b1;
      @(posedge clk);
      ring_sts[ctx].error_pulse <= 1'b0;
      m_irq_status[2+ctx] = 1'b1;
      @(posedge clk);
      check_outputs();
    end
    read_check(12'h010);

    // Every enable pattern against every status pattern
    for (int enable = 0; enable < 32; enable += 3) begin
      write_check(12'h014, 32'(enable));
      check_outputs();
    end
    write_check(12'h010, 32'h1F, 4'hE);
    read_check(12'h010);
    write_check(12'h014, 32'h1F);
    for (int bit_index = 0; bit_index < 4; bit_index++) begin
      write_check(12'h010, 32'(1 << bit_index));
      read_check(12'h010);
      check_outputs();
    end
  endtask

  // Sweeps an event across the W1C write so that one trial lands in its cycle
  task automatic test_set_wins();
    int unsigned same_cycle;
    u_host.set_max_delay(0);
    for (int source = 0; source < 3; source++) begin
      same_cycle = 0;
      for (int offset = 0; offset < 6; offset++) begin
        int unsigned event_cycle;
        int          irq_bit;
        irq_bit = (source == 0) ? 0 : (source == 1) ? 3 : 4;

        // Set the bit first
        if (source == 0) ring_sts[0].done_pulse <= 1'b1;
        else if (source == 1) ring_sts[1].error_pulse <= 1'b1;
        else fault <= 4'b0100;
        @(posedge clk);
        ring_sts[0].done_pulse  <= 1'b0;
        ring_sts[1].error_pulse <= 1'b0;
        fault                   <= '0;
        if (source == 2) model_fault(4'b0100);
        idle(2);
        if (source == 2) begin
          write_check(12'h018, 32'h1);
          idle(1);
          m_irq_status[4] = 1'b1;
        end
        m_irq_status[irq_bit] = 1'b1;
        read_check(12'h010);

        // Clear it while the event repeats
        fork
          write_check(12'h010, 32'(1 << irq_bit));
          begin
            idle(offset);
            if (source == 0) ring_sts[0].done_pulse <= 1'b1;
            else if (source == 1) ring_sts[1].error_pulse <= 1'b1;
            else fault <= 4'b0100;
            @(posedge clk);
            ring_sts[0].done_pulse  <= 1'b0;
            ring_sts[1].error_pulse <= 1'b0;
            fault                   <= '0;
          end
        join
        idle(3);
        if (source == 2) model_fault(4'b0100);
        event_cycle = (source == 0) ? done_cycle[0] : (source == 1) ? error_cycle[1] :
                      alarm_rise_cycle;
        m_irq_status[irq_bit] = (event_cycle >= b_rise_cycle - 1);
        if (event_cycle == b_rise_cycle - 1) same_cycle++;
        read_check(12'h010);
        check_outputs();
        write_check(12'h010, 32'h1F);
        if (source == 2) write_check(12'h018, 32'h1);
      end
      if (same_cycle == 0) fail($sformatf("set-wins sweep %0d never met the write cycle", source));
    end
    u_host.set_max_delay(3);
    check_outputs();
  endtask

  task automatic test_read_during_write();
    int unsigned same_cycle;
    same_cycle = 0;
    u_host.set_max_delay(0);
    for (int offset = 0; offset < 5; offset++) begin
      logic [31:0] data;
      logic [ 1:0] resp;
      logic [ 4:0] old_value;
      logic [ 4:0] new_value;
      bit          read_ok;
      old_value = m_irq_enable;
      new_value = ~old_value;
      fork
        write_check(12'h014, 32'(new_value));
        begin
          idle(offset);
          u_host.read(32'h014, data, resp, read_ok);
        end
      join
      idle(1);
      if (ar_cycle == b_rise_cycle - 1) same_cycle++;
      if (!read_ok || resp !== OKAY ||
          data !== 32'((ar_cycle <= b_rise_cycle - 1) ? old_value : new_value)) begin
        fail($sformatf("read during write, offset %0d: %08h", offset, data));
      end
    end
    if (same_cycle == 0) fail("read-during-write sweep never met the write cycle");
    u_host.set_max_delay(3);
  endtask

  task automatic test_alarm();
    for (int cause = 0; cause < FAULT_W; cause++) begin
      pulse_fault(FAULT_W'(1 << cause));
      read_check(12'h018);
      read_check(12'h010);
      check_outputs();
      write_check(12'h018, 32'hFFFF_FFFE);
      read_check(12'h018);
      write_check(12'h018, 32'h1, 4'hE);
      read_check(12'h018);
      write_check(12'h018, 32'h1);
      read_check(12'h018);
      check_outputs();
    end

    // The mask cause reads as ALARM bit 12
    pulse_fault(FAULT_W'(1) << FAULT_MASK);
    read_check(12'h018);
    begin
      logic [31:0] data;
      logic [ 1:0] resp;
      bit          read_ok;
      u_host.read(32'h018, data, resp, read_ok);
      if (!read_ok || data !== 32'h0000_1001) fail($sformatf("mask cause reads %08h", data));
    end
    write_check(12'h018, 32'h1);
    read_check(12'h018);

    // A fault in the clear cycle survives
    fork
      write_check(12'h018, 32'h1);
      begin
        @(posedge alarm_clear);
        fault <= 4'b1000;
        @(posedge clk);
        fault <= '0;
      end
    join
    model_fault(4'b1000);
    idle(2);
    read_check(12'h018);
    check_outputs();
    write_check(12'h018, 32'h1);
    write_check(12'h010, 32'h1F);
    check_outputs();
  endtask

  // A forced illegal write state raises the register-port cause and writes
  // nothing; the port then works as before
  localparam logic [3:0] IllegalWriteStates[3] = '{4'b0001, 4'b0111, 4'b1110};
  logic [3:0] forced_state;

  task automatic test_illegal_state();
    key_t value;
    value = {16{$urandom}};
    write_key(2, value);
    check_outputs();
    foreach (IllegalWriteStates[i]) begin
      idle(3);
      forced_state = IllegalWriteStates[i];
      @(negedge clk);
      force u_csr.write_state_q = forced_state;
      #1;
      release u_csr.write_state_q;
      @(posedge clk);
      #1;
      if (u_csr.write_state_q != 4'b0000) fail("illegal write state did not return to idle");
      if (axil_rsp.bvalid) fail("illegal write state gave a write response");
      idle(3);
      model_fault(FAULT_W'(1) << FAULT_CSR);
      check_outputs();
      read_check(12'h018);
      read_check(12'h010);
      write_check(12'h108, 32'h0000_1240 + 32'(i));
      read_check(12'h108);
      write_check(12'h018, 32'h1);
      write_check(12'h010, 32'h1F);
      read_check(12'h018);
      check_outputs();
    end
  endtask

  task automatic test_keys();
    key_t value;
    for (int port = 0; port < ReadPorts; port++) rd_slot[port] <= 3'(port);
    @(posedge clk);

    // Full writes to every slot
    for (int slot = 0; slot < NUM_KEYS; slot++) begin
      write_key(slot, random_key());
      check_outputs();
    end
    read_check(12'h020);
    for (int slot = 0; slot < NUM_KEYS; slot++) begin
      for (int index = 0; index < 16; index++)
      read_check(12'h800 + 12'(64 * slot) + 12'(4 * index));
    end

    // Word 0 restarts the slot
    write_check(12'h800, 32'h1111_1111);
    check_outputs();
    for (int index = 1; index < 15; index++) begin
      if (index != 7) write_check(12'h800 + 12'(4 * index), $urandom);
    end
    write_check(12'h83C, $urandom);
    check_outputs();
    write_check(12'h81C, $urandom);
    check_outputs();
    write_check(12'h83C, $urandom);
    check_outputs();

    // Words out of order after word 0
    value = random_key();
    write_check(12'h840, value[31:0]);
    write_check(12'h87C, value[511:480]);
    check_outputs();
    for (int index = 14; index > 0; index--)
      write_check(12'h840 + 12'(4 * index), value[32*index+:32]);
    check_outputs();
    write_check(12'h87C, value[511:480]);
    check_outputs();

    // Partial strobes are refused
    write_check(12'h880, 32'h0);
    for (int index = 1; index < 15; index++) write_check(12'h880 + 12'(4 * index), $urandom);
    write_check(12'h8BC, $urandom, 4'h7);
    check_outputs();
    write_check(12'h8BC, $urandom, 4'hF);
    check_outputs();
    write_check(12'h880, $urandom, 4'hE);
    check_outputs();

    // Key clear
    write_check(12'h024, 32'h0000_00A5, 4'hE);
    check_outputs();
    write_check(12'h024, 32'hFFFF_FF05);
    check_outputs();
    read_check(12'h024);
    read_check(12'h020);
    write_check(12'h024, 32'h0000_00FF);
    check_outputs();

    // An alarm clears every slot and holds them clear
    for (int slot = 0; slot < NUM_KEYS; slot += 2) write_key(slot, random_key());
    check_outputs();
    pulse_fault(4'b0001);
    check_outputs();
    write_key(1, random_key());
    check_outputs();
    write_check(12'h018, 32'h1);
    write_check(12'h010, 32'h1F);
    write_key(1, random_key());
    read_check(12'h020);
    check_outputs();
  endtask

  task automatic test_key_copy();
    for (int round = 0; round < 8; round++) begin
      int slot;
      slot = round;
      write_key(slot, random_key());
      rd_slot[0] <= 3'(slot);
      @(posedge clk);
      copy_old_valid = m_valid[slot];
      copy_old_key   = m_key[slot];
      copy_check     = 1'b1;
      write_check(12'h800 + 12'(64 * slot), $urandom);
      copy_check = 1'b0;
      check_outputs();
    end
    if (copy_hits != 8) fail($sformatf("key copy checked %0d times, expected 8", copy_hits));
  endtask

  task automatic random_traffic(input int unsigned ops);
    for (int op = 0; op < ops; op++) begin
      int unsigned pick;
      pick = $urandom_range(0, 99);
      if (pick < 5) begin
        randomize_inputs();
      end else if (pick < 8) begin
        write_key($urandom_range(0, 7), random_key());
      end else if (pick < 45) begin
        write_check(random_addr(), $urandom, random_strb());
      end else if (pick < 75) begin
        read_check(random_addr());
      end else begin
        logic [11:0] write_addr;
        logic [11:0] read_addr;
        write_addr = random_addr();
        do read_addr = random_addr(); while (!independent(write_addr, read_addr));
        fork
          write_check(write_addr, $urandom, random_strb());
          read_check(read_addr);
        join
      end
      check_outputs();
    end
  endtask

  // Traffic on both channels while reset hits at a random cycle
  task automatic test_reset_in_traffic();
    for (int round = 0; round < 20; round++) begin
      fork
        begin
          logic [1:0] resp;
          bit         ok;
          do begin
            u_host.write({20'h0, random_addr()}, $urandom, random_strb(), resp, ok);
          end while (ok);
        end
        begin
          logic [31:0] data;
          logic [ 1:0] resp;
          bit          ok;
          do begin
            u_host.read({20'h0, random_addr()}, data, resp, ok);
          end while (ok);
        end
        begin
          idle($urandom_range(5, 60));
          rst_raw_n <= 1'b0;
          idle(2);
          if (axil_rsp.awready || axil_rsp.wready || axil_rsp.arready || axil_rsp.bvalid ||
              axil_rsp.rvalid || key_valid != '0 || ring_cfg != '0 || irq_done || irq_error ||
              key_wr.valid || key_clear != '0 || alarm_clear || alarm) begin
            fail("outputs not quiet in reset");
          end
          idle($urandom_range(0, 3));
          rst_raw_n <= 1'b1;
        end
      join
      @(posedge rst_n);
      model_reset();
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        seen_aborts[ctx]   = m_aborts[ctx];
        m_cons_writes[ctx] = seen_cons[ctx];
        m_cons_value[ctx]  = seen_cons_value[ctx];
        m_cons_strb[ctx]   = seen_cons_strb[ctx];
      end
      idle($urandom_range(0, 2));
      check_outputs();
      test_reset_values();
    end
  endtask

  // Both channels present a request in the first cycle out of reset
  task automatic test_first_cycle();
    u_host.set_max_delay(0);
    for (int round = 0; round < 4; round++) begin
      rst_raw_n <= 1'b0;
      idle(3);
      rst_raw_n <= 1'b1;
      @(negedge clk);
      @(negedge clk);
      if (rst_n) fail("reset released one clock after the raw reset");
      @(negedge clk);
      if (!rst_n) fail("reset not released two clocks after the raw reset");
      model_reset();
      fork
        write_check(12'h014, 32'h0000_0015 + 32'(round));
        read_check(round[0] ? 12'h000 : 12'h108);
      join
      read_check(12'h014);
      check_outputs();
    end
    u_host.set_max_delay(3);
  endtask

  // ==========================================================================
  // HASH reservations
  // ==========================================================================
  // Reservation inputs change at the falling edge and hold for one cycle
  function automatic bdl_key_res_t res_req(input int dest, input int prefix = -1);
    bdl_key_res_t value;
    value       = '0;
    value.valid = 1'b1;
    value.dest  = 3'(dest);
    if (prefix >= 0) begin
      value.prefix_en = 1'b1;
      value.prefix    = 3'(prefix);
    end
    return value;
  endfunction

  task automatic res_model_clear(input int slot);
    m_key[slot]     = '0;
    m_written[slot] = '0;
    m_valid[slot]   = 1'b0;
  endtask

  // Requests of both contexts in one cycle, busy checked in that cycle
  task automatic res_start(input bdl_key_res_t first, input bdl_key_res_t second,
                           input logic [NUM_CTX-1:0] want_busy);
    @(negedge clk);
    res[0] = first;
    res[1] = second;
    #1;
    if (res_busy !== want_busy) begin
      fail($sformatf("reservation busy %b, expected %b", res_busy, want_busy));
    end
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (res[ctx].valid && !want_busy[ctx]) res_model_clear(int'(res[ctx].dest));
    end
    @(negedge clk);
    res = '0;
    if (first.valid && !want_busy[0] && !res_intact[0]) fail("context 0 reservation not intact");
    if (second.valid && !want_busy[1] && !res_intact[1]) fail("context 1 reservation not intact");
  endtask

  task automatic res_write_pulse(input int ctx, input int dest, input key_t digest,
                                 input bit want_written);
    @(negedge clk);
    res_write[ctx]  = 1'b1;
    res_digest[ctx] = digest;
    @(negedge clk);
    res_write  = '0;
    res_digest = '0;
    if (res_written[ctx] !== want_written) begin
      fail($sformatf("context %0d digest written %b, expected %b", ctx, res_written[ctx],
                     want_written));
    end
    if (want_written) begin
      m_key[dest]     = digest;
      m_written[dest] = '0;
      m_valid[dest]   = 1'b1;
    end
  endtask

  task automatic res_end_pulse(input int ctx);
    @(negedge clk);
    res_end[ctx] = 1'b1;
    @(negedge clk);
    res_end = '0;
  endtask

  task automatic res_commit_pulse(input int ctx);
    @(negedge clk);
    res_commit[ctx] = 1'b1;
    @(negedge clk);
    res_commit = '0;
  endtask

  task automatic res_abort_pulse(input int ctx);
    @(negedge clk);
    res_abort[ctx] = 1'b1;
    @(negedge clk);
    res_abort = '0;
  endtask

  task automatic expect_intact(input logic [NUM_CTX-1:0] want, input string what);
    @(negedge clk);
    if (res_intact !== want) fail($sformatf("%s: intact %b, expected %b", what, res_intact, want));
  endtask

  // A host word and a reservation input in the cycle the word reaches the
  // key slots
  task automatic word_meets(input int slot, input int index, input logic [31:0] data,
                            input bdl_key_res_t start, input bit write, input key_t digest);
    fork
      write_check(12'h800 + 12'(64 * slot) + 12'(4 * index), data);
      begin
        @(negedge clk);
        while (!(key_wr.valid && key_wr.slot == 3'(slot))) @(negedge clk);
        res[0]          = start;
        res_write[0]    = write;
        res_digest[0]   = write ? digest : '0;
        if (start.valid) res_model_clear(slot);
        @(negedge clk);
        res        = '0;
        res_write  = '0;
        res_digest = '0;
        if (write && res_written[0]) fail("digest written in the cycle of a host word");
      end
    join
  endtask

  task automatic test_reservations();
    key_t digest;
    key_t old_key;

    for (int port = 0; port < ReadPorts; port++) rd_slot[port] <= 3'(2 * port);
    @(posedge clk);

    // The start clears a valid slot and the copy of that cycle sees the old
    // key; the digest goes in whole with its valid bit. The select is
    // presented in the cycle before the start.
    write_key(2, random_key());
    check_outputs();
    rd_slot[0] <= 3'd2;
    @(posedge clk);
    @(negedge clk);
    old_key = rd_data[0];
    res[0]  = res_req(2);
    #1;
    if (res_busy !== 2'b00) fail("free destination reported busy");
    if (rd_valid[0] !== 1'b1 || rd_data[0] !== old_key)
      fail("copy in the start cycle did not see the old slot");
    res_model_clear(2);
    @(negedge clk);
    res = '0;
    if (res_intact !== 2'b01) fail("reservation not intact after its start");
    check_outputs();
    read_check(12'h020);
    digest = random_key();
    @(negedge clk);
    res_write[0]  = 1'b1;
    res_digest[0] = digest;
    #1;
    if (rd_valid[0] !== 1'b0 || rd_data[0] !== '0)
      fail("copy in the completion cycle did not see the cleared slot");
    @(negedge clk);
    res_write  = '0;
    res_digest = '0;
    if (res_written !== 2'b01) fail("intact reservation did not take the digest");
    m_key[2]     = digest;
    m_written[2] = '0;
    m_valid[2]   = 1'b1;
    check_outputs();
    read_check(12'h020);
    res_commit_pulse(0);
    res_abort_pulse(0);
    check_outputs();

    // The other context's destination is busy, context 0 wins a tie
    res_start(res_req(3), '0, 2'b00);
    res_start('0, res_req(3), 2'b10);
    res_start('0, res_req(4, 3), 2'b00);
    expect_intact(2'b11, "two reservations");
    res_end_pulse(0);
    res_end_pulse(1);
    expect_intact(2'b00, "reservations ended");
    res_start(res_req(5), res_req(5), 2'b10);
    expect_intact(2'b01, "tie");
    res_start('0, res_req(6), 2'b00);
    res_end_pulse(0);
    res_end_pulse(1);
    check_outputs();

    // A host word to the destination cancels, and the digest stays out
    write_key(1, random_key());
    res_start(res_req(1), '0, 2'b00);
    write_check(12'h800 + 12'(64 * 1) + 12'(4 * 3), $urandom);
    expect_intact(2'b00, "host word");
    res_write_pulse(0, 1, random_key(), 1'b0);
    check_outputs();

    // A clear of the prefix slot cancels, a clear of another slot does not
    write_key(6, random_key());
    write_key(0, random_key());
    res_start(res_req(6, 0), '0, 2'b00);
    write_check(12'h024, 32'h0000_0080);
    expect_intact(2'b01, "clear of another slot");
    write_check(12'h024, 32'h0000_0001);
    expect_intact(2'b00, "clear of the prefix slot");
    res_end_pulse(0);
    check_outputs();
    res_start(res_req(6, 0), '0, 2'b00);
    write_check(12'h024, 32'h0000_0040);
    expect_intact(2'b00, "clear of the destination");
    res_write_pulse(0, 6, random_key(), 1'b0);
    check_outputs();

    // A complete host write during the job leaves the host's key valid
    res_start('0, res_req(7), 2'b00);
    write_key(7, random_key());
    expect_intact(2'b00, "complete host write");
    if (!key_valid[7]) fail("host key written during a reservation is not valid");
    res_write_pulse(1, 7, random_key(), 1'b0);
    check_outputs();

    // A word in the start cycle is written on the cleared slot and cancels
    write_key(4, random_key());
    word_meets(4, 5, 32'hA5A5_0005, res_req(4), 1'b0, '0);
    expect_intact(2'b00, "word in the start cycle");
    check_outputs();
    res_end_pulse(0);

    // A word in the completion cycle cancels the write
    res_start(res_req(4), '0, 2'b00);
    word_meets(4, 0, 32'h5A5A_0000, '0, 1'b1, random_key());
    expect_intact(2'b00, "word in the completion cycle");
    check_outputs();

    // The alarm cancels
    res_start(res_req(3), '0, 2'b00);
    pulse_fault(FAULT_W'(1) << FAULT_COMB);
    expect_intact(2'b00, "alarm");
    res_write_pulse(0, 3, random_key(), 1'b0);
    check_outputs();
    write_check(12'h018, 32'h1);
    write_check(12'h010, 32'h1F);
    check_outputs();

    // A late abort or an end after the write takes the digest back, while
    // the slot still holds it
    digest = random_key();
    res_start(res_req(2), '0, 2'b00);
    res_write_pulse(0, 2, digest, 1'b1);
    res_abort_pulse(0);
    res_model_clear(2);
    check_outputs();
    res_start('0, res_req(2), 2'b00);
    res_write_pulse(1, 2, digest, 1'b1);
    res_end_pulse(1);
    res_model_clear(2);
    check_outputs();
    res_start(res_req(2), '0, 2'b00);
    res_write_pulse(0, 2, digest, 1'b1);
    write_check(12'h800 + 12'(64 * 2) + 12'(4 * 1), $urandom);
    res_abort_pulse(0);
    check_outputs();
    res_start(res_req(2), '0, 2'b00);
    res_write_pulse(0, 2, digest, 1'b1);
    res_start('0, res_req(2), 2'b00);
    res_abort_pulse(0);
    expect_intact(2'b10, "late abort after the other context's start");
    res_end_pulse(1);
    check_outputs();
    res_start(res_req(2), '0, 2'b00);
    res_write_pulse(0, 2, digest, 1'b1);
    res_commit_pulse(0);
    res_abort_pulse(0);
    check_outputs();

    // Illegal record values end in a fault and a free record
    @(negedge clk);
    force u_keyslot.res_q[0] = 12'b0001_000_0_000_0;
    @(negedge clk);
    release u_keyslot.res_q[0];
    if (res_fault !== 2'b01) fail("illegal state code raised no fault");
    repeat (2) @(negedge clk);
    if (res_fault !== 2'b00 || u_keyslot.res_q[0] !== '0) fail("illegal record not freed");
    @(negedge clk);
    force u_keyslot.res_q[1] = 12'b0000_010_0_000_1;
    @(negedge clk);
    release u_keyslot.res_q[1];
    if (res_fault !== 2'b10) fail("free record with a slot raised no fault");
    res_start('0, res_req(5), 2'b00);
    @(negedge clk);
    force u_keyslot.res_q[1].dest = 3'd4;
    @(negedge clk);
    release u_keyslot.res_q[1].dest;
    if (res_fault !== 2'b10) fail("flipped destination bit raised no fault");
    repeat (2) @(negedge clk);
    if (res_intact !== 2'b00 || res_fault !== 2'b00) fail("record with a parity error not freed");
    check_outputs();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors    = 0;
    checks    = 0;
    // A falling edge at power-up, so that the asynchronous resets act at once
    rst_raw_n = 1'b1;
    #1 rst_raw_n = 1'b0;
    fault     = '0;
    res       = '0;
    res_end   = '0;
    res_write = '0;
    res_digest = '0;
    res_commit = '0;
    res_abort = '0;
    ring_sts  = '0;
    slot_info = '0;
    rd_slot   = '0;
    model_reset();
    idle(3);
    rst_raw_n <= 1'b1;
    @(posedge rst_n);

    test_reset_values();
    test_unmapped();
    test_read_only();
    test_slot_curve();
    randomize_inputs();
    ring_sts[0].busy <= 1'b0;
    ring_sts[1].busy <= 1'b0;
    @(posedge clk);
    test_reset_values();
    test_read_write();
    test_ring_lock();
    test_cons_write();
    test_ctrl();
    test_irq();
    test_set_wins();
    test_read_during_write();
    test_alarm();
    test_illegal_state();
    test_keys();
    test_key_copy();
    test_reservations();
    random_traffic(RandomOps);
    if (seen_aborts[0] != m_aborts[0] || seen_aborts[1] != m_aborts[1]) begin
      fail("abort pulse count differs from the model");
    end
    test_reset_in_traffic();
    test_first_cycle();
    random_traffic(RandomOps / 4);

    if (u_host.writes_aw_first == 0 || u_host.writes_w_first == 0 || u_host.writes_together == 0) begin
      fail("write channel orders not all exercised");
    end

    idle(5);
    if (errors == 0) begin
      $display("PASS tb_csr");
      $finish;
    end else begin
      $display("FAIL tb_csr: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
