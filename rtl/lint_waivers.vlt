`verilator_config
// The package holds every shared constant, and each unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ask_pkg.sv"

// Checkers sample rst_n synchronously in their disable conditions, while the design uses it as an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*rtl/top/ask_top.sv" -match "*rst_n*"

// The mapper reads demand and group depths only for the assured, non-assured and best-effort classes, which are not built.
lint_off -rule UNUSEDSIGNAL -file "*rtl/map/ask_map.sv" -match "*dem_map_demand*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/map/ask_map.sv" -match "*qm_map_group_yellow*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/map/ask_map.sv" -match "*dba_map_budget*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dba/ask_dba.sv" -match "*answer_s1*"

// Used-word events feed traffic-monitoring estimates, which are not built.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dem/ask_dem.sv" -match "*ing_dem_used*"
