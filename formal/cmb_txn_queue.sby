# Transaction queue at depth 4: no loss or duplication, age order (unbounded)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top cmb_txn_queue_prove -G Depth=4 cmb_pkg.sv cmb_txn_queue.sv cmb_txn_queue_prove.sv
prep -top cmb_txn_queue_prove

[files]
../rtl/cmb_pkg.sv
../rtl/cmb_txn_queue.sv
cmb_txn_queue_prove.sv
