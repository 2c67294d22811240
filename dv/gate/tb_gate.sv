// ============================================================================
// tb_gate.sv : two-slot build checks for the gate netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gate;

  import bdl_pkg::*;
  import bdl_ref_pkg::*;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  localparam bdl_cfg_t TbCfg = BDL_CFG_PNR;
  localparam int unsigned NumSlots = int'(TbCfg.num_slots);
  localparam int unsigned RingLog2 = 4;
  localparam int unsigned RingEntries = 1 << RingLog2;
  localparam int unsigned SyncStages = 2;

  localparam logic [63:0] RingArea = 64'h0001_0000;
  localparam logic [63:0] OpndArea = 64'h0002_0000;
  localparam logic [63:0] ResultArea = 64'h0003_0000;
  localparam logic [63:0] StatusArea = 64'h0003_8000;
  localparam logic [63:0] HashArea = 64'h0004_0000;
  localparam logic [63:0] ContextStride = 64'h0000_4000;

  localparam logic [63:0] Poison = 64'hdead_beef_0bad_f00d;

  localparam string TbName = "tb_gate";
  localparam longint unsigned WatchdogCycles = 200_000;
  localparam longint unsigned BatchWatchdogCycles = 400_000;
  localparam int unsigned BatchBases = 4;

  // HASH compute count per block, and the REDUCE routine of a scalar output
  localparam int unsigned HashBlockCycles = 50;
  localparam int unsigned ReduceCycles = 58;
  localparam int HashPrefixSlot = 5;
  localparam int HashDestSlot = 6;

  // Sapling's PEDHASH shapes on Jubjub and their count targets (the
  // datasheet, section 12)
  localparam int unsigned NoteBits = 582;
  localparam int unsigned MerkleBits = 516;
  localparam int unsigned NoteBudget = 20_500;
  localparam int unsigned MerkleBudget = 15_000;
  localparam int PedKeySlot = 3;

  // ==========================================================================
  // Clock, reset and the block
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #6.25 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  bdl_axil_req_t        axil_req;
  bdl_axil_req_t        host_req;
  bdl_axil_req_t        held_req;
  bdl_axil_rsp_t        axil_rsp;
  bdl_axil_rsp_t        host_rsp;
  bdl_axi_req_t         axi_req;
  bdl_axi_rsp_t         axi_rsp;
  logic                 entropy_valid;
  logic                 source_valid;
  logic          [31:0] entropy;
  logic                 entropy_ready;
  logic                 source_ready;
  logic                 irq_done;
  logic                 irq_error;
  logic                 alarm;

  // The bus models stay in reset until the block has seen its first reset
  logic                 reset_seen = 1'b0;
  logic                 model_rst_n;

  always @(negedge rst_n) reset_seen = 1'b1;
  assign model_rst_n = rst_n && reset_seen;

  // The reset test holds its own requests on the register and entropy ports
  logic hold_ports = 1'b0;

  assign axil_req      = hold_ports ? held_req : host_req;
  assign host_rsp      = (hold_ports || !reset_seen) ? '0 : axil_rsp;
  assign source_ready  = reset_seen && entropy_ready;
  assign entropy_valid = hold_ports ? 1'b1 : source_valid;

  bdl_ecp_pnr dut (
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
      .rst_ni    (model_rst_n),
      .axil_req_o(host_req),
      .axil_rsp_i(host_rsp)
  );

  bdl_axi_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (model_rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );

  bdl_entropy_src u_entropy (
      .clk_i  (clk),
      .rst_ni (model_rst_n),
      .valid_o(source_valid),
      .data_o (entropy),
      .ready_i(source_ready)
  );

  `include "bdl_tb_control.svh"

  int unsigned unknown_cycles = 4;

  // ==========================================================================
  // Control outputs
  // ==========================================================================
  // Every output is sampled mid-cycle, after the netlist has settled
  logic   [13:0] control;
  logic   [ 8:0] accepting;
  bit            released = 1'b0;
  longint        release_cycle = 0;

  assign control = {
    axil_rsp.awready,
    axil_rsp.wready,
    axil_rsp.bvalid,
    axil_rsp.arready,
    axil_rsp.rvalid,
    axi_req.aw_valid,
    axi_req.w_valid,
    axi_req.b_ready,
    axi_req.ar_valid,
    axi_req.r_ready,
    entropy_ready,
    irq_done,
    irq_error,
    alarm
  };

  // Ready and request outputs held low in reset (interface datasheet, section 3)
  assign accepting = {
    axil_rsp.awready,
    axil_rsp.wready,
    axil_rsp.bvalid,
    axil_rsp.arready,
    axil_rsp.rvalid,
    axi_req.aw_valid,
    axi_req.w_valid,
    axi_req.ar_valid,
    entropy_ready
  };

  always @(negedge clk) begin
    if (released && $isunknown(control)) begin
      fail($sformatf(
           "control outputs %b unknown %0d cycles after reset release",
           control,
           cycle - release_cycle
           ));
    end
  end

  // Responses to the held requests, taken at the following edge
  int unsigned held_responses = 0;

  always @(negedge clk) begin
    if (hold_ports && rst_n) begin
      if (axil_rsp.rvalid && held_req.rready) begin
        if (axil_rsp.rdata !== BDL_ID_VALUE || axil_rsp.rresp !== AXI_RESP_OKAY) begin
          fail($sformatf("ID read after reset: %h, response %0d", axil_rsp.rdata, axil_rsp.rresp));
        end
        held_responses++;
      end
      if (axil_rsp.bvalid && held_req.bready) begin
        if (axil_rsp.bresp !== AXI_RESP_OKAY) fail("IRQ_ENABLE write after reset refused");
        held_responses++;
      end
    end
  end

  // ==========================================================================
  // Jobs
  // ==========================================================================
  typedef struct {
    int unsigned  ctx;
    bdl_desc_t    desc;
    opnd_t        opnd;
    byte_q_t      msg;
    logic [15:0]  idx;
    status_word_t sw;
    fe_t          result;
    wide_t        digest;
  } job_t;

  logic        [15:0] prod      [        2];
  slot_model_t        slots     [MAX_SLOTS];
  key_t               keys      [ NUM_KEYS];
  logic        [ 7:0] key_valid;

  function automatic slot_model_t [7:0] slot_array();
    slot_model_t [7:0] a;
    for (int i = 0; i < MAX_SLOTS; i++) a[i] = slots[i];
    return a;
  endfunction

  function automatic key_t [7:0] key_array();
    key_t [7:0] a;
    for (int i = 0; i < NUM_KEYS; i++) a[i] = keys[i];
    return a;
  endfunction

  function automatic desc_raw_t encode_desc(input bdl_desc_t d);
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
    r[160+:16]  = d.msg_len;
    r[192+:64]  = d.opnd_addr;
    r[256+:64]  = d.result_addr;
    r[320+:64]  = d.status_addr;
    r[384+:128] = d.person;
    return r;
  endfunction

  function automatic job_t new_job(input int k, input mode_e mode);
    job_t j;
    j.ctx        = k;
    j.desc       = '0;
    j.desc.mode  = mode;
    j.desc.curve = CURVE_ED25519;
    j.desc.tag   = 16'($urandom());
    j.opnd       = '0;
    j.msg        = {};
    j.idx        = '0;
    j.sw         = '0;
    j.result     = '0;
    j.digest     = '0;
    return j;
  endfunction

  function automatic job_t job_build(input int k, input int slot, input fe_t enc,
                                     input curve_e curve = CURVE_ED25519);
    job_t j = new_job(k, MODE_BUILD);
    j.desc.curve = curve;
    j.desc.build_slot = 3'(slot);
    j.opnd[255:0] = enc;
    return j;
  endfunction

  function automatic job_t job_commit2(input int k, input fe_t first, input fe_t second,
                                       input curve_e curve = CURVE_ED25519);
    job_t j = new_job(k, MODE_COMMIT2);
    j.desc.curve = curve;
    j.desc.num_bases = 4'd2;
    j.desc.slots[0] = 3'd0;
    j.desc.slots[1] = 3'd1;
    j.opnd[255:0] = first;
    j.opnd[511:256] = second;
    return j;
  endfunction

  function automatic job_t job_varmul(input int k, input fe_t enc, input fe_t scalar,
                                      input curve_e curve);
    job_t j = new_job(k, MODE_VARMUL);
    j.desc.curve = curve;
    j.opnd[255:0] = enc;
    j.opnd[511:256] = scalar;
    return j;
  endfunction

  // Four records fill the 256-byte operand block, record i at byte 64 i
  function automatic job_t job_batch(input int k, input curve_e curve, input batch_records_t recs);
    job_t j = new_job(k, MODE_BATCH);
    j.desc.curve = curve;
    j.desc.num_bases = base_idx_t'(BatchBases);
    for (int i = 0; i < BatchBases; i++) j.opnd[512*i+:512] = recs[i];
    return j;
  endfunction

  // Key select 0 replaces the scalar k of the operands
  function automatic job_t job_varmul_key(input int k, input fe_t enc, input fe_t scalar,
                                          input int slot);
    job_t j = new_job(k, MODE_VARMUL);
    j.desc.key_sel[0] = '{en: 1'b1, slot: 3'(slot), scalar: 3'd0};
    j.opnd[255:0] = enc;
    j.opnd[511:256] = scalar;
    return j;
  endfunction

  // A message of the model's rule
  function automatic job_t job_hash(input int k, input curve_e curve, input int unsigned length,
                                    input logic [127:0] person);
    job_t j = new_job(k, MODE_HASH);
    j.desc.curve   = curve;
    j.desc.msg_len = 16'(length);
    j.desc.person  = person;
    j.msg          = hash_message($urandom(), length);
    return j;
  endfunction

  // A 32-byte prefix (scalar byte 0) and the destination it needs
  function automatic void hash_set_keys(inout job_t j, input int prefix_slot, input int dest_slot);
    j.desc.key_sel[0] = '{en: 1'b1, slot: 3'(prefix_slot), scalar: 3'd0};
    j.desc.key_sel[1] = '{en: 1'b1, slot: 3'(dest_slot), scalar: 3'd0};
  endfunction

  // Message and r of the operands, every bit past the message set, so that
  // a design that reads them fails
  function automatic job_t job_pedhash(input int k, input int unsigned bit_len, input logic commit,
                                       input logic [7:0][2:0] slot_list, input ped_msg_t msg,
                                       input fe_t r);
    job_t j = new_job(k, MODE_PEDHASH);
    logic [15:0] tag = j.desc.tag;
    j.desc = ped_desc(CURVE_JUBJUB, bit_len, commit, 1'b1, slot_list);
    j.desc.tag = tag;
    j.opnd = '1;
    j.opnd[255:0] = r;
    for (int unsigned b = 0; b < bit_len; b++) j.opnd[256+b] = msg[b];
    return j;
  endfunction

  function automatic int unsigned hash_job_blocks(input job_t j);
    return int'(hash_blocks(j.desc.key_sel[0].en ? PREFIX_32 : PREFIX_NONE, j.desc.msg_len));
  endfunction

  function automatic logic [127:0] person_text(input string text);
    logic [127:0] value = '0;
    for (int i = 0; i < 16 && i < text.len(); i++) value[8*i+:8] = text[i];
    return value;
  endfunction

  function automatic batch_records_t batch_records(input opnd_t opnd);
    batch_records_t recs = '{default: '0};
    for (int i = 0; i < BatchBases; i++) recs[i] = opnd[512*i+:512];
    return recs;
  endfunction

  task automatic ring_setup(input int k);
    logic [63:0] base = RingArea + ContextStride * k;
    reg_write(ctx_reg(k, CTX_RING_LO), base[31:0]);
    reg_write(ctx_reg(k, CTX_RING_HI), base[63:32]);
    reg_write(ctx_reg(k, CTX_RING_SIZE), RingLog2);
    reg_write(ctx_reg(k, CTX_PROD), 32'(prod[k]));
    reg_write(ctx_reg(k, CTX_CTRL), 32'd1);
  endtask

  task automatic key_write(input int slot, input key_t key);
    for (int w = 0; w < 16; w++) begin
      reg_write(REG_KEY_BASE + REG_KEY_STRIDE * 12'(slot) + 12'(4 * w), key[32*w+:32]);
    end
    keys[slot] = key;
    key_valid[slot] = 1'b1;
  endtask

  // The message at a random 8-byte offset of its area, with the bytes of its
  // last beat past the end set, so that a design that hashes them fails
  task automatic stage_message(input job_t j);
    logic [63:0] word;
    for (int b = 0; b < (j.msg.size() + 7) / 8; b++) begin
      word = {$urandom(), $urandom()} | 64'h0101_0101_0101_0101;
      for (int i = 0; i < 8; i++) begin
        if (8 * b + i < j.msg.size()) word[8*i+:8] = j.msg[8*b+i];
      end
      u_mem.write_word(j.desc.opnd_addr + 64'(8 * b), word);
    end
  endtask

  // Operands, a poisoned result, a cleared status word and the descriptor
  task automatic submit(inout job_t j);
    int unsigned k = j.ctx;
    logic [63:0] slot_offset;
    desc_raw_t raw;
    j.idx = prod[k];
    slot_offset = 64'(j.idx % RingEntries);
    j.desc.opnd_addr = OpndArea + ContextStride * k + 64'd256 * slot_offset;
    j.desc.result_addr = ResultArea + ContextStride * k + 64'd32 * slot_offset;
    j.desc.status_addr = StatusArea + ContextStride * k + 64'd8 * slot_offset;
    if (j.desc.mode == MODE_HASH) begin
      j.desc.opnd_addr = HashArea + ContextStride * k + 64'(8 * $urandom_range(0, 15));
      stage_message(j);
    end else begin
      for (int b = 0; b < 32; b++) begin
        u_mem.write_word(j.desc.opnd_addr + 64'(8 * b), j.opnd[64*b+:64]);
      end
    end
    for (int b = 0; b < 4; b++) u_mem.write_word(j.desc.result_addr + 64'(8 * b), Poison);
    u_mem.write_word(j.desc.status_addr, '0);
    raw = (j.desc.mode == MODE_PEDHASH) ? ped_encode_desc(j.desc) : encode_desc(j.desc);
    for (int b = 0; b < DESC_BEATS; b++) begin
      u_mem.write_word(RingArea + ContextStride * k + 64'(DESC_BYTES) * slot_offset + 64'(8 * b),
                       raw[64*b+:64]);
    end
    prod[k] = prod[k] + 16'd1;
    reg_write(ctx_reg(k, CTX_PROD), 32'(prod[k]));
  endtask

  task automatic wait_status(inout job_t j, input longint unsigned timeout);
    longint unsigned start = cycle;
    logic [63:0] word;
    do begin
      @(posedge clk);
      u_mem.read_word(j.desc.status_addr, word);
      j.sw = status_word_t'(word);
      if (cycle - start > timeout) begin
        fail($sformatf(
             "no status from context %0d %s after %0d cycles", j.ctx, j.desc.mode.name(), timeout));
      end
    end while (j.sw.code == ST_NONE);
    for (int b = 0; b < 4; b++) begin
      u_mem.read_word(j.desc.result_addr + 64'(8 * b), word);
      j.result[64*b+:64] = word;
    end
  endtask

  // A HASH whose prefix slot is valid ends OK, with the digest mod l as its
  // result or the whole digest in the destination slot
  function automatic job_expect_t hash_expect(inout job_t j);
    job_expect_t exp = '{code: ST_OK, has_result: 1'b0, result: '0};
    prefix_e prefix = PREFIX_NONE;
    key_t prefix_key = '0;
    hash_expect_t res;
    if (j.desc.key_sel[0].en) begin
      if (!key_valid[j.desc.key_sel[0].slot]) begin
        exp.code = ST_KEY;
        return exp;
      end
      prefix = PREFIX_32;
      prefix_key = keys[j.desc.key_sel[0].slot];
    end
    res = expect_hash(j.desc.curve, prefix, prefix_key, j.msg, j.desc.person);
    j.digest = res.digest;
    if (!j.desc.key_sel[1].en) begin
      exp.has_result = 1'b1;
      exp.result = res.scalar;
    end
    return exp;
  endfunction

  // Status, tag and result against the reference model
  task automatic check_job(inout job_t j);
    job_expect_t exp;
    batch_expect_t batch;
    logic [7:0] index = '0;
    int unsigned blocks;
    int unsigned count;
    if (j.desc.mode == MODE_BATCH) begin
      batch = expect_batch(j.desc, batch_records(j.opnd));
      exp   = '{code: batch.code, has_result: batch.has_result, result: batch.result};
      index = batch.index;
    end else if (j.desc.mode == MODE_HASH) begin
      exp = hash_expect(j);
    end else begin
      exp = expect_job(j.desc, j.opnd, key_array(), key_valid, slot_array(), NumSlots);
    end
    if (j.sw.code != exp.code) begin
      fail($sformatf(
           "context %0d %s: status %s, expected %s",
           j.ctx,
           j.desc.mode.name(),
           j.sw.code.name(),
           exp.code.name()
           ));
    end
    if (j.sw.tag != j.desc.tag) fail($sformatf("status tag %h, expected %h", j.sw.tag, j.desc.tag));
    if (j.sw.index != index) begin
      fail($sformatf(
           "context %0d %s: status index %0d, expected %0d",
           j.ctx,
           j.desc.mode.name(),
           j.sw.index,
           index
           ));
    end
    if (exp.has_result && j.result != exp.result) begin
      fail($sformatf(
           "context %0d %s: result %h, expected %h", j.ctx, j.desc.mode.name(), j.result, exp.result
           ));
    end
    if (!exp.has_result && j.result != {4{Poison}}) begin
      fail($sformatf("context %0d %s wrote a result", j.ctx, j.desc.mode.name()));
    end
    if (j.desc.mode == MODE_HASH && j.sw.code == ST_OK) begin
      blocks = hash_job_blocks(j);
      count  = HashBlockCycles * blocks + (j.desc.key_sel[1].en ? 0 : ReduceCycles);
      if (j.sw.cycles != count) begin
        fail($sformatf(
             "context %0d HASH of %0d blocks: %0d compute cycles, expected %0d",
             j.ctx,
             blocks,
             j.sw.cycles,
             count
             ));
      end
      if (j.desc.key_sel[1].en) begin
        keys[j.desc.key_sel[1].slot] = key_t'(j.digest);
        key_valid[j.desc.key_sel[1].slot] = 1'b1;
      end
    end
    if (j.desc.mode == MODE_BUILD && j.sw.code == ST_OK) begin
      slots[j.desc.build_slot].ready = 1'b1;
      slots[j.desc.build_slot].curve = j.desc.curve;
      slots[j.desc.build_slot].base  = build_base(j.desc.curve, j.opnd[255:0]);
    end
  endtask

  task automatic run_pair(inout job_t first, inout job_t second, input longint unsigned timeout);
    submit(first);
    submit(second);
    fork
      wait_status(first, timeout);
      wait_status(second, timeout);
    join
    check_job(first);
    check_job(second);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  // --------------------------------------------------------------------------
  // reset: control outputs from an unknown start, and no transfer in reset
  // --------------------------------------------------------------------------
  task automatic check_no_transfer(input string phase);
    if (accepting !== '0) begin
      fail($sformatf("%s: ready or request outputs %b, expected all low", phase, accepting));
    end
    if ($isunknown(control)) fail($sformatf("%s: control outputs %b unknown", phase, control));
  endtask

  task automatic test_reset();
    logic [31:0] data;
    longint unsigned start;
    logic [2:0] taken;
    longint first_taken = -1;

    // A read of ID and a write of IRQ_ENABLE are offered from the start, so
    // the first cycle out of reset can take them
    held_req         = '0;
    held_req.araddr  = 32'(REG_ID);
    held_req.arvalid = 1'b1;
    held_req.rready  = 1'b1;
    held_req.awaddr  = 32'(REG_IRQ_ENABLE);
    held_req.awvalid = 1'b1;
    held_req.wdata   = 32'h0000_0015;
    held_req.wstrb   = 4'hf;
    held_req.wvalid  = 1'b1;
    held_req.bready  = 1'b1;
    hold_ports       = 1'b1;

    // Unknown state with the clock running, then reset between edges. A
    // start with no unknown output would make the checks below hollow.
    repeat (unknown_cycles) @(posedge clk);
    #3;
    $display("INFO control outputs before reset: %b", control);
    if (unknown_cycles != 0 && !$isunknown(control)) fail("the run did not start unknown");
    rst_n = 1'b0;
    @(negedge clk);
    for (int i = 0; i < 8; i++) begin
      check_no_transfer($sformatf("reset cycle %0d", i));
      @(negedge clk);
    end

    // Release after an edge; the synchronizer holds reset for two more edges
    @(posedge clk);
    #2;
    rst_n = 1'b1;
    released = 1'b1;
    release_cycle = cycle;
    for (int i = 0; i < SyncStages; i++) begin
      @(negedge clk);
      check_no_transfer($sformatf("synchronizer cycle %0d", i));
    end

    // The held requests are served normally
    start = cycle;
    while (held_req.arvalid || held_req.awvalid || held_req.wvalid) begin
      @(negedge clk);
      if (cycle - start > 8) fail("held register requests not taken after reset");
      taken = {
        held_req.arvalid && axil_rsp.arready,
        held_req.awvalid && axil_rsp.awready,
        held_req.wvalid && axil_rsp.wready
      };
      if (taken != '0 && first_taken < 0) first_taken = cycle - release_cycle + 1;
      @(posedge clk);
      #1;
      if (taken[2]) held_req.arvalid = 1'b0;
      if (taken[1]) held_req.awvalid = 1'b0;
      if (taken[0]) held_req.wvalid = 1'b0;
    end
    measured("release_to_first_register_transfer_edges", first_taken);
    start = cycle;
    while (held_responses < 2) begin
      @(negedge clk);
      if (cycle - start > 16) fail("no register responses after reset");
    end
    @(posedge clk);
    #1;
    held_req.rready = 1'b0;
    held_req.bready = 1'b0;
    hold_ports = 1'b0;

    reg_read(REG_IRQ_ENABLE, data);
    if (data != 32'h0000_0015) fail($sformatf("IRQ_ENABLE reads %h after reset", data));
    reg_read(REG_SLOT_STATE, data);
    if (data != 32'd0) fail($sformatf("SLOT_STATE reads %h after reset", data));

    // A second reset in mid-run, asynchronously, with requests offered
    held_req.arvalid = 1'b1;
    held_req.awvalid = 1'b1;
    held_req.wvalid  = 1'b1;
    hold_ports       = 1'b1;
    #4;
    rst_n = 1'b0;
    @(negedge clk);
    for (int i = 0; i < 4; i++) begin
      check_no_transfer($sformatf("second reset cycle %0d", i));
      @(negedge clk);
    end
    hold_ports = 1'b0;
    #1;
    rst_n = 1'b1;
    release_cycle = cycle;
    repeat (64) @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // commit2_ed25519: two BUILDs, then COMMIT2 against vectors and model
  // --------------------------------------------------------------------------
  function automatic fe_t le_bytes(input logic [255:0] text_order);
    fe_t value;
    for (int i = 0; i < 32; i++) value[8*i+:8] = text_order[8*(31-i)+:8];
    return value;
  endfunction

  task automatic test_commit2();
    string path = "dv/tests/cases/ed25519_vectors.txt";
    string line;
    int fd;
    int count = 0;
    logic [255:0] seed_bytes;
    logic [255:0] key_bytes;
    fe_t scalars[2];
    fe_t keys[2];
    point_t public_key;
    job_t build0, build1, vector_job, random_job;
    longint unsigned start;

    // First two vectors, checked against the model first
    void'($value$plusargs("vectors=%s", path));
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    while (count < 2 && $fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%h %h %h", seed_bytes, scalars[count], key_bytes) != 3) begin
        fail($sformatf("bad vector line: %s", line));
      end
      keys[count] = le_bytes(key_bytes);
      public_key = pt_mul(CURVE_ED25519, reduce_scalar(CURVE_ED25519, scalars[count]),
                          generator(CURVE_ED25519));
      if (compress(public_key) != keys[count]) begin
        fail($sformatf("model disagrees with vector %0d", count));
      end
      count++;
    end
    $fclose(fd);
    if (count != 2) fail("vector file holds fewer than two vectors");

    // Slot 0 from the base point, slot 1 from the second vector's public key,
    // with random stalls on every AXI4 channel
    u_mem.set_stalls(20, 20, 20, 20, 20);
    start  = cycle;
    build0 = job_build(0, 0, compress(generator(CURVE_ED25519)));
    build1 = job_build(1, 1, keys[1]);
    run_pair(build0, build1, 150_000);
    measured("build_pair_cycles", cycle - start);
    measured("build_compute_cycles", build0.sw.cycles);

    // Context 0: a*B + 0*A1 must be the first public key. Context 1: random
    // scalars, checked by the model alone.
    start = cycle;
    vector_job = job_commit2(0, scalars[0], '0);
    random_job = job_commit2(1, rand_fe(), rand_fe());
    run_pair(vector_job, random_job, 40_000);
    if (vector_job.result != keys[0]) begin
      fail($sformatf("COMMIT2 gave %h, the vector's public key is %h", vector_job.result, keys[0]));
    end
    if (decompress(CURVE_ED25519, random_job.result).verdict != DEC_OK) begin
      fail($sformatf("commitment %h is not a valid point", random_job.result));
    end
    if (vector_job.sw.cycles != random_job.sw.cycles) begin
      fail($sformatf(
           "COMMIT2 counts differ: %0d and %0d", vector_job.sw.cycles, random_job.sw.cycles));
    end
    measured("commit2_pair_cycles", cycle - start);
    measured("commit2_compute_cycles", vector_job.sw.cycles);
    if (alarm !== 1'b0) fail("alarm raised");
  endtask

  // --------------------------------------------------------------------------
  // batch4: BATCH of four bases on each curve, both contexts at once
  // --------------------------------------------------------------------------
  // Random subgroup points with random 256-bit scalars, so the sum S is not
  // the identity and the job ends MISMATCH. Records 0 and 1 carry the Booth
  // pattern scalars, which together hold every digit from -8 to 8.
  function automatic batch_records_t batch_open(input curve_e c);
    batch_records_t recs = '{default: '0};
    for (int i = 0; i < BatchBases; i++) begin
      recs[i].enc    = compress(rand_point(c));
      recs[i].scalar = (i < 2) ? booth_pattern_scalar(16 * i) : rand_fe();
    end
    return recs;
  endfunction

  // The last record cancels the others: their sum times l - 1, so S is the
  // identity and the job ends OK
  function automatic batch_records_t batch_closed(input curve_e c);
    batch_records_t recs = '{default: '0};
    batch_scalars_t k;
    batch_points_t base;
    point_t sum;
    for (int i = 0; i < BatchBases - 1; i++) begin
      base[i]        = rand_point(c);
      k[i]           = rand_fe();
      recs[i].enc    = compress(base[i]);
      recs[i].scalar = k[i];
      k[i]           = reduce_scalar(c, k[i]);
    end
    sum = batch_sum(c, BatchBases - 1, k, base);
    if (is_identity(sum)) begin
      recs[BatchBases-1].enc    = compress(rand_point(c));
      recs[BatchBases-1].scalar = order_l(c);
    end else begin
      recs[BatchBases-1].enc    = compress(sum);
      recs[BatchBases-1].scalar = order_l(c) - fe_t'(1);
    end
    return recs;
  endfunction

  function automatic logic [16:0] batch_digits(input curve_e c, input opnd_t opnd);
    logic [16:0] seen = '0;
    for (int i = 0; i < BatchBases; i++) seen |= booth_digits_seen(c, opnd[512*i+256+:256]);
    return seen;
  endfunction

  task automatic test_batch4();
    curve_e curves[2] = '{CURVE_ED25519, CURVE_JUBJUB};
    string label;
    job_t closed_job;
    job_t open_job;
    longint unsigned start;

    // The second context waits for the batch area while the first computes,
    // so each pair runs two batches back to back
    u_mem.set_stalls(20, 20, 20, 20, 20);
    foreach (curves[c]) begin
      label = (curves[c] == CURVE_JUBJUB) ? "jubjub" : "ed25519";
      closed_job = job_batch(0, curves[c], batch_closed(curves[c]));
      open_job = job_batch(1, curves[c], batch_open(curves[c]));
      if (batch_digits(curves[c], open_job.opnd) != '1) fail("Booth pattern scalars miss a digit");
      start = cycle;
      run_pair(closed_job, open_job, 150_000);

      // The model has already checked codes and results. These two make sure
      // that both outcomes were exercised.
      if (closed_job.sw.code != ST_OK)
        fail($sformatf("%s closed batch ended %s", label, closed_job.sw.code.name()));
      if (open_job.sw.code != ST_MISMATCH)
        fail($sformatf("%s open batch ended %s", label, open_job.sw.code.name()));
      if (closed_job.sw.cycles != open_job.sw.cycles) begin
        fail($sformatf(
             "%s BATCH counts differ: %0d and %0d", label, closed_job.sw.cycles, open_job.sw.cycles
             ));
      end
      measured($sformatf("batch4_%s_pair_cycles", label), cycle - start);
      measured($sformatf("batch4_%s_compute_cycles", label), closed_job.sw.cycles);
    end
    if (alarm !== 1'b0) fail("alarm raised");
  endtask

  // --------------------------------------------------------------------------
  // hash2: HASH to a scalar and to a key slot, both contexts at once
  // --------------------------------------------------------------------------
  task automatic test_hash2();
    job_t scalar_job, key_job, probe_job;
    longint unsigned start;

    // A random prefix key, and an old key in the destination that the
    // digest must replace
    u_mem.set_stalls(20, 20, 20, 20, 20);
    key_write(HashPrefixSlot, key_t'(rand_wide()));
    key_write(HashDestSlot, key_t'(rand_wide()));
    reg_expect(REG_KEY_VALID, 32'(key_valid));

    // Context 0: 300 bytes in three blocks to a Jubjub scalar. Context 1: a
    // 32-byte prefix and 129 bytes in two blocks into the destination.
    scalar_job = job_hash(0, CURVE_JUBJUB, 300, person_text("Zcash_RedJubjubH"));
    key_job = job_hash(1, CURVE_ED25519, 129, {$urandom(), $urandom(), $urandom(), $urandom()});
    hash_set_keys(key_job, HashPrefixSlot, HashDestSlot);
    if (hash_job_blocks(scalar_job) != 3 || hash_job_blocks(key_job) != 2) begin
      fail("HASH block counts of the test are not 3 and 2");
    end
    start = cycle;
    run_pair(scalar_job, key_job, 20_000);
    measured("hash2_pair_cycles", cycle - start);
    measured("hash_jubjub_scalar_3_blocks_compute_cycles", scalar_job.sw.cycles);
    measured("hash_ed25519_key_2_blocks_compute_cycles", key_job.sw.cycles);
    reg_expect(REG_KEY_VALID, 32'(key_valid));

    // The digest read back as the key scalar of a VARMUL, whose operand
    // scalar the key select replaces
    start = cycle;
    probe_job = job_varmul_key(1, compress(rand_point(CURVE_ED25519)), rand_fe(), HashDestSlot);
    submit(probe_job);
    wait_status(probe_job, 60_000);
    check_job(probe_job);
    if (probe_job.sw.code != ST_OK) fail($sformatf("VARMUL ended %s", probe_job.sw.code.name()));
    measured("varmul_key_cycles", cycle - start);
    measured("varmul_compute_cycles", probe_job.sw.cycles);
    if (alarm !== 1'b0) fail("alarm raised");
  endtask

  // --------------------------------------------------------------------------
  // notecommit: PEDHASH of NoteCommit's and MerkleCRH's shapes on Jubjub
  // --------------------------------------------------------------------------
  // Encoding of one Sapling generator of the file, checked against its
  // affine coordinates
  task automatic sapling_generator(input string path, input string name, output fe_t enc);
    string line;
    string label;
    int fd;
    int unsigned curve_id;
    int unsigned id;
    logic [255:0] enc_text;
    fe_t x;
    fe_t y;
    decoded_t dec;
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d %s %h %h %h", curve_id, id, label, enc_text, x, y) != 6) begin
        fail($sformatf("bad generator line: %s", line));
      end
      if (curve_id != 32'(CURVE_JUBJUB) || label != name) continue;
      $fclose(fd);
      dec = decompress(CURVE_JUBJUB, le_bytes(enc_text));
      if (dec.verdict != DEC_OK || dec.pt.x != x || dec.pt.y != y) begin
        fail($sformatf("Jubjub generator %s does not decode to its coordinates", name));
      end
      enc = le_bytes(enc_text);
      return;
    end
    $fclose(fd);
    fail($sformatf("%s holds no Jubjub generator %s", path, name));
  endtask

  // Message and r of the first vector of a label in the Sapling file
  task automatic sapling_vector(input string path, input string label, output ped_vector_t v);
    ped_vector_q_t vectors;
    int unsigned errors;
    vectors = ped_read_vectors(path, errors);
    if (errors != 0) fail($sformatf("%s has %0d bad lines", path, errors));
    foreach (vectors[i]) begin
      if (vectors[i].label == label && vectors[i].curve == CURVE_JUBJUB) begin
        v = vectors[i];
        return;
      end
    end
    fail($sformatf("%s holds no %s vector", path, label));
  endtask

  function automatic logic [7:0][2:0] base_slots(input int list[$]);
    logic [7:0][2:0] slot_list = '0;
    foreach (list[i]) slot_list[i] = 3'(list[i]);
    return slot_list;
  endfunction

  function automatic ped_msg_t rand_message();
    ped_msg_t msg;
    for (int i = 0; i < $bits(ped_msg_t) / 32; i++) msg[32*i+:32] = $urandom();
    return msg;
  endfunction

  task automatic check_ped_pair(input string label, input job_t first, input job_t second,
                                input int unsigned budget);
    if (first.sw.code != ST_OK || second.sw.code != ST_OK) begin
      fail($sformatf(
           "%s ended %s and %s", label, first.sw.code.name(), second.sw.code.name()));
    end
    if (first.sw.cycles != second.sw.cycles) begin
      fail($sformatf("%s counts differ: %0d and %0d", label, first.sw.cycles, second.sw.cycles));
    end
    if (first.sw.cycles > budget) begin
      fail($sformatf("%s count %0d above its budget %0d", label, first.sw.cycles, budget));
    end
  endtask

  task automatic test_notecommit();
    string generators = "dv/tests/cases/pedersen_generators.txt";
    string vectors = "dv/tests/cases/pedersen_sapling.txt";
    ped_vector_t note;
    ped_vector_t merkle;
    fe_t g0;
    fe_t h;
    fe_t r;
    job_t build0, build1, memory_job, key_job, vector_job, random_job;
    longint unsigned start;

    void'($value$plusargs("pedersen_generators=%s", generators));
    void'($value$plusargs("pedersen_sapling=%s", vectors));
    sapling_vector(vectors, "note", note);
    sapling_vector(vectors, "merkle", merkle);
    if (note.bit_len != NoteBits || merkle.bit_len != MerkleBits) begin
      fail($sformatf("Sapling vectors of %0d and %0d bits", note.bit_len, merkle.bit_len));
    end

    // G_0 in slot 0 and R in slot 1, both contexts at once, with random
    // stalls on every AXI4 channel
    u_mem.set_stalls(20, 20, 20, 20, 20);
    start  = cycle;
    sapling_generator(generators, "G0", g0);
    sapling_generator(generators, "R", h);
    build0 = job_build(0, 0, g0, CURVE_JUBJUB);
    build1 = job_build(1, 1, h, CURVE_JUBJUB);
    run_pair(build0, build1, 150_000);
    measured("build_pair_cycles", cycle - start);
    measured("build_jubjub_compute_cycles", build0.sw.cycles);

    // NoteCommit's shape. Context 0 takes the message and rcm of a Sapling
    // vector with r from memory. Context 1 takes a random message and r from
    // a key slot, whose 512 bits are r plus a random multiple of l.
    r = rand_scalar(CURVE_JUBJUB);
    key_write(PedKeySlot, wide_t'(r) + wide_t'(order_l(CURVE_JUBJUB)) * wide_t'(rand_fe() >> 6));
    memory_job = job_pedhash(0, NoteBits, 1'b1, base_slots('{0, 0, 0, 0, 1}),
                             note.msg, note.r);
    key_job = job_pedhash(1, NoteBits, 1'b1, base_slots('{0, 1, 0, 1, 1}),
                          rand_message(), rand_fe());
    key_job.desc.key_sel[0] = '{en: 1'b1, slot: 3'(PedKeySlot), scalar: 3'd0};
    start = cycle;
    run_pair(memory_job, key_job, 40_000);
    check_ped_pair("NoteCommit", memory_job, key_job, NoteBudget);
    measured("notecommit_pair_cycles", cycle - start);
    measured("notecommit_jubjub_compute_cycles", memory_job.sw.cycles);

    // MerkleCRH's shape, a Sapling vector's message and a random one
    vector_job = job_pedhash(0, MerkleBits, 1'b0, base_slots('{0, 1, 0}),
                             merkle.msg, rand_fe());
    random_job = job_pedhash(1, MerkleBits, 1'b0, base_slots('{1, 1, 0}),
                             rand_message(), rand_fe());
    start = cycle;
    run_pair(vector_job, random_job, 30_000);
    check_ped_pair("MerkleCRH", vector_job, random_job, MerkleBudget);
    measured("merklecrh_pair_cycles", cycle - start);
    measured("merklecrh_jubjub_compute_cycles", vector_job.sw.cycles);
    if (alarm !== 1'b0) fail("alarm raised");
  endtask

  // --------------------------------------------------------------------------
  // commit2_pallas: two Pallas BUILDs, then COMMIT2 against a vector and model
  // --------------------------------------------------------------------------
  // A random multiplication record on the generator whose product is not the
  // identity, checked against the model first
  task automatic pallas_generator_vector(output fe_t scalar, output fe_t product);
    string path = "dv/tests/cases/pallas_vectors.txt";
    string line;
    string kind;
    int fd;
    fe_t k;
    logic [255:0] base_text;
    logic [255:0] product_text;
    fe_t scalars[$];
    fe_t products[$];
    int unsigned pick;

    void'($value$plusargs("pallas_vectors=%s", path));
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%s", kind) != 1 || kind != "mul") continue;
      if ($sscanf(line, "%s %h %h %h", kind, k, base_text, product_text) != 4) begin
        fail($sformatf("bad vector line: %s", line));
      end
      if (le_bytes(base_text) != pallas_encode(pallas_generator())) continue;
      if (le_bytes(product_text) == '0) continue;
      scalars.push_back(k);
      products.push_back(le_bytes(product_text));
    end
    $fclose(fd);
    if (scalars.size() == 0) fail($sformatf("%s holds no product of the Pallas generator", path));
    pick = $urandom_range(0, scalars.size() - 1);
    scalar = scalars[pick];
    product = products[pick];
    if (pallas_encode(pallas_mul_mod(scalar, pallas_generator())) != product) begin
      fail($sformatf("model disagrees with the product of %h on the Pallas generator", scalar));
    end
  endtask

  // A pair of Pallas jobs that ended OK: the first with the vector's
  // product, the second with a valid encoding, and equal counts
  task automatic check_pallas_pair(input job_t vector_job, input job_t random_job,
                                   input fe_t product);
    string name = vector_job.desc.mode.name();
    if (vector_job.sw.code != ST_OK || random_job.sw.code != ST_OK) begin
      fail($sformatf("%s ended %s and %s", name, vector_job.sw.code.name(),
                     random_job.sw.code.name()));
    end
    if (vector_job.result != product) begin
      fail($sformatf("%s gave %h, the vector's product is %h", name, vector_job.result, product));
    end
    if (!pallas_decodes(pallas_decode(random_job.result).verdict)) begin
      fail($sformatf("%s result %h is not a valid encoding", name, random_job.result));
    end
    if (vector_job.sw.cycles != random_job.sw.cycles) begin
      fail($sformatf("%s counts differ: %0d and %0d", name, vector_job.sw.cycles,
                     random_job.sw.cycles));
    end
  endtask

  task automatic test_commit2_pallas();
    pallas_pt_t point;
    fe_t a;
    fe_t product;
    job_t build0, build1, vector_job, random_job;
    longint unsigned start;

    // Slot 0 from the generator (-1, 2), slot 1 from a random point, with
    // random stalls on every AXI4 channel
    pallas_generator_vector(a, product);
    point = pallas_rand_point();
    if (pallas_decode(pallas_encode(point)).verdict != PALLAS_DEC_OK) begin
      fail($sformatf("random point %h does not decode", pallas_encode(point)));
    end
    u_mem.set_stalls(20, 20, 20, 20, 20);
    start  = cycle;
    build0 = job_build(0, 0, pallas_encode(pallas_generator()), CURVE_PALLAS);
    build1 = job_build(1, 1, pallas_encode(point), CURVE_PALLAS);
    run_pair(build0, build1, 150_000);
    if (build0.sw.code != ST_OK || build1.sw.code != ST_OK) begin
      fail($sformatf("BUILDs ended %s and %s", build0.sw.code.name(), build1.sw.code.name()));
    end
    if (build0.sw.cycles != build1.sw.cycles) begin
      fail($sformatf("BUILD counts differ: %0d and %0d", build0.sw.cycles, build1.sw.cycles));
    end
    reg_expect(REG_SLOT_CURVE, 32'h0000_000a);
    measured("build_pallas_pair_cycles", cycle - start);
    measured("build_pallas_compute_cycles", build0.sw.cycles);

    // Context 0: a G + 0 P must be the vector's product. Context 1: random
    // scalars, checked by the model alone.
    start = cycle;
    vector_job = job_commit2(0, a, '0, CURVE_PALLAS);
    random_job = job_commit2(1, rand_fe(), rand_fe(), CURVE_PALLAS);
    run_pair(vector_job, random_job, 40_000);
    check_pallas_pair(vector_job, random_job, product);
    measured("commit2_pallas_pair_cycles", cycle - start);
    measured("commit2_pallas_compute_cycles", vector_job.sw.cycles);
    if (alarm !== 1'b0) fail("alarm raised");
  endtask

  // --------------------------------------------------------------------------
  // varmul_pallas: VARMUL of G against a vector and of a random point
  // --------------------------------------------------------------------------
  task automatic test_varmul_pallas();
    fe_t a;
    fe_t product;
    job_t vector_job, random_job;
    longint unsigned start;

    // Context 0: a G must be the vector's product. Context 1: a random point
    // and scalar, checked by the model alone. Random stalls on every channel.
    pallas_generator_vector(a, product);
    u_mem.set_stalls(20, 20, 20, 20, 20);
    start = cycle;
    vector_job = job_varmul(0, pallas_encode(pallas_generator()), a, CURVE_PALLAS);
    random_job = job_varmul(1, pallas_encode(pallas_rand_point()), rand_fe(), CURVE_PALLAS);
    run_pair(vector_job, random_job, 120_000);
    check_pallas_pair(vector_job, random_job, product);
    measured("varmul_pallas_pair_cycles", cycle - start);
    measured("varmul_pallas_compute_cycles", vector_job.sw.cycles);
    if (alarm !== 1'b0) fail("alarm raised");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int unsigned reads;
    int unsigned peak;
    int unsigned violations;

    if (!$value$plusargs("test=%s", test_name)) test_name = "none";
    void'($value$plusargs("unknown_cycles=%d", unknown_cycles));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    u_mem.set_seed(seed + 1);
    u_host.set_max_delay(0);
    prod[0] = '0;
    prod[1] = '0;
    for (int i = 0; i < MAX_SLOTS; i++) slots[i] = '0;
    for (int i = 0; i < NUM_KEYS; i++) keys[i] = '0;
    key_valid = '0;
    check_constants();
    if (test_name == "batch4" && !$test$plusargs("watchdog=")) begin
      watchdog_limit = BatchWatchdogCycles;
    end

    if (test_name == "reset") begin
      test_reset();
    end else begin
      repeat (unknown_cycles) @(posedge clk);
      #3;
      rst_n = 1'b0;
      repeat (4) @(negedge clk);
      rst_n = 1'b1;
      released = 1'b1;
      release_cycle = cycle;
      repeat (4) @(posedge clk);
      ring_setup(0);
      ring_setup(1);
      unique case (test_name)
        "commit2_ed25519": test_commit2();
        "batch4":          test_batch4();
        "hash2":           test_hash2();
        "notecommit":      test_notecommit();
        "commit2_pallas":  test_commit2_pallas();
        "varmul_pallas":   test_varmul_pallas();
        default:           fail($sformatf("unknown test %s", test_name));
      endcase
    end

    u_mem.get_stats(reads, peak, violations);
    if (violations != 0) fail($sformatf("memory model saw %0d protocol violations", violations));
    measured("cycles", cycle);
    $display("PASS tb_gate %s", test_name);
    $finish;
  end

endmodule
