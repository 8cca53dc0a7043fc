# Equivalence of mutant m49 (cmb_init_power.sv) with the original sequencer, in the
# two-channel build. The runner replaces @GOLD@ with the original rtl/ and @GATE@ with
# the mutant copy's rtl/. The changed slice only feeds the sink of unused inputs.
# Only the sby strategy is used. The sat strategy proved the DRAM reset flops equal
# against m41, which inverts them, because a gold flop left unknown matches anything.

[gold]
read_slang @GOLD@/cmb_pkg.sv @GOLD@/cmb_ram_rf.sv @GOLD@/cmb_init_power.sv --top cmb_init_power -G Channels=2
prep -top cmb_init_power
memory_map

[gate]
read_slang @GATE@/cmb_pkg.sv @GATE@/cmb_ram_rf.sv @GATE@/cmb_init_power.sv --top cmb_init_power -G Channels=2
prep -top cmb_init_power
memory_map

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
