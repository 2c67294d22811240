// ============================================================================
// bdl_zero_mgr_env.sv : proof environment of the manager data registers
// ============================================================================

// Both rings and the AXI4 port are free inputs. The checker is bound in by
// bdl_zero_mgr_bind.sv.
module bdl_zero_mgr_env
  import bdl_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input bdl_axi_rsp_t                     axi_rsp_i,
    input logic         [NUM_CTX-1:0]       rd_req_valid_i,
    input logic         [NUM_CTX-1:0][63:0] rd_req_addr_i,
    input logic         [NUM_CTX-1:0][ 7:0] rd_req_len_i,
    input logic         [NUM_CTX-1:0]       rd_drop_i,
    input logic         [NUM_CTX-1:0]       wr_req_valid_i,
    input logic         [NUM_CTX-1:0][63:0] wr_req_addr_i,
    input logic         [NUM_CTX-1:0][ 7:0] wr_req_len_i,
    input word_t        [NUM_CTX-1:0]       wr_data_i,
    input logic         [NUM_CTX-1:0][ 7:0] wr_strb_i
);

  bdl_axi_mgr u_mgr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .axi_req_o     (),
      .axi_rsp_i     (axi_rsp_i),
      .rd_req_valid_i(rd_req_valid_i),
      .rd_req_addr_i (rd_req_addr_i),
      .rd_req_len_i  (rd_req_len_i),
      .rd_req_ready_o(),
      .rd_drop_i     (rd_drop_i),
      .rd_valid_o    (),
      .rd_data_o     (),
      .rd_resp_o     (),
      .rd_last_o     (),
      .wr_req_valid_i(wr_req_valid_i),
      .wr_req_addr_i (wr_req_addr_i),
      .wr_req_len_i  (wr_req_len_i),
      .wr_req_ready_o(),
      .wr_data_i     (wr_data_i),
      .wr_strb_i     (wr_strb_i),
      .wr_take_o     (),
      .wr_done_o     (),
      .wr_rsp_valid_o(),
      .wr_rsp_resp_o (),
      .rd_count_o    (),
      .wr_count_o    ()
  );

  // Reset once at the start
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started);
  end

endmodule
