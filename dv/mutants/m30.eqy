# Equivalence of mutant m30 (cmb_refresh_rh.sv) with the original refresh manager. The
# runner replaces @GOLD@ with the original rtl/ and @GATE@ with the mutant copy's rtl/.
# Only the sby strategy is used, because the sat strategy passed m33, whose refresh
# flag register loses its same-bank term.

[gold]
read_slang @GOLD@/cmb_pkg.sv @GOLD@/cmb_refresh_rh.sv --top cmb_refresh_rh
prep -top cmb_refresh_rh
memory_map

[gate]
read_slang @GATE@/cmb_pkg.sv @GATE@/cmb_refresh_rh.sv --top cmb_refresh_rh
prep -top cmb_refresh_rh
memory_map

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
