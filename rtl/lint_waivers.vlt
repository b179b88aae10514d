// =============================================================================
// lint_waivers.vlt : lint waivers, each with its reason
// =============================================================================
`verilator_config

// The packages carry the whole register map and every storage format for
// software, the testbench and the redo units, so not every constant is used
// by the RTL of each build.
lint_off -rule UNUSEDPARAM -file "*/fj_cpr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/fj_regs_pkg.sv"

// Address helpers drop the offset bits below a line or a page by design.
lint_off -rule UNUSEDSIGNAL -file "*/fj_cpr_pkg.sv" -match "*function variable*"

// The copier's package is read by every build, including those that leave
// the copier out, so its constants are not used everywhere.
lint_off -rule UNUSEDPARAM -file "*/fj_copier_pkg.sv"

// The same holds for the packages of the committer, the restore engine and
// the consolidator, which the top level does not instantiate in every build.
lint_off -rule UNUSEDPARAM -file "*/fj_commit_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/fj_restore_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/fj_consol_pkg.sv"
