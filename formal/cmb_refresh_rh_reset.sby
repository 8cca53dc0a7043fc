# Activation counts across a controller reset that the DRAM kept through: device counts start anywhere up to the blocking threshold and never pass it, any thresholds and decrements, ACTs to every bank (unbounded, k-induction at depth 6)
[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --top cmb_refresh_rh_prove -G RowHammer=1 -G Kept=1 cmb_pkg.sv cmb_refresh_rh.sv cmb_refresh_rh_prove.sv
prep -top cmb_refresh_rh_prove

[files]
../rtl/cmb_pkg.sv
../rtl/cmb_refresh_rh.sv
cmb_refresh_rh_prove.sv
