# RFM service bound of the scheduler with the timing engine and packer, small timing set, four banks (bounded, 28 cycles)
[options]
mode bmc
depth 28
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang --top cmb_sched_rfm_prove -G Depth=2 cmb_pkg.sv cmb_ram_rf.sv cmb_txn_queue.sv cmb_sched_elig.sv cmb_sched_turn.sv cmb_sched_issue.sv cmb_sched.sv cmb_timing_spans.sv cmb_timing_ready.sv cmb_timing_query.sv cmb_bank_timing.sv cmb_slot_packer.sv cmb_sched_rfm_prove.sv
prep -top cmb_sched_rfm_prove
memory_map

[files]
../rtl/cmb_pkg.sv
../rtl/cmb_ram_rf.sv
../rtl/cmb_txn_queue.sv
../rtl/cmb_sched_elig.sv
../rtl/cmb_sched_turn.sv
../rtl/cmb_sched_issue.sv
../rtl/cmb_sched.sv
../rtl/cmb_timing_spans.sv
../rtl/cmb_timing_ready.sv
../rtl/cmb_timing_query.sv
../rtl/cmb_bank_timing.sv
../rtl/cmb_slot_packer.sv
cmb_sched_rfm_prove.sv
