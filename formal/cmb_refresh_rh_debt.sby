# Refresh debt within its limit and same-bank rounds in order, urgent service within 1 cycle, interval 9 to 12 cycles, row hammer off (unbounded, k-induction at depth 22)
[options]
mode prove
depth 22

[engines]
smtbmc yices

[script]
read_slang --top cmb_refresh_rh_prove -G RowHammer=0 cmb_pkg.sv cmb_refresh_rh.sv cmb_refresh_rh_prove.sv
prep -top cmb_refresh_rh_prove

[files]
../rtl/cmb_pkg.sv
../rtl/cmb_refresh_rh.sv
cmb_refresh_rh_prove.sv
