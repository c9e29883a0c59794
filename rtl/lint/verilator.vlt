`verilator_config

// package constants serve some builds and units only
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
