// ============================================================================
// tb_model.sv : reference model self-check
// ============================================================================

module tb_model;
  import bdl_ref_pkg::*;

  initial begin
    check_constants();
    check_pedhash();
    $display("PASS tb_model");
    $finish;
  end

endmodule
