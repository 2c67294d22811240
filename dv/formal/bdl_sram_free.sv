// ============================================================================
// bdl_sram_free.sv : table RAM with free read data for proofs
// ============================================================================

// Stands in for bdl_sram_sp in the batch ownership proof. The read data comes
// from an input of the proof environment, free in every cycle, so the slot
// logic sees every parity result and the array is left out of the proof.
/* verilator lint_off UNUSEDSIGNAL */
module bdl_sram_sp #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 260
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  assign rdata_o = Width'(bdl_batch_own_env.ram_rdata_i);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
