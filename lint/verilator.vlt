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
// A unit linted alone with a bsn_qos_cfg_if port (the QoS regulator or the register block) sees
// one side of the interface only: the other side's signals show as undriven or unused, and the
// interface's member cfg shares its name with the regulator's port. At the top level both sides
// are connected, and make elab (Yosys) fails on any net left undriven there.
lint_off -rule UNDRIVEN -file "*rtl/if/bsn_qos_cfg_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bsn_qos_cfg_if.sv"
lint_off -rule VARHIDDEN -file "*rtl/if/bsn_qos_cfg_if.sv" -match "*'cfg'*"
