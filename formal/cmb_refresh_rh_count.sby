# Activation counts against a reference and never past the blocking threshold, thresholds up to 31 (unbounded, k-induction at depth 6)
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --top cmb_refresh_rh_prove -G RowHammer=1 cmb_pkg.sv cmb_refresh_rh.sv cmb_refresh_rh_prove.sv
prep -top cmb_refresh_rh_prove

[files]
../rtl/cmb_pkg.sv
../rtl/cmb_refresh_rh.sv
cmb_refresh_rh_prove.sv
