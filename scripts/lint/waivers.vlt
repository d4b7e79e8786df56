`verilator_config
// package constants serve every build size, so a given build leaves some of them unused
lint_off -rule UNUSEDPARAM -file "*/lds_*pkg.sv"
