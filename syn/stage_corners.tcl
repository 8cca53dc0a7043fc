# Sign-off figures of a run stopped before its final report, from the last database it wrote
source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(CMB_STAGE_ODB) $::env(CMB_STAGE_SDC)

# Wires are estimated from placement, because a stopped global route leaves none
estimate_parasitics -placement

set ::env(CMB_CORNERS_REPORT) [file rootname $::env(CMB_STAGE_ODB)]_corners.rpt
source $::env(CMB_TOP)/syn/corners.tcl
