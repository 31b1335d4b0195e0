`verilator_config
// The package holds the encodings of every unit, and each build uses only part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/hbv_pkg.sv"
// Assertions are disabled during reset, which Verilator counts as a synchronous use of the reset.
lint_off -rule SYNCASYNCNET
