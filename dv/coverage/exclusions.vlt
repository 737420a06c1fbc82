`verilator_config
// RTL regions left out of line and branch coverage. Each entry: one or more lines giving the
// reason, one "expect:" line with text that the first excluded source line must still contain
// (make coverage fails when it does not, so an entry cannot drift onto other code), then the
// coverage_off line.
