Design review findings
======================

The plan was reviewed twice before and during design work by reviewers who
worked concrete cases through it. Each row gives the failing case as found, its
severity, what was done about it, and the test or run that covers it now. Tests
named ``top:<name>`` are top-level tests of ``make test-top`` and run on the
server and edge builds, except the ``top:dual_*`` tests of the two-channel
build. ``sched:<name>`` are cases of the scheduler testbench
(``make test-sched``), ``ecc:`` the ECC testbench (``make test-ecc``) and
``regs:`` the register test (``make test-regs``).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - One port polls a row of a bank while another waits on a different row
       of it. PRE goes only to a bank with no queued hits, so the miss waits
       forever and an urgent refresh passes its limit.
     - high
     - Row-hit cap once an older miss or a refresh waits, none when urgent.
       The in-order scheduler of this release serves the oldest entry first,
       so younger hits never pass an older miss.
     - ``sched:refresh`` (page-hit stream with refresh at its limit)
   * - 2
     - An urgent same-bank refresh and a stale ACT pick meet in one cycle, and
       the packer places REF behind an ACT to a bank it covers.
     - high
     - Picks in one cycle are bank-disjoint, and the packer checks every
       command against the placed ones and withholds what breaks a rule.
     - ``sched:withhold``, ``sched:refresh``, slot packer checker
       assertions, ``top:ref_act_same_cycle``
   * - 3
     - Select, pack and timing update in one cycle need about 3.45 ns.
     - high
     - Three scheduler stages with masks over the two previous cycles.
     - Not yet run. ``make synth`` timing has not been closed (see README).
   * - 4
     - Single-port return banks cap four-port streaming near 87%.
     - high
     - Two-line output buffer per port.
     - ``top:perf_stream``
   * - 5
     - Same-bank refresh owed at a quarter of the DDR5 rate.
     - high
     - In same-bank mode each interval owes one REFsb to each bank index,
       counted in whole rounds (see the second review, case 4).
     - ``top:ref_same_bank``, and the DIMM model's round and debt checks
       in every top-level test
   * - 6
     - A line links behind a slot that sends its last beat in the same cycle,
       the slot is reused and two slots of one ID wait on each other.
     - high
     - The leaving slot is left out of the youngest match, and the head flag
       is stored.
     - ``make model`` (port model), ``top:same_id_reverse``, port checker
       slot conservation and same-ID order assertions
   * - 7
     - A partial write whose merge read was poisoned is written back with
       fresh check symbols.
     - high
     - Uncorrectable or poisoned merge reads both make the write poisoned.
     - ``top:poison``
   * - 8
     - PREADY low until traffic is enabled, so firmware can never start.
     - high
     - APB works from the first cycle after reset.
     - ``make test-regs`` (PREADY on the first transfer after reset),
       ``top:regs``
   * - 9
     - The fetch parity rule halved each subchannel's write rate.
     - medium
     - Subchannel s fetches port p when cycle + p + s is even.
     - ``sched:random`` (parity checked on every WR), ``top:perf_mix``
   * - 10
     - With auto-precharge on the last hit, an idle read can never be a page
       hit.
     - medium
     - Open-page policy with a page timeout, close-page by register.
     - ``top:perf_latency``
   * - 11
     - Self-refresh cleared refresh debt it had not repaid.
     - medium
     - Debt and counter are frozen through self-refresh.
     - ``top:power_sr_debt``, ``top:power_sr_command``, the refresh debt
       proof of ``make formal``
   * - 12
     - The edge build cannot reach 65% of the channel peak.
     - medium
     - None needed. The targets are the server build's, and the edge build
       reports against its two-port ceiling.
     - ``top:perf_*`` on the edge build
   * - 13
     - Out-of-range writes landed on an in-range line with OKAY.
     - medium
     - Out-of-range write lines are dropped and the burst gets DECERR.
     - ``top:out_of_range``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Younger partial writes to the open row take both merge buffers, an
       older partial write to another row of the bank reopens its row and
       waits for a buffer, and the younger writes can never finish.
     - high
     - Entries waiting for a merge buffer, merge data or a dependency are not
       what ACT, hit-keeps-open and PRE decisions are based on.
     - ``sched:merge2``, ``make model`` (starvation run)
   * - 2
     - A steady write stream turns the scheduler back to writes every time
       tWTR keeps reads from being eligible, so reads starve.
     - high
     - Turns ignore DRAM timing and count only requests free of dependency
       and buffer waits. After a turn the direction holds until one of its
       CAS commands issues.
     - ``sched:random`` (no-progress watchdog), ``top:watermark_qos``,
       ``top:sched_watermark_share`` (see the third review, case 18)
   * - 3
     - The scoreboard's read rule accepted any earlier write to a byte, so a
       lost write passed.
     - high
     - The per-byte rule now excludes writes superseded by a completed
       later write before the read's AR.
     - The reference model of ``make test-top`` implements the rule, and
       ``top:sb_selfcheck`` plants a stale value and checks that the
       scoreboard reports it.
   * - 4
     - Per-index same-bank refresh debt sends one index several REFsb before
       another gets one, and rows miss refreshes.
     - high
     - Same-bank debt is kept in whole rounds of four REFsb with four done
       flags, and no index gets a second REFsb before all four have had one.
     - ``top:ref_same_bank``, the DIMM model's round-order check, and the
       refresh checker's round assertion
   * - 5
     - The controller is reset while the DIMM is in self-refresh, and the
       recovery list sends commands to a sleeping device.
     - high
     - The recovery list begins with SRX and PDX, which an awake device
       ignores, then waits tXS.
     - ``top:reset_in_self_refresh``, ``top:reset_in_power_down``,
       ``top:reset_sr_exit``
   * - 6
     - With a failed check-symbol device, a poisoned all-zero line reads as a
       correctable error and returns OKAY.
     - high
     - A poisoned line is written as eight different fixed words chosen by an
       exhaustive search, so no single stuck device makes the line correct.
     - ``make test-ecc`` (poison with x4 and x8 device faults) and the
       generator's exhaustive check (``make ecc-vectors-check``)

Third review
------------

This review looked at the rework of the scheduler, refresh, row hammer and
the cell budgets before the second release was designed. Its figures were the
reviewer's estimates from reading.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 14
     - A data path budget of 12,000 cells cannot hold eight decoders and
       encoders, the 640- and 512-bit registers and the merge buffers.
     - high
     - Budget raised to 14,000 (server) and 13,000 (edge). Decode and route
       share a cycle, and the read tag FIFO sits in a register file.
     - ``make synth-unit UNIT=cmb_datapath`` and ``make synth`` (figures in
       the README)
   * - 15
     - Refresh and row hammer need 32 rolling counters of 9 bits, and with
       the server scheduler at 38,000 the edge build came to about 131,000
       cells.
     - high
     - Rebudgeted, with one address mapper per subchannel behind the
       arbiter, the command list and queue payload in small macros.
     - ``make synth`` (figures in the README)
   * - 16
     - An RFM waits behind a refresh of the same bank index that is not
       urgent, and the refresh waits for the bank's queued requests, which
       can no longer leave.
     - high
     - A refresh that an RFM waits behind is made urgent at once.
     - ``top:ref_rh_corner`` (with the read queue filling with requests to
       the hammered bank), ``top:rh_rfm_block``, refresh checker
   * - 17
     - Self-refresh entered with the debt at its limit and a same-bank round
       half done, and the resumed interval pushes the debt past its limit
       during tXS.
     - medium
     - Entry waits until the debt is below its limit and no round is partly
       done, and the interval restarts only after tXS.
     - ``top:power_sr_debt``, the refresh debt proof of ``make formal``
   * - 18
     - Under a steady write stream the write batch ends at its cap with the
       queue above the high watermark, which ends the next read batch after
       one CAS.
     - medium
     - After a write batch ends at its cap, the read batch runs to its own
       cap or until no read is ready.
     - ``top:sched_watermark_share``, scheduler checker

Review of this round's changes
------------------------------

One reviewer who had no part in this round read the requirements and the
changed design documents and worked cases through them. Nothing was run.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A controller reset drives ``dram_reset_n`` low, which resets a real DRAM and loses its mode registers and refresh state, so the recovery list cannot keep contents.
     - high
     - A separate power-on reset input, ``por_n``, alone resets the ``dram_reset_n`` flop, so a controller reset leaves the pin high and runs the recovery list.
     - Sequencer checker assertion (``dram_reset_n`` moves only on a list entry while ``por_n`` is high), and ``top:reset_ctrl_alone``, which watches the pin through a controller reset in mid-traffic with the DIMM model wired to ``dram_reset_n`` alone.
   * - 2
     - Clearing ``TRAFFIC_EN`` with bursts in flight held their read lines and W beats, so ``STATUS.IDLE`` never came and the timing-change procedure hung.
     - high
     - Clearing traffic closes only new AR and AW handshakes, and the subchannel mask is rebuilt only while the port is idle.
     - Port checker assertion on AR and AW ready. No top-level test clears traffic in mid-burst yet.
   * - 3
     - The scheduler as described was in order and could not reach the random-read target.
     - high
     - First-ready oldest-first selection with bank-group preference, batches and the bounds of the Scheduling section.
     - ``sched:*``, ``top:sched_reorder``, ``top:perf_random``
   * - 4
     - A pulled-in REFsb placed just before the PREA of a self-refresh entry leaves a round half done.
     - medium
     - The check after PREA repeats the whole entry condition, round flags included. The RTL already did, and the specification now says so.
     - ``top:power_sr_debt`` (see the known issues), ``make test-regs``
   * - 5
     - The self-refresh timer fires in the cycle a list start is accepted, and SRE goes out while the list runs.
     - medium
     - None needed in the RTL, which drops the timer request on an accepted start.
     - ``make test-regs`` (a sweep of SR_IDLE across the start)
   * - 6
     - Patrol scrub restarted the idle count and woke the DRAM, so the timer never entered self-refresh.
     - medium
     - Scrub counts as subchannel work, and the scrub walk stops in the power states.
     - ``make test-regs`` (the pause output)
   * - 7
     - Map registers changed with traffic enabled leave the ports on the old subchannel mask, so two lines meet on one DRAM location.
     - medium
     - Map and ``CAPACITY`` writes are refused with PSLVERR unless traffic is disabled and the block is idle.
     - ``make test-regs``, ``make test-regs-top``
   * - 8
     - Two lines leaving their return slots in one cycle would read the one-port beat-field register file twice.
     - medium
     - None needed. One departure per cycle was already the rule, now asserted.
     - Port checker and the port proof
   * - 9
     - The chipkill line check makes two independent correctable errors in different codewords an uncorrectable line.
     - medium
     - No change. The rule is the specification's, and the trade is listed in the README.
     - ``make test-ecc``
   * - 10
     - An SRX placed just before a controller reset is followed by the recovery list's SRX within tXS.
     - medium
     - The recovery list starts with a wait of 103 cycles.
     - Specification only. The testbench's recovery list has not been updated.
   * - 11
     - The batching rule of the third review, case 18, was missing from the documents.
     - medium
     - Restored in the Scheduling section with a stated bound, and asserted.
     - ``sched:batch``, ``top:sched_watermark_share``
   * - 12
     - B could leave before the last W beat of a burst whose lines had all left the FIFOs.
     - low
     - None needed. A burst is done only when its last line is emitted.
     - Port checker assertion (no B before its WLAST)
   * - 13
     - The register reference contradicted the specification on aging, the scrubber, counter widths and a field name.
     - low
     - The register reference and architecture follow the specification.
     - Document review
   * - 14
     - Findings 14 to 18 were missing from this table.
     - low
     - Added above.
     - This document

Review of the stage-three rework
--------------------------------

The timing engine and packer were reworked late in this round to shorten the
longest path (see the architecture's "Stage three in one cycle"). A reviewer
who had no part in it read the requirements and the changed design, worked the
cases of the reference timing set through it and ran two small harnesses of
the engine and packer outside the project's flow.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A timing write that changes the effective tRAS while a bank is open and has had no CAS lets a RD out before tRCD (tRP 43 written to 30 gave a RD 32 tCK after its ACT). The fault predates the rework.
     - medium
     - Writes to the timing, occupancy and power timing registers are refused with PSLVERR unless traffic is off, the block is idle, no command list runs and both subchannels report every bank closed and no tRFC, tXS or tXP running.
     - ``regs:check_timing_lock`` in ``make test-regs``. No top-level test opens a bank and then writes a timing.
   * - 2
     - The rule for when a new timing value applies could not be checked at the ports.
     - medium
     - The specification states it in ``phy_slot`` cycles from the APB access cycle, with an example.
     - Specification only.
   * - 3
     - The per-bank and group timing proofs leave out the maintenance pick, refresh, RFM, PREA, PRESB, power commands and register changes.
     - medium
     - Not changed. The limits are stated in the formal document and the README.
     - None beyond ``make test-sched`` and the DIMM model.
   * - 4
     - The new rule that no ACT, RD, WR or PRE goes to a bank covered by a command of the previous cycle is checked by nothing, and traffic cannot reach it.
     - low
     - Not changed. Listed in the README.
     - None.
   * - 5
     - The rule that a bank command on the maintenance pick waits while the pick of its kind holds one rests on an invariant that no assertion checks.
     - low
     - Not changed. Listed in the README.
     - None.
   * - 6
     - The rework leaves -252.5 ps (server) and -346.2 ps (edge) on one subchannel and grows the engine from about 10,700 to about 14,000 cells.
     - high
     - Not changed in this release. The remaining path ends in the scheduler (``sched_init_cmd_done`` and the queue release), which needs registering there. Listed in the README.
     - ``make sta-unit UNIT=cmb_subchannel``, ``make synth-unit``

Review of the port rework
-------------------------

The AXI port was reworked late in this round to meet its cell budget. A
reviewer who had no part in it read the requirements and the changed design,
worked cases through it and ran each side of the port alone in two small
benches outside the project's flow.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A 64-byte WRAP write that starts inside a line becomes two partial writes. On a poisoned line both merge with a bad read, the data is dropped and the line stays poisoned while B is OKAY, where the specification called the burst a full write that clears the poison.
     - high
     - The specification now says that each run is its own line request and a full write is one request covering the line, and the reference model follows it. Keeping such a write as one request needs a whole-line assembly register (about 1,500 cells) and is listed in the README.
     - ``top:wrap_poison``
   * - 2
     - A port takes W at about two thirds of a beat per cycle, because each 32-byte beat needs a half-line RAM in its own cycle and every fetch takes both.
     - medium
     - Not changed. Listed in the README.
     - None.
   * - 3
     - Chaining read slots by a 4-bit key of the ID makes reads of different IDs with one key wait for each other.
     - medium
     - The specification states the key and the order it gives, which AXI allows. Listed in the README.
     - None. Neither the Murphi model nor the proof uses two IDs with one key.
   * - 4
     - R runs at half rate for one-beat lines of one key, because the successor becomes head a cycle after the pick.
     - low
     - Not changed. Listed in the README.
     - None.
   * - 5
     - The idle page-hit latency is now 10 cycles, exactly the requirement's limit.
     - low
     - Not changed. Listed in the README.
     - ``top:perf_latency``
   * - 6
     - ARREADY is no longer registered and is the port's worst path.
     - low
     - None needed for AXI (no VALID depends on a READY and no input reaches an output combinationally). The path has +436 ps alone.
     - ``make sta-unit UNIT=cmb_axi_port``
   * - 7
     - The return banks use 64 x 64 register files at half depth.
     - low
     - Not changed. Listed in the README.
     - None.

Review of the engine and scheduler restructure
----------------------------------------------

The timing engine with its packer and the scheduler's eligibility stage were
restructured to meet the cell limit and the 333 MHz clock, and the new design
was written into the specification first. A reviewer who had no part in it
read the requirements and the changed documents and worked cases through them
cycle by cycle. Estimated cell figures are the reviewer's, from the described
state, and measured ones come from the reworked RTL under the make target
named. The reviewer ran nothing.

The engine and packer rework is in this release. The scheduler rework (rows 6
to 11) is not: its top-level run showed a regression in
``top:sched_watermark_share`` (write runs of 43 and 48 CAS commands while reads
waited, against a starvation cap of 32) that was not traced in time, so the
scheduler and queues stay as they were, and rows 6 to 11 describe a design that
did not ship. Row 4 holds for the shipped scheduler, which takes the ACT row by
command over every pick.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A REFSB and an ACT to another bank index are placed in one cycle. The
       ACT can only start in slot 3 (tRRD_S after the last ACT), and the
       REFSB, placed after it, takes the free slot 0. The ACT follows the
       REFSB by 3 tCK against tREFSBRD of 80.
     - high
     - The packer keeps a REFSB or RFMSB out of every slot up to the end of
       an ACT placed in its cycle.
     - Timing engine checker and group timing proof (``a_trefsbrd``), and
       the DIMM model's tREFSBRD check in every same-bank refresh test
   * - 2
     - The text let a PREA cover its banks only once they were closed. With
       a page left open, the self-refresh entry's PREA would never be
       placed and the held scheduler could not close the bank.
     - medium
     - PREA and PRESB need the covered waits at zero, open or closed banks
       alike. Refresh, RFM and SRE also need the banks closed.
     - ``top:sr_entry_open_page`` (not yet run), which leaves pages open in
       open-page mode and enters self-refresh by command. The RTL already used the waits
       alone.
   * - 3
     - The text gave a same-bank refresh four banks per index. A REFSB to
       index 1 would then go out with bank group 5, bank 1 still open.
     - low
     - Eight banks, bank ``ba`` of every group. The RTL already used eight.
     - ``top:ref_same_bank`` and the DIMM model's open-bank refresh check
   * - 4
     - The queues were to compare entry rows with the ACT pick's row only. A
       list ACT travels on the maintenance pick with the ACT pick empty, so
       a queued entry for row 0 of that bank would get a row hit and read
       the wrong row after the list.
     - medium
     - The row is that of the pick carrying an ACT, chosen by command, as
       the queues already did.
     - ``top:list_act_queued`` (not yet run), which runs a list that opens the
       bank of queued reads on another row.
   * - 5
     - The engine as described keeps the state and logic of the engine
       measured at 14,024 cells, against a line of 9,000. The reworked
       lookups measure 13,308, and open rows in a register file should bring
       it to about 11,700 once the scheduler reads its rows from there.
     - high
     - Open rows in a register file, a one-bit CAS lookup and narrow ACT
       and PRE lookups. No further saving keeps stage-one readiness exact,
       so the rest is a listed miss unless another unit makes room.
     - ``make synth-unit UNIT=cmb_bank_timing`` on both builds
   * - 6
     - Stage one as described comes to about 7,800 cells on the edge build,
       and the scheduler measures 43,366 (server) and 23,469 (edge) against
       40,000 and 20,000. With the engine above, the edge build would still
       come to about 135,000 against its limit of 130,000. The server build
       stays under its limit.
     - high
     - One lookup per entry of a per-bank vector combined by the open bit,
       two age searches, hit counts in a register file. The remaining gap
       is open and needs savings elsewhere or a listed miss.
     - ``make synth-unit UNIT=cmb_sched`` and ``make synth-edge``
   * - 7
     - The cap was set when a late hit "brings" the count to ``HIT_CAP``.
       Lowering ``HIT_CAP`` from 200 to 4 with the count at 100 would let
       about 160 more late hits pass before the 8-bit count wraps.
     - low
     - Capped when the count after the CAS is at or above ``HIT_CAP``.
     - ``sched:hitcap`` (its last round lowers the cap from 200 to 2 under a
       stream of later hits)
   * - 8
     - The specification said a capped bank closes once the hits queued
       before the miss are done, but the rule waits only for those of the
       current direction.
     - low
     - The bound table and paragraph name the current direction.
     - Scheduler checker hit-cap assertion, ``sched:random``
   * - 9
     - A free queue slot keeps its old bank. Written by an insertion in the
       cycle of a CAS to that old bank, it registers a match and its new
       entry is recounted into the wrong bank. A phantom free hit then keeps
       a bank with a waiting miss open until an urgent refresh closes it.
     - low
     - The registered match bits are ANDed with the entry's valid bit.
     - Scheduler checker flag rebuild compare, ``sched:random``
   * - 10
     - The text did not state the rule that a merge read needs a buffer
       beyond the one a merge RD in stage three takes. With one buffer free,
       merge reads to two banks are picked in consecutive cycles, and the
       second RD finds no buffer and lands in the first one's, so a partial
       write is merged with another line.
     - medium
     - Keep the stage-two rule (free buffers must exceed the merge RDs in
       stage three) and state it. The RTL already had it.
     - Scheduler checker (``a_merge_buffer``), ``sched:merge2``,
       ``sched:random``
   * - 11
     - A merge read was counted as a miss whether a merge buffer was free or
       not. With both buffers held by partial writes waiting for a write
       batch, a buffer-less merge read in a bank that a read stream holds
       marks the stream's hits late, so every ``HIT_CAP`` reads the bank is
       closed and reopened on the same row, with one more ACT each time.
     - medium
     - Merge reads keep flags of their own, read only while a merge buffer
       is free.
     - ``sched:merge2``, ``sched:random`` and the flag rebuild assertion
       (``a_bank_flags``), and ``top:sched_merge_stream``, which counts
       the stream's ACTs.

Cases worked through and found sound:

* An insertion, a CAS and an ACT on one bank in one cycle. Stage two never
  picks both, the packer would withhold the second, and the inserted entry
  takes its row hit and open bit as of the end of the cycle.
* An urgent same-bank refresh while a page-hit stream holds the bank. Hits
  stop three cycles after the request, the PRE waits out tRTP or the write
  recovery, and the REFSB follows once the eight banks are closed.
* A write dependency that clears in the cycle its read would be picked. The
  read's eligibility is registered, so it is picked two cycles after the WR
  at the earliest, and the WR's bank recount shows it ready.
* A merge buffer that frees, or whose data arrives, while its partial write is
  the only candidate. The buffer check is applied where the flags are read,
  and the merge-data row adds the write to its bank (given the rule of
  finding 10).
* A controller reset in mid-traffic. Every entry, flag, count and span clears,
  nothing is placed before the spans are loaded, and the recovery list's SRX,
  PDX, PREA and REFAB are timed by the engine.
* A REFSB followed in a later cycle by an ACT to another bank index. The
  tREFSBRD count takes the REFSB's slot at the end of its cycle, so the ACT
  is exact to the slot.
* A PREA on the maintenance pick in a cycle whose CAS pick holds a bank. The
  power sequencer's hold keeps stage two from making traffic picks in the
  cycle its PREA is picked, and the packer would withhold the PREA anyway.
* A register change of a timing between two commands. The lock admits it only
  with every bank closed and no tRFC, tXS or tXP running, and the spans take
  the value in time for the commands on ``phy_slot`` from three cycles later.
* The command list's own commands. List ACT, RD, WR and PRE on the
  maintenance pick are looked up exactly, because the other picks are empty
  while the list holds the scheduler. List entries are at least five cycles
  apart, which the sequencer gives but the specification does not state, so
  REF and PREA never meet a bank wait that is one cycle late.
* The registered CAS flag for tRCD. Its stale value for a bank activated in
  the previous cycle is masked by the rule that no command follows one to the
  same bank in the next cycle.

Findings from top-level runs
----------------------------

Rows 1 and 2 were found by top-level tests after the reviews above, rows 3 to
11 by a review of the fix of row 1, and rows 12 to 17 by a code review of the
closure work. Each fix was worked through against the specification in the
same way before it went into the RTL. Rows 18 to 21 came from a review of the
kept RFMSB index, which worked its cases through the refresh manager and the
scheduler's first stage cycle by cycle. Rows 18 to 21 are fixed, and row 20
leaves the power-down case on the edge build and the list-run case open. Row 22
came from aligning the top-level slot monitor with the RFM bound, and row 23
from the release's CI run. Rows 24 and 25 were found at the top-level ports
and registers after the release.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Every read needs an ACT, ``PULLIN`` is 2 and the debt is at or below
       zero. A bank reaches ``RFM_THRESH``, and its RFM waits for the
       pulled-in refresh that covers the bank. That refresh waits until no
       queued request needs its banks, and the bank's queued miss waits for
       the RFM. Neither goes until the interval ends and the owed refresh
       becomes urgent, so the bank's traffic stalls for up to an interval.
       The specification said both that an RFM goes after a pending refresh
       that shares a bank and that only an owed refresh is ordered first.
     - high
     - One rule (Refresh and RFM order): an RFM waits only for an urgent
       refresh on a common bank, a refresh below its limit waits while an
       RFM is requested, and the maintenance pick takes an urgent refresh,
       then the RFM, then the rest. The PREs that maintenance waits for go
       ahead of other PREs. A service bound for the RFM is specified under
       Scheduling.
     - ``top:rh_rfm_block``, the refresh checker's ``a_rfm_wait`` and
       ``a_rfm_wait_ahead`` in every top-level run, and the ``sched_rfm``
       proof
   * - 2
     - ``top:sched_watermark_share`` on the server build counts write runs of
       36 and 51 WR with no RD between them against ``STARVE_CAP`` + 3, and
       the cap might have been cleared by a refresh, a maintenance command or
       a turn that restarts without a read batch.
     - none
     - None needed. A trace of the scheduler's read queue and starvation
       count in that run shows one turn per run, taken at the cap, and no
       maintenance command in any long run. Each long run began while the
       subchannel's read queue held no read at all (for 18 cycles in the run
       of 51), and exactly ``STARVE_CAP`` + 2 WR followed once a read was
       queued. The bound of the specification holds, and the test counts the
       WRs placed before any read was ready.
     - The scheduler checker's ``a_write_batch_cap``, which counts only while
       reads stay ready and did not fire in that run
   * - 3
     - An urgent refresh that closes all banks got the budget of an RFMSB.
       ``RFM_SAME_BANK`` set, all-bank refresh, debt 1 and all 32 banks open.
       The ACT that takes bank 31 to ``RFM_THRESH`` makes the REFAB urgent at
       once, and the REFAB closes all 32 banks before it goes out at about
       R + 41, while the bound took N = 8 and ended at R + 39.
     - medium
     - N counts the banks of the RFM and of every refresh that is urgent in
       the stretch, 32 when either is all-bank, in the specification and in
       the checker's ``a_rfm_wait``.
     - ``top:rh_rfm_order`` (an owed REFAB made urgent by the ACT that takes
       bank 31 to ``RFM_THRESH``, with all 32 banks open, served within the
       bound with N = 32), the slot monitor's RFM bound check and the refresh
       checker's ``a_rfm_wait`` in every top-level run
   * - 4
     - A lower bank index that reached ``RFM_THRESH`` later took the RFMSB
       request over from a higher index that was already being served. Its
       banks' stop was released and their RFMSB was put off past the bound,
       by up to about four times T_RFM when indices 2, 1 and 0 follow in turn.
     - medium
     - The refresh manager keeps the index named when the request rises
       until the RFMSB is placed or an urgent refresh holds that index, and
       the exception in the bound is an RFMSB to an index requested before R,
       or to a lower index whose stretch began in cycle R.
     - ``top:rh_rfm_order`` (bank 5 of index 1 reaches ``RFM_THRESH`` while
       the RFMSB of bank 31, index 3, is pending, and the two RFMSBs must go
       in that order, each within its own bound), the slot monitor's RFM
       bound check in every top-level run, the refresh checker's
       ``a_rfm_index_kept`` and ``a_rfm_wait_ahead``, ``a_rfm_index_kept`` in
       the ``refresh_rh_count`` and ``refresh_rh_reset`` proofs, and the
       ``sched_rfm`` proof with the index change on a hold in its contract
   * - 5
     - The PREs of the banks an RFM waits for competed with other closes, so
       24 PREs to other banks on a turn to reads could come first and push the
       RFMSB past the bound.
     - medium
     - The banks that a refresh or RFM waits for are closed ahead of every
       other bank. The architecture now states it.
     - The ``sched_rfm`` proof, the refresh checker's ``a_rfm_wait``
   * - 6
     - An RFMSB to a higher index, chosen in the two cycles before R and on
       the slots in R + 1 or R + 2, was not an exception of the bound, since
       only a refresh was allowed there.
     - low
     - The exception covers a REF or RFM on the slots in R + 1 or R + 2, in
       the specification, the slot monitor and the refresh checker's
       ``a_rfm_wait_ahead``.
     - ``a_rfm_wait_ahead`` and the slot monitor's RFM bound check in every
       top-level run
   * - 7
     - An RFM chosen just before a refresh turned urgent goes out ahead of that
       refresh, against the letter of the order rule. The outcome is safe.
     - low
     - The specification states that the order of such an RFM against the
       refresh is free when it is on the slots in the cycle of the urgency or
       the two after.
     - None needed, since no order is checked there
   * - 8
     - The 40 cycles allowed for the compare walk after a threshold write are
       too short while accepted traffic still drains, because the walk steps
       only in cycles without an ACT.
     - low
     - The compare walk counts as an outstanding decrement of 32 steps, one in
       each cycle with no ACT, so a stretch begins only after it. The checker
       already waited for the walk.
     - The refresh checker's ``a_rfm_wait``
   * - 9
     - A stretch that crossed a power state or a run of the command list was
       never checked after the exit.
     - low
     - A new stretch starts in the first cycle after the list run, or after
       tXP or tXS following the exit. The refresh checker starts its wait
       count again in the first cycle after a hold.
     - ``a_rfm_wait``, and the slot monitor's RFM bound check, which judges
       the stretch after a list run in ``top:rh_rfm_order``
   * - 10
     - ``RFM_DEC`` = 0 with RFM on repeats the RFM after every decrement walk,
       which stalls the traffic of its banks and the refreshes below their
       limit for up to thousands of cycles.
     - low
     - Firmware must keep ``RFM_DEC`` nonzero while ``RFM_THRESH`` is nonzero,
       as the register table and the specification now say.
     - None, a programming rule
   * - 11
     - The architecture still gave the old order (an RFM waits for any pending
       refresh on a common bank), the old meaning of ``urgent``, a maintenance
       pick with no order and no PRE priority. The specification's refresh
       paragraph left out the RFM condition, and its page timeout row said
       values below 8 act as 8 although 0 means never.
     - low
     - The architecture and the specification state the new rule throughout,
       and the page timeout row says 0 means never and 1 to 7 act as 8.
     - None, documents only
   * - 12
     - ``top:sr_entry_open_page`` never reached its case. Its pages were
       closed by the page timeout or a pulled-in refresh before the
       self-refresh command was written, so entry with an open page was not
       exercised.
     - medium
     - The test opens its pages just after a pulled-in refresh, with a
       ``PAGE_TIMEOUT`` of 8,000 cycles, and fails if no page is open when
       the command is written.
     - ``top:sr_entry_open_page`` on both builds
   * - 13
     - ``top:reset_ctrl_alone`` on the edge build reset the controller while
       the DRAM was owed -2 and 1 refreshes, so the case of a controller reset
       while a refresh is owed was not reached there.
     - medium
     - The test runs with ``PULLIN`` 0 and a read stream to every bank of
       both subchannels until the reset, so the debt is positive when it
       lands.
     - ``top:reset_ctrl_alone`` on both builds
   * - 14
     - The open-row text left out the command list's ACT. A list that leaves
       a bank open would give a stale row, a false row hit and a CAS to the
       wrong row if the file were written by the ACT pick alone.
     - low
     - The architecture says the file is written by the ACT pick or a list
       ACT on the maintenance pick, as the RTL already did. The engine's 32
       open-row flops are removed, so the file is the only copy.
     - The timing engine checker's ``a_ins_row`` in every top-level run,
       ``top:list_act_queued``
   * - 15
     - The whole-build cell count came from the hierarchical netlist
       (145,819 cells on the edge build), while the netlist a whole-block
       layout starts from is the flat one (127,385 cells). The two open-row
       register files were kept in the first and removed from the second.
     - medium
     - ``make synth-<build>`` gives the flat netlist, which cell counts,
       static timing and the gate-level checks read. The per-unit table
       comes from ``make synth-<build>-units``.
     - ``make synth-edge``, ``make synth-server``
   * - 16
     - Unit layouts stalled in global routing where the port pins of a unit
       cut out of the block crowd one die edge (about 3,300 pins for the AXI
       port, about 5,000 for the data path).
     - medium
     - The die of a unit is sized for its pins as well as its cells, pins go
       on all four sides and on two layer pairs, and macros get a wider
       halo. The data path then passed global routing. No unit has finished
       detailed routing yet.
     - ``make pnr-unit UNIT=cmb_datapath``, ``make pnr-unit UNIT=cmb_axi_port``
   * - 17
     - The register block held every configuration bit inverted because the
       platform's reset flop has only a QN output, which puts one library's
       flop polarity into the RTL.
     - low
     - Plain polarity in the RTL. The flop map of synthesis folds the
       inversion.
     - ``make test-regs`` on both builds, ``make synth-edge``
   * - 18
     - The kept index is lost whenever a REF or RFM of another index is
       placed first, because its decrement walk drops the request and the
       request that rises after the walk names the lowest index again. Take
       RFMSB mode, same-bank refresh with REFSB 0 next in the round, and
       ``POSTPONE`` = 1. Bank 3 (index 3) reaches ``RFM_THRESH`` and the
       request names index 3 from cycle R. Bank 2 (index 2) reaches it in
       R + 3. The debt reaches 1 in R + 9, so REFSB 0 is urgent and goes out
       first, say in R + 13. The request is low from R + 14, and in R + 22 it
       rises naming index 2, although RFMSB 3 was never placed and no
       refresh held index 3 back. Index 3's banks are not stopped from R + 14
       until the request names index 3 again after RFMSB 2 and its walk. A
       refresh chosen before R and placed in R + 1 or R + 2, or a REF from
       the command list, does the same.
       At the debt limit in same-bank mode each REFSB of a round can hand
       the name to a lower index again, which brings back the delay of row
       4. The bound still holds stretch by stretch, but the rule under
       Activation counters ends the name only at its RFMSB or at an urgent
       refresh that holds the index.
     - medium
     - The manager keeps ``rfm_named_q`` through the decrement walk of a REF
       or RFM that does not cover the named index. It ends the name at a
       placed REFAB, RFMAB, or REFSB or RFMSB of that index, which it takes
       from ``issue_q`` one cycle after placement while the walk keeps the
       request low, at SRE, at a threshold change, when ``RFM_SAME_BANK`` is
       cleared, and when an owed refresh holds the index. The specification
       lists these events under Activation counters, and the named index
       counts as requested from the cycle it was named until the name ends,
       so RFMSB 3 may end bank 2's next stretch.
     - The refresh checker's ``a_rfm_index_kept`` in every top-level run. It
       now carries the name across the cycles in which the request is low and
       ends it at the same events, and it fails on the manager from before
       the fix in this case. The ``refresh_rh_count`` and
       ``refresh_rh_reset`` proofs, whose harness carries the name the same
       way with the configuration held from reset. At the top level,
       ``top:rh_rfm_kept_refsb`` places an urgent REFSB 0 inside the name of
       index 3 with index 2 waiting (row 20).
   * - 19
     - The kept index outlives a power-down or a command-list run, while the
       specification starts the stretch of every waiting bank again after
       the hold, so the kept RFMSB can pass a bank that no exception lets it
       pass. Take RFMSB mode with bank 31 (index 3) named in R3 and bank 5
       (index 1) at ``RFM_THRESH`` from R3 + 2. The queues then empty and a
       short ``PD_IDLE`` sends PDE before RFMSB 3, with bank 31 still open.
       After PDX and tXP both banks start new stretches in cycle X. The
       request still names index 3, so RFMSB 3 goes out once bank 31 is
       closed, later than X + 2, and ends bank 5's stretch without covering
       it. Index 3 was not requested before X and is not lower than index 1.
       ``a_rfm_wait_ahead`` lets it pass, because ``ahead_q`` is seeded again
       in every cycle of the hold with every index then waiting.
     - medium
     - The RTL is unchanged. The specification now says, beside the
       bound's exceptions, that a power-down or a list run does not end the
       name and that the named index counts as requested from the cycle it
       was named, so RFMSB 3 may end the stretches that start after the hold.
       ``a_rfm_wait_ahead`` no longer counts every index that waited during
       the hold as requested before X, only the kept name.
     - The refresh checker's ``a_rfm_wait_ahead`` and ``a_rfm_index_kept`` in
       every top-level run, and ``top:rh_rfm_kept_pd`` on both builds,
       which puts a power-down inside the name of index 3 with index 1
       waiting. No test puts a list run there yet (row 20).
   * - 20
     - Nothing that runs places an RFMSB to a named index while a lower index
       waits, and the top-level slot monitor would fail such an RFMSB. No
       top-level test brings a lower index to ``RFM_THRESH`` while a higher
       one is named. Each RFMSB test hammers one bank, and after the
       controller reset of ``top:rh_reset`` all four indices cross together.
       The ``sched_rfm`` harness has one wanted index at a time, and the
       refresh manager proofs hold the configuration from reset and tie the
       list hold low, so ``a_rfm_index_kept`` is proven without threshold
       writes, ``RFM_SAME_BANK`` changes or list runs. Once a test places
       RFMSB 3 with bank 5 (index 1) waiting since R3 + 2, the monitor's
       ``check_rfm`` reports that the lowest index at ``RFM_THRESH`` is 1, and
       its stretch judge reports an RFMSB to a higher index ahead of bank 5.
     - low
     - ``check_rfm`` and the stretch judge let the index requested before R
       go first, and ``top:rh_rfm_order`` places RFMSB 3 with bank 5 waiting.
       The slot monitor now also follows the name. When the request rises
       with no name, it names the lowest index with a bank at ``RFM_THRESH``
       that no urgent refresh holds back, and it ends the name at the events
       listed under Activation counters, taken from the slots, the register
       writes and the DIMM model's debt. The named index counts as requested
       from its naming cycle, and an RFMSB outside a list run must go to the
       named index. The controller's debt can run a cycle or two ahead of the
       model's, so the name ends by the model's debt, the later one, and a
       name given while the two can differ is not checked against the RFMSB.
       ``top:rh_rfm_kept_refsb`` keeps the name of index 3 across an urgent
       REFSB 0 with index 2 waiting (row 18), and ``top:rh_rfm_kept_pd``
       across a power-down with index 1 waiting (row 19). In the second test
       tRCD is lowered to 16 tCK, because a hit is stopped from R + 3, and
       with the reference timing the crossing write's own WR waits for the
       RFMSB and keeps the block busy, so no power-down comes first. Even
       at 16 tCK the WR has one chance, R + 2, and a lone WR goes out only
       every other cycle, which the edge build's ACT always missed. Its
       trials now alternate their start by one cycle. Still open: no test
       keeps a name across a list run with a lower index waiting.
     - ``top:rh_rfm_order``, ``top:rh_rfm_kept_refsb`` and
       ``top:rh_rfm_kept_pd`` on both builds, the slot monitor's name
       check in every top-level run, and the cover points
       ``cov_rfm_kept_lower``, ``cov_rfm_kept_refsb`` and ``cov_rfm_kept_pd``
   * - 21
     - ``a_rfm_wait_ahead`` lets any REF or RFM pass a waiting bank once a
       refresh has been urgent for two cycles, although its comment and the
       specification let an RFMSB to another index pass only while an urgent
       refresh holds back the bank's own RFM. Take bank 1 (index 1) named
       from R1, an urgent REFSB 0 from U, which moves bank 1's request cycle
       to U + 1, and bank 3 (index 3) at ``RFM_THRESH`` from U + 2. An RFMSB
       3 placed in U + 6, ahead of bank 1, passes the check. The same
       placement with no urgent refresh fails it. The RTL does not place such
       an RFMSB, so only a fault in the scheduler would be missed.
     - low
     - An urgent refresh of two cycles earlier, the pick cycle, may still
       pass the waiting bank. An RFMSB to another index passes only when the
       urgent refresh of its pick cycle covers the bank's index (a REFAB, or
       the REFSB of that index).
     - ``a_rfm_wait_ahead`` in every top-level run. On the manager alone it
       fails on this case and passes when the urgent refresh is a REFAB,
       which covers bank 1.
   * - 22
     - The RFM bound left five cases open, and the slot monitor had to choose
       for each. It did not say whether a move of R also moves the cycle from
       which the bank's index counts as requested, when a list run ends,
       whether the hold after PDX or SRX ends after tXP or tXS or at the
       release under Power states, what follows a self-refresh entry
       abandoned after its PREA, or what a threshold write does to a running
       stretch and to steps still owed.
     - low
     - The specification now says that the requested cycle does not move and
       is compared with the bank's R after any move, that a new stretch starts
       in the first cycle without the hold (the first cycle with
       ``STATUS.LIST_DONE`` set, or the cycle in which ``POWER`` returns to 0,
       which is q + 1 after the later PREA of an abandoned entry), and that a
       threshold write in cycle w owes 32 compare steps from w + 1 after those
       still owed, taking over compare steps not yet begun. Stretches running
       at a threshold write, after an abandoned entry, and the first one after
       a write during a compare walk are not checked, and the stretch after a
       list run is checked from the first ``STATUS`` read showing
       ``LIST_DONE``.
     - The slot monitor's RFM bound check in every top-level run.
   * - 23
     - ``top:power_idle`` on the server build, with the traffic of the build
       with coverage, saw a PDE 2 cycles after an AR handshake with
       ``PD_IDLE`` 40. The AR was accepted after the entry decision, which the
       specification's own pipeline (decision in t, PDE in t + 3) allows, while
       its text promised no PDE earlier than ``PD_IDLE`` cycles after the last
       AXI handshake of any kind.
     - low
     - The specification counts ``PD_IDLE`` from the last R beat or B
       response and says that an AR or AW accepted after the decision wakes
       the block. The RTL is unchanged, and the test measures from the last R
       or B handshake.
     - ``top:power_idle`` on both builds
   * - 24
     - ``RFM_DEC`` 1, ``REF_DEC`` 0, ``RFM_THRESH`` 8 (RFMAB), refresh with
       ``PULLIN`` 2, and reads that alternate between two rows of one bank,
       each sent after the previous one returned. The ACT that takes the
       count from 7 to 8 raises the RFM request, hits stop three cycles
       later, and the RD, which needs tRCD (6 cycles), never goes. The RFM
       brings the count back to 7 and the next ACT starts the same round, so
       the read never returns.
     - high
     - A bank requests its RFM only once the row that its crossing ACT
       opened has had a RD or WR or has been closed. The stop of hits and the
       RFM bound are unchanged, and R is counted from the cycle after that RD
       or WR. An owed refresh still becomes urgent at the crossing ACT, which
       costs at most one unused ACT per refresh.
     - ``top:rh_rfm_dec_one`` on every build, ``top:random_rfm`` on the
       seeds that draw ``RFM_DEC`` 1
   * - 25
     - ``a_rfm_wait`` on the two-channel build with RFMSB, ``RFM_THRESH`` 13
       and ``RFM_DEC`` 10. After RFMSB 2 in cycle M, bank 22 (index 2) and
       banks 3 and 23 (index 3) are still at the threshold, the request names
       index 2, and RFMSB 2 must wait tRFC_sb after M. The bound of bank 3
       took t_M as tREFSBRD, because M's index is not its own, so neither the
       controller nor any design that follows the naming rule could meet it.
     - low
     - t_M is tRFC_sb also after a REFSB or RFMSB of an index that the RFMSB
       request names during the stretch. The checker and the slot monitor
       keep the indices named during each bank's wait. The controller is
       unchanged.
     - ``a_rfm_wait`` and the slot monitor's RFM bound in every top-level run

Review of the readiness look-ahead
----------------------------------

Stage one's readiness now judges the CAS counters and the bank waits at the
cycle its picks are placed in, and a miss of the other direction closes a bank
only when no hit of either direction is left. Both were built to raise the 2:1
mix and reviewed afterwards by a reviewer who had no part in them, who read
the documents and the RTL diff and ran ``make test-sched`` and the ``sched``,
``sched_rfm``, ``timing_bank`` and ``timing_group`` proofs (all passed). The
bank-wait and group look-ahead is exact, because stage two masks every bank
and CAS group picked in the two cycles between, so only CAS commands to other
groups and slot competition in the placement cycle can make a pick early.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A PRE or ACT can lose its slots to the CAS and ACT placed before it in
       the same cycle. A bank that an RFMSB waits for has its PRE wait end at
       slot 6 of cycle T while a read stream places a RD at slot 6 in every
       cycle. Stage one sees the PRE legal two cycles ahead, the packer
       withholds it at T because the RD holds slots 6 and 7, and it is placed
       at T + 3 instead of T + 2. Each bank loses at most one attempt, no
       timing rule is broken and the RFM bound still holds, because its N term
       covers one cycle per bank.
     - low
     - Open. Compare the bank wait at a slot that leaves room for the picks
       placed first (three with the default occupancies for PRE, four for
       ACT), or keep the look-ahead only where the command is legal from
       slot 0.
     - None yet. A scheduler bench case with a RD stream at slot 6 and an
       RFMSB on a bank whose wait ends at slot 6 would show it
   * - 2
     - Uniformly random reads on the server build fell from 72.6% to 69.2% of
       peak. The bank wait gates both ACT and PRE and is compared once, meant
       at the earlier of their last start slots (6 and 7 with the default
       occupancies), but the function that chose the slot returned the later
       one. With the look-ahead, an ACT whose tRP ends in slot 7 of the
       placement cycle is picked, cannot fit its two slots, and is withheld,
       so that cycle places no ACT. Found by the trace below, after the
       review.
     - medium
     - Fixed. The function returns the earlier slot, so a PRE whose wait ends
       in slot 7 is now judged ready a cycle late, which costs random reads
       about 0.3 points (see the trace). A compare per command, at slot 6 for
       ACT and 7 for PRE, would save that and was not built.
     - ``top:perf_random`` (72.3% on the server build), ``top:perf_mix``
       and ``top:perf_stream``

Cases worked through and found sound: a CAS pick withheld at most twice in a
row, which costs nothing because no CAS is placed meanwhile; a WR followed by
a RD around a turn; tCCD_S above 8; an ACT after a PRE or auto-precharge in
the cycle before; tRCD judged one cycle ahead with the ACT late in its cycle;
the idle summaries that REF, RFM, PREA, PRESB and SRE wait for, which stay
exact; the maintenance PRE priority; every assertion in the checkers; and the
new close rule against the hit cap, batching and watermark bounds.

Trace of the random-read drop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We traced the drop on a throwaway copy of the present RTL, not in the
product. The copy had a run-time switch for each part of the look-ahead, for
the close rule and for the maintenance PRE priority of this release, and a
monitor in each subchannel that counted the picks that the packer placed or
withheld, and for each withheld pick whether the engine gave it any legal
slot. Every run was ``perf_random`` of the ``make test-top`` testbench, server
build, seed 1. The counts are those of subchannel 0 over the whole run (about
53,000 cycles with reads queued), and subchannel 1 gave the same picture.

.. list-table::
   :header-rows: 1
   :widths: 40 12 16 16 16

   * - Variant of the present RTL
     - Random reads, % of peak
     - ACTs placed
     - ACTs withheld, no legal slot
     - ACTs withheld, legal slot 7 only
   * - Present RTL
     - 69.2
     - 37,248
     - 3,378
     - 3,106
   * - Close rule of the last release
     - 69.2
     - 37,248
     - 3,378
     - 3,106
   * - Bank wait for PRE without look-ahead
     - 69.0
     - 36,905
     - 3,146
     - 3,143
   * - Bank wait for ACT without look-ahead
     - 72.7
     - 38,831
     - 3,700
     - 0
   * - No look-ahead at all
     - 72.2
     - 38,536
     - 3,476
     - 0
   * - No look-ahead, close rule of the last release, no maintenance PRE
       priority
     - 72.2
     - 38,753
     - 3,493
     - 0
   * - Present RTL with the slot fixed
     - 72.3
     - 38,571
     - 3,427
     - 837
   * - Slot fixed, bank wait for ACT without look-ahead
     - 72.4
     - 38,679
     - 3,509
     - 0

Only the look-ahead of the bank wait for ACT moves the figure. The close rule
never chose a different bank in this test, since reads alone leave no miss of
the other direction, and the runs with and without it give the same counts.
Every ACT that was withheld although the engine gave it a legal slot had slot
7 as its only one, where a two-slot ACT cannot start, and every CAS of the
test was placed at slot 0, so no slot was lost to a CAS placed first (the open
finding 1 needs a RD late in its cycle). Random reads are bound by the ACT
rate, because tFAW (36 slots) allows eight ACTs in nine cycles, so each lost
ACT pick is a lost read. Without the look-ahead the wrong slot cost nothing,
because a pick was placed two cycles after the compare and its tRP had long
ended.

The monitor also counted the cycles that placed no RD while a read was ready
(16,177 in the present RTL, 14,573 with the bank wait for ACT exact). No CAS
pick was ever withheld in them, and in about nine of ten a ready read already
hit an open row but had no CAS pick yet, most likely in the tRCD (43 slots)
after its ACT, which the monitor did not split out. The 837 ACTs that the
fixed RTL still withholds at slot 7 are not held by their bank wait, which is
now compared at slot 6. They are most likely held by tFAW, which stays exact
to stage one's own cycle, and reach slot 7 because ACTs now also start at odd
slots after a tRP of 43 slots. Comparing the PRE's bank wait at slot 6 rather
than 7 costs about 0.3 points, as the two runs with the bank wait for ACT
exact show (72.7% and 72.4%).

With the slot fixed, the product measures 72.3% (``make test-top``,
``perf_random``, server), 0.3 points below the last release's 72.6%, which is
about what the PRE's earlier compare costs. The open-row register file and the
kept RFMSB index also changed since then, and the gap was not traced further.

Trace of the watermark figures
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The slot fix also moved the server build's ``watermark_qos`` and
``sched_watermark_share`` on seed 1, though neither has a target. We built the
top-level testbench of the present sources twice, once as it is and once in a
separate copy whose engine readiness (``cmb_timing_ready``) was taken from
before the fix, and ran both tests on each with ``make test-top
TB_BUILDS=server TB_TESTS="watermark_qos sched_watermark_share"`` (seed 1,
``TB_OPT=-O1``). Seeds 1 to 10 came from ``make test-seeds TB_BUILDS=server
SEED_TESTS="watermark_qos sched_watermark_share" SEED_COUNT=10`` on the same
two builds. Every run passed with no DIMM violation. The counts of withheld
ACT picks came from a throwaway print of the packer's picks, added to copies
of both testbenches and not kept.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Measure, server build
     - Before the fix
     - Present RTL
   * - ``watermark_qos``, seed 1, read and write bursts per 1,000 cycles
     - 175.5 and 387.5
     - 172.0 and 394.5
   * - ``watermark_qos``, seed 1, RD, WR and ACT commands in the run
     - 2,868, 3,258 and 3,508
     - 2,880, 3,286 and 3,518
   * - ``sched_watermark_share``, seed 1, reads' share of the CAS commands
     - 46.7%
     - 46.1%
   * - ``sched_watermark_share``, seed 1, longest WR run while a read stayed
       ready, subchannels 0 and 1 (limit ``STARVE_CAP`` + 2 = 34)
     - 34 and 34
     - 34 and 34
   * - ACT picks withheld with only slot 7 left by the bank wait, seed 1,
       ``watermark_qos`` and ``sched_watermark_share``
     - 46 and 49
     - 0 and 0
   * - ``watermark_qos``, seeds 1 to 10, mean read bursts per 1,000 cycles
       (range)
     - 172.9 (168.8 to 177.2)
     - 171.9 (165.5 to 177.2)
   * - ``watermark_qos``, seeds 1 to 10, mean write bursts per 1,000 cycles
       (range)
     - 383.1 (359.2 to 401.0)
     - 384.6 (343.8 to 407.2)
   * - ``sched_watermark_share``, seeds 1 to 10, mean read share (range)
     - 47.4% (45.8 to 49.1)
     - 47.4% (46.0 to 49.7)

The command traces of the two ``watermark_qos`` runs (``+CMDTRACE``, which
prints every command the DIMM model takes) first differ in cycle 551 on
subchannel 1, and on subchannel 0 in cycle 577. A PRE to bank group
3, bank 1 in slot 4 of cycle 546 ends its tRP (43 tCK) in slot 7 of cycle 551.
Two cycles earlier stage one saw 23 tCK of that bank wait left, which is 7 once
looked ahead to the placement cycle. Before the fix this was compared at slot
7, so the bank's ACT was ready. Stage two picked it as the oldest ready miss,
and the packer withheld it because slot 7 was its only legal slot and an ACT
takes two. Cycle 551 therefore carried no ACT, although the ACT to bank group
6, bank 0 was legal from slot 2 (tRRD_S after the ACT of cycle 550). That ACT
went out in cycle 552, and the withheld one in cycle 554, after stage two had
masked its bank group for two cycles. With the fix the wait is compared at
slot 6, the bank is ready a cycle later, and the two ACTs go out in cycles 551
and 552, each at its first legal slot.

``sched_watermark_share`` first differs in cycle 1250 on subchannel 0, in the
same way. The top-QoS stream's RD with auto-precharge in cycle 1242 ends the
tRP of bank group 1, bank 0 in slot 7 of cycle 1249, and the next read needs
the same row again. Before the fix that ACT was picked and withheld for cycle
1249 and placed in cycle 1252. Now it goes out in slot 0 of cycle 1250.

From the first difference on, the two runs accept AXI requests in different
cycles, and the write addresses, which the tests draw from ``$urandom`` as
they refill each port, differ too. The final figures therefore come from two
different samples of traffic. Over seeds 1 to 10 the means move by at most 1.5
bursts per 1,000 cycles and the read share not at all, and the seed-1 changes
lie well inside the range between seeds. The fix removes the withheld ACT
picks with slot 7 alone left, at the price of a cycle for a PRE whose wait
ends in slot 7, as in the random-read trace above.

The specification leaves the order of commands free apart from the programmed
timings and the bounds under Scheduling, and does not mention the readiness
look-ahead, which is described under Timing engine in :doc:`architecture`.
Both runs of each test follow it. The DIMM model flagged no timing
violation, and the bound that ``sched_watermark_share`` checks, at most
``STARVE_CAP`` + 2 WR while a read stays ready, is reached at exactly 34 on
both subchannels in both runs. The pick withheld before the fix is a retry,
which the packer may make, not a broken rule.

Both tests still check their limits. ``sched_watermark_share`` fails when a
subchannel places more than ``STARVE_CAP`` + 2 WR while a read stays ready,
when no read stays ready for ``STARVE_CAP`` cycles in a row (the scenario was
not reached), or when either direction stops, and every run above reached the
bound. ``watermark_qos`` fails when the top-QoS reads or the writes complete
no burst in either half of its 8,000 cycles. The specification states no rate
for this case, so its figures are reported and not checked against a target.

The runs above checked only the first of the two batching bounds under
Scheduling. ``sched_watermark_share`` now checks the second as well: after a
write batch ended at its cap, the next read batch places at least
``STARVE_CAP`` RD before the next WR, unless a cycle comes with no ready read.
The slots do not show why a batch ended, so the test judges only write
batches that certainly ended at the cap. Such a batch is a run of at least
``STARVE_CAP`` WR with a read ready from three cycles before its first WR up
to the RD that ends it, while the write queue stayed above ``WQ_LOW``. For
the queue level the test takes the lines whose B has been seen less every WR
placed, which is a lower bound because B follows the insertion of a burst's
last line. The read batch that follows passes with ``STARVE_CAP`` RD or more. A shorter one is
excused when some cycle from the last WR of the write batch to the WR that
ends the read batch had no read the testbench can show was ready, and fails
the test otherwise.

The scheduler picks a CAS about two cycles before it is on the slots, so the
test judges each cycle t three cycles late. A read counts as ready in t when
it was queued by t (by the rule of the first bound), no write to its line was
open from t - 3 on, and its RD comes at t + 3 or later. A WR within three
cycles after t already counts against the queue level in t. These margins can
only excuse a read batch or leave a write batch unjudged, never fail a batch
that the specification allows. The test prints the outcomes per subchannel,
and it also fails when a subchannel judges no read batch at all (the scenario
was not reached).

The server build keeps ``STARVE_CAP`` at 32. With 32, the edge build's
16-entry write queue drained to ``WQ_LOW`` long before the cap (its longest WR
runs while a read stayed ready were 24 and 21 on seed 1), so neither bound was
approached there and the new check failed as not reached. The edge build
therefore programs ``STARVE_CAP`` = 6, ``WQ_HIGH`` = 12 and ``WQ_LOW`` = 2, and
its longest WR run while a read stayed ready is now 7 on both subchannels,
against a limit of 8.

Seed 1 comes from ``make test-top TB_BUILDS="server edge"
TB_TESTS="sched_watermark_share watermark_qos random_mix"`` and seeds 1 to 10
of the server build from ``make test-seeds TB_BUILDS=server
SEED_TESTS=sched_watermark_share SEED_COUNT=10``, all on the present RTL.

.. list-table::
   :header-rows: 1
   :widths: 35 13 13 13 13 13

   * - Read batches after a write batch ended at its cap
     - Server, seed 1, sc0
     - Server, seed 1, sc1
     - Server, seeds 1 to 10
     - Edge, seed 1, sc0
     - Edge, seed 1, sc1
   * - Write batches ended at the cap
     - 18
     - 30
     - 457
     - 115
     - 124
   * - Write batches not judged, queue possibly at ``WQ_LOW``
     - 5
     - 0
     - 76
     - 17
     - 18
   * - Read batches of ``STARVE_CAP`` RD or more
     - 14
     - 26
     - 391
     - 111
     - 120
   * - Shorter, with a cycle of no ready read
     - 4
     - 4
     - 62
     - 3
     - 3
   * - Shorter, with a read ready throughout
     - 0
     - 0
     - 0
     - 0
     - 0

The batches missing from the table (four on the server's seeds 1 to 10, one
on each edge subchannel) were still open when the test stopped watching.
In every run, the read batches with a read ready throughout placed at fewest
exactly ``STARVE_CAP`` RD, so a scheduler that ended them one RD earlier would
fail the test. A scheduler that let the high watermark end them would place
one or two RD while reads wait, and those batches would fail in the same way.
To see the failure path run, we built a separate copy of the testbench (not
kept) whose check asked for ``STARVE_CAP`` + 1 RD and ran it on the server
build, seed 1. It failed with 12 and 18 short read batches with a read ready
throughout on subchannels 0 and 1, each reported with its write run, its RD
count and a read line that was ready in the batch's last cycle.

Review of the two-channel build
-------------------------------

One reviewer who had no part in the plan of the two-channel build read the
requirements and that plan, and worked cases through it by hand before its RTL
was written. The reviewer also recomputed its budgets and found none missed:
eight ports and four arbiters carry four lines per cycle, the fetch rule leaves
each subchannel four of the eight ports in every cycle, no pipeline stage is
added to the idle page-hit read, and the per-unit cell lines with the overruns
measured so far come to about 450,000 cells, under the limit of 500,000.
Nothing was run for the review. The tests named below run on the two-channel
build alone (``make test-top TB_BUILDS=dual TB_TESTS=<name>``), and all five
passed in the ``.ci/run`` of the commit that landed the build.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 19
     - Port 0 has four one-line reads with four IDs, one on each subchannel.
       Their RDs go out in one cycle and the four lines come back together.
       Each heads its chain and finds the two-line R output buffer of the plan
       empty, so all four take the direct path into it and two are lost.
       Their slots later return stale bank data with OKAY.
     - high
     - Every returning line is written to its entry in its subchannel's return
       bank. The port reads every R beat from the banks, as in the other
       builds, and has no direct path. A direct path added later may take no
       more lines in a cycle than the output buffer has free places, in a
       fixed subchannel order.
     - ``top:dual_return_four`` (four lines returning to one port in one
       cycle)
   * - 20
     - Port 1 holds a partial write for each channel, both on local subchannel
       0, and the two fetches fall in the same cycle, which the per-channel
       fetch rule allows. With one strobe table per port both read it, one
       merge takes the other line's strobes, and the line is written with
       fresh check symbols over wrong bytes.
     - medium
     - Each channel's write buffer keeps its own strobes, which only that
       channel's fetch reads.
     - ``top:dual_partial_fetch`` (partial writes from one port to both
       channels, fetched in one cycle)
   * - 21
     - With the channel and subchannel bits at line bits 0 and 1, a port sends
       32 reads at a 256-byte stride, all to one subchannel. With return banks
       of 16 lines and paired slots the 17th read waits, so the port holds 16
       reads outstanding instead of the 32 the requirements ask for.
     - medium
     - Return banks of 32 lines per subchannel, with slot s at entry s of the
       bank of its subchannel, as in the other builds.
     - ``top:dual_outstanding_32`` (one port with 32 reads outstanding on one
       subchannel)
   * - 22
     - Two channels of one-rank RDIMMs with 32 Gb x4 devices hold 2^31 lines.
       A 36-bit AXI address covers 2^30, so once the channel and subchannel
       bits are taken each mapper is a row bit short and half of every DIMM
       cannot be reached.
     - medium
     - The two-channel build has a 37-bit AXI address and a 31-bit line
       index, and the range check and the scrub walk are widened with them.
     - ``top:dual_map_full`` (the channel map at full capacity, every line on
       exactly one channel, subchannel, bank, row and column)
   * - 23
     - The plan allowed map changes in self-refresh. Firmware moves the
       channel select bit in self-refresh with traffic enabled. The ports keep
       their folded masks, the mappers drop the new bit, and two lines land on
       one DRAM location.
     - low
     - The plan now keeps the rule the block already had. A write to a map
       register, ``MAP_CH`` and ``XOR_CH`` included, is refused while traffic
       is enabled or the block is busy, in every build and every power state.
     - ``top:dual_map_refused`` (the register test's refused map write, on the
       two-channel build)

The reviewer also noted two points that were not faults of the plan but had to
be written into it. The rotation of a capped port's last lines over the
arbiters must advance every cycle rather than on each grant, or a full queue
holds the lines away from the other subchannels. The 512-bit paths between the
subchannels and the ports are timed only by the static timing of the whole flat
netlist, because layout runs unit by unit. The architecture and the
specification now say both.

Review of the arbiter turn, the RFM request and the page timer
--------------------------------------------------------------

The aging turn of the port arbiter, the deferred RFM request with its bound,
and the page timer were reviewed by one reviewer who had no part in them,
from the requirements, the specification and the design notes of the three
changes. The reviewer worked the cases below through the rules and ran the
first on copies of the server build.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Row
     - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
   * - 1
     - The traffic of ``top:arb_aged_partial`` with ``CAP_WINDOW`` 4095 and
       ``CAP_LINES`` 1 for port 0. With fewer lines left than subchannels the
       rotation caps port 0 on every other cycle of arbiter 0, and the turn
       ends in each capped cycle, so the entry it keeps goes to another port.
       A partial write then goes only in an allowed cycle in which both
       queues already have room, as before the turn: worst AW to B 4,040 to
       4,072 cycles over four seeds, against 130 with no cap.
     - high
     - Fixed. The cap unit registers a per-port flag for no lines left, and
       the turn ends only on that flag or on its head's grant. Through the
       cycles in which the rotation alone caps the port, the head keeps the
       turn and its entries.
     - ``top:arb_aged_partial_cap``.
   * - 2
     - ``PAGE_TIMEOUT`` 64 and a command list with ACT, ``WAIT`` 200, RD.
       The page timers load only on the schedulers' own ACT and CAS picks,
       so the timer runs out while the list holds the scheduler and the
       close comes a few cycles after the list's RD. With ACT and ``WAIT``
       300 at the end of a list the close comes about 300 cycles after it.
     - low
     - The timers also load on the ACT, RD and WR that the list places. A
       bank whose timeout passes while the list holds the scheduler is closed
       right after the list ends, which the specification now states.
     - ``top:page_timeout_list``.
   * - 3
     - The deferred RFM request with one refresh owed. The crossing ACT makes
       the refresh urgent, its stop closes the row before tRCD, and no RD
       comes, so a rule read as "R follows the row's first RD or WR" never
       starts the stretch.
     - low
     - The request also follows the PRE, PREA or PRESB that closes the row
       unused, which the RTL already does. The specification names the close.
     - ``top:random_rfm`` (seeds with ``REF_DEC`` 0 and an owed refresh)

Cases worked through and found sound: two aged heads on one subchannel, one
needing both queues; the scrubber as turn head while every read entry waits
on a pending write; aging limits changed while a turn is held; a turn across a
controller reset and a traffic disable; the write-only aging bound; the perf
tests, which leave aging off; the deferred request when the crossing row's
only request is a write during a read batch, across power-down, self-refresh,
the command list and a controller reset; ``BLOCK_THRESH`` with deferred banks;
the kept RFMSB name and the new t_M against the naming rule; the page-timer
arithmetic for every ``PAGE_TIMEOUT`` from 1 to 65535, a ``PAGE`` write with
banks open and a hit arriving at a tick.

Review of the turn under the cap rotation and of the list's page timeout
------------------------------------------------------------------------

The turn that outlasts the last-line rotation of the caps, and the page timers
that restart on the command list's ACT, RD and WR, were reviewed by one
reviewer who had no part in them, from the requirements, the specification and
the changes. The reviewer ran the cases below on copies of the two-channel
build, and worked the others by reading.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Row
     - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
   * - 1
     - The traffic of ``top:arb_aged_partial`` on the two-channel build with
       port 0 capped at ``CAP_WINDOW`` 64, and port 0 also keeping 8 reads
       open at QoS 15 on subchannels 1 to 3. In each window those reads take
       port 0's lines, the port runs out, and the turn on subchannel 0 ends
       with the entries it kept. With ``CAP_LINES`` 1 one partial write
       completed in 6,000 cycles (worst AW to B 6,337 cycles), and with
       ``CAP_LINES`` 4 the worst was 5,963, against 96 with no cap. The
       specification's "no port, direction or the scrubber starves while
       aging is on" does not hold once a cap is on.
     - high
     - Fixed. The turn now ends only at its head's grant, and the cap unit
       lets the subchannels that hold a turn of the port take its last lines
       first (see the next review).
     - ``top:arb_aged_partial_cap_spread``
   * - 2
     - Port 0's read and write heads on one subchannel of the server build
       with ``CAP_LINES`` 1. A read of port 0 that has just aged takes the
       turn and the window's line, and the turn then passes to port 0's
       partial write while the port has no line left, so it ends at once.
       This can repeat in every window.
     - medium
     - Fixed with row 1. The partial write keeps the turn through the windows
       in which its port has no line left, and the line of the next window
       goes to it.
     - None at the ports. ``a_turn_bound`` in the arbiter's checker no longer
       restarts when the port runs out of lines.
   * - 3
     - The case of row 1 of the previous review (``CAP_WINDOW`` 4095,
       ``CAP_LINES`` 1) does not show its fault, because one line per 4,095
       cycles makes an AW to B of about 4,000 cycles from the window alone.
       The mended RTL gives 4,074 on it. With ``CAP_WINDOW`` 64 it gives 98,
       102 and 140 for ``CAP_LINES`` 1, 2 and 3, against 96 with no cap.
     - low
     - The committed test judges each partial write from the start of its
       window, and has a phase of 160-cycle windows.
     - ``top:arb_aged_partial_cap``
   * - 4
     - A copy with the old turn rule fires ``a_turn_unpassed_rd`` and
       ``a_turn_unpassed_wr`` within about 2,000 cycles with ``CAP_LINES`` 1,
       2 and 3, so the checker guards the new rule. ``a_turn_bound`` starts
       again when the port has no lines left, so it cannot show row 1.
     - low
     - None. The bound of row 1 is judged at the ports by its test.
     - Probe runs on the old-rule copy, not committed
   * - 5
     - The design notes said that a port the rotation holds off is allowed
       once in N cycles, which holds only for one line left, and the
       specification's two-subchannel example left out another line of the
       same port taking the last line.
     - low
     - Both reworded.
     - Reading

Cases worked through and found sound, on the two-channel build: the longest
run of kept entries for a turn held off by the rotation was 3, 2 and 1 cycles
for 1, 2 and 3 lines left, and the other ports' load was not reduced (4,793
bursts against 4,756 with no cap). By reading: the last line granted on
another subchannel in the turn's cycle, ``LINES`` lowered below the lines
used, ``WINDOW`` changed or cleared, and a scrub turn. For the page timeout,
with ``PAGE_TIMEOUT`` 64: ACT, ``WAIT`` 200, RD gave the PRE 58 cycles after
the RD, lists that end with the timeout passed gave it in cycle d + 2 (and
d + 3 for a second bank), ``WAIT`` swept from 40 to 80, a ``PAGE_TIMEOUT``
change during the list, and ACT, RD, ``WAIT`` 150. The checker's page
assertions never fired, and its restart on every valid hit is looser than the
RTL's restart on ready hits, never stricter. A list RD to a bank with queued
hits, a list PRE or PREA, and the power holds were worked by reading only.

Review of the cap rotation and the kept turn
--------------------------------------------

The mend of the starving capped port was reviewed by one reviewer who had no
part in it, from the requirements, the specification and the design notes.
The mend keeps the aging turn with its head until the grant, lets the
subchannels that hold a turn of a capped port take its last lines first, and
starts each window's rotation one subchannel further on. The reviewer ran the
cap unit and one arbiter per subchannel against a model of the specification
on all three builds (36 random runs of 200,000 cycles, 8.07 million grants),
and a top-level probe test on copies of the server and two-channel builds
without the checkers. Neither probe was committed. Rows 1 and 2 were mended
after the review, and the mends were run through the tests named.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Row
     - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
   * - 1
     - Aging off, ``CAP_WINDOW`` 64, ``CAP_LINES`` 1 for port 0, every QoS 0.
       Port 0 keeps 8 reads and one full-line write waiting on subchannel 0,
       and port 1 sends a read there every 32 cycles. Port 0 may go about
       once per window, and the round-robin order always puts its read ahead
       of its write in that cycle, because port 1 won last. The write had no
       B after 19,800 cycles on the server and two-channel builds, and the
       RTL before the mend behaves the same.
     - high
     - Rule 4 now goes round-robin over the ports, and between the two heads
       of one port the direction that did not win last comes first, so a
       capped port's read and write heads take its lines in turn.
     - ``top:arb_cap_own_heads``, and ``a_heads_alternate`` in the arbiter's
       checker
   * - 2
     - A capped turn lasts up to N windows once its queues have room, and
       other ports' aged heads wait behind it. An uncapped port's aged partial
       write waited up to 219 cycles for the turn on the server build and 320
       on the two-channel build, against the N windows (128 and 256) that the
       specification gave as the cost.
     - medium
     - The subchannels that hold a turn of the port now take its last lines
       ahead of the rotation, up to L of them in rotation order, so a capped
       turn whose port holds no more turns than it has lines is granted by the
       first cycle of the next window. The specification states the cost as a
       number of turns, each of them bounded.
     - ``formal:bw_cap``, ``a_allowed_set``,
       ``top:arb_aged_partial_cap_spread``
   * - 3
     - ``dual_cap_rotate`` computed its grants from the cycle number and
       passed under both the old and the new rotation, because each line is
       sent only 40 cycles ahead of its grant and the 32-cycle slack absorbs a
       shift of the rotation.
     - medium
     - The test's rule now follows the window count. It still passes under
       the old rule, which is listed under Known issues. The window rotation is
       pinned by the caps proof and by ``top:arb_cap_phase``, which fails on
       the RTL before the mend on every build.
     - ``top:dual_cap_rotate``, ``top:arb_cap_phase``, ``formal:bw_cap``
   * - 4
     - The cap unit counts the turns of the cycle before, so three promises
       were false in the first cycle of a turn.
     - low
     - The specification counts them from the cycle after a head takes the
       turn.
     - Reading
   * - 5
     - "Keep one of the port's lines for each subchannel" is false with more
       turns than lines, and the entries are kept until the head's own grant,
       not the port's next line.
     - low
     - Reworded.
     - Reading
   * - 6
     - The ``AGE_LIMIT`` 64 example of Port arbitration: port 2's capped read
       now takes the turn after port 1's write and keeps a read entry.
     - low
     - The example says so, and that port 0's read then needs two free read
       entries.
     - Reading
   * - 7
     - The change had no test that fails before it, and still listed
       ``arb_aged_partial_cap_spread`` as a known failure.
     - low
     - ``top:arb_cap_phase`` and ``top:arb_cap_own_heads`` added. The known
       failure is no longer listed, since the test passes on every build.
     - ``top:arb_cap_phase``, ``top:arb_cap_own_heads``
   * - 8
     - The cycle from which a write of ``CAP_LINES``, or of ``WINDOW`` = 0,
       applies was not named.
     - low
     - Named: the second cycle after the APB access cycle.
     - Reading

Cases worked through and found sound: no overshoot and the allowed set equal
to the rule in every grant of the random runs, with ``LINES`` and ``WINDOW``
changed or cleared every 200 to 3,000 cycles; no head ever took an entry kept
by the turn; a capped turn with room was always granted by the first window
that starts at its subchannel, also with several turns of one port on fewer
lines; the fault case (worst grant 126 cycles on the server and edge builds
and 128 on the two-channel build, against never) and the earlier review's
cases; by reading, the scrubber's turn, reset, traffic disable, and every
number in the examples of Bandwidth caps.

Review of the winner select
---------------------------

The arbiter selects the winning request by the winner's number instead of by
the one-hot grant, so that the select's buffers stay off the ready outputs.
One reviewer who had no part in it read the arbiter, its checker, rule 4 of
Port arbitration and the architecture text, and worked the select through for
two, four and eight ports (five, nine and 17 heads, with the padded entries of
the number's range, the grant of no head, and X on every head that is not
granted). It found no fault in the select, and a SAT check of the select
against the earlier one, with at most one grant bit set, held for all three
sizes. The arbiter as a whole was then proven equal to its earlier RTL at its
ports on all three builds, by eqy and by a miter with k-induction, and after
its comments were reworded and the select split into two blocks, again by the
miter (neither is committed). One gap in the checks was found and closed.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Row
     - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
   * - 1
     - Rule 4's order between ports is checked nowhere. With the arbiter's
       round-robin pointer held at reset (a planted fault on a copy), ties
       always go to the lowest port, and all 24 arbitration runs over the
       three builds still pass with every assertion quiet.
     - medium
     - ``a_port_order`` in the arbiter's checker ranks the ports from the one
       after the last winner's, from the ready outputs alone, and requires
       the granted one of two tied heads of different ports to rank first.
       With the same fault it fires in 13 of the 24 runs.
     - ``top:arb_cap``, ``top:arb_aging``, ``top:random_mix`` and every other
       top-level test, through the checker

Review of the pick net and the unit list of make pnr
----------------------------------------------------

The timing engine takes the scheduler's picks from the scheduler's own net
instead of through the packer, ``make pnr`` runs its units side by side with
only the detailed routes under a lock, and its list holds every unit of the
three builds once per set of parameters. One reviewer who had no part in it
read the change against the requirements, the architecture and the physical
design documents, and ran ``make lint``, ``make elab``, ``make test-sched`` and
``make budget-check``. It drove the ``make pnr`` recipe with a stand-in flow
through a stop before global routing, a failed global route, a detailed route
killed by a signal, a missed figure, a failed budget check and a ``-j8``
call, and ``make pnr`` failed in each with at most one detailed route under
the lock at a time. It found the engine's input equal to what it saw before
in every cycle, every instance of the three builds covered by the list but
for its index or the reduced-size scheduler, and the faults below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Row
     - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
   * - 1
     - ``make pnr PNR_UNITS=edge:cmb_sched`` fails before any layout, because
       the budget check black-boxes only the units of the shorter list and
       cannot walk the rest.
     - medium
     - The budget check takes the whole list (``PNR_ALL_UNITS``) whatever
       ``PNR_UNITS`` holds.
     - ``make pnr PNR_UNITS=edge:cmb_datapath``, whose budget check passed on
       all three builds
   * - 2
     - Three layouts at once, the largest first, could put a 16 GB detailed
       route beside two others on a 24 GB machine. An empty
       ``PNR_PARALLEL`` gave make no job limit.
     - medium
     - The units whose detailed routes have taken 11 GB or more hold the lock
       alone (``PNR_EXCLUSIVE``), the others share it with each other, and an
       empty ``PNR_PARALLEL`` runs one unit at a time.
     - The ``make pnr`` runs of the layout table in the README
   * - 3
     - ``make -n pnr`` ran the pass count, because it shared a recipe line
       with the sub-make, and reported a pass from the marks of an earlier run.
     - low
     - The count has a recipe line of its own.
     - ``make -n pnr`` prints the count without running it
   * - 4
     - The documents still described the packer's pass-through as the current
       design.
     - low
     - The layout section of ``doc/physical.rst`` and the known issues were
       rewritten from the new runs.
     - Reading
   * - 5
     - The budget row of ``rst_n`` also matches the synchronizer's own input,
       which carries the block's asynchronous reset, while the documents said
       every unit's reset pins carry synchronized resets.
     - low
     - The row over-constrains two flops and nothing else. The budget table and
       ``doc/physical.rst`` now say so.
     - ``make budget-check``, and the synchronizer's layout
   * - 6
     - A comment said layouts from one checkout share the lock, which holds
       only for one build folder.
     - low
     - The comment names the build folder.
     - Reading
