Coverage
========

We measure coverage with Verilator's own instrumentation (``--coverage-line``
for statement blocks and branch arms, ``--coverage-user`` for cover
properties). The top-level testbench of ``make test`` is built with both, and
with the test plan's cover properties (``dv/tb/cmb_cover.sv``) bound into
``cmb_ddrc``, so every passing run of ``make test-top`` leaves a data file
beside its log (``build/tb/run/server.random_mix.dat``, for example).
``make coverage`` builds coverage variants of the ECC, scheduler and register
unit benches and runs them with the seeds and plusargs of ``make test``. It
then merges the data of every passing run per build with
``verilator_coverage --write``, annotates the sources with
``verilator_coverage --annotate`` and checks the result with
``scripts/coverage_report.py``. The build folder is ``build/cov``, where
``annotate/`` holds the annotated sources and ``uncovered.txt`` lists every
line and branch arm that was never reached.

``make test coverage`` is the usual order, and CI runs it so. ``make
coverage`` alone also works: a top-level run counts as done when its data file
or its finished log is newer than its testbench, and the runs that are not
done are run first.

A run that fails stops without writing its data file, or its data file is
removed, so it adds nothing to the figures. It is listed, and the target fails
unless the top-level list of known failures names it.

The instrumentation costs about 12% more processor time per simulated cycle
(``random_mix`` and ``perf_stream`` on the server build, each run once with and
once without it) and adds 11% to the testbench's C++ (157 MB instead of 141 MB
for the server build). Note that the random tests see other traffic on the
instrumented testbench: ``random_mix`` on the server build ran 32,286 cycles
with the instrumentation and 39,235 without it on the same seed, and passed
both times. The coverage build changes the random values that the testbench
draws, as any change to the compiled design can.

What is counted
---------------

Only the design files ``rtl/*.sv`` are counted. The bound checkers in
``rtl/chk`` and the testbench are not. Each build is measured on its own. The
server figures merge the server runs of the top-level testbench and of the
scheduler and register benches with the ECC bench, and the edge figures do the
same with the edge runs. The two-channel build has no scheduler or register
bench runs of its own, so its figures merge its top-level runs with the ECC
bench. Within one build, points of one source location are merged over
instances and benches. Every build must reach the thresholds, so a line that
only one build can reach counts as uncovered in the others.

Verilator 5.052 writes the following points with ``--coverage-line``. Its own
split between line and branch points does not follow the code's structure: an
``if`` with an ``else`` gets line points for both arms, while an ``if``
without one gets branch points, so we classify the points ourselves.

.. list-table::
   :header-rows: 1
   :widths: 18 16 50

   * - point
     - Verilator type
     - code
   * - ``block``
     - line
     - straight-line statements of a process, task or function
   * - ``case``
     - line
     - one ``case`` item, ``default`` included
   * - ``if``, ``else``
     - line
     - the two arms of an ``if`` that has an ``else``
   * - ``elsif``
     - line
     - the first arm of an ``if`` whose ``else`` is another ``if``
   * - ``if``, ``else``
     - branch
     - the two arms of an ``if`` without an ``else``, where the ``else`` point
       is the implicit empty arm and has no lines
   * - ``cond_then``, ``cond_else``
     - branch
     - the two arms of a ``?:``, in a process or a continuous assignment

A line is a source line of a statement block, that is a line listed by a
``block``, ``case``, ``if``, ``else`` or ``elsif`` point. It is covered when
every such block that contains it has run. Continuous assignments are not
statement blocks, so they are not counted as lines. A branch is an arm: every
``case``, ``if``, ``else``, ``elsif``, ``cond_then`` and ``cond_else`` point,
covered when it was taken at least once. An ``if``/``else if``/``else`` chain
of three conditions therefore counts four arms, and a ``case`` counts its
items. A point of any other kind on a design file is reported as an error, so
the classification cannot silently drop code.

The report prints line and branch figures per unit and in total for each
build, the branch arms split into ``if`` arms, ``case`` items and ``?:`` arms,
then the count of each cover point per build (``-`` where the build has no
such point), and ends with two checks per build and three more, then
``coverage: N passed, N failed``. With the server, edge and two-channel builds
that makes nine checks:

.. list-table::
   :header-rows: 1
   :widths: 20 60

   * - check
     - passes when
   * - lines server, lines edge, lines dual
     - at least 90% of the build's counted lines are covered
   * - branches server, branches edge, branches dual
     - at least 90% of the build's counted branch arms are covered
   * - data
     - the merged data file of each build exists, every line of it parses,
       every point on a design file is of a known kind, every unit that one
       build measures has points in the others, and each build's data holds
       exactly the cover properties of that build
   * - cover points
     - every common cover property of ``dv/tb/cmb_cover.sv`` was hit at least
       once on some build, and every ``cov_dual_`` property was hit on the
       two-channel build
   * - exclusions
     - every exclusion has a reason and still excludes at least one point

The threshold can be changed with ``COV_MIN``.

Results
-------

The figures below come from the ``.ci/run`` of release 1.0: the 54 top-level
tests of each build, all passing, merged with the ECC bench, the register
bench and, for the server build, the scheduler bench runs, and checked by
``make coverage`` with ``scripts/coverage_report.py`` and the exclusions below.

.. list-table::
   :header-rows: 1
   :widths: 16 30 22 22

   * - build
     - data
     - lines
     - branch arms
   * - edge
     - 54 top-level runs, ECC and register benches
     - 97.6% (2,113 of 2,164)
     - 93.4% (940 of 1,006)
   * - server
     - 54 top-level runs, ECC, register and scheduler bench runs
     - 97.6% (2,113 of 2,164)
     - 93.4% (940 of 1,006)

On each build the branch arms split into 652 of 684 ``if`` arms, 72 of 90
``case`` items and 216 of 232 ``?:`` arms. Every one of the 35 cover points
was hit.

The two-channel build was measured on its own, with its five points in the
testbench, by ``make test-top TB_BUILDS=dual`` and then ``make coverage
TB_BUILDS=dual``. Of its 66 top-level tests 65 passed, and
``sched_watermark_share``, a known failure, added no data. Its figures merge
the 65 passing runs with the ECC bench run.

.. list-table::
   :header-rows: 1
   :widths: 16 30 22 22

   * - build
     - data
     - lines
     - branch arms
   * - dual
     - 65 top-level runs, ECC bench
     - 97.3% (2,163 of 2,224)
     - 92.5% (950 of 1,027)

Its branch arms split into 666 of 705 ``if`` arms, 71 of 90 ``case`` items and
213 of 232 ``?:`` arms. All 40 of its cover points were hit, the 35 common ones
and its own five.

Cover points
------------

The test plan's cover points are cover properties in ``dv/tb/cmb_cover.sv``,
bound to ``cmb_ddrc``. Each one counts the cycles in which its event was seen
on any port or subchannel. The 35 points below are common to every build and
look at the ports of ``cmb_ddrc`` only.

.. list-table::
   :header-rows: 1
   :widths: 28 60

   * - cover property
     - event
   * - ``cov_aw_fixed``, ``cov_aw_incr``, ``cov_aw_wrap``
     - AW handshake of a FIXED, INCR or WRAP burst
   * - ``cov_ar_fixed``, ``cov_ar_incr``, ``cov_ar_wrap``
     - AR handshake of a FIXED, INCR or WRAP burst
   * - ``cov_aw_size_1`` to ``cov_aw_size_32``
     - AW handshake with beats of 1, 2, 4, 8, 16 or 32 bytes
   * - ``cov_ar_size_1`` to ``cov_ar_size_32``
     - AR handshake with beats of 1, 2, 4, 8, 16 or 32 bytes
   * - ``cov_wrap_len_2`` to ``cov_wrap_len_16``
     - WRAP burst of 2, 4, 8 or 16 beats on AW or AR
   * - ``cov_narrow_write``
     - AW handshake with AWSIZE below 32 bytes
   * - ``cov_partial_strobe``
     - W beat accepted with WSTRB not all ones
   * - ``cov_b_decerr``
     - B handshake with DECERR
   * - ``cov_r_decerr``, ``cov_r_slverr``
     - R beat accepted with DECERR or SLVERR
   * - ``cov_both_sc_one_port``
     - read words from both subchannels in one cycle, for one port
   * - ``cov_r_backpressure``, ``cov_b_backpressure``
     - RVALID or BVALID held with its READY low
   * - ``cov_refab_slot``
     - REFab in a command slot
   * - ``cov_wr_ap_slot``
     - WR with auto-precharge in a command slot
   * - ``cov_rfm_kept_lower``
     - RFMSB l placed after an RFMSB to a higher index h passed bank index l,
       which reached ``RFM_THRESH`` after h did, with no REF or RFM covering l
       between them
   * - ``cov_rfm_kept_refsb``, ``cov_rfm_kept_pd``
     - the same, with a REFsb of another index or a PDE placed after h reached
       ``RFM_THRESH`` and before RFMSB h

The port side cannot tell a patrol scrub read from a port read, so
``cov_both_sc_one_port`` asks for read words on both subchannels in a cycle in
which exactly one port has reads open and no port waits for a B response.

The row-hammer points keep their own activation counts from the command slots
and the ``ROW_HAMMER0`` and ``ROW_HAMMER1`` writes on the APB port. They show a
kept RFMSB name passing a lower index. When l was instead held back by an
urgent refresh, that refresh covers l before any RFMSB l, so the point is not
hit. A controller reset restarts these counts at 0, below the controller's own
counts (see Counts across a controller reset in the specification), which can
hide the case but never fakes it.

Two-channel points
~~~~~~~~~~~~~~~~~~

Five more points cover the new cases of the two-channel build. They sit in a
generate block on ``Channels``, so only that build has them, and the server
and edge builds keep their 35. The report requires them on the build named
``dual`` and reports an error if another build's data holds them.

.. list-table::
   :header-rows: 1
   :widths: 28 44 20

   * - cover property
     - event
     - hit by
   * - ``cov_dual_return_four``
     - all four subchannels write a read line into one port's return banks in
       one cycle
     - ``dual_return_four``
   * - ``cov_dual_outstanding_32``
     - all 32 return slots of one port are busy, every one with a line of the
       same subchannel
     - ``dual_outstanding_32``
   * - ``cov_dual_cap_rotate``
     - a capped port has 1 to 3 lines left in its window and lines waiting for
       more subchannels than that, so the rotation decides which arbiters may
       grant it
     - ``dual_cap_rotate``
   * - ``cov_dual_reset_pins_apart``
     - the two ``dram_reset_n`` pins at different levels
     - ``dual_list_power``
   * - ``cov_dual_self_refresh_both``
     - every subchannel of both channels has had an SRE in the command slots
       and no SRX since
     - ``dual_list_power``, ``dual_reset_midburst_sr``

The last two are seen at the ports. The first three cannot be, so they read
signals inside ``cmb_ddrc`` through hierarchical references from the bound
module:

.. list-table::
   :header-rows: 1
   :widths: 28 60

   * - cover property
     - signals read
   * - ``cov_dual_return_four``
     - ``bank_wr_en`` of each port's ``u_rd``, one bit per subchannel
   * - ``cov_dual_outstanding_32``
     - ``slot_busy_q``, ``alloc_fire``, ``alloc_idx``, ``run_sc`` and
       ``run_out_of_range`` of each port's ``u_rd``
   * - ``cov_dual_cap_rotate``
     - ``window_on`` and ``used_q`` of ``u_bw_cap``, the ``cap_lines`` field of
       ``regs_cfg``, and ``port_arb_rd_valid`` and ``port_arb_wr_valid``

The port keeps a slot's subchannel only in its slot register file, which is
read when the line goes to R. The cover module therefore keeps its own copy,
noting ``run_sc`` each time a slot is taken, or that the line is out of range
and goes to no subchannel. The lines left are ``cap_lines`` less ``used_q``,
the lines granted in the earlier cycles of the window, as the specification
defines them under Bandwidth caps. A renamed signal breaks the testbench build
of the two-channel build, so these references cannot go stale silently.

Exclusions
----------

Exclusions are kept in ``dv/coverage_exclusions.txt`` as ``file:first-last``
followed by the reason. Only code that no input can reach is excluded.

.. list-table::
   :header-rows: 1
   :widths: 26 66

   * - lines
     - reason
   * - ``cmb_regs.sv`` 155 to 268
     - The functions that build the register write masks and the reset table
       (``cap_lines_mask``, ``rw_mask``, ``map_row_reset``, ``map_row_word``, ``rw_reset``). They
       are called only for localparams, so they are evaluated at elaboration
       and no simulation executes them.
   * - ``cmb_init_power.sv`` 303
     - Default arm of the power state case. The 4-bit state is reset to
       ``PwrActive`` and loaded only with its nine legal encodings.
   * - ``cmb_init_power.sv`` 440
     - Default arm of the command-list sequencer state case. The 3-bit state
       is reset to ``SeqIdle`` and loaded only with its seven legal encodings.

Known gaps
----------

On the edge build the code below was not reached. None of it is excluded.

.. list-table::
   :header-rows: 1
   :widths: 20 70

   * - unit
     - not reached
   * - ``cmb_regs``
     - Every arm of the register address function ``rw_addr`` (see below),
       reads of the scrub address and pass registers, and saturation of an
       error counter.
   * - ``cmb_slot_packer``
     - Every arm of the two command decode functions (see below), and the
       PREA and PRESB occupancy arms.
   * - ``cmb_timing_query``
     - Maintenance picks of RD, WR, PRE and PRESB, and the own-command arms of
       the maintenance legality.
   * - ``cmb_datapath``
     - The write-delay clamps (a programmed write delay of 3 or less, or at
       the maximum) and the short write fetch.
   * - ``cmb_scrub``, ``cmb_bw_cap``, ``cmb_bank_timing``
     - The scrub pass wrap and restart, the cap window reload, and the PRESB
       arm of the precharge cover.

Verilator 5.052 does not count an arm whose statement is a ``return``: the
arms of ``rw_addr`` in ``cmb_regs`` and of ``kind_of`` and ``cover_of`` in
``cmb_slot_packer`` read zero in every run, although every register access and
every command passes through them. They are left in the figures as uncovered,
because the code does run.
