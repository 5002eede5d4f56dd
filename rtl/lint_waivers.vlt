`verilator_config
// The package holds every shared constant, and each unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ask_pkg.sv"
