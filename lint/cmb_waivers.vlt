`verilator_config
// The synchronizer's last stage is the block's reset: it is flopped with an
// asynchronous reset and then used as the asynchronous reset of every other
// flop, which is the intended structure.
lint_off -rule SYNCASYNCNET -file "*rtl/cmb_reset_sync.sv"
