`verilator_config
// The checkers import the package before the design's file list reads it again
lint_off -rule MODDUP -file "*chj_bpu_pkg.sv"
lint_off -rule MODDUP -file "*chj_corr_pkg.sv"
