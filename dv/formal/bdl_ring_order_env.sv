// ============================================================================
// bdl_ring_order_env.sv : proof environment of the ring order checker
// ============================================================================

// The memory, the register file and both contexts are free inputs, held only
// to the AXI4 rules and the specification's rules on the ring registers. CONS
// writes are free in every cycle, because the ring itself refuses those that
// come while RUN is 1 or it is busy.
module bdl_ring_order_env
  import bdl_pkg::*;
#(
    parameter int unsigned       MaxRingLog2 = 12,
    parameter int unsigned       TagW        = 16,
    parameter int unsigned       EntryAddrW  = 64,
    parameter int unsigned       StatusAddrW = 64,
    parameter logic        [8:0] Checks      = '1,
    parameter bit                Lemmas      = 1'b1
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input bdl_axi_rsp_t                axi_rsp_i,
    input phase_t                      phase_i,
    input bdl_ring_cfg_t [NUM_CTX-1:0] ring_cfg_i,
    input logic                        halt_i,
    input logic          [NUM_CTX-1:0] desc_ready_i,
    input logic          [NUM_CTX-1:0] fetch_i,
    input logic          [NUM_CTX-1:0] done_valid_i,
    input bdl_job_done_t [NUM_CTX-1:0] done_i,
    input fe_t           [NUM_CTX-1:0] result_i
);

  bdl_axi_req_t                      axi_req;
  bdl_ring_sts_t [NUM_CTX-1:0]       ring_sts;
  logic          [NUM_CTX-1:0]       desc_valid;
  bdl_desc_t     [NUM_CTX-1:0]       desc;
  logic          [NUM_CTX-1:0]       done_ready;

  logic          [NUM_CTX-1:0][ 4:0] ring_state;
  logic          [NUM_CTX-1:0]       ring_job;
  logic          [NUM_CTX-1:0]       ring_aborted;
  status_word_t  [NUM_CTX-1:0]       ring_status;
  logic          [NUM_CTX-1:0][63:0] ring_status_addr;
  logic          [NUM_CTX-1:0][ 2:0] fetch_beat;
  desc_raw_t     [NUM_CTX-1:0]       fetch_raw;

  bdl_bus u_bus (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .axi_req_o     (axi_req),
      .axi_rsp_i     (axi_rsp_i),
      .phase_i       (phase_i),
      .ring_cfg_i    (ring_cfg_i),
      .ring_sts_o    (ring_sts),
      .halt_i        (halt_i),
      .desc_valid_o  (desc_valid),
      .desc_o        (desc),
      .desc_ready_i  (desc_ready_i),
      .fetch_i       (fetch_i),
      .opnd_o        (),
      .opnd_done_o   (),
      .opnd_err_o    (),
      .abort_o       (),
      .done_valid_i  (done_valid_i),
      .done_i        (done_i),
      .done_ready_o  (done_ready),
      .result_i      (result_i),
      .result_clear_o(),
      .commit_o      ()
  );

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_view
    assign ring_state[ctx]       = u_bus.g_ring[ctx].u_ring.state_q;
    assign ring_job[ctx]         = u_bus.g_ring[ctx].u_ring.job_q;
    assign ring_aborted[ctx]     = u_bus.g_ring[ctx].u_ring.aborted_q;
    assign ring_status[ctx]      = u_bus.g_ring[ctx].u_ring.status_q;
    assign ring_status_addr[ctx] = u_bus.g_ring[ctx].u_ring.status_addr_q;
    assign fetch_beat[ctx]       = u_bus.g_ring[ctx].u_ring.u_fetch.desc_beat_q;
    assign fetch_raw[ctx]        = u_bus.g_ring[ctx].u_ring.u_fetch.desc_raw_q;
  end

  bdl_ring_order_chk #(
      .TagW       (TagW),
      .EntryAddrW (EntryAddrW),
      .StatusAddrW(StatusAddrW),
      .Checks     (Checks),
      .Lemmas     (Lemmas)
  ) u_chk (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .axi_req_i         (axi_req),
      .axi_rsp_i         (axi_rsp_i),
      .ring_cfg_i        (ring_cfg_i),
      .ring_sts_i        (ring_sts),
      .desc_valid_i      (desc_valid),
      .desc_i            (desc),
      .desc_ready_i      (desc_ready_i),
      .done_valid_i      (done_valid_i),
      .done_i            (done_i),
      .done_ready_i      (done_ready),
      .rd_req_valid_i    (u_bus.rd_req_valid),
      .rd_req_addr_i     (u_bus.rd_req_addr),
      .rd_req_len_i      (u_bus.rd_req_len),
      .rd_req_ready_i    (u_bus.rd_req_ready),
      .rd_valid_i        (u_bus.rd_valid),
      .rd_data_i         (u_bus.rd_data),
      .rd_last_i         (u_bus.rd_last),
      .rd_drop_i         (u_bus.rd_drop),
      .wr_req_valid_i    (u_bus.wr_req_valid),
      .wr_req_addr_i     (u_bus.wr_req_addr),
      .wr_req_len_i      (u_bus.wr_req_len),
      .wr_req_ready_i    (u_bus.wr_req_ready),
      .wr_rsp_valid_i    (u_bus.wr_rsp_valid),
      .wr_rsp_resp_i     (u_bus.wr_rsp_resp),
      .ring_state_i      (ring_state),
      .ring_job_i        (ring_job),
      .ring_aborted_i    (ring_aborted),
      .ring_status_i     (ring_status),
      .ring_status_addr_i(ring_status_addr),
      .fetch_beat_i      (fetch_beat),
      .fetch_raw_i       (fetch_raw),
      .rd_count_i        (u_bus.rd_count),
      .wr_count_i        (u_bus.wr_count),
      .burst_state_i     (u_bus.u_axi_mgr.burst_state_q),
      .burst_ctx_i       (u_bus.u_axi_mgr.burst_ctx_q),
      .burst_left_i      (u_bus.u_axi_mgr.beats_left_q),
      .poison_i          (u_bus.u_axi_mgr.poison_q)
  );

  // --------------------------------------------------------------------------
  // Reset once at the start
  // --------------------------------------------------------------------------
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started);
  end

  // --------------------------------------------------------------------------
  // Memory: AXI4 read and write response rules
  // --------------------------------------------------------------------------
  // Bursts of one ID return in order, so the checker's count of accepted
  // addresses less finished bursts tells whether an ID may send a beat. A
  // write response needs both the address and the last data beat of its burst.
  logic r_ctx;
  logic b_ctx;

  assign r_ctx = axi_rsp_i.r_id[0];
  assign b_ctx = axi_rsp_i.b_id[0];

  always_comb begin
    if (axi_rsp_i.r_valid) begin
      assume (axi_rsp_i.r_id[AXI_ID_W-1:1] == '0);
      assume (u_chk.reads_q[r_ctx] != '0);
    end
    if (axi_rsp_i.b_valid) begin
      assume (axi_rsp_i.b_id[AXI_ID_W-1:1] == '0);
      assume (u_chk.aw_done_q[b_ctx] && u_chk.w_done_q[b_ctx]);
    end
  end

  // --------------------------------------------------------------------------
  // Ring registers
  // --------------------------------------------------------------------------
  // RING_LO, RING_HI and RING_SIZE take writes only while RUN is 0 and the
  // context is idle, and RING_SIZE holds at most 12. A smaller MaxRingLog2
  // or EntryAddrW cuts the ring or the base bits held.
  bdl_ring_cfg_t [NUM_CTX-1:0] cfg_q;
  logic          [NUM_CTX-1:0] locked_q;

  always_ff @(posedge clk_i) begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      cfg_q[ctx]    <= ring_cfg_i[ctx];
      locked_q[ctx] <= !rst_ni || ring_cfg_i[ctx].run || ring_sts[ctx].busy;
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      assume (ring_cfg_i[ctx].ring_log2 <= 4'(MaxRingLog2));
      assume (ring_cfg_i[ctx].ring_base[5:0] == '0);
      if (started && locked_q[ctx]) begin
        assume (ring_cfg_i[ctx].ring_base[EntryAddrW-1:0] == cfg_q[ctx].ring_base[EntryAddrW-1:0]);
        assume (ring_cfg_i[ctx].ring_log2 == cfg_q[ctx].ring_log2);
      end
    end
  end

endmodule
