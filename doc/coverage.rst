Coverage
========

We measure coverage with Verilator's own instrumentation (``--coverage-line``
for statement blocks and branch arms, ``--coverage-user`` for cover properties).
``make coverage`` builds coverage variants of the top-level testbench for the
server and the edge build, and of the ECC, scheduler and register unit benches.
It runs the same test lists with the same seeds and plusargs as ``make test``,
merges the data files of every passing run with ``verilator_coverage --write``,
annotates the sources with ``verilator_coverage --annotate`` and checks the
result with ``scripts/coverage_report.py``. The build folder is ``build/cov``,
where ``annotate/`` holds the annotated sources and ``uncovered.txt`` lists
every line and branch arm that was never reached.

A run that fails stops without writing its data file, so it adds nothing to
the figures. It is listed, and the target fails unless the top-level list of
known failures names it.

What is counted
---------------

Only the design files ``rtl/*.sv`` are counted. The bound checkers in
``rtl/chk`` and the testbench are not. Each build is measured on its own: the
server figures merge the server runs of the top-level testbench and of the
scheduler and register benches with the ECC bench, and the edge figures do the
same with the edge runs. Within one build, points of one source location are
merged over instances and benches. Both builds must reach the thresholds, so a
line that only one build can reach (an ``Edge`` branch, for example) counts as
uncovered in the other.

A line is a source line inside a statement block, and it is covered when every
block that contains it has run. Verilator does not instrument continuous
assignments, so they are not counted as lines. A branch is one arm of an
``if`` (the implicit ``else`` included), one arm of a ``?:`` or one ``case``
item, and it is covered when it was taken at least once.

The report prints line and branch figures per unit and in total for each
build, then the cover points, and ends with seven checks and
``coverage: N passed, N failed``:

.. list-table::
   :header-rows: 1
   :widths: 20 60

   * - check
     - passes when
   * - lines server, lines edge
     - at least 90% of the build's counted lines are covered
   * - branches server, branches edge
     - at least 90% of the build's counted branch arms are covered
   * - data
     - the merged data file of each build exists and every line of it parses
   * - cover points
     - every cover property of ``dv/tb/cmb_cover.sv`` appears in the data and
       was hit at least once on either build
   * - exclusions
     - every exclusion has a reason and still excludes at least one point

The threshold can be changed with ``COV_MIN``. The testbench C++ is compiled
with ``-O0`` (``COV_OPT``), because the coverage build produces about 300 MB of
C++ and compile time dominates.

Results
-------

The figures below are from the last run of ``make coverage`` before this
release, which merged both builds into one figure. The per-build report has not
been run yet. They were measured with the exclusions below. The data
come from 18 top-level tests on each build, the ECC bench, the register bench on
each build and 14 scheduler bench runs. Line and branch figures are the union
over all of them. In the measured run, ``random_mix`` on the server build ran
past the 540-second limit of a run on a heavily loaded machine and was left
out. Run alone, it passed in 262 seconds, and adding its data changes none of
the figures below.

.. list-table::
   :header-rows: 1
   :widths: 24 18 18

   * - unit
     - lines
     - branches
   * - ``cmb_addr_map``
     - 100.0% (24 of 24)
     - 100.0% (2 of 2)
   * - ``cmb_axi_port_rd``
     - 100.0% (40 of 40)
     - 100.0% (46 of 46)
   * - ``cmb_axi_port_wr``
     - 100.0% (38 of 38)
     - 100.0% (66 of 66)
   * - ``cmb_bank_timing``
     - 96.4% (161 of 167)
     - 88.2% (45 of 51)
   * - ``cmb_burst_split``
     - 100.0% (33 of 33)
     - 100.0% (20 of 20)
   * - ``cmb_datapath``
     - 90.5% (67 of 74)
     - 100.0% (47 of 47)
   * - ``cmb_ddrc``
     - 100.0% (6 of 6)
     - 100.0% (2 of 2)
   * - ``cmb_ecc_dec``
     - 100.0% (20 of 20)
     - 100.0% (2 of 2)
   * - ``cmb_ecc_enc``
     - 100.0% (6 of 6)
     - 100.0% (0 of 0)
   * - ``cmb_ecc_line_dec``
     - 100.0% (21 of 21)
     - 100.0% (10 of 10)
   * - ``cmb_ecc_line_enc``
     - 100.0% (0 of 0)
     - 100.0% (2 of 2)
   * - ``cmb_init_power``
     - 100.0% (56 of 56)
     - 97.4% (37 of 38)
   * - ``cmb_line_fifo``
     - 100.0% (4 of 4)
     - 100.0% (14 of 14)
   * - ``cmb_port_arb``
     - 100.0% (25 of 25)
     - 100.0% (10 of 10)
   * - ``cmb_ram_sp``
     - 100.0% (2 of 2)
     - 100.0% (4 of 4)
   * - ``cmb_refresh_rh``
     - 100.0% (21 of 21)
     - 83.3% (15 of 18)
   * - ``cmb_regs``
     - 100.0% (129 of 129)
     - 97.6% (40 of 41)
   * - ``cmb_reset_sync``
     - 100.0% (1 of 1)
     - 100.0% (2 of 2)
   * - ``cmb_sched``
     - 99.0% (202 of 204)
     - 95.6% (109 of 114)
   * - ``cmb_slot_packer``
     - 80.0% (48 of 60)
     - 47.6% (10 of 21)
   * - ``cmb_txn_queue``
     - 100.0% (43 of 43)
     - 100.0% (26 of 26)
   * - **total**
     - 97.2% (947 of 974)
     - 95.0% (509 of 536)

Cover points
------------

The test plan's cover points are cover properties in ``dv/tb/cmb_cover.sv``,
bound to ``cmb_ddrc`` and looking at its ports only. Each one counts the cycles
in which its event was seen on any port or subchannel.

.. list-table::
   :header-rows: 1
   :widths: 28 52 12

   * - cover property
     - event
     - cycles
   * - ``cov_aw_fixed``
     - AW handshake of a FIXED burst
     - 700
   * - ``cov_aw_incr``
     - AW handshake of an INCR burst
     - 21,733
   * - ``cov_aw_wrap``
     - AW handshake of a WRAP burst
     - 652
   * - ``cov_ar_fixed``
     - AR handshake of a FIXED burst
     - 640
   * - ``cov_ar_incr``
     - AR handshake of an INCR burst
     - 38,500
   * - ``cov_ar_wrap``
     - AR handshake of a WRAP burst
     - 683
   * - ``cov_aw_size_1``
     - AW handshake with beats of 1 bytes
     - 325
   * - ``cov_aw_size_2``
     - AW handshake with beats of 2 bytes
     - 342
   * - ``cov_aw_size_4``
     - AW handshake with beats of 4 bytes
     - 341
   * - ``cov_aw_size_8``
     - AW handshake with beats of 8 bytes
     - 356
   * - ``cov_aw_size_16``
     - AW handshake with beats of 16 bytes
     - 331
   * - ``cov_aw_size_32``
     - AW handshake with beats of 32 bytes
     - 21,484
   * - ``cov_ar_size_1``
     - AR handshake with beats of 1 bytes
     - 355
   * - ``cov_ar_size_2``
     - AR handshake with beats of 2 bytes
     - 366
   * - ``cov_ar_size_4``
     - AR handshake with beats of 4 bytes
     - 364
   * - ``cov_ar_size_8``
     - AR handshake with beats of 8 bytes
     - 335
   * - ``cov_ar_size_16``
     - AR handshake with beats of 16 bytes
     - 312
   * - ``cov_ar_size_32``
     - AR handshake with beats of 32 bytes
     - 38,198
   * - ``cov_wrap_len_2``
     - WRAP burst of 2 beats on AW or AR
     - 336
   * - ``cov_wrap_len_4``
     - WRAP burst of 4 beats on AW or AR
     - 333
   * - ``cov_wrap_len_8``
     - WRAP burst of 8 beats on AW or AR
     - 330
   * - ``cov_wrap_len_16``
     - WRAP burst of 16 beats on AW or AR
     - 336
   * - ``cov_narrow_write``
     - AW handshake with AWSIZE below 32 bytes
     - 1,680
   * - ``cov_partial_strobe``
     - W beat accepted with WSTRB not all ones
     - 29,440
   * - ``cov_b_decerr``
     - B handshake with DECERR
     - 125
   * - ``cov_r_decerr``
     - R beat accepted with DECERR
     - 2,533
   * - ``cov_r_slverr``
     - R beat accepted with SLVERR
     - 72
   * - ``cov_both_sc_one_port``
     - read words from both subchannels in one cycle, for one port
     - 47
   * - ``cov_r_backpressure``
     - RVALID held with RREADY low
     - 62,586
   * - ``cov_b_backpressure``
     - BVALID held with BREADY low
     - 7,180
   * - ``cov_refab_slot``
     - REFab in a command slot
     - 722
   * - ``cov_wr_ap_slot``
     - WR with auto-precharge in a command slot
     - 12,573

The port side cannot tell a patrol scrub read from a port read, so
``cov_both_sc_one_port`` asks for read words on both subchannels in a cycle in
which exactly one port has reads open and no port waits for a B response.

Exclusions
----------

Exclusions are kept in ``dv/coverage_exclusions.txt`` as ``file:first-last``
followed by the reason. Only code that no input can reach is excluded.

.. list-table::
   :header-rows: 1
   :widths: 26 66

   * - lines
     - reason
   * - ``cmb_regs.sv`` 80 to 179
     - Constant functions that build the register address, mask and reset
       tables. They are evaluated at elaboration only (localparams and
       unrolled address compares), so no simulation executes them.
   * - ``cmb_init_power.sv`` 171
     - Default arm of the sequencer state case. The 3-bit state only holds
       its six legal encodings, so the arm is reached only from an illegal
       state.

Known gaps
----------

The following code was not reached. None of it is excluded, because each
part can be reached through the ports or the registers.

.. list-table::
   :header-rows: 1
   :widths: 20 70

   * - unit
     - not reached
   * - ``cmb_bank_timing``
     - Same-bank commands (PRESB, REFsb and RFMsb earliest-slot masks and the
       PRESB bank close), the power-down entry mask, and the guard for a
       programmed slot occupancy of 0 or above 8. The top-level tests run
       all-bank refresh and never enter power-down.
   * - ``cmb_sched``
     - Bank close on PRESB and REFsb, the dropped write of a clean patrol
       scrub, the scrub destination of a merge read, saturation of the page
       idle counter, and the row-hit cap branch taken after a CAS to the bank
       of the oldest miss. No test runs the patrol scrubber.
   * - ``cmb_refresh_rh``
     - The interval counter held while its enable is low, refresh debt
       saturating at its maximum, and debt reaching the pull-in floor.
   * - ``cmb_datapath``
     - The write-delay clamps (programmed write delay of 3 or less, or at the
       maximum) and the PHY protocol error for a read word that arrives with
       no RD outstanding, which needs a faulty PHY model.
   * - ``cmb_slot_packer``
     - The overlap rule for two commands of one bank index (same-bank
       commands again), and every arm of the two command decode functions.
   * - ``cmb_init_power``
     - One arm of the fetch condition of the command-list sequencer.
   * - ``cmb_regs``
     - Saturation of an error counter at its maximum.

The decode functions of the slot packer (``kind_of`` and ``cover_of``) read
zero on every arm in every bench, although every command kind passes through
the packer. Verilator 5.052 does not count a ``case`` item that ends in
``return`` inside a function, which a four-line function shows as well. These
arms therefore count as uncovered (11 branch arms and 11 lines), and they are
not excluded, because the code does run.
