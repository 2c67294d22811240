// ============================================================================
// bdl_zero_mgr_chk.sv : AXI4 manager data registers hold no stale data
// ============================================================================

// The read data register holds a beat only in the cycle after the beat, and
// the W data register only while its beat is offered on the bus.
module bdl_zero_mgr_chk
  import bdl_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        rd_valid_i,
    input word_t       rd_data_i,
    input logic        w_valid_i,
    input word_t       w_data_i,
    input logic  [7:0] w_strb_i
);

  logic ok_read;
  logic ok_write;

  assign ok_read  = rd_valid_i || (rd_data_i == '0);
  assign ok_write = w_valid_i || ((w_data_i == '0) && (w_strb_i == '0));

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (ok_read);
      assert (ok_write);
    end
  end
`else
  /* verilator lint_off SYNCASYNCNET */
  read_clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_read);
  write_clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_write);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
