`verilator_config

// package constants serve some builds and units only
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// The only clocked reader of the interpolator's reset leaf is the disable of its assertions,
// which Verilator merges with the inverted reset of its flops and then reports as a synchronous
// use. The waiver names that one net.
lint_off -rule SYNCASYNCNET -file "*rtl/top/nrc_beam.sv" -match "*u_beam.interp_rst_n*"
