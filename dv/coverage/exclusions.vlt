`verilator_config
// RTL regions left out of line and branch coverage. Each entry: one or more lines giving the
// reason, one "expect:" line with text that the first excluded source line must still contain
// (make coverage fails when it does not, so an entry cannot drift onto other code), then the
// coverage_off line.

// Constant functions of the configuration check: evaluated only during elaboration, to give
// NODE_ERRORS and REGION_ERRORS; no simulation runs them, so every line and arm counts zero.
// expect: function automatic int unsigned count_node_errors();
coverage_off -file "rtl/top/bsn_cfg_check.sv" -lines 27-81

// Constant functions of the ASAP7 RAM wrapper's macro choice (ceil_div, tiling_area,
// pick_macro): called only for localparams, so evaluated during elaboration; no simulation runs
// them, so every line and arm counts zero.
// expect: function automatic int unsigned ceil_div(
coverage_off -file "rtl/tech/asap7/bsn_ram_1r1w.sv" -lines 57-77
