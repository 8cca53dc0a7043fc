# Activation counts across a controller reset that the DRAM kept through: device counts start anywhere up to the blocking threshold and never pass it, thresholds up to 7, ACTs to four banks (bounded, 24 cycles)
[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang --top cmb_refresh_rh_prove -G RowHammer=1 -G Kept=1 -G MaxThresh=7 cmb_pkg.sv cmb_refresh_rh.sv cmb_refresh_rh_prove.sv
prep -top cmb_refresh_rh_prove

[files]
../rtl/cmb_pkg.sv
../rtl/cmb_refresh_rh.sv
cmb_refresh_rh_prove.sv
