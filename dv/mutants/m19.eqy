# Equivalence of mutant m19 (cmb_slot_packer.sv) with the original packer. The runner
# replaces @GOLD@ with the original rtl/ and @GATE@ with the mutant copy's rtl/.
# The ROM that proc infers from a constant case is mapped to logic, because the
# sby engines cannot take memory cells. Only the sby strategy is used, because the
# sat strategy passed a copy whose registered valid bits were inverted.

[gold]
read_slang @GOLD@/cmb_pkg.sv @GOLD@/cmb_slot_packer.sv --top cmb_slot_packer
prep -top cmb_slot_packer
memory_map

[gate]
read_slang @GATE@/cmb_pkg.sv @GATE@/cmb_slot_packer.sv --top cmb_slot_packer
prep -top cmb_slot_packer
memory_map

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
