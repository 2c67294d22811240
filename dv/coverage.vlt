// ============================================================================
// coverage.vlt : Verilator coverage scope of the testbenches
// ============================================================================

`verilator_config

// Line coverage is counted on the RTL only
coverage_off -file "dv/top/tb_top.sv"
coverage_off -file "dv/common/*"
coverage_off -file "dv/model/*"
coverage_off -file "dv/unit/*"
