// ============================================================================
// tb_top.sv : top-level testbench of bdl_ecp_top
// ============================================================================

`timescale 1ns / 1ps

module tb_top;

  import bdl_pkg::*;
  import bdl_ref_pkg::*;
  import bdl_ref_pallas_pkg::*;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  localparam bdl_cfg_t TbCfg = BDL_CFG_DEFAULT;
  localparam int unsigned NumSlots = int'(TbCfg.num_slots);
  localparam int unsigned RingLog2 = 6;
  localparam int unsigned RingEntries = 1 << RingLog2;

  localparam logic [63:0] RingArea = 64'h0001_0000;
  localparam logic [63:0] OpndArea = 64'h0002_0000;
  localparam logic [63:0] ResultArea = 64'h0003_0000;
  localparam logic [63:0] StatusArea = 64'h0003_8000;
  localparam logic [63:0] ContextStride = 64'h0000_4000;

  // Batch records: 64 KiB per context, 8 KiB per ring index modulo 8
  localparam logic [63:0] BatchArea = 64'h0010_0000;
  localparam logic [63:0] BatchStride = 64'h0001_0000;
  localparam logic [63:0] BatchSpacing = 64'h0000_2000;
  localparam int unsigned BatchPlaces = 8;

  // HASH messages: 256 KiB per context, 68 KiB apart by ring index modulo 3
  localparam logic [63:0] HashArea = 64'h0020_0000;
  localparam logic [63:0] HashStride = 64'h0004_0000;
  localparam logic [63:0] HashSpacing = 64'h0001_1000;
  localparam int unsigned HashPlaces = 3;

  localparam logic [63:0] Poison = 64'hdead_beef_0bad_f00d;

  localparam longint Commit2Target = 11000;
  localparam longint VarmulTarget = 36000;
  localparam longint AbortTarget = 64;
  localparam longint BatchCycleLimit = 300000;
  localparam int unsigned ReadsPerContext = 2;
  localparam int unsigned RecordBurstBeats = 8;

  localparam string TbName = "tb_top";
  localparam longint unsigned WatchdogCycles = 6_000_000;

  // ==========================================================================
  // Clock, reset and the block
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #6.25 clk = ~clk;

  // Reset falls after time 0, so the flops take it before the first edge.
  // The synchronized reset is held high until then, because from a two-state
  // random start it can sit low with no falling edge, and the flops behind it
  // would keep their start values until the first clock edge.
  // The force is placed on the synchronizer flops rather than on the reset
  // net, because Verilator routes every read of a forced net through its force
  // table, and the reset net is read by every flop. The flops keep the forced
  // zero after the release until the reset clears them.
  initial begin
    force dut.u_rst_sync.sync_q = '1;
    #1 rst_n = 1'b0;
    #1 force dut.u_rst_sync.sync_q = '0;
    release dut.u_rst_sync.sync_q;
  end
  always @(posedge clk) cycle <= cycle + 1;

  bdl_axil_req_t        axil_req;
  bdl_axil_rsp_t        axil_rsp;
  bdl_axi_req_t         axi_req;
  bdl_axi_rsp_t         axi_rsp;
  logic                 entropy_valid;
  logic          [31:0] entropy;
  logic                 entropy_ready;
  logic                 irq_done;
  logic                 irq_error;
  logic                 alarm;

  bdl_ecp_top #(
      .Cfg       (TbCfg),
      .axil_req_t(bdl_axil_req_t),
      .axil_rsp_t(bdl_axil_rsp_t),
      .axi_req_t (bdl_axi_req_t),
      .axi_rsp_t (bdl_axi_rsp_t)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .axil_req_i     (axil_req),
      .axil_rsp_o     (axil_rsp),
      .axi_req_o      (axi_req),
      .axi_rsp_i      (axi_rsp),
      .entropy_valid_i(entropy_valid),
      .entropy_i      (entropy),
      .entropy_ready_o(entropy_ready),
      .irq_done_o     (irq_done),
      .irq_error_o    (irq_error),
      .alarm_o        (alarm)
  );

  bdl_axil_host u_host (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .axil_req_o(axil_req),
      .axil_rsp_i(axil_rsp)
  );

  bdl_axi_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );

  bdl_entropy_src u_entropy (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_o(entropy_valid),
      .data_o (entropy),
      .ready_i(entropy_ready)
  );

  bdl_cover u_cover (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .axil_req_i(axil_req),
      .axil_rsp_i(axil_rsp),
      .axi_req_i (axi_req),
      .axi_rsp_i (axi_rsp),
      .entropy_valid_i(entropy_valid),
      .entropy_ready_i(entropy_ready),
      .alarm_i   (alarm)
  );

  `include "bdl_tb_control.svh"

  // ==========================================================================
  // Port monitor
  // ==========================================================================
  typedef enum int {
    XFER_DESC,
    XFER_OPND,
    XFER_RESULT,
    XFER_STATUS,
    XFER_OTHER
  } xfer_e;

  typedef struct {
    xfer_e       kind;
    int          ctx;
    logic [63:0] addr;
  } xfer_t;

  xfer_t                  rd_tags           [16] [$];
  xfer_t                  wr_tags           [16] [$];
  logic            [63:0] ar_log            [ $];
  logic            [63:0] aw_log            [ $];
  longint unsigned        desc_accept       [ 2];
  longint unsigned        status_offer      [ 2];
  longint unsigned        status_done       [ 2];
  longint unsigned        last_span         [ 2];
  int unsigned            status_writes     [ 2];
  int unsigned            result_responses  [ 2];
  int unsigned            results_open      [ 2];
  int unsigned            reads_outstanding;
  int unsigned            context_reads     [ 2];
  logic                   status_aw_pending [ 2];
  logic                   abort_seen        [ 2];
  longint unsigned        abort_cycle       [ 2];

  // Every record read address taken, with its context and cycle
  typedef struct {
    longint unsigned cycle;
    int              ctx;
    logic [63:0]     addr;
  } record_read_t;

  record_read_t           record_reads      [ $];

  function automatic int area_ctx(input logic [63:0] addr, input logic [63:0] base,
                                  input logic [63:0] size);
    for (int k = 0; k < 2; k++) begin
      if (addr >= base + ContextStride * k && addr < base + ContextStride * k + size) return k;
    end
    return -1;
  endfunction

  function automatic bit in_batch_area(input logic [63:0] addr);
    return addr >= BatchArea && addr < BatchArea + 2 * BatchStride;
  endfunction

  function automatic bit in_hash_area(input logic [63:0] addr);
    return addr >= HashArea && addr < HashArea + 2 * HashStride;
  endfunction

  function automatic xfer_t classify(input logic [63:0] addr, input bit write);
    xfer_t x;
    x.addr = addr;
    x.kind = XFER_OTHER;
    x.ctx  = -1;
    if (!write && area_ctx(addr, RingArea, 64'(RingEntries * DESC_BYTES)) >= 0) begin
      x.kind = XFER_DESC;
      x.ctx  = area_ctx(addr, RingArea, 64'(RingEntries * DESC_BYTES));
    end else if (!write && area_ctx(addr, OpndArea, ContextStride) >= 0) begin
      x.kind = XFER_OPND;
      x.ctx  = area_ctx(addr, OpndArea, ContextStride);
    end else if (!write && in_batch_area(addr)) begin
      x.kind = XFER_OPND;
      x.ctx  = (addr >= BatchArea + BatchStride) ? 1 : 0;
    end else if (!write && in_hash_area(addr)) begin
      x.kind = XFER_OPND;
      x.ctx  = (addr >= HashArea + HashStride) ? 1 : 0;
    end else if (write && area_ctx(addr, ResultArea, 64'h1000) >= 0) begin
      x.kind = XFER_RESULT;
      x.ctx  = area_ctx(addr, ResultArea, 64'h1000);
    end else if (write && area_ctx(addr, StatusArea, 64'h1000) >= 0) begin
      x.kind = XFER_STATUS;
      x.ctx  = area_ctx(addr, StatusArea, 64'h1000);
    end
    return x;
  endfunction

  bit              ctrl_aw_seen;
  bit              ctrl_aw_ctrl;
  int              ctrl_aw_ctx;
  longint unsigned ctrl_aw_cycle;
  bit              ctrl_w_seen;
  bit              ctrl_w_abort;

  task automatic monitor_reset();
    ctrl_aw_seen = 1'b0;
    ctrl_w_seen  = 1'b0;
    for (int id = 0; id < 16; id++) begin
      rd_tags[id].delete();
      wr_tags[id].delete();
    end
    reads_outstanding = 0;
    record_reads.delete();
    for (int k = 0; k < 2; k++) begin
      context_reads[k] = 0;
      results_open[k] = 0;
      status_aw_pending[k] = 1'b0;
      abort_seen[k] = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    xfer_t x;
    if (!rst_n) begin
      monitor_reset();
    end else begin
      // Reads
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        x = classify(axi_req.ar.addr, 1'b0);
        rd_tags[axi_req.ar.id].push_back(x);
        ar_log.push_back(axi_req.ar.addr);
        reads_outstanding++;
        if (x.ctx >= 0) begin
          context_reads[x.ctx]++;
          if (context_reads[x.ctx] > ReadsPerContext) begin
            fail($sformatf("context %0d has %0d reads outstanding", x.ctx, context_reads[x.ctx]));
          end
        end
        if (in_batch_area(axi_req.ar.addr) || in_hash_area(axi_req.ar.addr)) begin
          if (int'(axi_req.ar.len) + 1 > RecordBurstBeats ||
              int'(axi_req.ar.addr[5:0]) + 8 * (int'(axi_req.ar.len) + 1) > 64) begin
            fail($sformatf("record or message read of %0d beats at %h",
                           int'(axi_req.ar.len) + 1, axi_req.ar.addr));
          end
          if (in_batch_area(axi_req.ar.addr)) begin
            record_reads.push_back('{cycle: cycle, ctx: x.ctx, addr: axi_req.ar.addr});
          end
        end
      end
      if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r_last) begin
        if (rd_tags[axi_rsp.r_id].size() == 0) begin
          fail($sformatf("read data on id %0d with no read outstanding", axi_rsp.r_id));
        end
        x = rd_tags[axi_rsp.r_id].pop_front();
        reads_outstanding--;
        if (x.ctx >= 0) context_reads[x.ctx]--;
        if (x.kind == XFER_DESC) desc_accept[x.ctx] = cycle;
      end

      // Writes
      if (axi_req.aw_valid) begin
        x = classify(axi_req.aw.addr, 1'b1);
        if (x.kind == XFER_STATUS && !status_aw_pending[x.ctx]) begin
          status_aw_pending[x.ctx] = 1'b1;
          status_offer[x.ctx] = cycle;
        end
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        x = classify(axi_req.aw.addr, 1'b1);
        wr_tags[axi_req.aw.id].push_back(x);
        aw_log.push_back(axi_req.aw.addr);
        if (x.kind == XFER_RESULT) results_open[x.ctx]++;
        if (x.kind == XFER_STATUS) begin
          if (results_open[x.ctx] != 0) begin
            fail($sformatf("context %0d wrote a status before its result response", x.ctx));
          end
          status_aw_pending[x.ctx] = 1'b0;
          status_writes[x.ctx]++;
        end
      end
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        if (wr_tags[axi_rsp.b_id].size() == 0) begin
          fail($sformatf("write response on id %0d with no write outstanding", axi_rsp.b_id));
        end
        x = wr_tags[axi_rsp.b_id].pop_front();
        if (x.kind == XFER_STATUS) begin
          status_done[x.ctx] = cycle;
          last_span[x.ctx]   = cycle - desc_accept[x.ctx];
        end
        if (x.kind == XFER_RESULT) begin
          result_responses[x.ctx]++;
          results_open[x.ctx]--;
        end
      end

      // Abort writes taken at the register port, timed by their AW cycle.
      // The host sends AW and W with their own delays, one write at a time,
      // so a CTRL write counts once both are taken and its data sets bit 1.
      if (axil_req.awvalid && axil_rsp.awready) begin
        ctrl_aw_seen  = 1'b1;
        ctrl_aw_ctrl  = axil_req.awaddr[11:0] inside
            {REG_CTX_BASE + CTX_CTRL, REG_CTX_BASE + REG_CTX_STRIDE + CTX_CTRL};
        ctrl_aw_ctx   = int'(axil_req.awaddr[6]);
        ctrl_aw_cycle = cycle;
      end
      if (axil_req.wvalid && axil_rsp.wready) begin
        ctrl_w_seen  = 1'b1;
        ctrl_w_abort = axil_req.wdata[1];
      end
      if (ctrl_aw_seen && ctrl_w_seen) begin
        if (ctrl_aw_ctrl && ctrl_w_abort) abort_cycle[ctrl_aw_ctx] = ctrl_aw_cycle;
        ctrl_aw_seen = 1'b0;
        ctrl_w_seen  = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Table RAM monitor
  // ==========================================================================
  // Every request of the table RAM while logging is on, by owning context
  typedef struct {
    int unsigned     row;
    bit              write;
    longint unsigned cycle;
  } ram_access_t;

  ram_access_t ram_log        [2][$];
  bit          ram_log_on = 1'b0;
  int unsigned ram_slot_writes[2];

  task automatic ram_log_start();
    ram_log[0].delete();
    ram_log[1].delete();
    ram_slot_writes = '{0, 0};
    ram_log_on = 1'b1;
  endtask

  always @(posedge clk) begin
    if (rst_n && ram_log_on && dut.u_comb.u_ram.req_i) begin
      ram_log[dut.u_comb.owner].push_back('{
          row: int'(dut.u_comb.u_ram.addr_i),
          write: dut.u_comb.u_ram.we_i,
          cycle: cycle
      });
      if (dut.u_comb.u_ram.we_i && int'(dut.u_comb.u_ram.addr_i) < NumSlots * SLOT_ROWS) begin
        ram_slot_writes[dut.u_comb.owner]++;
      end
    end
  end

  // ==========================================================================
  // Port assertions
  // ==========================================================================
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) axi_req.ar_valid && !axi_rsp.ar_ready |=>
                   axi_req.ar_valid && $stable(
      axi_req.ar
  ));

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) axi_req.aw_valid && !axi_rsp.aw_ready |=>
                   axi_req.aw_valid && $stable(
      axi_req.aw
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) axi_req.w_valid && !axi_rsp.w_ready |=>
                   axi_req.w_valid && $stable(
      axi_req.w_data
  ) && $stable(
      axi_req.w_strb
  ) && $stable(
      axi_req.w_last
  ));

  a_no_request_in_reset :
  assert property (@(posedge clk) !rst_n |-> !axi_req.ar_valid && !axi_req.aw_valid &&
                   !axi_req.w_valid);

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !axi_req.r_ready && !axi_req.b_ready);

  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n) axi_req.ar_valid |->
                   axi_req.ar.burst == AXI_BURST_INCR && axi_req.ar.size == 3'd3);

  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n) axi_req.aw_valid |->
                   axi_req.aw.burst == AXI_BURST_INCR && axi_req.aw.size == 3'd3);

  a_reads_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) reads_outstanding <= 4);

  a_entropy_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !entropy_ready);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {axi_req.ar_valid, axi_req.aw_valid, axi_req.w_valid, irq_done, irq_error, alarm}
  ));

  // ==========================================================================
  // Model state
  // ==========================================================================
  key_t               keys           [ NUM_KEYS];
  logic        [ 7:0] key_valid = '0;
  slot_model_t        slots          [MAX_SLOTS];
  logic        [15:0] prod           [        2];
  int unsigned        ref_cycles     [string];
  int unsigned        max_span       [string];

  task automatic model_reset();
    key_valid = '0;
    for (int i = 0; i < NUM_KEYS; i++) keys[i] = '0;
    for (int i = 0; i < MAX_SLOTS; i++) slots[i] = '0;
    prod[0] = '0;
    prod[1] = '0;
  endtask

  function automatic key_t [7:0] key_array();
    key_t [7:0] a;
    for (int i = 0; i < NUM_KEYS; i++) a[i] = keys[i];
    return a;
  endfunction

  function automatic slot_model_t [7:0] slot_array();
    slot_model_t [7:0] a;
    for (int i = 0; i < MAX_SLOTS; i++) a[i] = slots[i];
    return a;
  endfunction

  // ==========================================================================
  // Test monitors and forces
  // ==========================================================================
`define TB_TOP_MODULE_ITEMS
  `include "test_abort_requests.svh"
  `include "test_reset_ports.svh"
  `include "test_ring_wrap.svh"
  `include "test_ring_index.svh"
  `include "test_varmul_torsion.svh"
  `include "test_illegal_handoff.svh"
  `include "test_illegal_state.svh"
  `include "test_illegal_table.svh"
  `include "test_mask_fault.svh"
  `include "test_varmul_mask_fault.svh"
  `include "test_spans.svh"
  `include "test_batch_common.svh"
  `include "test_hash_common.svh"
  `include "test_done_fault.svh"
  `include "test_pallas_fault.svh"
  `include "test_batch_abort_area.svh"
`undef TB_TOP_MODULE_ITEMS

  // A force inside a class method becomes a plain assignment in the Verilator
  // image, so the tests hand each force to this process and wait for its
  // release.
  typedef enum int {
    FORCE_HANDOFF,
    FORCE_HANDOFF_IDLE,
    FORCE_ILLEGAL_STATE,
    FORCE_SLOT_ILLEGAL,
    FORCE_MASK_BIT,
    FORCE_VAR_MASK_BIT,
    FORCE_DONE_FAULT,
    FORCE_HASH_STATE,
    FORCE_RESERVATION
  } force_kind_e;

  force_kind_e force_kind;
  int          force_args   [3];
  bit          force_pending = 1'b0;

  initial begin
    forever begin
      wait (force_pending);
      unique case (force_kind)
        FORCE_HANDOFF:       apply_force_handoff(force_args[0], force_args[1] != 0, 8'(force_args[2]));
        FORCE_HANDOFF_IDLE:  apply_force_handoff_idle(force_args[0], 8'(force_args[1]));
        FORCE_ILLEGAL_STATE: apply_force_illegal(illegal_target_e'(force_args[0]));
        FORCE_SLOT_ILLEGAL:  apply_force_slot_illegal(force_args[0]);
        FORCE_MASK_BIT:      apply_flip_mask_bit(force_args[0], force_args[1]);
        FORCE_DONE_FAULT:    apply_done_fault(force_args[0]);
        FORCE_HASH_STATE:    apply_force_hash_state(force_args[0]);
        FORCE_RESERVATION:   apply_force_reservation(force_args[0]);
        default:             apply_flip_var_mask_bit(force_args[0], force_args[1]);
      endcase
      force_pending = 1'b0;
    end
  end

  // ==========================================================================
  // Test suite
  // ==========================================================================
  // The tests are static methods of a class because Verilator compiles each
  // method as a function of its own, where it inlines module tasks into their
  // callers. The image then splits into files that compile in parallel.
  class tb_suite;

  static task automatic force_request(input force_kind_e kind, input int arg0, input int arg1 = 0,
                                      input int arg2 = 0);
    if (force_pending) fail("force requested while another one runs");
    force_kind    = kind;
    force_args    = '{arg0, arg1, arg2};
    force_pending = 1'b1;
    wait (!force_pending);
  endtask

  // ==========================================================================
  // Driver tasks
  // ==========================================================================
  static task automatic reset_block(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
  endtask

  static task automatic ring_setup(input int k);
    logic [63:0] base = RingArea + ContextStride * k;
    reg_write(ctx_reg(k, CTX_CTRL), 32'd0);
    reg_write(ctx_reg(k, CTX_RING_LO), base[31:0]);
    reg_write(ctx_reg(k, CTX_RING_HI), base[63:32]);
    reg_write(ctx_reg(k, CTX_RING_SIZE), RingLog2);
    reg_write(ctx_reg(k, CTX_PROD), 32'(prod[k]));
    reg_write(ctx_reg(k, CTX_CTRL), 32'd1);
  endtask

  static task automatic ring_restart(input int k);
    reg_write(ctx_reg(k, CTX_CTRL), 32'd0);
    reg_write(ctx_reg(k, CTX_CTRL), 32'd1);
  endtask

  // RUN 0, then STATUS polled until busy reads 0
  static task automatic ring_stop(input int k, input longint unsigned timeout = 100_000);
    longint unsigned start = cycle;
    logic [31:0] value;
    reg_write(ctx_reg(k, CTX_CTRL), 32'd0);
    do begin
      reg_read(ctx_reg(k, CTX_STATUS), value);
      if (cycle - start > timeout) fail($sformatf("context %0d busy after RUN 0", k));
    end while (value[0]);
  endtask

  static task automatic abort_ctx(input int k);
    reg_write(ctx_reg(k, CTX_CTRL), 32'd3);
  endtask

  static task automatic clear_alarm();
    reg_write(REG_ALARM, 32'd1);
  endtask

  static task automatic key_write(input int slot, input key_t key, input int words = 16);
    for (int w = 0; w < words; w++) begin
      reg_write(REG_KEY_BASE + REG_KEY_STRIDE * 12'(slot) + 12'(4 * w), key[32*w+:32]);
    end
    key_valid[slot] = (words == 16);
    keys[slot] = (words == 16) ? key : '0;
  endtask

  static task automatic key_clear(input logic [7:0] mask);
    reg_write(REG_KEY_CLEAR, 32'(mask));
    for (int i = 0; i < NUM_KEYS; i++) begin
      if (mask[i]) begin
        key_valid[i] = 1'b0;
        keys[i] = '0;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Jobs
  // --------------------------------------------------------------------------
  typedef struct {
    int unsigned  ctx;
    bdl_desc_t    desc;
    opnd_t        opnd;
    desc_raw_t    raw_xor;
    bit           fixed_addr;
    bit           custom_expect;
    job_expect_t  exp;
    logic [15:0]  idx;
    status_word_t sw;
    fe_t          result;
    longint       span;
    batch_records_t recs;
    logic [7:0]   exp_index;
    int unsigned  msg_len;
    logic [31:0]  msg_seed;
    logic [127:0] person;
    logic [63:0]  msg_offset;
    bit           cancel;
    wide_t        digest;
  } job_t;

  static function automatic logic [63:0] ring_addr(input int k, input logic [15:0] idx);
    return RingArea + ContextStride * k + 64'(DESC_BYTES) * 64'(idx % RingEntries);
  endfunction

  static function automatic logic [63:0] default_opnd_addr(input int k, input logic [15:0] idx);
    return OpndArea + ContextStride * k + 64'd256 * 64'(idx % RingEntries);
  endfunction

  static function automatic logic [63:0] batch_opnd_addr(input int k, input logic [15:0] idx);
    return BatchArea + BatchStride * k + BatchSpacing * 64'(idx % BatchPlaces);
  endfunction

  static function automatic logic [63:0] hash_msg_addr(input int k, input logic [15:0] idx);
    return HashArea + HashStride * k + HashSpacing * 64'(idx % HashPlaces);
  endfunction

  static function automatic logic [63:0] default_result_addr(input int k, input logic [15:0] idx);
    return ResultArea + ContextStride * k + 64'd32 * 64'(idx % RingEntries);
  endfunction

  static function automatic logic [63:0] default_status_addr(input int k, input logic [15:0] idx);
    return StatusArea + ContextStride * k + 64'd8 * 64'(idx % RingEntries);
  endfunction

  static function automatic desc_raw_t encode_desc(input bdl_desc_t d);
    desc_raw_t r = '0;
    r[7:0]   = d.mode;
    r[15:8]  = 8'(d.curve);
    r[23:16] = 8'(d.num_bases);
    r[31:24] = 8'(d.build_slot);
    r[47:32] = d.tag;
    for (int k = 0; k < MAX_BASES; k++) r[64+8*k+:8] = 8'(d.slots[k]);
    for (int s = 0; s < 2; s++) begin
      r[128+16*s+:8] = {d.key_sel[s].en, 4'd0, d.key_sel[s].slot};
      r[136+16*s+:8] = 8'(d.key_sel[s].scalar);
    end
    r[192+:64] = d.opnd_addr;
    r[256+:64] = d.result_addr;
    r[320+:64] = d.status_addr;
    return r;
  endfunction

  static function automatic job_t new_job(input int k, input mode_e mode, input curve_e curve);
    job_t j;
    j.ctx           = k;
    j.desc          = '0;
    j.desc.mode     = mode;
    j.desc.curve    = curve;
    j.desc.tag      = 16'($urandom());
    j.opnd          = '0;
    j.raw_xor       = '0;
    j.fixed_addr    = 1'b0;
    j.custom_expect = 1'b0;
    j.exp           = '0;
    j.idx           = '0;
    j.sw            = '0;
    j.result        = '0;
    j.span          = 0;
    j.recs          = '{default: '0};
    j.exp_index     = '0;
    j.msg_len       = 0;
    j.msg_seed      = '0;
    j.person        = '0;
    j.msg_offset    = '0;
    j.cancel        = 1'b0;
    j.digest        = '0;
    return j;
  endfunction

  static function automatic job_t job_commit(input int k, input curve_e curve, input int n,
                                      input logic [7:0][2:0] slot_list, input fe_t [7:0] scalars);
    job_t j = new_job(k, (n == 2) ? MODE_COMMIT2 : MODE_COMMITN, curve);
    j.desc.num_bases = BASES_W'(n);
    j.desc.slots = slot_list;
    for (int i = 0; i < n; i++) j.opnd[256*i+:256] = scalars[i];
    return j;
  endfunction

  static function automatic job_t job_commitn(input int k, input curve_e curve, input int n,
                                       input logic [7:0][2:0] slot_list, input fe_t [7:0] scalars);
    job_t j = job_commit(k, curve, n, slot_list, scalars);
    j.desc.mode = MODE_COMMITN;
    return j;
  endfunction

  static function automatic job_t job_point(input int k, input mode_e mode, input curve_e curve,
                                     input fe_t enc, input fe_t scalar = '0);
    job_t j = new_job(k, mode, curve);
    j.opnd[255:0] = enc;
    if (mode == MODE_VARMUL) j.opnd[511:256] = scalar;
    return j;
  endfunction

  static function automatic job_t job_build(input int k, input curve_e curve, input int slot,
                                     input fe_t enc);
    job_t j = job_point(k, MODE_BUILD, curve, enc);
    j.desc.build_slot = 3'(slot);
    return j;
  endfunction

  static function automatic job_t job_reduce(input int k, input curve_e curve, input wide_t x);
    job_t j = new_job(k, MODE_REDUCE, curve);
    j.opnd[511:0] = x;
    return j;
  endfunction

  // Descriptor bytes as staged: the HASH length and personalization, then
  // the bits that a test flips
  static function automatic desc_raw_t job_desc_raw(input job_t j);
    desc_raw_t raw = encode_desc(j.desc);
    if (j.desc.mode == MODE_HASH) begin
      raw[160+:16]  = 16'(j.msg_len);
      raw[384+:128] = j.person;
    end
    if (j.desc.mode == MODE_PEDHASH) raw = ped_encode_desc(j.desc);
    return raw ^ j.raw_xor;
  endfunction

  // The message of a HASH job from its seed, with the bytes of its last beat
  // past the end set, so that a design that hashes them fails
  static task automatic stage_message(input job_t j);
    byte_q_t msg = hash_message(j.msg_seed, j.msg_len);
    logic [63:0] word;
    for (int b = 0; b < (int'(j.msg_len) + 7) / 8; b++) begin
      word = {$urandom(), $urandom()} | 64'h0101_0101_0101_0101;
      for (int i = 0; i < 8; i++) begin
        if (8 * b + i < int'(j.msg_len)) word[8*i+:8] = msg[8*b+i];
      end
      u_mem.write_word(j.desc.opnd_addr + 64'(8 * b), word);
    end
  endtask

  // Writes operands, poisons the result area, clears the status word and
  // places the descriptor at PROD, without ringing
  static task automatic stage(inout job_t j);
    int unsigned k = j.ctx;
    int unsigned beats;
    desc_raw_t   raw;
    j.idx = prod[k];
    if (!j.fixed_addr) begin
      j.desc.opnd_addr   = (j.desc.mode == MODE_BATCH) ? batch_opnd_addr(k, j.idx) :
          (j.desc.mode == MODE_HASH) ? hash_msg_addr(k, j.idx) + j.msg_offset :
          default_opnd_addr(k, j.idx);
      j.desc.result_addr = default_result_addr(k, j.idx);
      j.desc.status_addr = default_status_addr(k, j.idx);
    end
    if (j.desc.mode == MODE_BATCH) begin
      beats = RECORD_BEATS * ((int'(j.desc.num_bases) > BATCH_MAX) ? BATCH_MAX :
                              int'(j.desc.num_bases));
      for (int b = 0; b < beats; b++) begin
        u_mem.write_word(j.desc.opnd_addr + 64'(8 * b), j.recs[b/RECORD_BEATS][64*(b%RECORD_BEATS)+:64]);
      end
    end else if (j.desc.mode == MODE_HASH) begin
      stage_message(j);
    end else begin
      beats = 32;
      for (int b = 0; b < beats; b++)
        u_mem.write_word(j.desc.opnd_addr + 64'(8 * b), j.opnd[64*b+:64]);
    end
    for (int b = 0; b < 4; b++) u_mem.write_word(j.desc.result_addr + 64'(8 * b), Poison);
    u_mem.write_word(j.desc.status_addr, '0);
    raw = job_desc_raw(j);
    for (int b = 0; b < DESC_BEATS; b++)
      u_mem.write_word(ring_addr(k, j.idx) + 64'(8 * b), raw[64*b+:64]);
    prod[k] = prod[k] + 16'd1;
  endtask

  static task automatic ring_doorbell(input int k);
    reg_write(ctx_reg(k, CTX_PROD), 32'(prod[k]));
  endtask

  static task automatic submit(inout job_t j);
    stage(j);
    ring_doorbell(j.ctx);
  endtask

  static task automatic read_status(input job_t j, output status_word_t sw);
    logic [63:0] word;
    u_mem.read_word(j.desc.status_addr, word);
    sw = status_word_t'(word);
  endtask

  static task automatic read_result(input logic [63:0] addr, output fe_t value);
    logic [63:0] word;
    for (int b = 0; b < 4; b++) begin
      u_mem.read_word(addr + 64'(8 * b), word);
      value[64*b+:64] = word;
    end
  endtask

  // Status word in memory, then CONS past the job
  static task automatic wait_status(inout job_t j, input longint unsigned timeout = 400_000);
    longint unsigned start = cycle;
    status_word_t sw;
    logic [31:0] cons;
    do begin
      @(posedge clk);
      read_status(j, sw);
      if (cycle - start > timeout) begin
        fail($sformatf(
             "no status from context %0d index %0d mode %s after %0d cycles",
             j.ctx,
             j.idx,
             j.desc.mode.name(),
             timeout
             ));
      end
    end while (sw.code == ST_NONE);
    j.sw = sw;
    do begin
      reg_read(ctx_reg(j.ctx, CTX_CONS), cons);
      if (cycle - start > timeout) fail($sformatf("CONS of context %0d stuck", j.ctx));
    end while (16'(cons[15:0] - j.idx) == 16'd0 || 16'(cons[15:0] - j.idx) > 16'(RingEntries));
    read_result(j.desc.result_addr, j.result);
    j.span = last_span[j.ctx];
  endtask

  // One of two texts; a conditional between string literals of different
  // lengths pads the shorter one in Verilator
  static function automatic string pick_text(input bit cond, input string when_true,
                                             input string when_false);
    return cond ? when_true : when_false;
  endfunction

  static function automatic int unsigned hash_prefix_bytes(input job_t j);
    if (!j.desc.key_sel[0].en) return 0;
    return (j.desc.key_sel[0].scalar == 3'd1) ? 64 : 32;
  endfunction

  static function automatic int unsigned hash_job_blocks(input job_t j);
    int unsigned total = hash_prefix_bytes(j) + j.msg_len;
    return (total == 0) ? 1 : (total + 127) / 128;
  endfunction

  static function automatic string cycle_key(input job_t j);
    int n = (j.desc.mode inside {MODE_COMMIT2, MODE_COMMITN, MODE_BATCH}) ?
        int'(j.desc.num_bases) : 1;
    if (j.desc.mode == MODE_HASH) begin
      return $sformatf("HASH_%s_%s_%0d", j.desc.curve.name(),
                       pick_text(j.desc.key_sel[1].en, "KEY", "SCALAR"), hash_job_blocks(j));
    end
    // A PEDHASH counts per segment count and commitment
    if (j.desc.mode == MODE_PEDHASH) begin
      return $sformatf("PEDHASH_%s_S%0d_C%0d", j.desc.curve.name(),
                       ped_segment_count(int'(j.desc.msg_len)), j.desc.ped_commit);
    end
    return $sformatf("%s_%s_%0d", j.desc.mode.name(), j.desc.curve.name(), n);
  endfunction

  // --------------------------------------------------------------------------
  // HASH expectation
  // --------------------------------------------------------------------------
  // Descriptor checks of the interface specification on the staged bytes
  static function automatic bit hash_desc_refused(input job_t j);
    desc_raw_t raw = job_desc_raw(j);
    logic [7:0] prefix_sel = raw[128+:8];
    logic [7:0] dest_sel = raw[144+:8];
    if (raw[7:0] != MODE_HASH || curve_refused(raw[15:8], MODE_HASH)) return 1'b1;
    if (raw[16+:16] != '0 || raw[48+:16] != '0 || raw[64+:64] != '0) return 1'b1;
    if (prefix_sel[6:3] != '0 || dest_sel[6:3] != '0) return 1'b1;
    if (raw[136+:8] > 8'd1 || (!prefix_sel[7] && raw[136+:8] != '0)) return 1'b1;
    if (raw[152+:8] != '0 || raw[176+:16] != '0) return 1'b1;
    if (prefix_sel[7] && !dest_sel[7]) return 1'b1;
    if (raw[194:192] != '0) return 1'b1;
    if (!dest_sel[7] && raw[260:256] != '0) return 1'b1;
    return 1'b0;
  endfunction

  // Status and result from the descriptor, the key model and the reference
  // model's BLAKE2b; a test sets BUSY and cancelled reservations itself
  static function automatic job_expect_t hash_expect(inout job_t j);
    job_expect_t exp = '{code: ST_OK, has_result: 1'b0, result: '0};
    prefix_e prefix = PREFIX_NONE;
    key_t prefix_key = '0;
    hash_expect_t res;
    if (hash_desc_refused(j)) begin
      exp.code = ST_BAD_DESC;
      return exp;
    end
    if (j.desc.key_sel[0].en) begin
      if (!key_valid[j.desc.key_sel[0].slot]) begin
        exp.code = ST_KEY;
        return exp;
      end
      prefix = (hash_prefix_bytes(j) == 64) ? PREFIX_64 : PREFIX_32;
      prefix_key = keys[j.desc.key_sel[0].slot];
    end
    res = expect_hash(j.desc.curve, prefix, prefix_key, hash_message(j.msg_seed, j.msg_len),
                      j.person);
    j.digest = res.digest;
    if (j.cancel) begin
      exp.code = ST_KEY;
    end else if (!j.desc.key_sel[1].en) begin
      exp.has_result = 1'b1;
      exp.result = res.scalar;
    end
    return exp;
  endfunction

  // The destination after the job: the digest on OK, cleared by every other
  // end that followed the reservation. After a cancelled reservation the
  // slot holds what the host's events left, which the test models itself.
  static task automatic hash_update_keys(input job_t j);
    int d = int'(j.desc.key_sel[1].slot);
    if (!j.desc.key_sel[1].en || j.exp.code inside {ST_BAD_DESC, ST_BUSY}) return;
    if (j.exp.code == ST_KEY) return;
    if (j.exp.code == ST_OK) begin
      keys[d] = key_t'(j.digest);
      key_valid[d] = 1'b1;
    end else begin
      keys[d] = '0;
      key_valid[d] = 1'b0;
    end
  endtask

  // Equal counts for every job of one mode, curve and base count. A batch
  // computes on its base count rounded up to a multiple of four.
  static task automatic check_cycles(input job_t j);
    string key = cycle_key(j);
    if (j.desc.mode == MODE_BATCH) begin
      key = $sformatf("BATCH_%s_padded_%0d", j.desc.curve.name(),
                      4 * ((int'(j.desc.num_bases) + 3) / 4));
    end
    // A cancelled HASH reservation runs the whole schedule
    if (j.desc.mode == MODE_HASH && j.cancel && j.sw.code == ST_KEY) begin
      if (ref_cycles.exists(key) && ref_cycles[key] != j.sw.cycles) begin
        fail($sformatf("%s cancelled took %0d cycles, an earlier job took %0d", key, j.sw.cycles,
                       ref_cycles[key]));
      end
      if (j.sw.cycles == 0) fail($sformatf("%s cancelled reports no cycles", key));
      ref_cycles[key] = j.sw.cycles;
      return;
    end
    if (j.sw.code inside {ST_KEY, ST_SLOT, ST_BUSY}) begin
      if (j.sw.cycles != 0)
        fail($sformatf("%s status %s reports %0d cycles", key, j.sw.code.name(), j.sw.cycles));
      return;
    end
    if (!(j.sw.code inside {ST_OK, ST_INVALID, ST_MISMATCH})) return;
    if (ref_cycles.exists(key)) begin
      if (ref_cycles[key] != j.sw.cycles) begin
        fail($sformatf(
             "%s took %0d cycles, an earlier job took %0d", key, j.sw.cycles, ref_cycles[key]));
      end
    end else begin
      ref_cycles[key] = j.sw.cycles;
    end
  endtask

  static task automatic check_job(inout job_t j);
    job_expect_t exp;
    batch_expect_t batch;
    logic [7:0] index;
    if (j.custom_expect) begin
      exp = j.exp;
    end else if (j.desc.mode == MODE_HASH) begin
      exp = hash_expect(j);
      j.exp = exp;
    end else if (j.desc.mode == MODE_BATCH) begin
      batch = expect_batch(j.desc, j.recs);
      exp = '{code: batch.code, has_result: batch.has_result, result: batch.result};
      j.exp = exp;
      j.exp_index = batch.index;
    end else begin
      exp   = expect_job(j.desc, j.opnd, key_array(), key_valid, slot_array(), NumSlots);
      j.exp = exp;
    end
    if (j.sw.code != exp.code) begin
      fail($sformatf(
           "context %0d index %0d %s: status %s, expected %s",
           j.ctx,
           j.idx,
           j.desc.mode.name(),
           j.sw.code.name(),
           exp.code.name()
           ));
    end
    if (j.sw.tag != j.desc.tag) fail($sformatf("status tag %h, expected %h", j.sw.tag, j.desc.tag));
    index = (j.desc.mode == MODE_BATCH && exp.code == ST_INVALID) ? j.exp_index : '0;
    if (j.sw.index != index) begin
      fail($sformatf(
           "context %0d index %0d %s: status index %0d, expected %0d",
           j.ctx,
           j.idx,
           j.desc.mode.name(),
           j.sw.index,
           index
           ));
    end
    if (exp.has_result && j.result != exp.result) begin
      fail($sformatf(
           "context %0d index %0d %s: result %h, expected %h",
           j.ctx,
           j.idx,
           j.desc.mode.name(),
           j.result,
           exp.result
           ));
    end
    if (!exp.has_result && j.result != {4{Poison}}) begin
      fail($sformatf(
           "context %0d index %0d %s with status %s wrote a result %h",
           j.ctx,
           j.idx,
           j.desc.mode.name(),
           j.sw.code.name(),
           j.result
           ));
    end
    check_cycles(j);
    if (j.desc.mode == MODE_HASH) hash_update_keys(j);
    if (j.desc.mode == MODE_BUILD && j.sw.code != ST_BAD_DESC && j.sw.code != ST_KEY &&
        j.sw.code != ST_BUSY && j.sw.code != ST_SLOT) begin
      slots[j.desc.build_slot].ready = (j.sw.code == ST_OK);
      slots[j.desc.build_slot].curve = j.desc.curve;
      slots[j.desc.build_slot].base  = build_base(j.desc.curve, j.opnd[255:0]);
    end
  endtask

  static task automatic run_job(inout job_t j);
    submit(j);
    wait_status(j);
    check_job(j);
  endtask

  // Jobs of both contexts, each context in ring order, one at a time
  static job_t queue_jobs[2][$];

  static task automatic run_context(input int k);
    for (int i = 0; i < queue_jobs[k].size(); i++) begin
      job_t j = queue_jobs[k][i];
      run_job(j);
      queue_jobs[k][i] = j;
    end
  endtask

  static task automatic run_queued();
    fork
      run_context(0);
      run_context(1);
    join
  endtask

  static task automatic clear_queues();
    queue_jobs[0].delete();
    queue_jobs[1].delete();
  endtask

  static task automatic check_quiet();
    int unsigned reads;
    int unsigned peak;
    int unsigned violations;
    u_mem.get_stats(reads, peak, violations);
    if (violations != 0) fail($sformatf("memory model saw %0d protocol violations", violations));
    if (peak > 4) fail($sformatf("%0d reads outstanding", peak));
  endtask

  static task automatic expect_alarm(input logic value);
    if (alarm !== value) fail($sformatf("alarm_o is %b, expected %b", alarm, value));
  endtask

  // Slot builds from random points, both contexts at once
  static longint unsigned slot_build_cycles = 0;

  static task automatic build_slots(input curve_e curves[$], input int slot_numbers[$]);
    longint unsigned start = cycle;
    clear_queues();
    foreach (slot_numbers[i]) begin
      queue_jobs[i%2].push_back(job_build(i % 2, curves[i], slot_numbers[i],
                                          compress(rand_point(curves[i]))));
    end
    run_queued();
    foreach (slot_numbers[i]) begin
      if (!slots[slot_numbers[i]].ready) fail($sformatf("slot %0d not built", slot_numbers[i]));
    end
    clear_queues();
    slot_build_cycles += cycle - start;
  endtask

  static task automatic build_random(input curve_e curve, input int first, input int count);
    curve_e curves[$];
    int slot_numbers[$];
    for (int i = 0; i < count; i++) begin
      curves.push_back(curve);
      slot_numbers.push_back(first + i);
    end
    build_slots(curves, slot_numbers);
  endtask

  // Slots that an earlier test of the run left READY on their curve are used
  // as they stand once SLOT_STATE confirms them, and the others are built
  // together
  static curve_e share_curves[$];
  static int     share_numbers[$];

  static task automatic share_add(input curve_e curve, input int first, input int count);
    for (int i = first; i < first + count; i++) begin
      share_curves.push_back(curve);
      share_numbers.push_back(i);
    end
  endtask

  static task automatic share_build();
    curve_e curves[$];
    int slot_numbers[$];
    logic [31:0] value;
    reg_read(REG_SLOT_STATE, value);
    foreach (share_numbers[i]) begin
      if (!slots[share_numbers[i]].ready || slots[share_numbers[i]].curve != share_curves[i]) begin
        curves.push_back(share_curves[i]);
        slot_numbers.push_back(share_numbers[i]);
      end else if (value[4*share_numbers[i]+:3] != {share_curves[i][0], SLOT_READY}) begin
        fail($sformatf("slot %0d reads %h, kept as READY on %s", share_numbers[i],
                       value[4*share_numbers[i]+:4], share_curves[i].name()));
      end
    end
    share_curves.delete();
    share_numbers.delete();
    if (slot_numbers.size() != 0) build_slots(curves, slot_numbers);
  endtask

  static task automatic share_slots(input curve_e curve, input int first, input int count);
    share_add(curve, first, count);
    share_build();
  endtask

  // Ed25519 in slots 0 and 1, Jubjub in slots 2 and 3
  static task automatic share_common_slots();
    share_add(CURVE_ED25519, 0, 2);
    share_add(CURVE_JUBJUB, 2, 2);
    share_build();
  endtask

  static task automatic check_slot_state(input int slot, input slot_state_e state);
    logic [31:0] value;
    reg_read(REG_SLOT_STATE, value);
    if (value[4*slot+:2] != state) begin
      fail($sformatf("slot %0d state %0d, expected %0d", slot, value[4*slot+:2], state));
    end
  endtask

  // SLOT_CURVE and the curve bit of SLOT_STATE against the slot model: the
  // curve of a READY slot, 0 for an EMPTY one
  static task automatic check_slot_curves();
    logic [31:0] expected = '0;
    logic [31:0] value;
    for (int i = 0; i < MAX_SLOTS; i++) if (slots[i].ready) expected[2*i+:2] = slots[i].curve;
    reg_expect(REG_SLOT_CURVE, expected);
    reg_read(REG_SLOT_STATE, value);
    for (int i = 0; i < MAX_SLOTS; i++) begin
      if (slots[i].ready && value[4*i+2] != expected[2*i]) begin
        fail($sformatf("SLOT_STATE gives slot %0d curve bit %b, expected %b", i, value[4*i+2],
                       expected[2*i]));
      end
    end
  endtask

  static function automatic logic [7:0][2:0] slot_list(
      input int s0, input int s1 = 0, input int s2 = 0, input int s3 = 0, input int s4 = 0,
      input int s5 = 0, input int s6 = 0, input int s7 = 0);
    logic [7:0][2:0] l;
    l[0] = 3'(s0);
    l[1] = 3'(s1);
    l[2] = 3'(s2);
    l[3] = 3'(s3);
    l[4] = 3'(s4);
    l[5] = 3'(s5);
    l[6] = 3'(s6);
    l[7] = 3'(s7);
    return l;
  endfunction

  static function automatic fe_t [7:0] scalar_list(input fe_t value, input int n);
    fe_t [7:0] s = '0;
    for (int i = 0; i < n; i++) s[i] = value;
    return s;
  endfunction

  static function automatic fe_t rand_raw_scalar();
    return rand_fe();
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  // --------------------------------------------------------------------------
  // Shared steps
  // --------------------------------------------------------------------------
  static function automatic fe_t le_bytes(input logic [255:0] text_order);
    fe_t value;
    for (int i = 0; i < 32; i++) value[8*i+:8] = text_order[8*(31-i)+:8];
    return value;
  endfunction

  static task automatic flip_table_bit(input int slot, input int table_index, input int entry,
                                input int coord, input int bit_index);
    int row = int'(SLOT_ROWS) * slot + int'(ENTRY_ROWS) * (32 * table_index + entry) + coord;
    dut.u_comb.u_ram.flip_bit(row, bit_index);
  endtask

  // One bit in every entry of a table, so that any lookup of it reads a bad
  // row whatever the blinding and the table's mask
  static task automatic flip_table_column(input int slot, input int table_index, input int coord,
                                   input int bit_index);
    for (int e = 0; e < 32; e++) flip_table_bit(slot, table_index, e, coord, bit_index);
  endtask

  static task automatic wait_accept(input int k, input longint unsigned after);
    longint unsigned start = cycle;
    while (desc_accept[k] <= after) begin
      @(posedge clk);
      if (cycle - start > 100_000) fail($sformatf("context %0d accepted no descriptor", k));
    end
  endtask

  static task automatic expect_no_status(input job_t j, input int unsigned cycles);
    status_word_t sw;
    logic [31:0] cons;
    repeat (cycles) @(posedge clk);
    read_status(j, sw);
    if (sw.code != ST_NONE)
      fail($sformatf("context %0d index %0d ran while it must wait", j.ctx, j.idx));
    reg_read(ctx_reg(j.ctx, CTX_CONS), cons);
    if (cons[15:0] != j.idx)
      fail($sformatf("CONS of context %0d is %0d, expected %0d", j.ctx, cons[15:0], j.idx));
  endtask

  static task automatic expect_halted(input int k, input logic [7:0] code, input logic [15:0] idx);
    logic [31:0] value;
    reg_read(ctx_reg(k, CTX_STATUS), value);
    if (!value[1]) fail($sformatf("ring %0d not halted", k));
    if (value[0]) fail($sformatf("context %0d still busy", k));
    if (code != 8'h00 && (value[15:8] != code || value[31:16] != idx)) begin
      fail($sformatf(
           "ring %0d error %h index %0d, expected %h index %0d",
           k,
           value[15:8],
           value[31:16],
           code,
           idx
           ));
    end
  endtask

  static function automatic bit logged(input logic [63:0] lo, input logic [63:0] hi, input bit write);
    if (write) begin
      foreach (aw_log[i]) if (aw_log[i] >= lo && aw_log[i] < hi) return 1'b1;
    end else begin
      foreach (ar_log[i]) if (ar_log[i] >= lo && ar_log[i] < hi) return 1'b1;
    end
    return 1'b0;
  endfunction

  static task automatic check_keys_intact(input logic [7:0] expected);
    reg_expect(REG_KEY_VALID, 32'(expected), 32'h0000_00ff);
  endtask

  // --------------------------------------------------------------------------
  // ed_vectors
  // --------------------------------------------------------------------------
  static task automatic test_ed_vectors();
    string path = "dv/tests/cases/ed25519_vectors.txt";
    string line;
    int fd;
    int count = 0;
    logic [255:0] seed_bytes;
    fe_t scalar;
    logic [255:0] key_bytes;
    fe_t key_enc;
    job_t j;

    void'($value$plusargs("vectors=%s", path));
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));

    j = job_build(0, CURVE_ED25519, 0, compress(generator(CURVE_ED25519)));
    run_job(j);

    clear_queues();
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%h %h %h", seed_bytes, scalar, key_bytes) != 3) begin
        fail($sformatf("bad vector line: %s", line));
      end
      key_enc = le_bytes(key_bytes);
      if (compress(
              pt_mul(CURVE_ED25519, reduce_scalar(CURVE_ED25519, scalar), generator(CURVE_ED25519))
          ) != key_enc) begin
        fail($sformatf("model disagrees with vector %0d", count));
      end
      j = job_commitn(count % 2, CURVE_ED25519, 1, slot_list(0), scalar_list(scalar, 1));
      j.custom_expect = 1'b1;
      j.exp = '{code: ST_OK, has_result: 1'b1, result: key_enc};
      queue_jobs[count%2].push_back(j);
      count++;
    end
    $fclose(fd);
    if (count == 0) fail("vector file holds no vectors");
    run_queued();
    $display("INFO %0d Ed25519 vectors matched", count);
  endtask

  // --------------------------------------------------------------------------
  // commit2_jubjub, commit2_ed25519
  // --------------------------------------------------------------------------
  static task automatic test_commit2(input curve_e curve);
    fe_t a, b, c, d;
    fe_t [7:0] s;
    point_t sum;
    point_t terms[3];
    int where[3][3][2];
    int first = 2 * int'(curve);

    share_slots(curve, first, 2);
    clear_queues();
    for (int t = 0; t < 3; t++) begin
      a = (t == 0) ? rand_fe() : rand_scalar(curve);
      b = rand_fe();
      c = rand_scalar(curve);
      d = rand_fe();
      s = '0;
      s[0] = a;
      s[1] = b;
      where[t][0] = '{0, queue_jobs[0].size()};
      queue_jobs[0].push_back(job_commit(0, curve, 2, slot_list(first, first + 1), s));
      s[0] = c;
      s[1] = d;
      where[t][1] = '{1, queue_jobs[1].size()};
      queue_jobs[1].push_back(job_commit(1, curve, 2, slot_list(first, first + 1), s));
      s[0] = s_add(curve, a, c);
      s[1] = s_add(curve, b, d);
      where[t][2] = '{t % 2, queue_jobs[t%2].size()};
      queue_jobs[t%2].push_back(job_commit(t % 2, curve, 2, slot_list(first, first + 1), s));
    end
    s[0] = rand_fe();
    s[1] = rand_fe();
    queue_jobs[1].push_back(job_commit(1, curve, 2, slot_list(first + 1, first + 1), s));
    run_queued();

    // Outputs on the curve and in the subgroup, and the homomorphism
    for (int ctx = 0; ctx < 2; ctx++) begin
      foreach (queue_jobs[ctx][i]) begin
        if (decompress(curve, queue_jobs[ctx][i].result).verdict != DEC_OK) begin
          fail($sformatf("commitment %h is not a valid point", queue_jobs[ctx][i].result));
        end
      end
    end
    for (int t = 0; t < 3; t++) begin
      for (int m = 0; m < 3; m++) begin
        terms[m] = decompress(curve, queue_jobs[where[t][m][0]][where[t][m][1]].result).pt;
      end
      sum = pt_add(curve, terms[0], terms[1]);
      if (!on_curve(curve, sum)) fail("sum of commitments off the curve");
      if (!pt_equal(sum, terms[2])) fail($sformatf("homomorphism fails on triple %0d", t));
    end
    clear_queues();
  endtask

  // --------------------------------------------------------------------------
  // corner_scalars
  // --------------------------------------------------------------------------
  static task automatic test_corner_scalars();
    curve_e curve;
    int first;
    fe_t l;
    fe_t values[6];
    fe_t [7:0] s;
    fe_t k;
    job_t j;

    for (int ci = 0; ci < 2; ci++) begin
      curve = curve_e'(ci);
      first = 4 * ci;
      l = order_l(curve);
      build_random(curve, first, 4);
      values[0] = '0;
      values[1] = l - fe_t'(1);
      values[2] = l;
      values[3] = '1;
      values[4] = clear_comb_column(rand_scalar(curve), 12);
      values[5] = clear_comb_column(clear_comb_column(rand_scalar(curve), 0), 7);
      for (int v = 0; v < 6; v++) begin
        for (int t = 0; t < COMB_TABLES; t++) begin
          if (v >= 4 && comb_index(values[v], t, (v == 4) ? 12 : 7) != '0) begin
            fail("column clearing is wrong");
          end
        end
      end

      clear_queues();
      for (int v = 0; v < 6; v++) begin
        queue_jobs[v%2].push_back(
            job_commitn(v % 2, curve, 1, slot_list(first + v % 4), scalar_list(values[v], 1)));
      end
      foreach (values[v]) begin
        if (v == 0 || v == 2 || v == 4) begin
          queue_jobs[0].push_back(
              job_commitn(0, curve, 2, slot_list(first, first + 1), scalar_list(values[v], 2)));
        end
      end

      // P + (-P) and two corner values in COMMIT2
      k = rand_scalar(curve);
      s = '0;
      s[0] = k;
      s[1] = l - k;
      j = job_commitn(1, curve, 2, slot_list(first + 2, first + 2), s);
      queue_jobs[1].push_back(j);
      s[0] = '0;
      s[1] = l - fe_t'(1);
      queue_jobs[1].push_back(job_commit(1, curve, 2, slot_list(first, first + 3), s));

      // Eight bases
      for (int i = 0; i < 8; i++) s[i] = (i < 6) ? values[i] : rand_fe();
      queue_jobs[0].push_back(job_commitn(
                              0,
                              curve,
                              8,
                              slot_list(
                                  first,
                                  first + 1,
                                  first + 2,
                                  first + 3,
                                  first,
                                  first + 1,
                                  first + 2,
                                  first + 3
                              ),
                              s
                              ));
      queue_jobs[1].push_back(job_commitn(
                              1,
                              curve,
                              8,
                              slot_list(
                                  first + 3,
                                  first + 3,
                                  first + 2,
                                  first + 2,
                                  first + 1,
                                  first + 1,
                                  first,
                                  first
                              ),
                              scalar_list(
                                  values[4], 8)
                              ));
      run_queued();
      if (queue_jobs[1][3].result != fe_t'(1)) fail("P + (-P) is not the identity");
      clear_queues();
    end
  endtask

  // --------------------------------------------------------------------------
  // reduce
  // --------------------------------------------------------------------------
  static task automatic test_reduce();
    wide_t x;
    clear_queues();
    for (int ci = 0; ci < 2; ci++) begin
      for (int i = 0; i < 12; i++) begin
        unique case (i)
          0: x = '1;
          1: x = '0;
          2: x = wide_t'(order_l(curve_e'(ci)));
          3: x = wide_t'(order_l(curve_e'(ci))) - wide_t'(1);
          4: x = {256'd0, {256{1'b1}}};
          5: x = {{256{1'b1}}, 256'd0};
          default: x = rand_wide();
        endcase
        queue_jobs[i%2].push_back(job_reduce(i % 2, curve_e'(ci), x));
      end
    end
    run_queued();
    clear_queues();
  endtask

  // --------------------------------------------------------------------------
  // validate_invalid
  // --------------------------------------------------------------------------
  static task automatic test_validate_invalid();
    curve_e curve;
    fe_t p;
    fe_t bad[7];
    decode_e reason[7];
    point_t pt;
    job_t j;

    key_write(0, rand_wide());
    key_write(5, rand_wide());
    for (int ci = 0; ci < 2; ci++) begin
      curve = curve_e'(ci);
      p = field_p(curve);
      pt = rand_point(curve);

      // Valid jobs first, for the reference counts
      clear_queues();
      queue_jobs[0].push_back(job_point(0, MODE_VALIDATE, curve, compress(pt)));
      queue_jobs[0].push_back(job_point(0, MODE_VARMUL, curve, compress(pt), rand_fe()));
      queue_jobs[1].push_back(job_build(1, curve, 6, compress(pt)));
      run_queued();

      bad[0] = p;
      reason[0] = DEC_Y_RANGE;
      bad[1] = p + fe_t'(1);
      reason[1] = DEC_Y_RANGE;
      bad[2] = non_square_enc(curve);
      reason[2] = DEC_NON_SQUARE;
      bad[3] = compress(order8_point(curve));
      reason[3] = DEC_SMALL_ORDER;
      bad[4] = compress(pt_add(curve, rand_point(curve), order8_point(curve)));
      reason[4] = DEC_SUBGROUP;
      bad[5] = {1'b1, 255'd1};
      reason[5] = DEC_ZERO_SIGN;
      bad[6] = fe_t'(1);
      reason[6] = DEC_SMALL_ORDER;
      for (int i = 0; i < 7; i++) begin
        if (decompress(curve, bad[i]).verdict != reason[i]) begin
          fail($sformatf(
               "model rejects case %0d for %s", i, decompress(curve, bad[i]).verdict.name()));
        end
      end

      clear_queues();
      for (int i = 0; i < 7; i++) begin
        queue_jobs[0].push_back(job_point(0, MODE_VALIDATE, curve, bad[i]));
        queue_jobs[0].push_back(job_point(0, MODE_VARMUL, curve, bad[i], rand_fe()));
        queue_jobs[1].push_back(job_build(1, curve, 7, bad[i]));
      end
      run_queued();
      for (int k = 0; k < 2; k++) begin
        foreach (queue_jobs[k][i]) begin
          if (queue_jobs[k][i].sw.code != ST_INVALID) fail("invalid point accepted");
        end
      end
      expect_alarm(1'b0);
      reg_expect(REG_ALARM, 32'd0, 32'h0000_00f1);
      check_keys_intact(key_valid);
      check_slot_state(7, SLOT_EMPTY);
      check_slot_state(6, SLOT_READY);

      // A rejected rebuild leaves the slot empty
      j = job_build(0, curve, 6, bad[2]);
      run_job(j);
      check_slot_state(6, SLOT_EMPTY);
      clear_queues();
    end
  endtask

  // --------------------------------------------------------------------------
  // varmul
  // --------------------------------------------------------------------------
  static task automatic test_varmul();
    job_t j;
    key_write(3, rand_wide());
    clear_queues();
    for (int ci = 0; ci < 2; ci++) begin
      for (int i = 0; i < 4; i++) begin
        j = job_point(
            i % 2,
            MODE_VARMUL,
            curve_e'(ci),
            compress(
                rand_point(curve_e'(ci))
            ),
            (i == 0) ? '1 : rand_fe()
        );
        if (i == 3) j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd3, scalar: 3'd0};
        queue_jobs[i%2].push_back(j);
      end
    end
    run_queued();
    for (int k = 0; k < 2; k++) begin
      foreach (queue_jobs[k][i]) begin
        if (decompress(
                queue_jobs[k][i].desc.curve, queue_jobs[k][i].result
            ).verdict != DEC_OK) begin
          fail("VARMUL result is not a valid point");
        end
      end
    end
    clear_queues();
  endtask

  // --------------------------------------------------------------------------
  // keys
  // --------------------------------------------------------------------------
  // A long job on context 1 with a COMMIT2 on key slot key_slot queued behind
  static task automatic queue_on_key(input int key_slot, output job_t long_job, output job_t queued);
    fe_t [7:0] s;
    longint unsigned last_accept = desc_accept[1];
    s = '0;
    s[0] = rand_fe();
    s[1] = rand_fe();
    long_job =
        job_point(1, MODE_VARMUL, CURVE_JUBJUB, compress(rand_point(CURVE_JUBJUB)), rand_fe());
    queued = job_commit(1, CURVE_JUBJUB, 2, slot_list(0, 1), s);
    queued.desc.key_sel[0] = '{en: 1'b1, slot: 3'(key_slot), scalar: 3'd1};
    stage(long_job);
    stage(queued);
    ring_doorbell(1);
    wait_accept(1, last_accept);
    repeat (200) @(posedge clk);
  endtask

  static task automatic finish_on_key(inout job_t long_job, inout job_t queued);
    wait_status(long_job);
    check_job(long_job);
    wait_status(queued);
    check_job(queued);
  endtask

  static task automatic test_keys();
    job_t long_job, queued, j, other;
    fe_t [7:0] s;
    fe_t k;

    share_slots(CURVE_JUBJUB, 0, 2);
    for (int i = 1; i < 5; i++) key_write(i, rand_wide());
    check_keys_intact(8'b0001_1110);

    // Keys in user_job
    s = '0;
    s[0] = rand_fe();
    s[1] = rand_fe();
    s[2] = rand_fe();
    j = job_commit(0, CURVE_JUBJUB, 2, slot_list(0, 1), s);
    j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd1, scalar: 3'd0};
    j.desc.key_sel[1] = '{en: 1'b1, slot: 3'd2, scalar: 3'd1};
    run_job(j);
    j = job_commitn(0, CURVE_JUBJUB, 3, slot_list(0, 1, 0), s);
    j.desc.key_sel[1] = '{en: 1'b1, slot: 3'd4, scalar: 3'd2};
    run_job(j);

    // Key clear with a job queued on it in context 1
    fork
      queue_on_key(2, long_job, queued);
      begin
        other = job_commit(0, CURVE_JUBJUB, 2, slot_list(1, 0), s);
        run_job(other);
      end
    join
    key_clear(8'b0000_0100);
    finish_on_key(long_job, queued);
    if (queued.sw.code != ST_KEY) fail("cleared key slot used");

    // Partial rewrite
    queue_on_key(3, long_job, queued);
    key_write(3, rand_wide(), 8);
    check_keys_intact(8'b0001_0010);
    finish_on_key(long_job, queued);
    if (queued.sw.code != ST_KEY) fail("half-written key slot used");
    key_write(3, rand_wide());
    j = job_commit(0, CURVE_JUBJUB, 2, slot_list(0, 1), s);
    j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd3, scalar: 3'd0};
    run_job(j);

    // Alarm from a fault in context 0
    queue_on_key(4, long_job, queued);
    k = rand_scalar(CURVE_JUBJUB);
    flip_table_column(0, 0, 0, 17);
    j = job_commitn(0, CURVE_JUBJUB, 1, slot_list(0), scalar_list(k, 1));
    j.custom_expect = 1'b1;
    j.exp = '{code: ST_FAULT, has_result: 1'b0, result: '0};
    submit(j);
    wait_status(j);
    check_job(j);
    expect_alarm(1'b1);
    for (int i = 0; i < NUM_KEYS; i++) begin
      key_valid[i] = 1'b0;
      keys[i] = '0;
    end
    check_keys_intact(8'd0);
    wait_status(long_job);
    check_job(long_job);
    expect_no_status(queued, 2000);
    flip_table_column(0, 0, 0, 17);
    check_slot_state(0, SLOT_EMPTY);
    slots[0] = '0;
    clear_alarm();
    expect_alarm(1'b0);
    wait_status(queued);
    check_job(queued);
    if (queued.sw.code != ST_KEY) fail("key slot used after the alarm");

    // REDUCE, BUILD and VALIDATE take no key select
    key_write(1, rand_wide());
    j = job_reduce(0, CURVE_JUBJUB, rand_wide());
    j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd1, scalar: 3'd0};
    run_job(j);
    if (j.sw.code != ST_BAD_DESC) fail("REDUCE with a key select ran");
    if (logged(j.desc.opnd_addr, j.desc.opnd_addr + 64, 1'b0)) fail("REDUCE read its operands");
    if (logged(j.desc.result_addr, j.desc.result_addr + 32, 1'b1)) fail("REDUCE wrote a result");
    j = job_point(1, MODE_VALIDATE, CURVE_JUBJUB, compress(rand_point(CURVE_JUBJUB)));
    j.desc.key_sel[1] = '{en: 1'b1, slot: 3'd1, scalar: 3'd0};
    run_job(j);
    j = job_build(1, CURVE_JUBJUB, 5, compress(rand_point(CURVE_JUBJUB)));
    j.desc.key_sel[0] = '{en: 1'b1, slot: 3'd1, scalar: 3'd0};
    run_job(j);
    check_slot_state(5, SLOT_EMPTY);
  endtask

  // --------------------------------------------------------------------------
  // fault
  // --------------------------------------------------------------------------
  static task automatic test_fault();
    job_t j, varmul, tail[2];
    fe_t k;
    logic [31:0] value;
    longint unsigned last_accept;
    int bit_index = 256 + $urandom_range(0, 3);

    for (int i = 0; i < NUM_KEYS; i++) key_write(i, rand_wide());
    share_slots(CURVE_ED25519, 0, 2);
    last_accept = desc_accept[1];

    // Context 1 runs while context 0 reads a bad row
    varmul =
        job_point(1, MODE_VARMUL, CURVE_ED25519, compress(rand_point(CURVE_ED25519)), rand_fe());
    tail[1] = job_reduce(1, CURVE_ED25519, rand_wide());
    stage(varmul);
    stage(tail[1]);
    ring_doorbell(1);
    wait_accept(1, last_accept);

    k = rand_scalar(CURVE_ED25519);
    flip_table_column(0, 0, 1, bit_index);
    j = job_commitn(0, CURVE_ED25519, 1, slot_list(0), scalar_list(k, 1));
    j.custom_expect = 1'b1;
    j.exp = '{code: ST_FAULT, has_result: 1'b0, result: '0};
    tail[0] = job_reduce(0, CURVE_ED25519, rand_wide());
    stage(j);
    stage(tail[0]);
    ring_doorbell(0);
    wait_status(j);
    check_job(j);
    expect_alarm(1'b1);
    reg_read(REG_ALARM, value);
    if (!value[0] || value[7:4] == '0) fail($sformatf("ALARM reads %h", value));
    reg_expect(REG_IRQ_STATUS, 32'h14, 32'h14);
    for (int i = 0; i < NUM_KEYS; i++) begin
      key_valid[i] = 1'b0;
      keys[i] = '0;
    end
    check_keys_intact(8'd0);

    // The other context completes, then both rings wait
    wait_status(varmul);
    check_job(varmul);
    expect_no_status(tail[0], 1000);
    expect_no_status(tail[1], 0);
    expect_alarm(1'b1);

    flip_table_column(0, 0, 1, bit_index);
    check_slot_state(0, SLOT_EMPTY);
    slots[0] = '0;
    clear_alarm();
    expect_alarm(1'b0);
    reg_write(REG_IRQ_STATUS, 32'h1f);
    wait_status(tail[0]);
    check_job(tail[0]);
    wait_status(tail[1]);
    check_job(tail[1]);
  endtask

  // --------------------------------------------------------------------------
  // powerup_ram
  // --------------------------------------------------------------------------
  static task automatic test_powerup_ram();
    dut.u_comb.u_ram.randomize_contents(seed);
    clear_queues();
    queue_jobs[0].push_back(job_reduce(0, CURVE_JUBJUB, rand_wide()));
    queue_jobs[0].push_back(job_reduce(0, CURVE_ED25519, rand_wide()));
    queue_jobs[1].push_back(job_point(
                            1, MODE_VALIDATE, CURVE_ED25519, compress(rand_point(CURVE_ED25519))));
    queue_jobs[1].push_back(job_commit(1, CURVE_JUBJUB, 2, slot_list(0, 1), scalar_list('1, 2)));
    run_queued();
    expect_alarm(1'b0);
    reg_expect(REG_ALARM, 32'd0);
    clear_queues();
  endtask

  // --------------------------------------------------------------------------
  // result_align
  // --------------------------------------------------------------------------
  static task automatic test_result_align();
    job_t j;
    logic [63:0] bad[3] = '{64'h0000_1ff0, 64'h0000_1008, 64'h0000_1ff8};
    foreach (bad[i]) begin
      if (i == 2) begin
        j = job_point(i % 2, MODE_VARMUL, CURVE_ED25519, compress(rand_point(CURVE_ED25519)),
                      rand_fe());
      end else begin
        j = job_reduce(i % 2, CURVE_ED25519, rand_wide());
      end
      j.fixed_addr = 1'b1;
      j.desc.opnd_addr = default_opnd_addr(j.ctx, prod[j.ctx]);
      j.desc.status_addr = default_status_addr(j.ctx, prod[j.ctx]);
      j.desc.result_addr = bad[i];
      run_job(j);
      if (j.sw.code != ST_BAD_DESC) fail("misaligned result address accepted");
      if (logged(64'h1000, 64'h2020, 1'b1)) fail("write near the misaligned result address");
      if (logged(j.desc.opnd_addr, j.desc.opnd_addr + 64, 1'b0)) fail("operands read");
    end
    j = job_reduce(0, CURVE_JUBJUB, rand_wide());
    j.fixed_addr = 1'b1;
    j.desc.opnd_addr = default_opnd_addr(0, prod[0]);
    j.desc.status_addr = default_status_addr(0, prod[0]);
    j.desc.result_addr = 64'h0000_1fe0;
    run_job(j);
  endtask

  // --------------------------------------------------------------------------
  // abort
  // --------------------------------------------------------------------------
  static task automatic aborted_job_checks(inout job_t j, input bit measure);
    longint unsigned abort_at = abort_cycle[j.ctx];
    j.custom_expect = 1'b1;
    j.exp = '{code: ST_ABORTED, has_result: 1'b0, result: '0};
    wait_status(j);
    check_job(j);
    if (measure) begin
      measured("abort_to_status", status_done[j.ctx] - abort_at);
      if (status_done[j.ctx] - abort_at > AbortTarget) begin
        fail($sformatf("abort took %0d cycles", status_done[j.ctx] - abort_at));
      end
    end
    expect_halted(j.ctx, 8'h00, '0);
  endtask

  static task automatic test_abort();
    job_t j, next, other;
    fe_t [7:0] s;
    longint span_ref;
    longint unsigned last_accept;
    int unsigned writes;

    share_slots(CURVE_JUBJUB, 0, 2);
    s = '0;
    s[0] = rand_fe();
    s[1] = rand_fe();
    j = job_commit(0, CURVE_JUBJUB, 2, slot_list(0, 1), s);
    run_job(j);
    span_ref = j.span;

    // Abort while computing
    last_accept = desc_accept[0];
    j = job_commit(0, CURVE_JUBJUB, 2, slot_list(0, 1), s);
    submit(j);
    wait_accept(0, last_accept);
    repeat (2000) @(posedge clk);
    abort_ctx(0);
    aborted_job_checks(j, 1'b1);
    next = job_commit(0, CURVE_JUBJUB, 2, slot_list(1, 0), s);
    submit(next);
    expect_no_status(next, 300);
    ring_restart(0);
    wait_status(next);
    check_job(next);

    // Abort during the inversion while context 1 runs
    other = job_point(1, MODE_VARMUL, CURVE_JUBJUB, compress(rand_point(CURVE_JUBJUB)), rand_fe());
    submit(other);
    last_accept = desc_accept[0];
    j = job_commit(0, CURVE_JUBJUB, 2, slot_list(0, 1), s);
    submit(j);
    wait_accept(0, last_accept);
    repeat (span_ref * 3 / 4) @(posedge clk);
    abort_ctx(0);
    aborted_job_checks(j, 1'b1);
    ring_restart(0);
    j = job_commit(0, CURVE_JUBJUB, 2, slot_list(0, 1), s);
    run_job(j);
    wait_status(other);
    check_job(other);
    other = job_point(1, MODE_VARMUL, CURVE_JUBJUB, compress(rand_point(CURVE_JUBJUB)), rand_fe());
    run_job(other);

    // Abort while the result burst waits on WREADY
    writes = aw_log.size();
    u_mem.set_holds(0, 0, 1, 0, 0);
    j = job_reduce(0, CURVE_JUBJUB, rand_wide());
    submit(j);
    while (!logged(j.desc.result_addr, j.desc.result_addr + 32, 1'b1)) @(posedge clk);
    abort_ctx(0);
    repeat (20) @(posedge clk);
    u_mem.set_holds(0, 0, 0, 0, 0);
    // The first beat was offered before the abort and AXI forbids changing a
    // valid beat, so it lands as offered. The three later beats carry no
    // strobe and must leave memory untouched.
    j.custom_expect = 1'b1;
    j.exp = '{code: ST_ABORTED, has_result: 1'b0, result: '0};
    wait_status(j);
    if (j.result[255:64] != {3{Poison}}) begin
      fail($sformatf("beats after the abort reached memory: %h", j.result));
    end
    j.result[63:0] = Poison;
    check_job(j);
    expect_halted(j.ctx, 8'h00, '0);
    ring_restart(0);
    j = job_reduce(0, CURVE_JUBJUB, rand_wide());
    run_job(j);

    // Abort after the status write was offered, with its response held
    j = job_reduce(0, CURVE_ED25519, rand_wide());
    writes = result_responses[0];
    submit(j);
    while (result_responses[0] == writes) @(posedge clk);
    u_mem.set_holds(0, 0, 0, 0, 1);
    writes = status_writes[0];
    while (status_writes[0] == writes) @(posedge clk);
    abort_ctx(0);
    repeat (50) @(posedge clk);
    u_mem.set_holds(0, 0, 0, 0, 0);
    wait_status(j);
    check_job(j);
    repeat (100) @(posedge clk);
    if (status_writes[0] != writes + 1) fail("second status word after a late abort");
    reg_expect(ctx_reg(0, CTX_CONS), 32'(j.idx + 16'd1), 32'h0000_ffff);
    expect_halted(0, 8'h00, '0);
    next = job_reduce(0, CURVE_ED25519, rand_wide());
    submit(next);
    expect_no_status(next, 300);
    ring_restart(0);
    wait_status(next);
    check_job(next);
  endtask

  // --------------------------------------------------------------------------
  // slot_release
  // --------------------------------------------------------------------------
  static task automatic test_slot_release();
    job_t build, user_job;
    point_t pt = rand_point(CURVE_JUBJUB);
    status_word_t sw;
    fe_t [7:0] s;

    share_slots(CURVE_JUBJUB, 0, 1);
    build = job_build(0, CURVE_JUBJUB, 3, compress(pt));
    u_mem.set_holds(0, 0, 0, 0, 1);
    submit(build);
    do begin
      @(posedge clk);
      read_status(build, sw);
    end while (sw.code == ST_NONE);
    if (sw.code != ST_OK) fail($sformatf("BUILD status %s", sw.code.name()));
    slots[3] = '{ready: 1'b1, curve: CURVE_JUBJUB, base: pt};

    s = '0;
    s[0] = rand_fe();
    s[1] = rand_fe();
    user_job = job_commit(1, CURVE_JUBJUB, 2, slot_list(3, 0), s);
    submit(user_job);
    repeat (200) @(posedge clk);
    u_mem.set_holds(0, 0, 0, 0, 0);
    wait_status(build);
    check_job(build);
    wait_status(user_job);
    check_job(user_job);
  endtask

  // --------------------------------------------------------------------------
  // bus_errors
  // --------------------------------------------------------------------------
  static task automatic test_bus_errors();
    job_t j;
    logic [1:0] resp;
    int k;
    logic [31:0] value;

    for (int r = 0; r < 2; r++) begin
      resp = (r == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      k = r;

      // Descriptor read
      j = job_reduce(k, CURVE_JUBJUB, rand_wide());
      u_mem.add_error(1'b0, ring_addr(k, prod[k]), ring_addr(k, prod[k]) + 63, resp, 1'b0);
      submit(j);
      repeat (500) @(posedge clk);
      expect_halted(k, ST_BUS_ERR, j.idx);
      expect_no_status(j, 0);
      reg_expect(REG_IRQ_STATUS, 32'(1 << (2 + k)), 32'(1 << (2 + k)));
      reg_write(REG_IRQ_STATUS, 32'h1f);
      ring_restart(k);
      wait_status(j);
      check_job(j);

      // Operand read
      j = job_reduce(k, CURVE_ED25519, rand_wide());
      u_mem.add_error(1'b0, default_opnd_addr(k, prod[k]), default_opnd_addr(k, prod[k]) + 7, resp,
                      1'b0);
      j.custom_expect = 1'b1;
      j.exp = '{code: ST_BUS_ERR, has_result: 1'b0, result: '0};
      run_job(j);
      reg_read(ctx_reg(k, CTX_STATUS), value);
      if (value[1]) fail("ring halted on an operand error");

      // Result write
      j = job_reduce(k, CURVE_ED25519, rand_wide());
      u_mem.add_error(1'b1, default_result_addr(k, prod[k]), default_result_addr(k, prod[k]) + 31,
                      resp, 1'b0);
      j.custom_expect = 1'b1;
      j.exp = '{code: ST_BUS_ERR, has_result: 1'b0, result: '0};
      run_job(j);
      reg_read(ctx_reg(k, CTX_STATUS), value);
      if (value[1]) fail("ring halted on a result write error");

      // Status write
      j = job_reduce(k, CURVE_JUBJUB, rand_wide());
      u_mem.add_error(1'b1, default_status_addr(k, prod[k]), default_status_addr(k, prod[k]) + 7,
                      resp, 1'b0);
      submit(j);
      repeat (1500) @(posedge clk);
      expect_halted(k, ST_BUS_ERR, j.idx);
      expect_no_status(j, 0);
      reg_write(REG_IRQ_STATUS, 32'h1f);
      ring_restart(k);
      wait_status(j);
      check_job(j);

      // Next job on both contexts
      j = job_reduce(k, CURVE_JUBJUB, rand_wide());
      run_job(j);
      j = job_reduce(1 - k, CURVE_JUBJUB, rand_wide());
      run_job(j);
    end
  endtask

  // --------------------------------------------------------------------------
  // reset
  // --------------------------------------------------------------------------
  static task automatic check_reset_values();
    reg_expect(REG_ID, BDL_ID_VALUE);
    reg_expect(REG_IRQ_STATUS, 32'd0);
    reg_expect(REG_IRQ_ENABLE, 32'd0);
    reg_expect(REG_ALARM, 32'd0);
    reg_expect(REG_SLOT_STATE, 32'd0);
    reg_expect(REG_SLOT_CURVE, 32'd0);
    reg_expect(REG_KEY_VALID, 32'd0);
    for (int k = 0; k < 2; k++) begin
      for (int r = 0; r < 8; r++) reg_expect(ctx_reg(k, 12'(4 * r)), 32'd0);
    end
  endtask

  static task automatic test_reset();
    job_t j;
    logic [31:0] value;

    for (int round = 0; round < 2; round++) begin
      build_random(CURVE_ED25519, 0, 2);
      key_write(2, rand_wide());
      clear_queues();
      queue_jobs[0].push_back(
          job_point(0, MODE_VARMUL, CURVE_ED25519, compress(rand_point(CURVE_ED25519)), rand_fe()));
      queue_jobs[1].push_back(job_commit(1, CURVE_ED25519, 2, slot_list(0, 1), scalar_list('1, 2)));
      u_mem.set_stalls(20, 20, 20, 20, 20);
      for (int k = 0; k < 2; k++) begin
        j = queue_jobs[k][0];
        submit(j);
      end
      repeat ($urandom_range(200, 6000)) @(posedge clk);

      // Reset in mid-traffic, asynchronously
      #($urandom_range(1, 11));
      rst_n = 1'b0;
      repeat ($urandom_range(1, 6)) @(posedge clk);
      #($urandom_range(1, 11));
      rst_n = 1'b1;
      model_reset();
      u_mem.set_stalls(0, 0, 0, 0, 0);

      // Access at once
      reg_read(REG_ID, value);
      if (value != BDL_ID_VALUE) fail($sformatf("ID reads %h right after reset", value));
      if (round == 0) begin
        check_reset_values();
      end
      ring_setup(0);
      ring_setup(1);
      j = job_reduce(0, CURVE_ED25519, rand_wide());
      run_job(j);
      j = job_commit(1, CURVE_ED25519, 2, slot_list(0, 1), scalar_list('1, 2));
      run_job(j);
      if (j.sw.code != ST_SLOT) fail("slot kept across reset");
      expect_alarm(1'b0);
    end
  endtask

  // --------------------------------------------------------------------------
  // regs
  // --------------------------------------------------------------------------
  static task automatic expect_resp(input logic [1:0] got, input logic [1:0] want, input string what);
    if (got != want) fail($sformatf("%s: response %0d, expected %0d", what, got, want));
  endtask

  static task automatic test_regs();
    logic [31:0] value;
    logic [1:0] resp;
    logic [11:0] unmapped[6] = '{12'h00c, 12'h02c, 12'h0fc, 12'h120, 12'h180, 12'hffc};
    curve_e build_curves[$];
    int build_numbers[$];
    job_t j;

    // Reset values, after the ring setup of the main sequence
    reg_write(ctx_reg(0, CTX_CTRL), 32'd0);
    reg_write(ctx_reg(1, CTX_CTRL), 32'd0);
    reg_expect(REG_ID, BDL_ID_VALUE);
    reg_expect(REG_VERSION, 32'h0001_0501);
    reg_expect(REG_CONFIG, {16'd0, 8'd8, 4'd2, 4'(NumSlots)});
    reg_expect(REG_IRQ_STATUS, 32'd0);
    reg_expect(REG_IRQ_ENABLE, 32'd0);
    reg_expect(REG_ALARM, 32'd0);
    reg_expect(REG_SLOT_STATE, 32'd0);
    reg_expect(REG_SLOT_CURVE, 32'd0);
    reg_expect(REG_KEY_VALID, 32'd0);
    reg_expect(REG_KEY_CLEAR, 32'd0);

    // Read-only registers ignore writes
    reg_write(REG_ID, 32'h1234_5678);
    reg_expect(REG_ID, BDL_ID_VALUE);
    reg_write(REG_VERSION, '1);
    reg_expect(REG_VERSION, 32'h0001_0501);
    reg_write(REG_CONFIG, '1);
    reg_expect(REG_CONFIG, {16'd0, 8'd8, 4'd2, 4'(NumSlots)});
    reg_write(REG_SLOT_STATE, '1);
    reg_expect(REG_SLOT_STATE, 32'd0);
    reg_write(REG_SLOT_CURVE, '1);
    reg_expect(REG_SLOT_CURVE, 32'd0);
    reg_write(REG_KEY_VALID, '1);
    reg_expect(REG_KEY_VALID, 32'd0);
    reg_write(ctx_reg(1, CTX_STATUS), '1);
    reg_expect(ctx_reg(1, CTX_STATUS), 32'd0);
    reg_write(ctx_reg(1, CTX_CYCLES), '1);
    reg_expect(ctx_reg(1, CTX_CYCLES), 32'd0);

    // Read-write fields
    reg_write(REG_IRQ_ENABLE, '1);
    reg_expect(REG_IRQ_ENABLE, 32'h1f);
    reg_write(REG_IRQ_ENABLE, 32'd0);
    for (int k = 0; k < 2; k++) begin
      reg_write(ctx_reg(k, CTX_RING_LO), 32'hffff_ffff);
      reg_expect(ctx_reg(k, CTX_RING_LO), 32'hffff_ffc0);
      reg_write(ctx_reg(k, CTX_RING_HI), 32'ha5a5_0001);
      reg_expect(ctx_reg(k, CTX_RING_HI), 32'ha5a5_0001);
      reg_write(ctx_reg(k, CTX_RING_SIZE), 32'd15);
      reg_expect(ctx_reg(k, CTX_RING_SIZE), 32'd12, 32'h0000_000f);
      reg_write(ctx_reg(k, CTX_RING_SIZE), 32'd5);
      reg_expect(ctx_reg(k, CTX_RING_SIZE), 32'd5, 32'h0000_000f);
      reg_write(ctx_reg(k, CTX_PROD), 32'h0001_0000);
      reg_expect(ctx_reg(k, CTX_PROD), 32'd0, 32'h0000_ffff);
      reg_write(ctx_reg(k, CTX_CONS), 32'hbeef_1234);
      reg_expect(ctx_reg(k, CTX_CONS), 32'h0000_1234);

      // Byte strobes
      reg_write_resp(ctx_reg(k, CTX_RING_HI), 32'h1122_3344, 4'b0101, resp);
      expect_resp(resp, AXI_RESP_OKAY, "strobed write");
      reg_expect(ctx_reg(k, CTX_RING_HI), 32'ha522_0044);
      reg_write_resp(ctx_reg(k, CTX_CONS), 32'h0000_56aa, 4'b0010, resp);
      expect_resp(resp, AXI_RESP_OKAY, "strobed CONS write");
      reg_expect(ctx_reg(k, CTX_CONS), 32'h0000_5634);

      // An empty ring at the new index, so that RUN fetches nothing
      reg_write(ctx_reg(k, CTX_PROD), 32'h0000_5634);

      // CTRL takes full words only, and the abort bit reads 0
      reg_write_resp(ctx_reg(k, CTX_CTRL), 32'd1, 4'b0001, resp);
      expect_resp(resp, AXI_RESP_SLVERR, "strobed CTRL write");
      reg_expect(ctx_reg(k, CTX_CTRL), 32'd0);
      reg_write(ctx_reg(k, CTX_CTRL), 32'd1);
      reg_expect(ctx_reg(k, CTX_CTRL), 32'd1, 32'h0000_0003);

      // Ring registers are locked while RUN is 1
      reg_write(ctx_reg(k, CTX_RING_HI), 32'd7);
      reg_expect(ctx_reg(k, CTX_RING_HI), 32'ha522_0044);
      reg_write(ctx_reg(k, CTX_RING_SIZE), 32'd3);
      reg_expect(ctx_reg(k, CTX_RING_SIZE), 32'd5, 32'h0000_000f);
      reg_write(ctx_reg(k, CTX_CONS), 32'd7);
      reg_expect(ctx_reg(k, CTX_CONS), 32'h0000_5634);
      reg_write(ctx_reg(k, CTX_CTRL), 32'd0);

      // Ring back at index 0 for the interrupt jobs below
      reg_write(ctx_reg(k, CTX_CONS), 32'd0);
      reg_write(ctx_reg(k, CTX_PROD), 32'd0);
      reg_expect(ctx_reg(k, CTX_CONS), 32'd0);
    end

    // Key window: write-only, full words only
    reg_write(REG_KEY_BASE + 12'h04, 32'hffff_ffff);
    reg_expect(REG_KEY_BASE + 12'h04, 32'd0);
    reg_write_resp(REG_KEY_BASE, 32'h1, 4'b0011, resp);
    expect_resp(resp, AXI_RESP_SLVERR, "strobed key write");
    key_write(6, rand_wide());
    reg_expect(REG_KEY_VALID, 32'h40);
    key_clear(8'h40);
    reg_expect(REG_KEY_VALID, 32'h00);

    // Unmapped addresses
    foreach (unmapped[i]) begin
      reg_read_resp(unmapped[i], value, resp);
      expect_resp(resp, AXI_RESP_SLVERR, $sformatf("read of %h", unmapped[i]));
      if (value != 32'd0) fail($sformatf("unmapped %h reads %h", unmapped[i], value));
      reg_write_resp(unmapped[i], '1, 4'hf, resp);
      expect_resp(resp, AXI_RESP_SLVERR, $sformatf("write of %h", unmapped[i]));
    end

    // Interrupts follow status and enable
    prod[0] = 16'd0;
    prod[1] = 16'd0;
    ring_setup(0);
    ring_setup(1);
    reg_write(REG_IRQ_ENABLE, 32'h01);
    j = job_reduce(0, CURVE_JUBJUB, rand_wide());
    run_job(j);
    reg_expect(REG_IRQ_STATUS, 32'h01, 32'h1f);
    reg_expect(ctx_reg(0, CTX_CYCLES), j.sw.cycles);
    repeat (2) @(posedge clk);
    if (irq_done !== 1'b1 || irq_error !== 1'b0) fail("irq_done_o not raised");
    reg_write(REG_IRQ_STATUS, 32'h01);
    repeat (2) @(posedge clk);
    if (irq_done !== 1'b0) fail("irq_done_o not cleared");
    reg_expect(REG_IRQ_STATUS, 32'h00, 32'h1f);
    j = job_reduce(1, CURVE_JUBJUB, rand_wide());
    run_job(j);
    reg_expect(REG_IRQ_STATUS, 32'h02, 32'h1f);
    repeat (2) @(posedge clk);
    if (irq_done !== 1'b0) fail("irq_done_o raised while disabled");
    reg_write(REG_IRQ_STATUS, 32'h02);

    // Curves of built slots, a Pallas slot among them
    build_curves.push_back(CURVE_JUBJUB);
    build_curves.push_back(CURVE_ED25519);
    build_numbers.push_back(2);
    build_numbers.push_back(3);
    build_slots(build_curves, build_numbers);
    check_slot_curves();
    reg_expect(REG_SLOT_CURVE, 32'h0000_0010);
    j = job_build(0, CURVE_PALLAS, 4, pallas_encode(pallas_generator()));
    run_job(j);
    if (j.sw.code != ST_OK) fail($sformatf("BUILD on Pallas ended with %s", j.sw.code.name()));
    check_slot_state(4, SLOT_READY);
    check_slot_curves();
    reg_expect(REG_SLOT_CURVE, 32'h0000_0210);
  endtask

  `include "test_illegal_state.svh"
  `include "test_ring_wrap.svh"
  `include "test_ring_index.svh"
  `include "test_fairness.svh"
  `include "test_status_align.svh"
  `include "test_abort_states.svh"
  `include "test_slot_busy.svh"
  `include "test_fault_ctx1.svh"
  `include "test_illegal_table.svh"
  `include "test_illegal_handoff.svh"
  `include "test_page_cross.svh"
  `include "test_reset_ports.svh"
  `include "test_corner_invariants.svh"
  `include "test_abort_requests.svh"
  `include "test_regs_b_held.svh"
  `include "test_hard_common.svh"
  `include "test_hard_results.svh"
  `include "test_hard_rows.svh"
  `include "test_hard_build.svh"
  `include "test_mask_fault.svh"
  `include "test_entropy_stall.svh"
  `include "test_abort_hardened.svh"
  `include "test_abort_tail.svh"
  `include "test_varmul_mask_fault.svh"
  `include "test_build_norm_parity.svh"
  `include "test_abort_status_req.svh"
  `include "test_varmul_torsion.svh"
  `include "test_spans.svh"
  `include "test_batch_common.svh"
  `include "test_batch_model.svh"
  `include "test_batch_sig.svh"
  `include "test_batch_reject.svh"
  `include "test_batch_claims.svh"
  `include "test_batch_abort.svh"
  `include "test_batch_faults.svh"
  `include "test_batch_abort_area.svh"
  `include "test_hash_common.svh"
  `include "test_hash_model.svh"
  `include "test_hash_meet.svh"
  `include "test_hash_keys.svh"
  `include "test_hash_errors.svh"
  `include "test_hash_span.svh"
  `include "test_done_fault.svh"
  `include "test_ped_common.svh"
  `include "test_ped_model.svh"
  `include "test_ped_sapling.svh"
  `include "test_ped_errors.svh"
  `include "test_ped_span.svh"
  `include "test_pallas_common.svh"
  `include "test_pallas_scalar.svh"
  `include "test_pallas_validate.svh"
  `include "test_pallas_commit.svh"
  `include "test_pallas_pedhash.svh"
  `include "test_pallas_fault.svh"
  `include "test_pallas_abort.svh"
  `include "test_pallas_varmul.svh"
  `include "test_pallas_varmul_abort.svh"
  `include "test_pallas_batch.svh"

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  static task automatic run_test(input string name);
    unique case (name)
      "ed_vectors":       test_ed_vectors();
      "commit2_jubjub":   test_commit2(CURVE_JUBJUB);
      "commit2_ed25519":  test_commit2(CURVE_ED25519);
      "corner_scalars":   test_corner_scalars();
      "reduce":           test_reduce();
      "validate_invalid": test_validate_invalid();
      "varmul":           test_varmul();
      "timing":           test_timing();
      "varmul_span":      test_varmul_span();
      "keys":             test_keys();
      "fault":            test_fault();
      "powerup_ram":      test_powerup_ram();
      "result_align":     test_result_align();
      "abort":            test_abort();
      "slot_release":     test_slot_release();
      "bus_errors":       test_bus_errors();
      "reset":            test_reset();
      "regs":             test_regs();
      "illegal_state":    test_illegal_state();
      "ring_wrap":        test_ring_wrap();
      "ring_index":       test_ring_index();
      "fairness":         test_fairness();
      "status_align":     test_status_align();
      "abort_states":     test_abort_states();
      "slot_busy":        test_slot_busy();
      "fault_ctx1":       test_fault_ctx1();
      "illegal_table":    test_illegal_table();
      "illegal_rebuild":  test_illegal_rebuild();
      "illegal_handoff":  test_illegal_handoff();
      "page_cross":       test_page_cross();
      "reset_ports":      test_reset_ports(4);
      "reset_readies":    test_reset_ports(1);
      "corner_invariants": test_corner_invariants();
      "abort_requests":   test_abort_requests();
      "regs_b_held":      test_regs_b_held();
      "hard_results":     test_hard_results();
      "hard_rows":        test_hard_rows();
      "hard_build":       test_hard_build();
      "mask_fault":       test_mask_fault();
      "mask_failed_start": test_mask_failed_start();
      "slot_parity":      test_slot_parity();
      "entropy_stall":    test_entropy_stall();
      "entropy_both":     test_entropy_both();
      "abort_hardened":   test_abort_hardened();
      "abort_tail":       test_abort_tail();
      "varmul_mask_fault": test_varmul_mask_fault();
      "build_norm_parity": test_build_norm_parity();
      "abort_status_req": test_abort_status_req();
      "varmul_torsion":   test_varmul_torsion();
      "batch_model":      test_batch_model();
      "batch_sig":        test_batch_sig();
      "batch_reject":     test_batch_reject();
      "batch_claims":     test_batch_claims();
      "batch_abort":      test_batch_abort();
      "batch_faults":     test_batch_faults();
      "batch_abort_area": test_batch_abort_area();
      "hash_model":       test_hash_model();
      "hash_keys":        test_hash_keys();
      "hash_errors":      test_hash_errors();
      "hash_span":        test_hash_span();
      "done_fault":       test_done_fault();
      "ped_model":        test_ped_model();
      "ped_sapling":      test_ped_sapling();
      "ped_errors":       test_ped_errors();
      "ped_span":         test_ped_span();
      "pallas_scalar":    test_pallas_scalar();
      "pallas_validate":  test_pallas_validate();
      "pallas_commit":    test_pallas_commit();
      "pallas_pedhash":   test_pallas_pedhash();
      "pallas_fault":     test_pallas_fault();
      "pallas_abort":     test_pallas_abort();
      "pallas_varmul":    test_pallas_varmul();
      "pallas_varmul_rows": test_pallas_varmul_rows();
      "pallas_varmul_abort": test_pallas_varmul_abort();
      "pallas_varmul_fault": test_pallas_varmul_fault();
      "pallas_batch":     test_pallas_batch();
      "pallas_batch_claims": test_pallas_batch_claims();
      "pallas_batch_abort": test_pallas_batch_abort();
      default:            fail($sformatf("unknown test %s", name));
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Groups
  // --------------------------------------------------------------------------
  // The tests of a group run one after the other in one run, and the slots
  // that one test builds serve the next. A failing test ends the run under
  // its own name, so the tests after it do not run.
  static string group_tests[$];

  static function automatic bit find_group(input string name);
    group_tests.delete();
    unique case (name)
      "group_spans": begin
        group_tests.push_back("commit2_ed25519");
        group_tests.push_back("commit2_jubjub");
        group_tests.push_back("timing");
        group_tests.push_back("entropy_stall");
        group_tests.push_back("fairness");
        group_tests.push_back("page_cross");
      end
      "group_faults": begin
        group_tests.push_back("slot_parity");
        group_tests.push_back("mask_fault");
        group_tests.push_back("mask_failed_start");
        group_tests.push_back("illegal_rebuild");
        group_tests.push_back("fault_ctx1");
        group_tests.push_back("fault");
      end
      "group_claims": begin
        group_tests.push_back("abort");
        group_tests.push_back("illegal_handoff");
        group_tests.push_back("slot_release");
        group_tests.push_back("keys");
        group_tests.push_back("illegal_table");
        group_tests.push_back("slot_busy");
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // After each test of a group: no alarm and both rings idle and running,
  // then the testbench settings of a fresh run, no key, no interrupt and
  // empty port logs
  static task automatic settle_test();
    logic [31:0] value;
    expect_alarm(1'b0);
    for (int k = 0; k < 2; k++) begin
      reg_read(ctx_reg(k, CTX_STATUS), value);
      if (value[1:0] != 2'b00) fail($sformatf("context %0d left busy or halted", k));
      reg_expect(ctx_reg(k, CTX_CTRL), 32'd1, 32'h0000_0003);
    end

    u_mem.set_stalls(0, 0, 0, 0, 0);
    u_mem.set_holds(0, 0, 0, 0, 0);
    u_mem.set_latency(0);
    u_mem.clear_errors();
    u_entropy.set_max_gap(8);
    u_entropy.set_word_limit(-1);
    u_entropy.clear_script();
    u_host.set_max_delay(3);
    ram_log_on = 1'b0;
    missed_targets.delete();
    clear_queues();
    key_clear(8'hff);
    reg_write(REG_IRQ_ENABLE, 32'd0);
    reg_write(REG_IRQ_STATUS, 32'h1f);

    // Address checks scan the whole log, and the ring indices of a later test
    // reuse the operand and result addresses of earlier ones
    ar_log.delete();
    aw_log.delete();
  endtask

  static task automatic run_named(input string name);
    bit grouped = find_group(name);
    longint unsigned start;
    longint unsigned builds;
    if (!grouped) group_tests.push_back(name);
    foreach (group_tests[i]) begin
      test_name = group_tests[i];
      start = cycle;
      builds = slot_build_cycles;
      if (grouped) watchdog_limit = cycle + WatchdogCycles;
      run_test(test_name);
      if (grouped) begin
        settle_test();
        check_quiet();
        $display("INFO %s: %0d cycles, %0d of them in slot builds", test_name, cycle - start,
                 slot_build_cycles - builds);
        $display("PASS tb_top %s", test_name);
      end
    end
    test_name = name;
  endtask

  endclass

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "none";
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    u_mem.set_seed(seed + 1);
    u_entropy.set_seed(seed + 2);
    model_reset();
    monitor_reset();
    check_constants();

    tb_suite::reset_block(8);
    repeat (4) @(posedge clk);
    tb_suite::ring_setup(0);
    tb_suite::ring_setup(1);

    tb_suite::run_named(test_name);

    tb_suite::check_quiet();
    $display("INFO %0d cycles, %0d of them in slot builds", cycle, tb_suite::slot_build_cycles);
    $display("PASS tb_top %s", test_name);
    $finish;
  end

endmodule
