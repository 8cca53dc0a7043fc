# Activation counts across a controller reset that the DRAM kept through: the device counts start anywhere up to the blocking threshold and never pass it, thresholds up to 31, ACTs to four banks (unbounded, k-induction at depth 14)
[options]
mode prove
depth 14

[engines]
smtbmc yices

[script]
read_slang --top cmb_refresh_rh_prove -G RowHammer=1 -G Kept=1 cmb_pkg.sv cmb_refresh_rh.sv cmb_refresh_rh_prove.sv
prep -top cmb_refresh_rh_prove

[files]
../rtl/cmb_pkg.sv
../rtl/cmb_refresh_rh.sv
cmb_refresh_rh_prove.sv
