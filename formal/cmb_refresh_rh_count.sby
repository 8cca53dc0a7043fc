# Activation counts against a reference and never past the blocking threshold, any thresholds and decrements, ACTs to every bank (unbounded, k-induction at depth 14, deep enough for a fault to show in the base case after the compare walk that follows reset)
[options]
mode prove
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang --top cmb_refresh_rh_prove -G RowHammer=1 cmb_pkg.sv cmb_refresh_rh.sv cmb_refresh_rh_prove.sv
prep -top cmb_refresh_rh_prove

[files]
../rtl/cmb_pkg.sv
../rtl/cmb_refresh_rh.sv
cmb_refresh_rh_prove.sv
