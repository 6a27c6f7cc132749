// ============================================================================
// bya_waivers.vlt : lint waivers, each with its reason
// ============================================================================
`verilator_config

// The commit beat field name collides only with a C++ word in the generated model
lint_off -rule SYMRSVDWORD -file "*rtl/bya_pkg.sv" -match "*interrupt*"

// Bound checkers disable their properties on the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/chk/*"

// The package also carries the image map and widths that only the testbench and software read
lint_off -rule UNUSEDPARAM -file "*rtl/bya_pkg.sv"

// The voter package also carries the register map and field positions that only the header and testbench read
lint_off -rule UNUSEDPARAM -file "*rtl/bya_voter_pkg.sv"

// The controller package also carries the register map, field positions and constants that only the header and testbench read
lint_off -rule UNUSEDPARAM -file "*rtl/bya_foc_pkg.sv"
