# Activation counts against a reference and never past the blocking threshold, thresholds up to 31, ACTs to four banks (unbounded, k-induction at depth 14, deep enough for a fault to show in the base case after the compare walk that follows reset)
[options]
mode prove
depth 14

[engines]
smtbmc yices

[script]
read_slang --top cmb_refresh_rh_prove -G RowHammer=1 cmb_pkg.sv cmb_refresh_rh.sv cmb_refresh_rh_prove.sv
prep -top cmb_refresh_rh_prove

[files]
../rtl/cmb_pkg.sv
../rtl/cmb_refresh_rh.sv
cmb_refresh_rh_prove.sv
