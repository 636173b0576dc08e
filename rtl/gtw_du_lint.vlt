`verilator_config

// The counter shares Gigha-TWA's package and uses only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/gtw_pkg.sv"

// Outputs of shared units that the counter has no use for are left open
lint_off -rule PINCONNECTEMPTY -file "*rtl/gtw_du_top.sv"
