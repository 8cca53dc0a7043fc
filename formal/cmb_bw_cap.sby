# Bandwidth caps with two ports, four arbiters, free turns and windows up to 63 cycles: no overshoot, exact allowed set of the rotation and turns (k-induction, depth 4, unbounded)
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top cmb_bw_cap_prove -G NumPorts=2 -G NumSc=4 -G WindowMax=63 cmb_pkg.sv cmb_bw_cap.sv cmb_bw_cap_prove.sv
prep -top cmb_bw_cap_prove

[files]
../rtl/cmb_pkg.sv
../rtl/cmb_bw_cap.sv
cmb_bw_cap_prove.sv
