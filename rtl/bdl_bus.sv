// ============================================================================
// bdl_bus.sv : both descriptor rings and the AXI4 manager
// ============================================================================

module bdl_bus
  import bdl_pkg::*;
#(
    parameter bdl_cfg_t Cfg       = bdl_pkg::BDL_CFG_DEFAULT,
    parameter type      axi_req_t = bdl_axi_req_t,
    parameter type      axi_rsp_t = bdl_axi_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4 manager port
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    // Control
    input  phase_t                      phase_i,
    input  bdl_ring_cfg_t [NUM_CTX-1:0] ring_cfg_i,
    output bdl_ring_sts_t [NUM_CTX-1:0] ring_sts_o,
    input  logic                        halt_i,

    // Context job interfaces
    output logic           [NUM_CTX-1:0] desc_valid_o,
    output bdl_desc_t      [NUM_CTX-1:0] desc_o,
    input  logic           [NUM_CTX-1:0] desc_ready_i,
    input  logic           [NUM_CTX-1:0] fetch_i,
    output bdl_opnd_beat_t [NUM_CTX-1:0] opnd_o,
    output logic           [NUM_CTX-1:0] opnd_done_o,
    output logic           [NUM_CTX-1:0] opnd_err_o,
    output logic           [NUM_CTX-1:0] abort_o,
    input  logic           [NUM_CTX-1:0] done_valid_i,
    input  bdl_job_done_t  [NUM_CTX-1:0] done_i,
    output logic           [NUM_CTX-1:0] done_ready_o,
    input  fe_t            [NUM_CTX-1:0] result_i,
    output logic           [NUM_CTX-1:0] result_clear_o,
    output logic           [NUM_CTX-1:0] commit_o,
    output logic           [NUM_CTX-1:0] late_abort_o,

    // Hash units
    input  logic  [NUM_CTX-1:0][HASH_SPACE_W-1:0] hash_space_i,
    output logic  [NUM_CTX-1:0]                   hash_claim_o,
    output logic  [NUM_CTX-1:0][             3:0] hash_claim_len_o,
    output logic  [NUM_CTX-1:0]                   hash_beat_valid_o,
    output word_t [NUM_CTX-1:0]                   hash_beat_o,

    // Illegal states
    output logic [NUM_CTX-1:0] ring_fault_o,
    output logic               axi_fault_o
);

  localparam int unsigned MaxReads = 4;
  localparam int unsigned CountW = $clog2(MaxReads + 1);

  // --------------------------------------------------------------------------
  // Ring to manager
  // --------------------------------------------------------------------------
  logic  [NUM_CTX-1:0]             rd_req_valid;
  logic  [NUM_CTX-1:0][      63:0] rd_req_addr;
  logic  [NUM_CTX-1:0][       7:0] rd_req_len;
  logic  [NUM_CTX-1:0]             rd_req_ready;
  logic  [NUM_CTX-1:0]             rd_drop;
  logic  [NUM_CTX-1:0]             rd_valid;
  word_t                           rd_data;
  logic  [        1:0]             rd_resp;
  logic                            rd_last;
  logic  [NUM_CTX-1:0]             wr_req_valid;
  logic  [NUM_CTX-1:0][      63:0] wr_req_addr;
  logic  [NUM_CTX-1:0][       7:0] wr_req_len;
  logic  [NUM_CTX-1:0]             wr_req_ready;
  word_t [NUM_CTX-1:0]             wr_data;
  logic  [NUM_CTX-1:0][       7:0] wr_strb;
  logic  [NUM_CTX-1:0]             wr_take;
  logic  [NUM_CTX-1:0]             wr_done;
  logic  [NUM_CTX-1:0]             wr_rsp_valid;
  logic  [        1:0]             wr_rsp_resp;
  logic  [NUM_CTX-1:0][CountW-1:0] rd_count;
  logic  [NUM_CTX-1:0][CountW-1:0] wr_count;

  // --------------------------------------------------------------------------
  // Rings
  // --------------------------------------------------------------------------
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ring
    bdl_ring #(
        .Cfg   (Cfg),
        .CountW(CountW)
    ) u_ring (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .phase_i          (phase_i),
        .cfg_i            (ring_cfg_i[ctx]),
        .sts_o            (ring_sts_o[ctx]),
        .halt_i           (halt_i),
        .desc_valid_o     (desc_valid_o[ctx]),
        .desc_o           (desc_o[ctx]),
        .desc_ready_i     (desc_ready_i[ctx]),
        .fetch_i          (fetch_i[ctx]),
        .opnd_o           (opnd_o[ctx]),
        .opnd_done_o      (opnd_done_o[ctx]),
        .opnd_err_o       (opnd_err_o[ctx]),
        .abort_o          (abort_o[ctx]),
        .done_valid_i     (done_valid_i[ctx]),
        .done_i           (done_i[ctx]),
        .done_ready_o     (done_ready_o[ctx]),
        .result_i         (result_i[ctx]),
        .result_clear_o   (result_clear_o[ctx]),
        .commit_o         (commit_o[ctx]),
        .late_abort_o     (late_abort_o[ctx]),
        .hash_space_i     (hash_space_i[ctx]),
        .hash_claim_o     (hash_claim_o[ctx]),
        .hash_claim_len_o (hash_claim_len_o[ctx]),
        .hash_beat_valid_o(hash_beat_valid_o[ctx]),
        .hash_beat_o      (hash_beat_o[ctx]),
        .rd_req_valid_o   (rd_req_valid[ctx]),
        .rd_req_addr_o    (rd_req_addr[ctx]),
        .rd_req_len_o     (rd_req_len[ctx]),
        .rd_req_ready_i   (rd_req_ready[ctx]),
        .rd_drop_o        (rd_drop[ctx]),
        .rd_valid_i       (rd_valid[ctx]),
        .rd_data_i        (rd_data),
        .rd_resp_i        (rd_resp),
        .rd_last_i        (rd_last),
        .wr_req_valid_o   (wr_req_valid[ctx]),
        .wr_req_addr_o    (wr_req_addr[ctx]),
        .wr_req_len_o     (wr_req_len[ctx]),
        .wr_req_ready_i   (wr_req_ready[ctx]),
        .wr_data_o        (wr_data[ctx]),
        .wr_strb_o        (wr_strb[ctx]),
        .wr_take_i        (wr_take[ctx]),
        .wr_done_i        (wr_done[ctx]),
        .wr_rsp_valid_i   (wr_rsp_valid[ctx]),
        .wr_rsp_resp_i    (wr_rsp_resp),
        .rd_count_i       (rd_count[ctx]),
        .wr_count_i       (wr_count[ctx]),
        .fault_o          (ring_fault_o[ctx])
    );
  end

  // --------------------------------------------------------------------------
  // Manager
  // --------------------------------------------------------------------------
  bdl_axi_mgr #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .MaxReads (MaxReads)
  ) u_axi_mgr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .axi_req_o     (axi_req_o),
      .axi_rsp_i     (axi_rsp_i),
      .rd_req_valid_i(rd_req_valid),
      .rd_req_addr_i (rd_req_addr),
      .rd_req_len_i  (rd_req_len),
      .rd_req_ready_o(rd_req_ready),
      .rd_drop_i     (rd_drop),
      .rd_valid_o    (rd_valid),
      .rd_data_o     (rd_data),
      .rd_resp_o     (rd_resp),
      .rd_last_o     (rd_last),
      .wr_req_valid_i(wr_req_valid),
      .wr_req_addr_i (wr_req_addr),
      .wr_req_len_i  (wr_req_len),
      .wr_req_ready_o(wr_req_ready),
      .wr_data_i     (wr_data),
      .wr_strb_i     (wr_strb),
      .wr_take_o     (wr_take),
      .wr_done_o     (wr_done),
      .wr_rsp_valid_o(wr_rsp_valid),
      .wr_rsp_resp_o (wr_rsp_resp),
      .rd_count_o    (rd_count),
      .wr_count_o    (wr_count),
      .fault_o       (axi_fault_o)
  );

endmodule
