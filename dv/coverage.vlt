// ============================================================================
// coverage.vlt : Verilator coverage scope of the testbenches
// ============================================================================

`verilator_config

// Line coverage is counted on the RTL only; covergroups stay on
coverage_off -file "dv/*"
