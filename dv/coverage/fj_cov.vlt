// =============================================================================
// fj_cov.vlt : coverage scope of the top-level builds
// =============================================================================

`verilator_config

// Line and branch counts of the RTL only; the cover points stay
coverage_off -file "dv/*"
coverage_off -file "*/tests/*"
