`verilator_config

// Testbenches and simulation models of the macros are not counted, so they are not instrumented.
coverage_off -file "dv/units/*"
coverage_off -file "dv/tb/*"
coverage_off -file "rtl/common/sim/*"
