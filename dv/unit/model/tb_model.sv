// ============================================================================
// tb_model.sv : reference model self-check
// ============================================================================

module tb_model;
  import bdl_ref_pkg::*;

  initial begin
    check_constants();
    $display("PASS tb_model");
    $finish;
  end

endmodule
