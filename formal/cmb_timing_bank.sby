# Timing engine and packer against a reference tracker, fixed timing set, per-bank rules (tRCD, tRP, tRAS, tRC, tRTP, tWR, auto-precharge) and the maintenance pick (closed banks and tRP before refresh and SRE, tRFC) (unbounded, k-induction at depth 8)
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
delete c:a_trrd_l c:a_trrd_s c:a_tccd_l c:a_tccd_s c:a_twtr_l c:a_twtr_s c:a_trtw c:a_tfaw c:a_trefsbrd c:a_txs_txp c:a_sleep c:a_sleep_state

[files]
../rtl/cmb_pkg.sv
../rtl/cmb_ram_rf.sv
../rtl/cmb_timing_spans.sv
../rtl/cmb_timing_ready.sv
../rtl/cmb_timing_query.sv
../rtl/cmb_bank_timing.sv
../rtl/cmb_slot_packer.sv
cmb_timing_prove.sv
