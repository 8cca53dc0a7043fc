Physical design
===============

We lay the controller out on ASAP7 with the stock OpenROAD flow scripts, from
the same flow configuration (``syn/config.mk``) and constraints
(``syn/constraints.sdc``) that synthesis and static timing use. The clock is
333 MHz (3,000 ps). Every data input has a maximum delay of 30% and a minimum
of 5% of the period, and every output a maximum of 30% and a minimum of 0%.
The resets are asynchronous into synchronizers and are not timed. The SRAM and
register-file macros (fakeram7_64x256, fakeregfile_32x46 and
fakeregfile_64x64) are given to the flow as extra LEF and Liberty files.

Both builds are far past the size that the flow routes in a session (the
server build is about 227,000 cells and the edge build about 150,000), so we
lay the design out unit by unit. ``make pnr-unit UNIT=<module>`` takes one
unit from its instance in the elaborated build, with the parameters of that
instance, and runs it through synthesis, floorplan, placement, clock tree,
routing and the final report. ``make pnr`` runs the list of units one after
the other and fails if any of them fails.

Constraints of a unit alone
---------------------------

A unit cut out of the build has its ports driven and loaded by flops on the
same clock tree. Port delays are therefore counted from the clock at one of
the unit's own flops (``-reference_pin``) rather than from the ideal clock
edge. While the clock is ideal (synthesis, ``make sta``) this adds nothing.
After clock tree synthesis it adds the tree's insertion delay, about 200 ps on
these units. Without it, every macro written straight from a port fails hold
by up to 220 ps (the macro clock arrives about 250 ps late and the macros ask
for 50 ps of hold), and the hold repair runs out of buffers.

Corners and sign-off
--------------------

The flow runs with the slow corner (WC) and the fast corner (BC) both loaded,
and repairs setup and hold across them. Its own final report
(``6_finish.rpt``) merges the corners, so ``syn/corners.tcl`` runs after it
(``POST_FINAL_REPORT_TCL``) and writes ``6_corners.rpt`` with the worst and
total slack of each check at each corner, the routed nets, and the cell and
macro area. Both reports are in ``reports/asap7/<design>/base`` under the
unit's work folder, ``build/pnr/<build>_<unit>``.

``scripts/pnr_report.py`` reads those figures, the detailed router's last
violation count and each step's run time and peak memory. A unit passes when
the following hold:

- every signal net with two pins or more has wires,
- the detailed router ends with no violation,
- the worst setup slack at WC is not negative,
- the worst hold slack at BC is not negative.

A missing report or a figure the script cannot read fails the unit as well.
