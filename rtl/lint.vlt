`verilator_config
// ============================================================================
// lint.vlt : lint waivers, each with its reason
// ============================================================================
// The PDK macro models are simulation-only stand-ins, not design code.
lint_off -file "*/rtl/macros/*"
lint_off -file "rtl/macros/*"
