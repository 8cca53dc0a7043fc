Physical design
===============

We lay the controller out on ASAP7 with the stock OpenROAD flow scripts, from
the same flow configuration (``syn/config.mk``) and constraints
(``syn/constraints.sdc``) that synthesis and static timing use. The clock is
333 MHz (3,000 ps). Every pin of the block has the block rule: a data input
has a maximum delay of 30% and a minimum of 5% of the period, and an output a
maximum of 30% and a minimum of 0%. The block's resets are asynchronous into
synchronizers, so no path from ``rst_n`` or ``por_n`` is timed. A unit laid
out alone takes its pin delays from a budget table instead (see Pin budgets
between units). The SRAM and
register-file macros (fakeram7_64x256, fakeregfile_32x46 and
fakeregfile_64x64) are given to the flow as extra LEF and Liberty files.

All three builds are far past the 40,000 cells or so that the flow routes in
reasonable time and memory (``make synth`` gives about 195,000 cells for the
server build, 127,000 for the edge build and 432,000 for the two-channel
build), so we lay the design out unit by unit. ``make pnr-unit
UNIT=<module> BUILD_KIND=<build>`` takes one unit from its first instance in
the elaborated build, with the parameters of that instance, and runs it
through synthesis, floorplan, placement, clock tree, routing and the final
report. ``make pnr`` first runs ``make budget-check`` (see Pin budgets between
units) and then lays out every entry of ``PNR_UNITS`` (see Units), and it
fails if the budget check or any unit fails.

A detailed router can take 16 GB, so each layout runs freely up to global
routing and then takes a lock (``PNR_LOCK``, in the build folder by default)
for its detailed route and the steps after it. The units whose detailed
routes have taken 11 GB or more (the AXI ports, the data paths and the
scheduler, ``PNR_EXCLUSIVE``) hold it alone, and the others, which have taken
under 6 GB, share it with each other. ``make pnr`` runs three units at a time
(``PNR_PARALLEL``) with three threads each (``PNR_JOBS``) and gives the
detailed route six (``PNR_ROUTE_JOBS``). Two checkouts on one machine wait for
each other only if both set ``PNR_LOCK`` to the same file.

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

Pin budgets between units
-------------------------

A net between two laid-out units is timed twice, once in each layout, so the
output delay at the driver and the input delay at the receiver must leave the
two sides no more than the period together. ``syn/port_budget.txt`` gives
each such net, by pin name, the share of the period that the driving unit may
use up to its pin. The driver's output delay is the rest of the period and the
receiver's input delay is the share, so the two add up to exactly the period.
For example, ``sched_arb_rd_free`` has a share of 0.24, so the scheduler must
drive it within 720 ps of the clock and the arbiter sees it arrive at 720 ps.
Both minimum delays are 0, so a receiver never assumes a later earliest
arrival than the driver guarantees. Where the two ends of a net have different
names (``regs_cfg`` and ``cfg``, or ``init_sched_hold`` and ``init_ref_hold``),
each name has a row. Pins without a row keep the block rule. These are the
block pins (AXI, APB, PHY and ``irq``). ``dram_reset_n`` leaves the block and
also feeds the refresh managers and the registers, so it has a row, whose
output delay of 53% of the period is stricter than the rule. A share outside 0.30
to 0.70 leaves one side more than the block rule, and its row says why. In
``syn/constraints.sdc`` the table is applied when the flow or ``make
sta-unit`` runs one unit (``CMB_UNIT``), and the block rule, read from the same
table, when it runs the whole block.

The shares come from the units' own netlists (``make synth-unit``). For every
pin we timed the path from the pin to the unit's flops, from the flops to the
pin, and through the unit from pin to pin, and chose each share so that
every segment of a path across units gets at least its delay before layout
and the remaining time is spread over the segments. Paths through a unit
matter most here. The arbiter's grant goes from the port FIFO heads
(``port_arb_rd_req``) and the queues' free counts to ``arb_port_rd_ready`` and
to the timing engine in the same cycle, so the heads and the counts get early
shares. The tightest is the placement loop: the scheduler's picks go to the
packer (``sched_pack_pick_s3``) and to the timing engine
(``sched_timing_pick_s3``, the same net), whose legality answer
(``timing_pack_legal_s3``) goes to the packer, which places the picks and
reports them (``pack_issue_s3``) to the scheduler, the timing engine and the
refresh manager, all in one cycle. Before layout this loop takes about 2,550 ps of
the 3,000 along its worst bits, and by pin name alone it does not fit at all,
because the late fields of a pick (its valid and auto-precharge bits) are not
the ones the timing engine reads. Its rows are therefore per field, with
``bits=`` lists over the four picks. The rank, bank and command fields of a
pick get 0.08 of the period, the legality answer 0.37 and the placed valid
bits 0.71.

The reset pins of a unit carry the outputs of the block's synchronizers
(``cmb_reset_sync``, whose output ``rst_sync_n`` has a row of its own),
which are synchronous to ``clk``, so each unit times ``rst_n`` and ``por_n``
like data inputs (share 0.30, minimum 0), and its layout checks recovery and
removal on every flop they reach. The synchronizers' own inputs are the
block's resets (``por_n``, and the AND of ``rst_n`` and ``por_n``), and the
synchronizer's layout times its input by the same row. The false path from the reset pins is kept
for the whole block only. Before placement, ``make sta`` on the flat netlist
turns recovery and removal off (``syn/sta_load.tcl``), because each
synchronizer there drives thousands of reset pins through one unbuffered net
whose delay means nothing. ``make sta-unit`` keeps them on, as the layouts do.

``make budget-check`` (outside CI) checks the table against the design. It
elaborates each of the three builds with Yosys, with the units of
``PNR_UNITS`` as black boxes, walks every net into a unit pin bit by bit through the top-level
glue (the reset AND, the idle ANDs and the return valid of each port), and applies the same
delays as the SDC. It fails when a net between two units has output max plus
input max below the period or an input minimum above the driver's output
minimum, when a unit pin driven or read by a block pin is looser than the
block rule, when a pin driven by a top-level flop (the cycle parity) has no
row, when a net cannot be placed, and when a row
matches no pin. With the old 30% rule on every unit pin it reports 424
failures in the server build, each a pair of instance pins (for example
``port_arb_rd_req`` from port 0 to the arbiter of subchannel 0, with 900 +
900 ps of maximum delay and an input minimum of 150 ps against an output
minimum of 0).

Note that the table covers the units, not the wires and glue between them on
the assembled block, which no unit layout contains.

Pin delays of the two-channel AXI port
--------------------------------------

In the two-channel build the AXI port feeds the arbiters and data paths of
four subchannels and takes returned lines from all of them, so its pins on
that side carry the longest paths between units. We take their delays from
the flat netlist of the build (``make synth-dual``) rather than from the 30%
rule. ``make port-delays-dual`` runs ``syn/port_boundary.py``, which finds
every net that crosses the boundary of a port instance and sorts it into a pin
group of ``cmb_axi_port``, and then ``syn/port_delays.tcl``, which times the
crossings in OpenSTA and writes ``syn/port_delays_dual.sdc``. The port's unit
layout and ``make sta-unit`` read that file in the two-channel build, and each
pin takes the stricter of the fragment and the budget table: the larger
maximum and the smaller minimum. Its neighbours are laid out with the table
alone, so every net between them still adds up to at least the period, and
``make budget-check`` checks the two-channel build with the fragment applied.

The Tcl script loads the two corners, the netlist and the constraints through
``syn/sta_load.tcl``, the same script that ``make sta`` uses. It stops with a
message when no fast-corner libraries are given (``CMB_LIBS_BC``), because
every minimum delay is timed at BC.

Flat synthesis keeps the names of flops and macros but not those of the
combinational cells, so a cell is counted in a port when every flop it feeds,
or every flop that feeds it, is in that port. For each group, the input
maximum is the latest arrival at the driver of a crossing net at WC, and the
input minimum the earliest at BC. The output maximum is the period less the
earliest required time at a load outside the port (WC), and the output
minimum is the latest hold requirement there, negated (BC). Each figure is the
worst over all eight ports, and every maximum gets 150 ps of margin for the
wires between units (``PORT_DELAY_MARGIN``). The AXI pins are block pins,
where the flat netlist shows only the block's own rule, so they keep the 30%
rule without the margin. A group that crosses but is never timed, or whose
maximum is negative or leaves the port no time, stops the target.

The two rules can also put the first gates of a neighbouring unit in a port.
In the two-channel netlist the arbiter's comparison of a port's read and write
QoS sees only that port's pins, and the last gate of an arbiter grant can feed
only the port's FIFO counters. A crossing at such a gate fits no pin group, so
the script moves a gate that is fed by both halves of the port, or that only
its loads put in the port, out of the port once and sorts the crossings again.
It prints the gates it moved, and a crossing that still fits no group stops
the target.

Die of a unit alone
-------------------

A unit alone has one pin for every wire that crosses its boundary, so it has
far more pins per cell than the block (the AXI port 3,325, the data path
5,000). Three settings in the unit part of ``syn/config.mk`` make room for
them.

- The die is the larger of two squares (``syn/unit_floorplan.tcl``, run before
  the floorplan). One holds the unit's cells and macros at 25% utilization.
  The other gives each pin three slots, at two tracks per slot, along the four
  edges. For example, the data path's cells and macros fit in 124 um, but its
  5,000 pins ask for 206 um, so its die is 209 um wide.
- Pins go on two layers in each direction (M4 and M6 on the left and right
  edges, M5 and M7 on the top and bottom), which gives about 73 slots per
  micron of die width.
- Every macro has all its pins on one side edge, on M4, and blocks M1 to M4.
  With the platform's 2 um halo the placer put the AXI port's two
  write-buffer macros pin edge to pin edge, 4 um apart, and about 3,000 global
  routing cells overflowed there. Units therefore keep 8 um clear on the left
  and right of every macro (``MACRO_PLACE_HALO``).

Corners and sign-off
--------------------

The flow runs with the slow corner (WC) and the fast corner (BC) both loaded,
and repairs setup and hold across them. Its own final report
(``6_finish.rpt``) merges the corners, so ``syn/corners.tcl`` runs after it
(``POST_FINAL_REPORT_TCL``) and writes ``6_corners.rpt`` with the worst and
total slack of the setup and hold checks at each corner, the worst and total
recovery and removal slack at each corner (the path group of the asynchronous
checks, which the setup and hold figures include as well), the routed nets,
and the cell and macro area. Both reports are in ``reports/asap7/<design>/base`` under the
unit's work folder, ``build/pnr/<build>_<unit>``.

``make pnr-check`` (``scripts/pnr_report.py``) reads those figures, the
detailed router's last violation count, and each step's run time and peak
memory. A unit passes when the following hold:

- every signal net with two pins or more has wires,
- the detailed router ends with no violation,
- the worst setup, hold, recovery and removal slack is not negative at WC and
  at BC (eight figures).

A missing report, a line of ``6_corners.rpt`` the script cannot read, a
corner without a timed recovery or removal path (every unit has reset flops),
or a run that stopped before its final report fails the unit as well. For a stopped
run the script names the last stage finished. ``make pnr-stage UNIT=<module>``
adds the corner figures of one stage's database (after clock tree synthesis
by default, with placement parasitics), so that a unit that does not route
still has its timing on record.

Units
-----

``PNR_UNITS`` (``mk/syn.mk``) lists every unit of the three builds once for
each set of parameters it has, the largest first, as build and module. The
instances that are left out differ from a listed one only in their index
(a port or subchannel number), except the schedulers of the server and
two-channel builds, which are laid out at the edge build's reduced size.

====================  ===============================  ====================================================
Unit                  Builds laid out                  Parameters and notes
====================  ===============================  ====================================================
``cmb_axi_port``      server, two-channel              One port, both splitters and its macros. The edge
                                                       build's ports have the server parameters. The
                                                       two-channel port serves four subchannels.
``cmb_datapath``      server, edge, two-channel        One subchannel, for four, two and eight ports. The
                                                       edge data path has the x8 single symbol code.
``cmb_sched``         edge                             16 read and 16 write entries, about 27,000 cells.
                                                       The server and two-channel schedulers (32 + 32
                                                       entries, 4 and 8 ports) are past 40,000 cells and
                                                       are laid out at this reduced size.
``cmb_bank_timing``   server                           No parameters, the same in every build.
``cmb_refresh_rh``    server                           No parameters.
``cmb_slot_packer``   server                           No parameters.
``cmb_port_arb``      server, edge, two-channel        Four, two and eight ports, with the address mapper.
``cmb_regs``          server, edge, two-channel        Registers, error log and interrupts.
``cmb_init_power``    server, two-channel              Command-list sequencer and power control. The edge
                                                       build has the server parameters.
``cmb_bw_cap``        server, edge, two-channel        Bandwidth caps of four, two and eight ports.
``cmb_scrub``         server, two-channel              Patrol scrub of two and four subchannels.
``cmb_reset_sync``    server                           Two flops, the same in every build.
====================  ===============================  ====================================================

Note that the queues are laid out at the edge depth only. The server queues
have the same structure at twice the entries, so their selection trees are one
level deeper and their timing is known only from ``make sta-server`` before
placement. The top level's own logic (the cycle parity flop, the AND of the
two resets, the idle ANDs and each port's return valid) is in no unit layout.
The pin budgets cover the paths through it.

Gate-level checks
-----------------

``make gate`` runs two checks on the flat synthesized netlist of each of the
three builds (the ``1_2_yosys.v`` that ``make synth-<build>`` writes with
``SYNTH_HIERARCHICAL=0``). Neither runs in CI. The netlist's top has no
parameters left, so the testbench is built for the build named in the target,
and the X check fails when Icarus reports a port of the netlist whose width
differs from its connection.

``make gate-smoke-<build>`` builds the top-level testbench and reference model
with Verilator against the netlist and runs the ``smoke`` test. The Verilator
builds of one checkout run one at a time, under a lock in its build folder
(``HEAVY``), as the layouts do. The standard
cells come from the platform's Verilog models. Verilator does not take the
UDP tables of the sequential models, so the flops come from the platform's
``dff.v`` and from ``dv/gate/cmb_asap7_seq.v``. The reset flop there follows
its reset pins by level, as the platform's table does. A flop whose reset net
starts low, with no falling edge, would otherwise keep its random start value
until the first clock edge, and the DIMM model saw commands on the slots in
the first cycle. The memory macros are modelled in
``dv/gate/cmb_macro_models.v`` with one cycle of read latency, as the
behavioural branch of ``cmb_ram_sp`` and ``cmb_ram_rf`` does. The bound
checkers cannot bind into a netlist, and the testbench leaves out the start
value it gives the RTL's reset synchronizers (``CMB_GATE_NETLIST``), whose
names do not survive synthesis.

``make gate-xcheck-<build>`` runs the netlist in Icarus, where every flop and
macro word starts at X, with the platform's own sequential models. The
testbench (``dv/gate/cmb_gate_xcheck_tb.sv``) holds both resets low for 16
cycles, releases them and runs 200 idle cycles. It fails on any X or Z, in any
cycle after the release, on these outputs:

- the AXI valids and readies of every port (``s_axi_awready``,
  ``s_axi_wready``, ``s_axi_bvalid``, ``s_axi_arready``, ``s_axi_rvalid``),
- ``pready`` and ``pslverr``,
- the valid bit of every slot of ``phy_slot`` and ``phy_wrdata_valid``,
- ``dram_reset_n`` and ``irq``.

Results
-------

The README's layout table gives, for every entry of ``PNR_UNITS``, the stage
its run reached, the routed nets, the detailed router's violations, the eight
slack figures of ``make pnr-check``, the cells, the run time and the peak
memory, and the commit it ran on. Its gate-level table gives the checks of the
flat netlists.

Before layout, ``make synth-unit`` and ``make sta-unit`` give the two units of
the placement loop that run into the packer's answer +46.8 ps (the packer,
from ``timing_pack_legal_s3[10]`` to the maintenance pick's placed valid bit,
``pack_issue_s3[127]``) and +0.9 ps (the timing engine, from the maintenance
pick's slot number, ``pack_issue_s3[97]``, to its read-to-read counts in
``group_rd_q``), at WC with an ideal clock. Before layout the worst hold slack
of every unit is -25.8 ps (removal at a reset pin) or -50.0 ps (a pin
straight into a macro), because the minimum input delay is 0 and the clock
is ideal. The layout repairs hold after clock tree synthesis.

A few units need settings beyond the common ones, each in the unit part of
``syn/config.mk`` with its reason. Every unit repairs hold after clock tree
synthesis with a margin of 20 ps (``HOLD_SLACK_MARGIN``), because routed wires
took the last few picoseconds from the timing engine and the sequencer. The
port arbiter repairs setup with a margin of 100 ps (``SETUP_SLACK_MARGIN``),
because its ready outputs are due at 45% of the period. The AXI port writes
its return-bank macros straight from its pins, and their hold repair takes
about 7,600 buffers in the server build, more than the flow's own repair
allows, so the port runs that repair itself (``syn/cts_repair.tcl``). The
two-channel data path spreads its 7,400 pins five tracks apart and places at
a lower density.
