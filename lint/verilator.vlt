`verilator_config
// Lint waivers for the RTL: one waiver per line, each with its reason in the comment above it.

// Configuration packages define every constant of a configuration; a given top uses a subset.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// The generated register package defines every field constant; the RTL uses a subset.
lint_off -rule UNUSEDPARAM -file "*rtl/regs/bsn_regs_pkg.sv"
// Each unit's file list includes the shared package and common-cell lists so that the unit builds
// alone; a top's list includes several unit lists, so those files are read more than once. slang,
// which runs on the same lists, still reports two different definitions of one module.
lint_off -rule MODDUP
