// ============================================================================
// tb_model.sv : reference model self-check
// ============================================================================

module tb_model;
  import bdl_ref_pkg::*;
  import bdl_ref_pallas_pkg::*;

  initial begin
    check_constants();
    check_pedhash();
    check_pallas();
    $display("PASS tb_model");
    $finish;
  end

endmodule
