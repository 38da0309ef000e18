// Lint waivers
`verilator_config

// Each build reads only part of a shared package, so its other constants stay unused there
lint_off -rule UNUSEDPARAM -file "*/rcz_*pkg.sv"
