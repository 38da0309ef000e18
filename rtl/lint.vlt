// Lint waivers
`verilator_config

// Each build reads only part of a shared package, so its other constants stay unused there
lint_off -rule UNUSEDPARAM -file "*/rcz_*pkg.sv"

// The bound checkers sample the synchronized reset in their assertions, which the design
// itself uses only as an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*/rcz_reset_sync.sv"
