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

Both builds are far past the 40,000 cells or so that the flow routes in
reasonable time and memory (the server build is about 227,000 cells and the
edge build about 150,000), so we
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

Units are placed at 25% utilization rather than the 40% of the build. A unit
alone has thousands of ports (the data path about 5,000), and at 40% its die
edge has too few pin positions for them.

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

Units
-----

The list in ``PNR_UNITS`` (``mk/syn.mk``) holds the largest units first. Each
is laid out at the size of its instance in the named build.

====================  ======  =========================================================
Unit                  Build   Parameters and reason
====================  ======  =========================================================
``cmb_axi_port``      server  One port, both splitters and its macros. All four server
                              ports (and both edge ports) are the same module.
``cmb_datapath``      server  One subchannel. The two subchannels are the same module.
``cmb_bank_timing``   server  One subchannel. It has the same size in both builds.
``cmb_sched``         edge    16 read and 16 write entries (about 20,000 cells). The
                              server build's 32 + 32 entries are about 54,000 cells,
                              past what the flow routes in a session.
``cmb_refresh_rh``    server  One subchannel.
``cmb_slot_packer``   server  One subchannel.
``cmb_port_arb``      server  Four ports, the larger of the two builds.
``cmb_regs``          server  Registers, error log and interrupts.
``cmb_init_power``    server  Command-list sequencer and power control.
====================  ======  =========================================================

Every other instance in either build is a copy of one of these units, except
the bandwidth caps, the scrubber and the reset synchronizers, which are under
1% of the cells. The address mapper is laid out inside the arbiter. Paths
between units are covered by the port budgets, because every unit sees at most
30% of the period on each of its ports. Note that the queues are laid out at
the edge depth only. The server queues have the same structure at twice the
entries, so their selection trees are one level deeper and their timing is
known only from ``make sta-server`` before placement.

Gate-level checks
-----------------

``make gate`` runs two checks on the synthesized netlist of each build (the
``1_2_yosys.v`` that ``make synth-server`` and ``make synth-edge`` write, which
is also the netlist that layout starts from). Neither runs in CI.

``make gate-smoke-<build>`` builds the top-level testbench and reference model
with Verilator against the netlist and runs the ``smoke`` test. The standard
cells come from the platform's Verilog models. Verilator does not take the
UDP tables of the sequential models, so the flops come from the platform's
``dff.v`` and from ``dv/gate/cmb_asap7_seq.v``, which follow the platform's
tables. The memory macros are modelled in ``dv/gate/cmb_macro_models.v`` with
one cycle of read latency, as the behavioural branch of ``cmb_ram_sp`` and
``cmb_ram_rf`` does. The bound checkers cannot bind into a netlist, so this
build leaves them out.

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

No unit has yet run through detailed routing, so ``make pnr`` has no passing
unit. The table gives how far each run of ``make pnr-unit`` got and its figures
there. Slack comes from ``syn/corners.tcl`` on the database after clock tree
synthesis, with placement parasitics. Cells exclude tap and filler cells.

.. list-table::
   :header-rows: 1

   * - Unit (build)
     - Reached
     - Setup WC
     - Hold BC
     - Cells
     - Macros
     - Cell area (um²)
     - Utilization
   * - ``cmb_axi_port`` (server)
     - global route
     - +223.7 ps
     - 0.0 ps
     - 14,580
     - 21
     - 1,685
     - 26.0%
   * - ``cmb_datapath`` (server)
     - global route
     - +693.2 ps
     - +0.4 ps
     - 16,917
     - 10
     - 2,216
     - 27.8%

Both units meet setup at WC and hold at BC after clock tree synthesis, and
neither needed an RTL change. Global routing of the data path kept about 50
overflowing cells near one corner of the die, where the port pins crowd,
through 21 extra iterations, and the run was stopped there. ``syn/config.mk``
now routes it at 10% layer derating, which has not been run yet. The AXI port fares worse. After ten
extra iterations it still had about 4,500 overflowing cells, nearly all
horizontal, along the die edge where the write buffer's wide fetch bus
(``port_dp_fetch_data``) meets its pins, and the run was
stopped there. Spreading those pins over more of the die edge is the next
thing to try. No step took more than 0.7 GB of memory. The queues, the
timing engine and the smaller units have not been laid out.

Both builds pass ``make gate-xcheck-server`` and ``make gate-xcheck-edge``. The
same testbench with the resets held high from the start fails at the first
cycle, on the AXI readies of port 0. ``make gate-smoke-<build>`` has not run to
the end yet. The top-level testbench forces the state of the reset
synchronizers by hierarchical name, and those names do not survive synthesis,
so the gate build needs that force left out before it can elaborate.
