# Sequential equivalence of mutant m39 (cmb_init_power.sv) with the original sequencer, from reset
# with the same inputs, proved unbounded by k-induction. make mutant-proof MUTANT=m39 GATE=<rtl>
# fills in @GOLD@ (the original rtl/) and @GATE@ (the mutant copy, with its module renamed).
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D CMB_USE_MACROS --top cmb_m39_miter cmb_pkg.sv cmb_ram_rf.sv cmb_init_power.sv cmb_init_power_gate.sv m39_miter.sv
prep -top cmb_m39_miter

[files]
@GOLD@/cmb_pkg.sv
@GOLD@/cmb_ram_rf.sv
@GOLD@/cmb_init_power.sv
@GATE@/cmb_init_power_gate.sv
@MITER@/m39_miter.sv
