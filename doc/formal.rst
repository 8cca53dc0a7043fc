Formal verification
===================

We prove the queues, the per-bank timing, the same-ID order of the port, the
refresh debt and activation counts, the RFM service bound and the bandwidth cap
window with SymbiYosys. Each proof wraps one unit (or the timing engine with the packer) in
a small harness in ``formal/``. The harness drives the unit's inputs freely,
constrains them with assumptions only where the unit's contract in the
specification requires legal use, and keeps its own reference bookkeeping,
which the unit's state and outputs are checked against. Expected values never
come from the unit itself.

The harnesses are read through ``read_slang``, so they use immediate assertions
and assumptions. Every property also exists as concurrent SVA in the unit's
bound checker (``rtl/chk``), where it runs in every Verilator simulation.

``make formal`` runs every proof and prints ``formal: N passed, N failed``. A
proof that errors, runs past its wall-clock limit (``FORMAL_LIMIT``, 1,800 s) or
ends undecided counts as failed.
``make formal-mutants`` applies one-line faults to copies of the RTL in the
build folder and expects each proof to fail on its fault.
``make formal-deep`` runs the two longer proofs of the port, which are kept
out of CI for their run time.

Proofs
------

The run times are those measured by ``make formal`` on a shared machine with
two cores or more. The two timing proofs were timed by running their scripts
alone on a machine loaded about threefold, where they took 163 s and 115 s of
processor time. refresh_rh_count, refresh_rh_reset and sched_rfm were timed
one at a time (``make formal FORMAL_PROOFS=<name>``) while two layouts ran on
the same machine.

.. list-table::
   :header-rows: 1
   :widths: 14 40 14 20 10

   * - Proof
     - Instance
     - Engine
     - Bound
     - Run time
   * - txn_queue
     - ``cmb_txn_queue``, depth 4, two request vectors
     - abc pdr
     - unbounded
     - 3 s
   * - sched
     - ``cmb_sched`` with both queues at depth 4
     - abc pdr
     - unbounded
     - 57 s
   * - timing_bank
     - ``cmb_bank_timing`` and ``cmb_slot_packer``, four banks in two bank groups,
       with the maintenance pick
     - smtbmc bitwuzla
     - unbounded (k-induction, depth 8)
     - 635 s
   * - timing_group
     - as timing_bank
     - smtbmc bitwuzla
     - unbounded (k-induction, depth 8)
     - 489 s
   * - axi_port_rd
     - ``cmb_axi_port_rd`` with all 32 return slots, two IDs, four subchannels
       (two channels)
     - abc bmc3
     - bounded, 12 cycles
     - 29 s
   * - axi_port_rd_deep (``make formal-deep``)
     - as axi_port_rd
     - smtbmc bitwuzla
     - bounded, 14 cycles
     - 400 s
   * - axi_port_rd_induct (``make formal-deep``)
     - as axi_port_rd with 8 return slots, and the chain invariants
     - smtbmc bitwuzla
     - unbounded (k-induction, depth 1)
     - 14 s
   * - refresh_rh_debt
     - ``cmb_refresh_rh``, row hammer off
     - smtbmc yices
     - unbounded (k-induction, depth 22)
     - 6 s
   * - refresh_rh_count
     - ``cmb_refresh_rh``, ACTs to all 32 banks, any thresholds and decrements
     - smtbmc bitwuzla
     - unbounded (k-induction, depth 14)
     - 19 s
   * - refresh_rh_reset
     - as refresh_rh_count, after a controller reset that the DRAM kept through
     - smtbmc bitwuzla
     - unbounded (k-induction, depth 6)
     - 22 s
   * - sched_rfm
     - ``cmb_sched`` with both queues at depth 2, ``cmb_bank_timing`` and ``cmb_slot_packer``,
       requests to four banks
     - smtbmc bitwuzla
     - bounded, 28 cycles
     - 136 s
   * - bw_cap
     - ``cmb_bw_cap`` with two ports and four arbiters, windows of 1 to 63
       cycles, any cap, free turns
     - smtbmc bitwuzla
     - unbounded (k-induction, depth 4)
     - 1 s

Transaction queue
-----------------

The write queue runs at depth 4, which is enough for two insertions, a release
and a reinsertion into the freed index to be in flight at once. The harness inserts
only while an entry is free and releases only held entries, which is the
scheduler's side of the contract. Dependency clears, row updates, merge buffer
grants and the request vectors are free.

The reference keeps its own valid bits, a copy of each inserted entry and an
insertion-order matrix (entry ``j`` was inserted while ``i`` was held).

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - Property
     - Meaning
     - Checker SVA (cmb_txn_queue_chk)
   * - a_ins_into_free
     - an insertion lands on an index the reference holds free
     - a_ins_free
   * - a_no_loss_no_dup
     - the valid bits equal the reference, so an inserted entry stays until its release and leaves exactly then
     - a_no_loss_no_dup
   * - a_count
     - the occupancy count equals the number of valid entries
     - a_count
   * - a_contents_kept
     - a held entry keeps the bank, row and column it was inserted with
     - a_contents_kept
   * - a_age_strict_total
     - the age matrix is irreflexive, antisymmetric and total over valid entries
     - a_age_order
   * - a_age_transitive
     - the age matrix is transitive over valid entries
     - a_age_transitive
   * - a_age_insertion_order
     - the age matrix equals the reference insertion order
     - a_age_insertion_order
   * - a_oldest
     - the oldest of a request vector is one requester with no older requester
     - a_oldest

Scheduler queues
----------------

The scheduler runs with both queues at depth 4. Insertions may be reads, full
writes or partial writes (which insert their merge read as well), in two bank
groups with one bank, one row bit and one column bit, so lines collide often.
The harness keeps the arbiter's grant rule (room in the target queues). The
packer model places any subset of the picks at any slot, so entries are freed
and dependencies cleared at arbitrary times. Timing answers, open rows, refresh
requests, the command-list hold, the tag FIFO and the merge buffer handshakes
are free. Patrol scrub is not built yet, so its drop input is tied off. The
configuration is constant (write delay 3, watermarks 3 and 1, starvation cap 2,
hit cap 1, page timeout off).

The reference records, for every entry, the line it was inserted with (the read
queue keeps no column) and which write entries were already queued when it was
inserted, and forgets a write when it is released.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - Property
     - Meaning
     - Checker SVA (cmb_sched_chk)
   * - a_rd_dep_older_write
     - a read's dependency names a valid write to the same line that was queued before the read
     - a_rd_dep_older_write, a_rd_dep
   * - a_wr_dep_older_write
     - a write's dependency names a valid older write to the same line
     - a_wr_dep_older_write, a_wr_dep
   * - a_rd_release_held
     - a read entry is released only while it is held
     - a_rd_release_held
   * - a_wr_release_held
     - a write entry is released only while it is held
     - a_wr_release_held

Per-bank timing
---------------

The timing engine and the packer run together, and their picks are free: a RD
or WR with or without auto-precharge, an ACT and a PRE, each held or empty and
valid or cleared late, to any of four banks (bank groups 0 and 1, banks 0 and
1). The maintenance pick carries a REFAB, REFSB, RFMAB, RFMSB, PREA, PRESB,
SRE, SRX, PDE or PDX, the same-bank ones to bank index 0 or 1, or a list ACT,
RD, WR or PRE while the pick of its kind is empty, which is what the scheduler
gives. Slot occupancies are chosen freely (0 to 3) at reset and then held, and
every maintenance command takes the fourth one.

The timings are one fixed set, with every value different so that each rule
can be the binding one. One ACT per cycle already spaces five ACTs by 32 tCK,
so tFAW is set above that. The maintenance timings are tRFC_ab 21, tRFC_sb 15,
tREFSBRD 13, tXS 17 and tXP 3, all short enough that k-induction sees every
wait run out.

.. list-table::
   :header-rows: 1
   :widths: 1 1 1 1 1 1 1 1 1 1 1 1 1 1 1

   * - tRCD
     - tRP
     - tRAS
     - tRC
     - tRRD_S
     - tRRD_L
     - tCCD_S
     - tCCD_L
     - tWTR_S
     - tWTR_L
     - tFAW
     - tRTP
     - tWR
     - tRTW
     - CWL
   * - 10
     - 9
     - 20
     - 29
     - 4
     - 6
     - 8
     - 11
     - 2
     - 5
     - 36
     - 7
     - 12
     - 14
     - 6

The reference tracker keeps, per bank, the tCK from its last ACT, PRE, RD and
WR to the first slot of the cycle as saturating counters, the ages of the last
four ACTs, and the wait an auto-precharge leaves before the next ACT. For the
maintenance pick it keeps which banks are open, the tRFC left per bank index,
tREFSBRD after the last same-bank refresh or RFM and its index, the tXS or tXP
left, and whether the device is in self-refresh or power-down. A command
placed in slot ``k`` is checked against every bank's counters plus ``k`` and
against the commands placed earlier in the same cycle. The rules are those of
the timing engine contract in the specification.

The proof is split into two runs on the same harness, one for the per-bank
rules and one for the bank group and subchannel rules. Both close by
k-induction at depth 8, because a rule can only be broken by commands of the
last six cycles. The auto-precharge wait needs one helper invariant
(a_tracker_bound), which caps the tracker's wait at the longest CAS recovery
plus tRP, and the maintenance waits another (a_maint_bound). Open banks and the
power state never change while nothing is placed, so two more helpers tie the
engine's open bits and power flags to the tracker's (a_open_state,
a_sleep_state). The per-bank run uses bitwuzla, which closes it several times
faster than yices. Yosys turns the case tables of both units into ROMs, which
k-induction would treat as free state, so the scripts map them to logic first.

.. list-table::
   :header-rows: 1
   :widths: 18 50 8 24

   * - Property
     - Rule checked when a command reaches ``pack_issue_s3``
     - Run
     - Checker SVA (cmb_bank_timing_chk)
   * - a_trcd
     - RD or WR at least tRCD after the bank's ACT
     - bank
     - a_trcd
   * - a_trp
     - ACT at least tRP after the bank's PRE or PREA
     - bank
     - a_trp
   * - a_tras
     - PRE or PREA at least tRAS after the bank's ACT
     - bank
     - a_tras
   * - a_trc
     - ACT at least tRC after the bank's ACT
     - bank
     - a_trc
   * - a_trtp
     - PRE or PREA at least tRTP after the bank's RD
     - bank
     - a_trtp
   * - a_twr
     - PRE or PREA at least CWL+8+tWR after the bank's WR
     - bank
     - a_twr
   * - a_auto_precharge
     - ACT at least tRP after the close of an auto-precharge
     - bank
     - a_auto_precharge
   * - a_tracker_bound
     - helper invariant of the tracker
     - bank
     - none (harness only)
   * - a_trrd_l
     - ACT at least tRRD_L after an ACT to another bank of its group
     - group
     - a_trrd_l
   * - a_trrd_s
     - ACT at least tRRD_S after an ACT in another group
     - group
     - a_trrd_s
   * - a_tccd_l
     - RD after RD and WR after WR at least tCCD_L apart in the same group
     - group
     - a_tccd_l
   * - a_tccd_s
     - the same, tCCD_S in another group
     - group
     - a_tccd_s
   * - a_twtr_l
     - RD at least CWL+8+tWTR_L after a WR in the same group
     - group
     - a_twtr_l
   * - a_twtr_s
     - RD at least CWL+8+tWTR_S after a WR in another group
     - group
     - a_twtr_s
   * - a_trtw
     - WR at least tRTW after any RD
     - group
     - a_trtw
   * - a_tfaw
     - an ACT at least tFAW after the fourth ACT before it
     - group
     - a_tfaw
   * - a_ref_closed
     - REFAB, RFMAB and SRE find every bank closed, REFSB and RFMSB the banks of their index
     - bank
     - a_refab_closed, a_refsb_closed, a_sre_closed
   * - a_ref_trp
     - a refresh, RFM or SRE at least tRP after the last precharge or auto-precharge of its banks
     - bank
     - a_ref_trp
   * - a_trfc
     - ACT, PRE and refresh of a bank index at least tRFC after a refresh or RFM covering it
     - bank
     - a_trfc
   * - a_open_state, a_maint_bound
     - helper invariants of the tracker
     - bank
     - none (harness only)
   * - a_trefsbrd
     - any ACT, and a REFSB or RFMSB of another index, at least tREFSBRD after a REFSB or
       RFMSB, also within one cycle
     - group
     - a_trefsbrd
   * - a_txs_txp
     - any command at least tXS after SRX and tXP after PDX
     - group
     - a_txs_txp
   * - a_sleep
     - only SRX and PDX in self-refresh or power-down
     - group
     - a_sleep_exit_only
   * - a_sleep_state, a_maint_bound
     - helper invariants of the tracker
     - group
     - none (harness only)

The checker version tracks all 32 banks, PRESB as well, and reads the
programmed timings, so it applies to every simulation.

Same-ID order in the port
-------------------------

The read side of the port is proved with all 32 return slots, because the slot
count is the package constant ``ReturnSlots``. AR bursts are full width INCR,
one or two lines long, with ID 0 or 1, in line addresses 0 to 31. Line bits 1
and 0 select the channel and the subchannel, as in the two-channel build, and
lines from 16 up are out of range, so their slots complete at once with
DECERR. The subchannel model pops line requests whenever it chooses and
returns each popped line on its own subchannel at any later time, in any order
between lines. R ready is free. The return bank slices hold only line data,
which plays no part in ordering, so they are cut out of the model and their
read data is left free. The port's channel and subchannel masks are tied to
line bits 1 and 0 instead of being built from the map registers. Registers
without reset and the slot register files start at zero in the model, as every
register did when all of them were reset. The RTL writes each of them before
it reads it, so this removes only start states that cannot matter.

Two one-line bursts of the same ID are tracked. The first (A) has line bits 3:2
equal to 01 and the second (B), accepted after A, has 10, and no other burst
uses these bits. The line requests carry the line address, so the subchannel
model knows A's line when it pops it and returns it with SLVERR, which marks
its R beats. The port keeps only an error bit per slot, so B is marked by the
return slot its request carries instead, and its beats are those shown on R
while the port's R line is in that slot.

.. list-table::
   :header-rows: 1
   :widths: 20 44 36

   * - Property
     - Meaning
     - Checker SVA (cmb_axi_port_chk)
   * - a_same_id_order
     - no beat of B leaves on R before the last beat of A
     - a_same_id_order (a line leaves its slot only when no older line of its ID is held)
   * - a_marked_id
     - A's and B's beats carry their own ID
     - a_alloc_key (the slot keeps the key of the accepted ID)
   * - a_one_head
     - every ID with slots waiting for R has exactly one head slot, counting a
       successor that takes over in this cycle
     - a_one_head

a_one_head is the property that catches the pick-while-linking race. If a new
line links behind a slot that is picked for R in the same cycle, its ID is
left without a head and its lines never go to R.

The proof in ``make formal`` is bounded to 12 cycles. With abc bmc3 the
twelfth cycle takes about 25 s on an idle machine and the thirteenth took six
minutes, and abc pdr does not converge on the four properties alone. Twelve
cycles cover reset, both bursts, linking, both return orders, a slot picked
while a new line links and the first R beats of B. ``make formal-deep`` runs
two longer proofs of the same harness outside CI. axi_port_rd_deep takes the
bound to 14 cycles with Bitwuzla, which fits in 10 minutes (400 s, 236 s of
processor time, on a machine loaded about threefold). We did not run a
fifteenth cycle, because the fourteenth alone took about four and a half
minutes.
axi_port_rd_induct removes the bound by k-induction.

Chain invariants
~~~~~~~~~~~~~~~~

k-induction on the four properties alone fails, because the induction may
start from states that reset cannot reach, such as a chain whose slots link
in a loop or a second line marked as A. We close it with invariants over the
slot flags, the next-index and slot register files, the request FIFOs, the
splitter and the line on R. They are assertions of the harness, compiled in
when ``CMB_CHAIN_INVARIANTS`` is defined, so the induction proves every one of
them as well as assuming it. No assumption was added for them. The bounded
proofs leave them out because they only slow the solver down there. The
invariants have no checker SVA, because most of them are stated over the
harness's own bookkeeping. In simulation the checker's a_same_id_order and
a_one_head cover the same order.

The invariants need an order of the waiting lines that does not come from the
design. The harness keeps its own matrix ``older_q``, in which ``older_q[t][u]``
is set when the line in slot ``t`` was allocated before the line in slot ``u``.
A new line is younger than every other, and lines are allocated in AR order, so
the matrix is AR order. A slot is waiting while it is busy and not on R.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Invariant
     - Meaning
   * - a_order
     - the matrix is a strict total order over the waiting slots (antisymmetric
       and transitive)
   * - a_chain
     - a waiting slot is head, or the successor taking over in this cycle,
       exactly when no waiting slot of its key is older, and youngest exactly
       when none is younger. A waiting slot that is not the youngest links to
       the next younger waiting slot of its key.
   * - a_youngest
     - every key with a waiting slot has a youngest slot
   * - a_pick_oldest
     - a slot picked for R has no older waiting slot of its key, which is
       same-ID order for every line, not only for A and B
   * - a_slot_flags
     - head and youngest flags sit only on waiting slots, a busy slot holds key
       0 or 1 with the same ID and two beats in its register file, a line that
       the subchannel model holds is waiting, not yet returned, in range and
       marked as A exactly when it is A, and the error bit of a returned line
       is set only for A
   * - a_fifo_pointers
     - the count and both pointers of each request FIFO agree
   * - a_fifo_entries
     - each FIFO entry names a waiting slot that is neither returned nor held
       by the subchannel model, no slot is in two entries, and line bits 2 and 3
       mark A and B exactly
   * - a_out_line
     - the line on R holds a busy, returned slot that is neither head nor
       youngest, its ID, DECERR and last flag match the slot's words, its beat
       count is 1 or 2, its error bit is set only for A, and a pending handoff
       names a waiting slot that is not yet head
   * - a_split_run
     - the splitter holds a full-width INCR run from a line start, one or two
       lines long, in lines 0 to 31 with the mark rules of the assumptions, and
       holds A or B exactly while it is accepted and not yet allocated
   * - a_marks
     - A and B pass acceptance, allocation, pick for R and last beat in this
       order, A before B, and while A waits, B is younger than A

The slot count is the package constant ``ReturnSlots``, so ``make formal-deep``
writes a copy of the package with 8 slots into the build folder and proves the
induction there (``FORMAL_INDUCT_SLOTS`` and ``FORMAL_INDUCT_SLOT_W`` choose
another size). Nothing in the harness or the invariants depends on the slot
count, but the solver time grows fast with it. With 16 slots the same
induction passed in 274 s (``make formal-deep FORMAL_DEEP_PROOFS=axi_port_rd_induct
FORMAL_INDUCT_SLOTS=16 FORMAL_INDUCT_SLOT_W=4``) on a machine loaded about
threefold. With all 32 we stopped it undecided after an hour (38 minutes of
processor time), so at 32 slots the properties are proved only to the 12 and
14 cycle bounds.

We also tried to prove it unbounded by k-induction (smtbmc yices at depth 12,
with the assertions above as the only invariants). The induction step fails in
about 10 s from a state that reset cannot reach: B's request has been sent
while A was never accepted, busy slots hold a key that no accepted ID maps to,
and the head and youngest flags do not describe one chain per ID. Closing it
needs invariants that tie the harness bookkeeping to the slot array and, for
each ID, rank the chain's slots so that the next-index register file forms one
path from the head to the youngest slot, plus the contents of the metadata
register file, the splitter and the request FIFOs. That is a harness of its
own, so the proof stays bounded.

Refresh debt and activation counts
----------------------------------

Both runs use one harness around ``cmb_refresh_rh`` with a free command path.
Each cycle it may place one ACT to any of the 32 banks and one maintenance
command (REFAB, REFSB, RFMAB, RFMSB, SRE or SRX), and ``init_ref_freeze`` is
free. The configuration is chosen at reset and held, with the interval from 9
to 12 cycles, ``POSTPONE`` from 1 to 3 and ``PULLIN`` up to 2. The command
path keeps the manager's contract: a refresh only while one is requested (a
REFSB to the index the request names), an RFM only while one is requested, no
ACT to a bank whose ``act_block`` is set or in the same cycle as a refresh or
RFM covering it, SRE only while ``ref_init_sr_ok`` is set, and nothing but SRX
in self-refresh. The bound we assume for the debt is that an urgent request
waits at most one cycle, so the REFAB, or each of the four REFSB of a round,
goes out no later than the second cycle of urgency. The interval is at least
4 x (1 + 1) + 1 cycles, so a full urgent round fits in it. The command list
hold is not driven, since urgency is withheld while it is set. The count run
adds the one rule that stands for tRFC: no REF or RFM covers a bank index
whose walk of the same kind is still owed. The count and reset runs leave
the thresholds and decrements free, and both close in about 20 s with
bitwuzla. With yices they had to be cut down to ACTs in four banks and
thresholds up to 31 (count run) or bounded at 24 cycles with thresholds up to
7 (reset run), and even then took a minute or two.

The maintenance pick may also be left unplaced, with its command fields set
and its placed bit low, and only placed commands count. This checks that the
manager decodes the pick's fields early and waits for the placed bit.

The reset run ties ``dram_reset_n`` high, as after a controller reset, and
starts the reference counts of banks 0 and 13 anywhere up to
``BLOCK_THRESH``, which stands for device counts that the controller kept
under the threshold before the reset. The configuration is chosen at reset and
held, so the thresholds are written at once and the reset walk both seeds and
clamps. The count run ties ``dram_reset_n`` low, as after power-up, so its
counts start at zero like the reference's.

The reset run closes by k-induction at depth 6 (5 is the least at which it
closes). After the reset the stored counts only bound the device's from above,
so the helpers state that bound (a_cover_a, a_cover_b) and, for a bank the
reset walk has still to seed, the bound that the seed and the decrements owed
after it will give (a_seed_cover_a, a_seed_cover_b).

The reference keeps its own interval counter, debt, round flags and
self-refresh state from the placed commands by the rules of the
specification, and its own activation counts of banks 0 and 13, updated at
placement.

.. list-table::
   :header-rows: 1
   :widths: 22 50 8 20

   * - Property
     - Meaning
     - Run
     - Checker SVA (cmb_refresh_rh_chk)
   * - a_debt_limit
     - the reference debt never passes ``POSTPONE``
     - debt
     - a_debt_limit
   * - a_status_debt, a_init_due
     - the reported debt and the power-down wake follow the reference debt
     - debt
     - a_status_debt
   * - a_round_order
     - a same-bank request names an index not yet done in the round
     - debt
     - a_round_next, a_round_order
   * - a_round_pending
     - a partly done round keeps the request raised outside self-refresh
     - debt
     - a_owed_pending
   * - a_ref_debt, a_ref_round, a_ref_interval, a_ref_self_refresh
     - the unit's debt, round flags, interval and self-refresh state equal the reference
     - debt
     - none (harness only)
   * - a_wait_bound, a_interval_bound, a_no_round, a_sr_entry, a_limit_counting, a_limit_slack
     - induction helpers, the last being that at the limit the rest of the round fits in what
       is left of the interval
     - debt
     - a_sr_ok
   * - a_count_block
     - no bank's count, with an ACT in flight, passes ``BLOCK_THRESH``
     - count
     - a_block_at_thresh, a_act_not_blocked
   * - a_ref_count_block_a, a_ref_count_block_b
     - the reference counts never pass ``BLOCK_THRESH``
     - count
     - none (harness only)
   * - a_count_a, a_count_b
     - the stored count of banks 0 and 13, with the decrements still owed and the ACT being
       counted, equals the reference
     - count
     - none (harness only)
   * - a_rfm_index_kept
     - an RFMSB request names the kept index while that index wants an RFM and no owed refresh
       holds it. The harness carries the name across the cycles in which the request is low
       and ends it at a placed REF or RFM that covers it, at SRE and when an owed refresh holds
       its index
     - count, reset
     - a_rfm_index_kept
   * - a_name_kept, a_name_index, a_name_self_refresh, a_name_none
     - induction helpers: the manager's kept name is the harness's, except in the cycle after
       a placement that covers it and in self-refresh, where the manager drops it a cycle
       after the SRE. The manager's self-refresh state is the reference's, and no name is
       kept in self-refresh
     - count, reset
     - none (harness only)
   * - a_ref_count_block_a, a_ref_count_block_b
     - after a reset the DRAM kept through, the device counts never pass ``BLOCK_THRESH``
     - reset
     - a_seed_value, a_clamp_value, a_clamp_below (the restart values the rule gives)
   * - a_cover_a, a_cover_b, a_seed_cover_a, a_seed_cover_b, a_seed_done
     - the stored count of banks 0 and 13, with the decrements still owed, is at or above the
       reference once the reset walk has seeded it, and the seed will put it there
     - reset
     - a_seed_needs_dram, a_seed_ends, a_seed_stays_off, a_clamp_ends, a_clamp_stays_off
   * - a_flags, a_thresh, a_no_eval, a_one_walk, a_walk_kind, a_act_clear
     - induction helpers: the flags describe the stored counts except where a compare is owed,
       the thresholds are the configured ones after reset, a walk under way is not owed again,
       and no ACT is counted on a bank whose index owes a walk
     - count, reset
     - a_block_only_near, a_act_not_owed

The debt run turns row hammer off, so that the counts drop out of the model.
Its depth of 22 is set by the mutation check rather than by the induction. A
debt fault first shows about 20 cycles after reset, and a shorter base case
would leave the induction undecided instead of failing.

The count run's depth of 14 is set the same way. Reset starts a compare walk
that blocks every bank for its first cycles, so a count fault cannot show
before about step 10.

The count run leaves the refresh free, and its RFM and refresh-first rules
only decide when the harness may place an RFM.

Bandwidth cap window
--------------------

The caps harness wraps ``cmb_bw_cap`` as the two-channel build uses it, with
four arbiters and two ports. The window length (up to 63 cycles), the caps and
the turns (``arb_cap_turn``) are free in every cycle, so an arbiter may name
any ports as its turn, even several. The grants are free except that an
arbiter grants at most one head a cycle and never a port that it was told is
capped, which is the arbiter's side of the contract.

The harness keeps its own window (position, length, the caps it started with
and each port's grants), the index of the window modulo four, counted from the
first window after the cap was turned on, and the turns of the last cycle. The
rotation position is the window index plus the position, modulo four, as
Bandwidth caps in the specification defines it, and K is the number of
arbiters whose last-cycle turn named the port. A port is judged in a window
only while its cap stays as the window found it. The proof is unbounded
(k-induction, depth 4) and shows that:

* the unit's window counter, line counts, phase and rotation position equal
  the harness's,
* a port's grants in a window never pass its cap,
* in every cycle a port is capped on exactly the arbiters outside the allowed
  set of the specification (with L lines left, every arbiter is allowed for L
  of 4 or more and none for L of 0 or below, and otherwise an arbiter whose
  turn named the port when fewer than L other such arbiters lie at a smaller
  distance, and any other when its distance is below L - K),
* no port is capped in the cycle after the window or its cap was 0.

The first group ties the unit's state to the reference, and the induction does
not close without it. The same properties, apart from that group, run as
concurrent SVA in ``cmb_bw_cap_chk`` in every simulation, where the turns come
from the port arbiters. The checker of the port arbiter shows there that
``arb_cap_turn`` names the port of the turn that its own reference finds.

Mutation check
--------------

``make formal-mutants`` applies each fault below to a copy of the RTL in the
build folder and runs its proof, which must fail. The faults are listed in
``formal/cmb_formal_mutants.txt``.

.. list-table::
   :header-rows: 1
   :widths: 14 20 40 26

   * - Proof
     - File
     - Fault
     - Result
   * - txn_queue
     - cmb_txn_queue.sv
     - a new entry is marked older than the entries at higher indices
     - fails a_age_insertion_order (3 s)
   * - sched
     - cmb_sched.sv
     - the hazard compare no longer skips a write issuing in the same cycle
     - fails a_rd_dep_older_write or a_wr_dep_older_write, whichever the engine reaches first (15 s)
   * - timing_bank
     - cmb_bank_timing.sv
     - ACT to PRE uses tRCD instead of tRAS
     - fails a_tras (10 s)
   * - timing_group
     - cmb_bank_timing.sv
     - the tFAW window is left out of the ACT legality
     - fails a_tfaw (17 s)
   * - axi_port_rd
     - cmb_axi_port_rd.sv
     - a slot picked this cycle is not excluded from the link match
     - fails a_one_head at step 5 (28 s)
   * - axi_port_rd
     - cmb_axi_port_rd.sv
     - a line is picked for R without heading its chain
     - fails a_one_head at step 6 (27 s), and a_same_id_order at step 8 when a_one_head is removed
   * - axi_port_rd
     - cmb_axi_port_rd.sv
     - a line leaves its slot on its first R beat instead of its last
     - fails a_same_id_order at step 9 (20 s)
   * - refresh_rh_debt
     - cmb_refresh_rh.sv
     - the refresh turns urgent only above the limit
     - fails a_limit_slack (8 s), and a_debt_limit at step 20 when the helpers are removed
   * - refresh_rh_debt
     - cmb_refresh_rh.sv
     - the round names the lowest index already done
     - fails a_round_order (2 s)
   * - refresh_rh_count
     - cmb_refresh_rh.sv
     - a bank is not blocked in the cycle its ACT is counted
     - fails a_count_block (8 s)
   * - refresh_rh_count
     - cmb_refresh_rh.sv
     - a decrement below zero saturates at the top
     - fails a_count_a (6 s)
   * - refresh_rh_reset
     - cmb_refresh_rh.sv
     - the reset walk keeps the stored count instead of seeding 511
     - fails a_cover_a at step 2 (2 s)
   * - refresh_rh_reset
     - cmb_refresh_rh.sv
     - a clamp lowers the count to ``RFM_THRESH`` instead of ``BLOCK_THRESH``
     - fails a_flags or a_cover_a at step 2, whichever the engine reaches first (1 s)
   * - sched_rfm
     - cmb_sched_elig.sv
     - any pending refresh on a common bank, not only an urgent one, holds an RFM back
     - fails a_rfm_wait at step 20 (60 s)
   * - bw_cap
     - cmb_bw_cap.sv
     - an arbiter without the turn takes the last lines at a distance below L
       instead of L - K
     - fails the allowed set (1 s)
   * - bw_cap
     - cmb_bw_cap.sv
     - the phase does not step at a window end, so every window starts its
       rotation at subchannel 0
     - fails the phase match (1 s), and the allowed set when the match of phase
       and rotation is removed
   * - bw_cap
     - cmb_bw_cap.sv
     - an arbiter with the turn takes the last lines by its distance rather
       than by the turns nearer the rotation position
     - fails the allowed set (1 s)

RFM service bound
-----------------

The scheduler, the timing engine and the packer run together as the
subchannel connects them, so the PREs, the refresh or RFM and every timing
between them are the real ones. The timings are the fixed set of the timing
proofs, every slot occupancy is 1, both queues hold two entries, and the
insertions are free reads and full writes to banks 0, 1, 4 and 5 (indices 0
and 1 in two bank groups) with one row bit and one column bit. Same-bank or
all-bank refresh, RFMSB or RFMAB and open or close page are chosen at reset.
The tag FIFO and ``act_block`` are free, and the command list and power
sequencer do not hold the scheduler.

The refresh manager is replaced by its contract toward the scheduler. An RFM
may be wanted from any cycle, and it keeps its index until a refresh or RFM is
placed. A refresh request may rise, and may turn urgent, at any time, and it
stays until a refresh or RFM is placed. An urgent refresh that covers one of
the RFM's banks may hold the RFM back, as the manager does when it orders the
owed refresh first. With RFMSB and same-bank refresh the manager may instead
name the other index in the cycle the refresh turns urgent, as it does when
another index also wants an RFM. The cycle after each placement is free of
requests, which stands for the decrement walk. The manager keeps its RFMSB
index across a REF or RFM of another index too, so the contract, which lets
the index change after any placement, allows more than the manager does.

a_rfm_wait is the bound of the specification with N set to the banks that can
be open here: two for an RFMSB alone and four otherwise, so the limit is 16 or
18 cycles, while tRFC or tREFSBRD after the last refresh or RFM can extend it
as specified. The wait starts in the cycle the RFM is wanted, or in the cycle
after a refresh turns urgent. The checker's a_rfm_wait counts the stretches
from the manager's own flags and the specification's N for 32 banks.

The proof is bounded to 28 cycles. With abc bmc3 each cycle past 24 took
about twice as long as the one before (1,160 s to reach cycle 25 on a loaded
machine), while bitwuzla under smtbmc adds 10 to 15 s a cycle near cycle 30
and reached cycle 32 in about three minutes. We stop at 28, which took 136 s
where abc bmc3 took 48 s for 24 cycles on the same loaded machine, and the
faster refresh proofs make up most of the difference. That is enough for
requests raised up to about cycle 11, after ACTs and CAS commands to the
covered banks. The scheduler from before the fix, in which any pending
refresh on a common bank held an RFM back, fails it at step 20: the RFM waits for a pulled-in refresh, which waits for
the bank's queued read. This fault is the proof's row in the mutation check.
The script sets ``vcd_sim``, so a failing run writes its trace with the
simulator, because the trace writer of smtbmc took minutes on this model.

k-induction is out of reach for this proof. The step would need the helper
invariants of both timing proofs, those of the scheduler queues, and a bound
on every stretch that can hold the RFM back (a CAS recovery, tRAS, the PREs,
tRFC), tied to the wait counter, all in one harness.

Equivalent mutant m39
---------------------

Mutant m39 of the mutant table changes the reset value of the command list's
wait counter in ``cmb_init_power`` from zero to all ones. No test can see it,
because the sequencer loads the counter from the list entry in its load state,
before the wait state that alone reads it. We prove the mutant equivalent with
a sequential miter, the way mcy does. ``dv/mutants/m39_miter.sv`` places the
original module and the mutant (with its module renamed) side by side, resets
both in the first cycle, then drives both resets and every other input freely
and identically, and asserts that every output is equal. It closes by
k-induction at depth 8 (``dv/mutants/m39.sby``, smtbmc yices) with two kinds
of helper: every other register is equal in both copies, and the wait counters
are equal outside the four states before an entry is loaded. The list register
file of both copies reads one shared free word, which covers every list
content. That is sound because the list accesses of each copy follow from its
state, which the proof shows to be the same in both.

``make mutant-proof MUTANT=m39`` applies the row to a fresh copy, renames the
module and runs the proof in a few seconds. With ``GATE=<copy>/rtl`` it proves
a copy that the mutant runner has made. A copy whose wait count is loaded off
by one fails a_wait_count at step 5, so the proof does tell the two apart.

Not covered
-----------

- Mode register commands (MRW, MPC) in the timing proofs, and timings other
  than the fixed set. A run with every timing free up to 15 tCK (harness
  parameter ``FreeTiming``) did not close within seven minutes.
- Patrol scrub drops in the scheduler proof, because scrub is not built yet.
- Same-ID order beyond 12 cycles (see above), and more than two IDs.
- The activation counts after a controller reset with a threshold written
  after the reset walk, and with ``dram_reset_n`` changing during the walk.
  The checker's assertions of the seed and clamp values check them wherever a
  simulation reaches them.
- The RFM bound with more than four banks open, beyond 28 cycles, with the
  real refresh manager in place of its contract, and with timings other than
  the fixed set. Between the ACT that reaches ``RFM_THRESH`` and the request
  lie only the manager's count update and decrement walk, whose counts the
  count proof checks. The checker's a_rfm_wait covers the whole path in every
  simulation.
- Whether the scheduler serves an urgent refresh within the bound the refresh
  proof assumes, and the command list's own refreshes (its hold is not
  driven). The refresh proof also fixes the interval at 9 to 12 cycles, far
  below the programmed value.
