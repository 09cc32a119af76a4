`verilator_config
// Waivers, each with its reason

// Shared constants of the package are not all used by every unit
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/hth_pkg.sv"

// The generated zoom tables also carry the bounds that only assertions and testbenches read
lint_off -rule UNUSEDPARAM -file "*rtl/zoom/hth_zoom_tables_pkg.sv"
