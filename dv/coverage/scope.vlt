`verilator_config
// Code coverage (--coverage-line) counts the RTL only: every file under dv/ (testbenches,
// agents, environment, reference model, bound checkers) is left out of the instrumentation.
coverage_off -file "dv/*"
