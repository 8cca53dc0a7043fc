# Scheduler queues at depth 4: dependencies and releases (unbounded)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top cmb_sched_prove -G Depth=4 cmb_pkg.sv cmb_ram_rf.sv cmb_txn_queue.sv cmb_sched_elig.sv cmb_sched_turn.sv cmb_sched_issue.sv cmb_sched.sv cmb_sched_prove.sv
prep -top cmb_sched_prove

[files]
../rtl/cmb_pkg.sv
../rtl/cmb_ram_rf.sv
../rtl/cmb_txn_queue.sv
../rtl/cmb_sched_elig.sv
../rtl/cmb_sched_turn.sv
../rtl/cmb_sched_issue.sv
../rtl/cmb_sched.sv
cmb_sched_prove.sv
