`verilator_config
// Lint waivers for the RTL: one waiver per line, each with its reason in the comment above it.

// Configuration packages define every constant of a configuration; a given top uses a subset.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// The generated register package defines every field constant; the RTL uses a subset.
lint_off -rule UNUSEDPARAM -file "*rtl/regs/bsn_regs_pkg.sv"
