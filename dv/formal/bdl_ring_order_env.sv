// ============================================================================
// bdl_ring_order_env.sv : proof environment of the ring order checker
// ============================================================================

// The memory, the register file and both contexts are free inputs, held only
// to the AXI4 rules and the specification's rules on the ring registers.
module bdl_ring_order_env
  import bdl_pkg::*;
#(
    parameter int unsigned       MaxRingLog2 = 3,
    parameter int unsigned       TagW        = 2,
    parameter int unsigned       EntryAddrW  = 10,
    parameter int unsigned       StatusAddrW = 5,
    parameter logic        [6:0] Checks      = '1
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

  bdl_axi_req_t                axi_req;
  bdl_ring_sts_t [NUM_CTX-1:0] ring_sts;
  logic          [NUM_CTX-1:0] desc_valid;
  bdl_desc_t     [NUM_CTX-1:0] desc;
  logic          [NUM_CTX-1:0] done_ready;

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

  bdl_ring_order_chk #(
      .TagW       (TagW),
      .EntryAddrW (EntryAddrW),
      .StatusAddrW(StatusAddrW),
      .Checks     (Checks)
  ) u_chk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .axi_req_i     (axi_req),
      .axi_rsp_i     (axi_rsp_i),
      .ring_cfg_i    (ring_cfg_i),
      .ring_sts_i    (ring_sts),
      .desc_valid_i  (desc_valid),
      .desc_i        (desc),
      .desc_ready_i  (desc_ready_i),
      .done_valid_i  (done_valid_i),
      .done_i        (done_i),
      .done_ready_i  (done_ready),
      .rd_req_valid_i(u_bus.rd_req_valid),
      .rd_req_addr_i (u_bus.rd_req_addr),
      .rd_req_len_i  (u_bus.rd_req_len),
      .rd_req_ready_i(u_bus.rd_req_ready),
      .rd_valid_i    (u_bus.rd_valid),
      .rd_data_i     (u_bus.rd_data),
      .rd_last_i     (u_bus.rd_last),
      .rd_drop_i     (u_bus.rd_drop),
      .wr_req_valid_i(u_bus.wr_req_valid),
      .wr_req_addr_i (u_bus.wr_req_addr),
      .wr_req_len_i  (u_bus.wr_req_len),
      .wr_req_ready_i(u_bus.wr_req_ready)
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
  // Bursts of one ID return in order, so a count of accepted addresses less
  // finished bursts tells whether an ID may send a beat. A write response
  // needs both the address and the last data beat of its burst.
  logic [NUM_CTX-1:0][2:0] reads_q;
  logic [NUM_CTX-1:0]      aw_done_q;
  logic [NUM_CTX-1:0]      w_done_q;
  logic                    burst_ctx_q;
  logic                    ar_fire;
  logic                    aw_fire;
  logic                    w_last_fire;
  logic                    r_end;
  logic                    r_ctx;
  logic                    b_ctx;

  assign ar_fire     = axi_req.ar_valid && axi_rsp_i.ar_ready;
  assign aw_fire     = axi_req.aw_valid && axi_rsp_i.aw_ready;
  assign w_last_fire = axi_req.w_valid && axi_rsp_i.w_ready && axi_req.w_last;
  assign r_end       = axi_rsp_i.r_valid && axi_rsp_i.r_last;
  assign r_ctx       = axi_rsp_i.r_id[0];
  assign b_ctx       = axi_rsp_i.b_id[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q     <= '0;
      aw_done_q   <= '0;
      w_done_q    <= '0;
      burst_ctx_q <= 1'b0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        reads_q[ctx] <= reads_q[ctx]
            + 3'(ar_fire && (axi_req.ar.id[0] == 1'(ctx)))
            - 3'(r_end && (r_ctx == 1'(ctx)));
        if (u_bus.wr_req_valid[ctx] && u_bus.wr_req_ready[ctx]) begin
          burst_ctx_q <= 1'(ctx);
        end
      end
      if (aw_fire) begin
        aw_done_q[axi_req.aw.id[0]] <= 1'b1;
      end
      if (w_last_fire) begin
        w_done_q[burst_ctx_q] <= 1'b1;
      end
      if (axi_rsp_i.b_valid) begin
        aw_done_q[b_ctx] <= 1'b0;
        w_done_q[b_ctx]  <= 1'b0;
      end
    end
  end

  always_comb begin
    if (axi_rsp_i.r_valid) begin
      assume (axi_rsp_i.r_id[AXI_ID_W-1:1] == '0);
      assume (reads_q[r_ctx] != '0);
    end
    if (axi_rsp_i.b_valid) begin
      assume (axi_rsp_i.b_id[AXI_ID_W-1:1] == '0);
      assume (aw_done_q[b_ctx] && w_done_q[b_ctx]);
    end
  end

  // --------------------------------------------------------------------------
  // Ring registers
  // --------------------------------------------------------------------------
  // RING_LO, RING_HI and RING_SIZE take writes only while RUN is 0 and the
  // context is idle. The ring is cut to at most 2^MaxRingLog2 entries, and
  // only the address bits that the checker compares are held.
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
