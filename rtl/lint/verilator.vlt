`verilator_config

// package constants serve some builds and units only
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// disable iff in the assertion macros samples the asynchronous reset, which is intended
lint_off -rule SYNCASYNCNET
