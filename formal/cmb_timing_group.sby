# Timing engine and packer against a reference tracker, fixed timing set, bank group and subchannel rules (tRRD, tCCD, tWTR, tRTW, tFAW) and the maintenance pick (tREFSBRD, tXS, tXP, power states) (unbounded, k-induction at depth 8)
[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --top cmb_timing_prove cmb_pkg.sv cmb_ram_rf.sv cmb_timing_spans.sv cmb_timing_ready.sv cmb_timing_query.sv cmb_bank_timing.sv cmb_slot_packer.sv cmb_timing_prove.sv
prep -top cmb_timing_prove
# Case tables become ROMs, which k-induction would read as free state
memory_map
delete c:a_trcd c:a_trp c:a_tras c:a_trc c:a_trtp c:a_twr c:a_auto_precharge c:a_tracker_bound c:a_ref_closed c:a_ref_trp c:a_trfc c:a_open_state

[files]
../rtl/cmb_pkg.sv
../rtl/cmb_ram_rf.sv
../rtl/cmb_timing_spans.sv
../rtl/cmb_timing_ready.sv
../rtl/cmb_timing_query.sv
../rtl/cmb_bank_timing.sv
../rtl/cmb_slot_packer.sv
cmb_timing_prove.sv
