Cumbrae-DDRC architecture
=========================

We treat each DDR5 subchannel as a memory of its own. Each has its own queues,
scheduler, timing engine, slot packer, refresh manager and data path, and the
two meet only in the AXI ports, the register block and the command-list
sequencer. Everything inside the block moves in 64-byte lines. A line is two
AXI beats, one BL16 burst on one subchannel and eight RS(10,8) codewords, so the
peak of the channel is two lines per 333 MHz cycle.

.. code-block:: text

     AXI port 0..3                      subchannel 0 (and 1)
   +-----------------+           +---------------------------------------------+
   | split, map      |  rd/wr    | port arbiter -> read queue  \                |
   | return slots    |--FIFOs--->|                 write queue -> scheduler     |
   | write buffer    |           |                               |  s1 s2 s3   |
   | return banks    |<--fetch---|  data path  <- tags -----------+  packer ---->| phy_slot
   +-----------------+<--lines---|  ECC enc/dec                   timing engine  |
                                 |  merge buffers                 refresh        |<-> phy data
   APB -> registers -> command list sequencer -> (maintenance commands)          |
                                 +---------------------------------------------+

Units
-----

=====================  ==============  =====================================================
Unit                   Instances       Job
=====================  ==============  =====================================================
``cmb_axi_port``       one per port    AXI4 slave. Splits bursts into lines, keeps same-ID
                                       order in its return slots, holds write data in
                                       single-port RAMs and returned lines in register
                                       files, drives B and R
``cmb_addr_map``       one per sc      Bit selection of subchannel, bank group, bank, row
                                       and column, XOR of row bits into the bank bits, for
                                       the request the arbiter grants
``cmb_port_arb``       one per sc      One insertion per cycle from the ports' FIFOs and
                                       the scrubber, by aging, QoS and round-robin
``cmb_bw_cap``         one             Per-port bandwidth windows over both subchannels
``cmb_sched``          one per sc      Read and write queues (``cmb_txn_queue``), hazards,
                                       row-hit tracking, three-stage selection
``cmb_bank_timing``    one per sc      Bank state and every DRAM timing counter
``cmb_slot_packer``    one per sc      Places the picks into eight slots, last legality check
``cmb_refresh_rh``     one per sc      Refresh interval and debt, activation counts, RFM
                                       requests and activate blocking
``cmb_datapath``       one per sc      Write fetch, merge and encode, read decode and
                                       routing, merge buffers, read tag FIFO
``cmb_scrub``          one             Patrol scrubber, one line request at a time to the
                                       arbiter of the line's subchannel
``cmb_ecc_*``          8 per sc        RS(10,8) encoder and decoder of one codeword, and
                                       their line wrappers with the symbol mapping
``cmb_init_power``     one             Runs the firmware command list, and power-down and
                                       self-refresh with idle timers
``cmb_regs``           one             APB4 registers, status, error log and interrupts
``cmb_ram_sp``         wrapper         Every RAM of the block
``cmb_reset_sync``     wrapper         Reset synchronizer
=====================  ==============  =====================================================

Shared definitions live in ``cmb_pkg``: the slot struct and command codes, the
line request, the read tag and write descriptor, the bank-ready vectors between
timing engine and scheduler, the configuration struct that the register block
hands to every unit, and the register addresses.

Request path
------------

A port accepts AR and AW independently. Its splitter walks a burst beat by beat
and emits one line request each time the burst enters a new 64-byte line, at up
to one read line and one write line per cycle. The port needs only two facts
about a line, its subchannel and whether it is below ``CAPACITY``, so the full
address map runs later, once per subchannel behind the arbiter. The request
carries the line address and lands in one of four small FIFOs (read or write,
subchannel 0 or 1), so a full queue on one subchannel never holds up the other.

The subchannel bit is the selected line bit XORed with the parity of the row
bits under ``XOR_SC``. Every row bit is itself a selected line bit, so the whole
hash is the parity of the line address under one 30-bit mask. The port builds
that mask once, one row bit per cycle, after traffic is enabled, and keeps its
ready signals low for those 17 cycles. After that the hash is an AND and an XOR
tree per side instead of 18 bit multiplexers. This is exact because the map
registers may change only while traffic is off and the block is idle. A port
that still holds work when traffic is disabled keeps its mask, so the bursts it
has accepted finish with the hash they started with. For example, with the server
reset selects (``MAP_SEL0.SC`` = 0, ``ROW0`` = 13) and ``XOR_SC`` = 1, the
mask has bits 0 and 13 set, so line 0x0001 goes to subchannel 1 and line
0x2001 to subchannel 0.

A read line first reserves one of the port's 32 return slots. The slot records
a key of the AXI ID (its two 4-bit halves XORed), a stored head flag and whether
it is the youngest line of its key. A new line links behind the youngest slot of
the same key, and becomes head if there is none. Reads of two IDs that share a
key therefore come back in AR order, which AXI allows, and the slot array
compares 4 bits per slot instead of 8. Only the fields that are searched in
parallel or written by a returning line are flops (busy, ready, head, youngest,
key and an error bit). The beat fields, the full ID, the subchannel and the
out-of-range flag go to a 32-entry register file, which is read once, when the
line is picked for R. The index of each slot's successor sits in a second
register file, written when the successor links and read when the slot is
picked.

R shows one line at a time, straight from its entry in the return bank. When
the line on R sends its last beat, or R is empty, the port picks the next line
round robin among the heads whose data is in. The picked line hands its chain
on at once and stops being the youngest, so a new line of its key starts a
chain of its own and follows it on R. Note that a line picked in the cycle a
new line of its key is accepted is left out of that match, because otherwise
the new line would link behind a slot that has already handed its chain on and
would never become head. The successor becomes head one cycle after the pick,
when its index has been read, which is in time for a line of two beats. A chain
of one-beat lines of one key therefore loses a cycle per line on R. The slot
stays busy until its last beat has gone, because its data is read from the
bank on every beat.

Write beats are merged under their strobes into a half-line assembly register.
The write buffer keeps the low and high 32 bytes of its 32 lines in two RAMs,
and a run of beats visits each half of its line at most once, so a half is
written to its RAM as soon as the run leaves it. That is in the cycle of its
last beat when no fetch holds the RAMs. Otherwise it waits in the register, and
W pauses until it has been written. The first half written takes a free buffer
index, which the line keeps. To guarantee the single visit, the write side's
splitter ends every run at the end of its line, so a 64-byte WRAP write that
starts inside a line becomes two runs of that line. The read side keeps such a
burst as one run, because R beats of different IDs may interleave only at line
boundaries. Bytes of a half that no beat wrote carry old data and no strobe. A line with all 64 strobes set is a full write, anything
else a partial write. The strobes of every line go to a register file at the
line's buffer index and come back with the data when the line is fetched. The
write line request leaves once its last half is in the buffer, and B goes out
in AW order when every line of the burst has entered a subchannel queue. Lines
enter the FIFOs in AW order, so a burst still has a line waiting exactly when
one of its lines is at the head of a FIFO, and the burst table needs no
per-burst counters.

Each subchannel's arbiter takes at most one line per cycle from the ports'
FIFO heads and the scrubber. A partial write and a scrub need a read entry too,
for their merge read. The pick is a single comparison matrix. Every head gets a
level, which is the top level when it has the turn, the level below when it is
aged and its QoS otherwise, and head i beats head j when its level is higher,
or equal with i ahead of j in the round-robin order. The winner is the head that may go and beats every other
head that may go. The levels come from registered aged flags and the QoS field
of the FIFO heads, and the round-robin order from a registered mask of the
ports after the last winner's port and a registered last direction per port,
so the pick is a 5-bit compare and an AND over the heads. The ready outputs
are due early in the cycle, so the grant bits are kept off the wide select of
the winner's request: the grant is encoded into the winner's number, whose
bits drive a mux tree over the requests. The request is mapped by
``cmb_addr_map`` and registered toward the queue, all in the grant cycle.

Each head has a wait counter that runs while the head is valid and clears when
it is granted. Its aged flag is registered from the counter's next value, so
the flag is exact in the cycle the wait reaches ``AGE_LIMIT`` and costs the
pick nothing.

The turn is a priority encoder over the aged flags, masked by a registered set
of the heads after the last turn, and its read and write needs come from a
registered copy of each write head's partial bit. An aged head was valid and
not granted in the previous cycle, and a port head stays until it is granted,
so neither copy can be stale for the head with the turn. The turn therefore
needs no input from the ports. Each head's space check picks between one and
two free entries by whether the turn keeps an entry of that queue, so the late
queue space and cap flags pass through only a few more gates on their way to
the pick.

Bandwidth caps are counted in one place, ``cmb_bw_cap`` at the top, because a
port's lines go to every subchannel. It counts each port's grants from all
arbiters in the current window and registers a capped flag per port and
subchannel for the next cycle. Several arbiters can grant one port in the same
cycle, so when a port has fewer lines left than there are subchannels only as
many subchannels as lines may take one, chosen by a rotation. Otherwise the
window would overshoot, and a fixed choice would starve the other subchannels
of a port whose cap is small.

The rotation position is kept in the cap unit. It advances every cycle and
starts each window one subchannel on from the window before. A position taken
from the cycle count would start every window at the same subchannel whenever
the window length is a multiple of the subchannel count, and with one line per
window the first subchannel in that order with a line of the port waiting
would take every window's line.

Each arbiter also tells the cap unit which port holds its aging turn, and the
last lines of a port go first to the subchannels where it holds one. The turn
ends only on its head's grant, so an aged partial write of a capped port keeps
its entries through the windows in which its port has no lines left, and the
port's own lines on other subchannels cannot take the line it waits for. The
turns reach the cap unit from the arbiters' flops through the turn's priority
encoder, and the cap unit uses them for the next cycle's flags, which keeps
them off the grant path. The price is one cycle of lag: a turn taken in cycle
c keeps lines from cycle c + 1.

Ordering and hazards
--------------------

A line's place in the order is fixed when it enters the queue. The new address
is compared once, against the write entries marked latest for their line, and
nowhere else. A read that matches waits for that write's WR. A write that
matches waits for the older write and takes the latest mark over. A partial
write enters together with its merge read, and the merge read inherits the
write's dependency, so a chain of partial writes to one line merges in order.
There is no forwarding.

The WR placement of a write entry is broadcast to every entry and clears the
dependencies on it. An entry inserted in the same cycle must not record the
write being placed, and an entry is freed only after its broadcast, so an index
is never reused while something still waits on it.

Scheduler, timing engine and packer
-----------------------------------

Scheduling takes three stages. Stage one registers per-entry eligibility from
the registered bank and timing state. Stage two picks one CAS, one ACT, one PRE
and one maintenance command. Stage three is the packer, which places them into
the slots that go out on ``phy_slot`` in the next cycle, and the timing engine
takes the exact slots used into its counters (the bank counters one cycle
later, as described under Stage three in one cycle).
A pick is therefore placed two cycles after the state that stage one saw, and
the engine's readiness looks ahead to that cycle. Stage two masks every bank
picked in the two previous cycles (and the bank group, for CAS and ACT), and
the packer has the last word. It checks every pick against the timing state
and against what it has already placed in the same cycle, and withholds any
command that would break a rule. A withheld command stays queued and costs a
retry, never a violation.

Timing engine
~~~~~~~~~~~~~

The timing engine keeps every constraint as a down-counter of the DRAM clocks
(tCK) left before the next command it gates. Its upper bits count whole
controller cycles and its low three bits give the slot in the cycle where the
count ends, so a counter drains by one cycle per clock and allows slot k once
its cycles are zero and its offset is at most k. A new constraint started by a
command in slot s is its span with s added to the low bits, less the cycle that
ends. Counter widths follow from the register ranges in :doc:`registers`, and
every span comes from a register.

The state is small and sits in three places.

==================  =====  ================================================================
State               Count  Meaning
==================  =====  ================================================================
open                32     The bank is open
row                 32     Row of the last ACT, read for each insertion
wait                32     Earliest PRE while the bank is open (tRAS and the CAS
                           recoveries), earliest ACT once it is closed (tRP after the
                           PRE or the auto-precharge)
cas_seen            32     A CAS has gone to the bank since its ACT
group act, rd, wr   8      tRRD_L, earliest RD (tCCD_L, or CWL + 8 + tWTR_L after a WR)
                           and earliest WR (tCCD_L) of each bank group
rfc                 4      tRFC of each bank index, which holds ACT, PRE and refresh
                           there
act, rd, wr         1      tRRD_S, earliest RD (tCCD_S, or CWL + 8 + tWTR_S after a WR)
                           and earliest WR (tCCD_S, or tRTW after a RD)
faw                 4      The last four ACTs, newest first
refsbrd             1      tREFSBRD after the last same-bank refresh or RFM
exit                1      tXS after SRX, tXP after PDX
self_refresh,       1      Set by SRE and PDE, cleared by SRX and PDX
power_down
spans               1      The timing and occupancy registers and the derived spans
==================  =====  ================================================================

The rows sit in a 32 x 17 register file (a ``cmb_ram_rf`` macro) rather than in
flops, and the file is the only copy. It is written in every cycle whose ACT
pick, or a list ACT on the maintenance pick, targets a closed bank, placed or
not, because a closed bank's row is never read and a placed ACT leaves the row
it wrote. The queues take an inserted request's row hit from it. The arbiter gives the bank of the request it grants in
its grant cycle (``arb_timing_ins_bank_s1``), so the row is read in time for
the insertion in the next cycle (``timing_sched_ins_row``). An ACT written at
the same clock edge as that read is taken from a bypass register. For example,
when an ACT to bank 9 is placed in the cycle the arbiter grants a read to bank
9, the file still returns the old row, and the bypass gives the new one.

tRCD is read from the bank's wait until the first CAS after the ACT, because
until then the wait still runs down from the ACT. The bank is ready for a CAS
once its wait is at most tRAS - tRCD from zero. tRC is folded in by raising tRAS
to tRC - tRP, which changes nothing for DDR5 values, since the wait does not
remember the ACT once the bank closes.

Each placed command updates the state at the end of its cycle as follows. No
command touches state outside its row of the table, and a counter that is not
loaded drains by one cycle.

================  ===================================================================
Command           Update
================  ===================================================================
ACT               Bank opens, row loaded, cas_seen cleared, wait = tRAS. Group act =
                  tRRD_L, subchannel act = tRRD_S, pushed into faw as the newest
RD                cas_seen set. Wait = the later of the wait and tRTP, group rd =
                  tCCD_L, subchannel rd = tCCD_S, subchannel wr = the later of its
                  count and tRTW
WR                cas_seen set. Wait = the later of the wait and CWL + 8 + tWR, group wr
                  and subchannel wr = tCCD_L and tCCD_S, group rd and subchannel rd =
                  the later of their counts and CWL + 8 + tWTR_L or tWTR_S
RD or WR with AP  As above, then the bank closes and its wait becomes the later of
                  its PRE wait and the recovery, plus tRP
PRE               Bank closes, wait = tRP
PREA, PRESB       Every bank, or bank index ``ba`` of every group, as a PRE. They are
                  only placed once those banks' waits are zero
REFAB, RFMAB      rfc of all four indices = tRFC_ab
REFSB, RFMSB      rfc of index ``ba`` = tRFC_sb, refsbrd = tREFSBRD
SRE, PDE          self_refresh or power_down set
SRX, PDX          The flag cleared, exit = tXS or tXP
MRW, MPC          Nothing. They wait for every rfc and exit count
Register write    The spans take the new value two cycles after the APB access. The
                  register lock only accepts a write while no count that depends on
                  it runs, so counts are never retimed
Reset             Every bank closed and every count zero. The spans have no reset,
                  and nothing is placed in the first cycle after reset, before they
                  have been loaded
================  ===================================================================

A refresh, RFM, PREA, PRESB or SRE waits until the waits of the banks it
covers are zero, which may cost one cycle against an exact slot. A PREA or
PRESB takes open and closed banks alike, while a REFAB, RFMAB or SRE also needs
every bank closed, and a REFSB or RFMSB the eight banks of its index (bank
``ba`` of every group). Keeping a closed bank's wait in the rule matters,
because a PREA over a bank that a WR with auto-precharge is still closing
would otherwise load tRP and cut its recovery short. tREFSBRD holds every ACT and every REFSB or RFMSB. Only another
index needs it, but the same index waits for tRFC_sb, which is longer, so one
count serves. We time RFMSB like REFSB, because the device keeps its banks as
busy. A REFSB or RFMSB must not start before an ACT placed in the same cycle
either, so the packer keeps it out of the slots up to the end of that ACT.

The engine answers two questions, one per stage. For stage one it gives
per-bank readiness of ACT, RD, WR and PRE, and readiness of REFab and of REFsb
per bank index, each at the last slot where the command still fits in a cycle
(slot 8 minus its occupancy), from the exact state at the start of the cycle.
For stage three it gives the legal start slots of each pick as a mask that
runs from the earliest legal slot to slot 7.

Stage one's readiness is for the cycle where its picks will be placed. The
group and subchannel RD and WR counts (tCCD, tWTR, tRTW) and the bank waits
(tRP before an ACT, tRAS and the CAS recoveries before a PRE) are compared as
if they had drained two more cycles, and tRCD one more cycle, because the
packer takes tRCD from a flag of the cycle before placement. For example, a RD
after a WR to another bank group may be placed once CWL + 8 + tWTR_S has run
out, where readiness of the present cycle alone would add two cycles to every
write-to-read turn. The ACT counts of the bank group and the subchannel (tRRD,
tFAW), tRFC, tREFSBRD and the exit count stay exact, because ACTs and refreshes
placed in the two cycles between move them. A command placed in between can
make a pick early, for example a WR placed right before the scheduler turns to
reads, and the packer then withholds the pick.

The bank wait gates both ACT and PRE and is compared once per bank, at the
earlier of their two last slots (slot 6 with the default occupancies, the
ACT's). A PRE whose wait ends in slot 7 of the placement cycle is therefore
judged ready a cycle late. Compared at slot 7 instead, the look-ahead would
pick an ACT whose tRP ends there, the two-slot ACT would not fit, and the
packer would withhold it and lose that cycle's ACT. Random reads are bound by
the ACT rate, so each such loss costs a read. RD and WR share the tRCD compare
in the same way.

Stage three in one cycle
~~~~~~~~~~~~~~~~~~~~~~~~

Stage three is the longest path of the block. The scheduler's pick register
drives the engine's bank lookups, the packer places the four picks one after
the other, and the placed bits and slots go back to the engine, the queues and
the refresh manager. We keep the lookups short, and every unit that takes the
placed commands works out its update from the picks alone and uses the placed
bit and slot only at the end. Legality stays exact throughout. The
engine takes the picks from the scheduler's own net, not through the packer,
so the packer adds no wire or buffer ahead of the lookups.

* The CAS lookup selects one bit per bank. A bank may take a CAS in this cycle
  when it is open, no command covered it in the previous cycle, and the
  engine's exact tRCD check in the previous cycle found tRCD met at the last
  slot where a CAS fits. That flag is registered, and tRCD is then met at every slot of this
  cycle. It can be up to two cycles late against the exact slot, but never for
  a CAS from stage two, whose tRCD readiness looked ahead to the cycle before
  its placement.
  Only a list RD or WR right after its ACT can wait longer.
* The ACT and PRE lookups select the bank wait as a cycles-zero bit and a
  three-bit slot offset, and the open and covered bits, so they stay exact to
  the slot.
* Each of the CAS, ACT and PRE lookups takes its bank from the pick of its kind
  as an OR of bank fields, never through a select by command. The maintenance
  pick carries refresh, RFM, power and command list entries, and a list entry
  that is an ACT, RD, WR or PRE is looked up like the pick of its kind. Its bank
  fields are ANDed with a decode of its own command and ORed into that lookup.
  This is exact because a pick that holds nothing has every field zero, and a
  bank command on the maintenance pick only comes while the list holds the
  scheduler, when the other picks are empty. The bank bits thus reach the 32-way
  selects a few gates after the clock edge, and the decode of the first three
  picks' commands stays off the path. PREA and PRESB only come from the
  maintenance pick, and they and the refresh and power commands are timed from
  the bank summaries and the rfc, refsbrd and exit counts.
* The engine and the packer read the timing and occupancy registers through
  registers of their own, which also hold the derived spans (tRAS raised for
  tRC, CWL + 8 + tWR, tRTP + tRP and the like).
* The packer places each pick by its command alone and uses the valid bit only
  to report the placement, because the scheduler can still clear a registered
  pick late in stage three (read tag FIFO full, command list hold, activate
  block). A pick cleared late keeps its slots for the cycle, and the picks after
  it do not move into them. For example, when a RD is placed in slots 0 and 1
  and cleared because the tag FIFO has just filled, the ACT of the same cycle
  still goes to slot 2 and slots 0 and 1 stay empty. This only happens in the
  first cycle of such a stop, because stage two picks no RD while the FIFO is
  full, nothing while the list holds the scheduler and no ACT to a blocked
  bank.
* The 32 bank waits take a cycle's commands one cycle late. The new wait of
  each kind (after an ACT, a CAS or a PRE) is registered together with the
  banks the command covers, and in the next cycle each bank takes its own value
  from there, so the exact wait of every bank is known from the start of that
  cycle, and stage one reads it. The packer lookups read the bank waits
  directly, which skips that step and is exact for every bank that no command
  covered in the previous cycle. A pick to a bank that the previous cycle's
  ACT, RD, WR, PRE, PREA or PRESB covered gets no slot. For example, a RD to
  bank 5 placed in cycle t makes a PRE to bank 5 wait at least until cycle
  t + 2. With the reference timings only two CAS commands to one bank could
  otherwise be that close (tCCD_L is 14 tCK), and stage two never picks those,
  because it masks the bank group of the CAS in stage three. The group and
  subchannel counts, the open and cas_seen bits and the rfc, refsbrd and exit
  counts take the commands at the end of their own cycle.
* Every update is worked out before the placement is known. Which counts a
  pick would load follows from its command and bank fields. The value it would
  load is its span, and where a running count may outlast it (a CAS against the
  bank's wait, a WR against tWTR, a RD against tRTW) the subtraction is done
  early. Only a three-bit add or compare with the slot and the final select by
  the placed bit wait for the packer.
* The placed commands are reported on ``pack_issue_s3``, one entry per pick.
  Its ``valid`` and ``slot`` fields come at the end of the cycle, and every
  other field is the pick register's own and is stable from the clock edge.
  REFAB, REFSB, RFMAB, RFMSB, PREA, PRESB, MRW, MPC and the power commands are
  only ever reported on the maintenance entry. A unit that takes the report
  decodes the command from those early fields and gates with ``valid`` last.
  The refresh manager's debt and round flags and the queues' row-hit and late
  flops do so.
* Each of the eight slots toward ``phy_slot`` has a register of its own. Only
  its valid flop is reset, and the other fields come from flops with no reset
  and no logic after them. A controller reset reaches the flops over a short
  spread of time, and behind a shared decode of picks and slot numbers it
  could move a pick to a lower slot or OR two picks together before their
  valid bits clear. With one register per slot it can only drop a command.
  Picks that are not blocked never share a slot, so the fields of slot k are
  the OR of the unblocked picks whose first free slot is k. The eight
  registers hold 240 flops per subchannel, where the four picks with their
  slot numbers took 132, and ``make elab`` checks this structure on the
  flattened design of every build.
* The queues compare each entry's bank with every pick and its row with the
  row of the pick that carries an ACT (the ACT pick, or the maintenance pick for
  a list ACT, chosen by command) straight from the pick register, in parallel
  with the engine and the packer, and work out from the command alone whether
  the pick opens,
  closes one bank, closes one bank index or closes all banks. This relies on at
  most one pick carrying an ACT, which the scheduler's checker and proof
  assert.

Three cases show how the rules meet.

* An insertion, a CAS and an ACT to bank 5 in one cycle. Stage two never picks
  both, since a CAS goes to an open bank and an ACT to a closed one, and the
  packer would withhold the second because the two cover one bank. Say the
  CAS is placed in slot 2. The inserted entry takes its row hit from bank 5's
  open row and the placed CAS, and a CAS with auto-precharge counts as closing
  the bank. The engine sets cas_seen, registers the new wait for bank 5, and a
  pick to bank 5 in the next cycle gets no slot.
* An urgent REFsb to index 1 while a page-hit stream holds bank group 3, bank 1.
  The refresh manager raises ``urgent``, and three cycles later stage two
  picks no more hits there and picks the PRE. The PRE waits in the engine for
  tRAS, tRTP or the write recovery of the last CAS, closes the bank and loads
  tRP. Once the eight banks of index 1 are closed with zero waits, stage one
  sees ``refsb_ok[1]`` and the REFsb is placed. It loads rfc of index 1 with
  tRFC_sb and refsbrd with tREFSBRD, so ACTs to any bank wait tREFSBRD and
  ACTs to index 1 wait tRFC_sb.
* A controller reset in mid-traffic. The engine forgets every open bank and
  running count, and the packer places nothing until the spans are loaded
  again. The DRAM keeps its open banks and running timings, so the recovery
  list must first wait out the longest timing still owed and close every bank
  (see Recovery after a controller reset in :doc:`interface`). Until then the
  engine's state is not the device's, which is why traffic stays disabled.

A queue entry keeps in flops only what selection reads: the bank, the row for
the row-hit update, the row-hit and late bits and the dependency. A write entry
also keeps its column for the hazard compare, its partial, scrub and port-parity
flags and its merge buffer, and a read entry its merge flag. The rest of the
request (port, return slot or write buffer, strobe index, column, row and the
merge partner) goes into a register file beside each queue at insertion. The
payload file is read at the index of the stage-two CAS winner and a second file
of rows at the index of the ACT winner, so both words are there in stage three,
where the packer takes the column and the row and the read tag and write
descriptor are built. An entry is picked two cycles after its insertion at the
earliest, so a read never meets the write of its own entry. An age matrix per
queue gives the oldest entry of any request vector, and we run two searches per
queue each cycle, one for CAS and one for ACT.

Stage one turns the timing engine's per-bank vectors, the refresh request, the
hit caps, the page timers and the picks now in stage three into a handful of
per-bank vectors first. Each entry then looks up one bit for its CAS and one for
its ACT, which is what keeps the scheduler small. Two per-bank summaries are
built from the entries, ready hits and ready misses, split by direction. An
entry counts as ready when it waits for no write, and for a merge read when a
merge buffer is free. Only ready entries take part in row decisions, because a
hit that cannot issue must never hold a bank open against a miss.

Stage two picks first-ready, oldest-first:

* CAS: the oldest entry of the current direction whose row is open and whose CAS
  meets timing. Candidates outside the bank group of the CAS before last go
  first, so a stream spread over bank groups runs at tCCD_S.
* ACT: the oldest ready entry whose bank is closed, from the current direction
  first. The other direction may open banks during a batch, but not a bank where
  the current direction has a miss waiting.
* PRE: the lowest-numbered bank that a refresh or RFM waits for, and only when
  there is none, the lowest-numbered bank that wants closing. A bank wants
  closing when a ready miss of the current direction waits and no ready hit of
  that direction is left, when a ready miss of the other direction waits and no
  ready hit of either direction is left, when its hit cap is reached, or after
  the page timeout. A row that the other direction opened during the batch
  therefore stays open for its hit unless the current direction needs the bank,
  and two requests of the other direction to one bank do not take turns opening
  it.
* Maintenance: the command-list entry while the list holds the scheduler, else
  a refresh or RFM whose banks are all closed. An urgent refresh goes first,
  then the RFM, then a refresh below its limit, and an RFM that shares a bank
  with an urgent refresh waits for it.

The picks of one cycle fall in different banks by construction, since CAS goes
to open banks with a ready hit, ACT to closed banks, PRE to open banks without
one, and a refresh or RFM only to closed banks that no CAS or ACT of the last
two cycles touched. In stage three we add auto-precharge to the CAS when no
other ready entry hits its row and either a ready miss waits on the bank or
close-page mode is set. That check compares the CAS bank with every entry once,
so it needs no per-bank summary.

Hits cannot hold a bank forever. A request that arrives while a miss waits on
its bank is marked late. At most ``HIT_CAP`` late hits are served while the miss
waits, and the bank is then closed once the hits older than the miss are done.
The next ACT therefore goes to the miss, which is older than every late entry.
The late marks of a bank are cleared when it is activated. An urgent refresh or
a pending RFM stops hits to its banks at once.

The page timer of a bank is a 5-bit count of ticks of one shared prescaler,
which avoids a 16-bit counter per bank. The timer is loaded with a count k at
every CAS or ACT to the bank and while a ready hit waits on it, and the
prescaler ticks every p cycles, a power of two. Both are chosen from the
register. With v the timeout (8 or more) and q = v / 8, p is the largest power
of two with 2p no greater than q + 2, and k = ((v - q - 5) >> log2(p)) + 2.
The count runs out (k - 1)p + 1 to kp cycles after the last command reaches
the slots, depending on where the first tick falls, and the PRE takes three
more cycles through the pipeline. For a timeout of 64, p is 4 and k is 14, so
the PRE comes 56 to 59 cycles after the last command. This choice keeps the
PRE between seven eighths and all of the timeout for every value up to
65,535, with k at most 29. Both values are computed in two register stages
and never on the path from the timers to the pick.

Batching
~~~~~~~~

The scheduler serves reads or writes in batches. It turns to writes when the
write queue reaches ``WQ_HIGH``, when no read is ready while writes are, or when
the read batch has placed ``STARVE_CAP`` reads while writes waited. It turns back
when the write queue drains to ``WQ_LOW``, when no write is ready, or when the
write batch has placed ``STARVE_CAP`` writes while reads waited. The turn rules
count ready requests only and ignore DRAM timing, and a new direction is kept
until one of its CAS commands has gone out, because right after a write burst
no read meets tWTR for several cycles.

A steady write stream keeps the write queue above its high watermark, so a read
batch that follows a write batch ended at its cap would end again after one
read. We therefore protect that read batch from the watermark. It runs until it
has placed ``STARVE_CAP`` reads or no read is ready, and only then can writes
take over. While both directions have ready work, reads thus get at least half
of the CAS commands in steady state (``make test-sched``, case ``batch``).

Refresh and refresh management
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A refresh below its postponement limit goes only when no ready request targets
its banks (all of them for REFab, one bank index in every group for REFsb).
Traffic to the other bank indices goes on during a same-bank refresh. An urgent
refresh and an RFM are served alike: no new ACT or hit to their banks, the open
ones are closed, and the command goes out when they are all closed. Their PREs
go ahead of every other PRE, one a cycle, which keeps the RFM within its
service bound while the batch turns or other banks time out. An RFM waits only
for an urgent refresh that shares a bank with it. A refresh below its limit
waits while an RFM is requested, because the RFM stops ACTs to its banks and
their queued misses would keep the refresh waiting in turn. ``act_block`` keeps the ACT of a bank out
of stage one, and stage three drops an ACT whose bank became blocked after it
was picked.

Refresh and row hammer
----------------------

The refresh manager counts the interval in controller cycles and keeps the
debt as a signed count, negative after pull-in. The request stays raised until
a refresh is placed, like the refresh counter of the reference paper (A Design
of DDR SDRAM Controller, section 2.2). Below the postponement limit the
scheduler sends the refresh when nothing queued needs its banks and no RFM is
requested. At the limit
the request is urgent: no new ACT or hit to the covered banks, the banks are
closed, and the refresh goes out before the next interval, so the debt never
passes its limit.

In same-bank mode the debt is counted in whole rounds of four REFsb, with a
done flag per bank index. The request always names the lowest index not yet
done, so a round runs 0, 1, 2, 3, and the fourth REFsb clears the flags and
pays one round. No index gets a second REFsb before all four have had one,
because the device advances its row counter only after the full set, and a
debt kept per index would let one busy index fall behind while a quiet one is
refreshed twice for nothing.

Clearing ``REF_EN`` drops a negative debt to zero, so counting starts again
from zero at the next enable whatever ``PULLIN`` is then. Forgetting credit can
only make the controller refresh earlier. Owed debt is kept. While the command list runs the scheduler is held, so the debt can pass
its limit there, and the register block raises the refresh-debt interrupt from
the reported debt whatever the cause.

SRE on the slots freezes the interval counter and the debt until SRX, and the
power sequencer's ``init_ref_freeze`` holds them through tXS after the exit.
Toward the power sequencer the manager raises ``ref_init_due`` while a refresh
is owed, which ends power-down, and ``ref_init_sr_ok`` while the debt is below
its limit and no round is partly done, which self-refresh entry waits for.

Each bank has a 9-bit rolling activation count with two stored flags, at or
above the blocking threshold and at or above the RFM threshold. The placed
commands are first registered in a compact form (the ACT bank, and the kind
and index of a REF or RFM), and the counts are updated from that register one
cycle later, which keeps the update off the packer's path. One update unit
serves all 32 banks. It reads one count through a 32-way select, adds 1 or
subtracts a decrement with a floor at zero, compares the result with both
thresholds and writes the count and its two flags back, so the flags always
describe the stored count. An adder and two compares per bank would cost more
than the counts themselves.

The ACT of a cycle always takes the unit. A REF or RFM instead leaves a walk
owed for each bank index it covers, kept as one bit per index and kind (refresh,
RFM or compare only). In cycles without an ACT the unit walks the eight bank
groups of one owed index, refreshes before RFMs before compares and the lowest
index first. A same-bank command therefore settles in eight free cycles and an
all-bank one in 32, which is well inside tRFC. Meanwhile every bank of an index
with a walk owed is blocked and its RFM flag is ignored, and no RFM request is
raised at all. So an ACT is never counted ahead of an older decrement, and an
RFM is never requested from a count that is about to fall. Reset and a change of
either threshold owe a compare-only walk over all four indices, which rebuilds
every flag in 32 cycles without an ACT while the banks are blocked.

A bank is also blocked in the cycle its own ACT sits in the compact register,
so the block covers every ACT placed up to the previous cycle. No legal
sequence notices that extra cycle, because the next ACT to the bank is tRC
away.

An ACT that takes a count to the RFM threshold also sets the bank's
``fresh_q`` flag, which holds back the bank's RFM request (``rfm_want``) until
a RD, WR, PRE, PREA or PRESB covering the bank is placed. Those are decoded
from the packer's report into ``used_q`` and clear the flag a cycle later, the
same delay as the count update, so the request rises the same number of cycles
after the RD as it did after the ACT. The stop of hits that the request brings
would otherwise close the row three cycles after it opened, well before tRCD,
and with an ``RFM_DEC`` of 1 the next ACT would cross the threshold again
without ever reading. The count-level flag (``rfm_reach``) still makes an owed
refresh urgent at once. We kept the stop in the scheduler as it was, so the
RFM service bound did not change.

After a controller reset the DRAM still holds its own counts, which the
controller had kept at or below the blocking threshold. We restart the counts
so that they stay at or above the device's, using two flags and the compare
walk that reset already starts. While ``seed_q`` is set (from reset until the
walk is over, or until ``dram_reset_n`` is seen low) a compare step writes 511
instead of the stored count. While ``clamp_q`` is set (from reset until the
first ACT is counted) a compare step with a nonzero blocking threshold writes
the threshold instead of any count above it, so firmware's first write of
``ROW_HAMMER0`` brings the counts down to the threshold in 32 cycles. The
blocking flag is taken from the count before the clamp, which is at or above
the threshold either way, and the RFM flag of a clamped count is the compare of
the two thresholds, so the clamp adds no compare to the unit's path. The cost
is one 9-bit multiplexer ahead of the adder and one after it, and the two
flags. The refresh proof's reset run checks the rule for 24 cycles against
device counts that start anywhere up to the threshold.

We considered two other ways. A recovery list that refreshes every bank first
does not help, because a refresh lowers the device count by the same amount
and leaves it unknown. Restarting at 511 alone is safe without any firmware
rule, but with a low blocking threshold and small decrements it keeps the banks
blocked for many refresh intervals after every reset.

When an owed refresh covers a bank at the RFM threshold, the refresh is made
urgent at once and the RFMs covering that bank are held. The refresh is owed
anyway and lowers the count too, so it goes first and often makes the RFM
unnecessary. Being urgent, it closes its banks like an RFM and does not wait
for their queued requests. After the refresh the flags are recomputed from the
lowered count, which decides whether the RFM is still needed. A refresh that is
not urgent never holds an RFM back.

In RFMSB mode the request names the lowest index that wants an RFM and is not
held, and the manager keeps that name in ``rfm_named_q`` and
``rfm_named_ba_q``. While a name is kept and its index still wants an RFM and
is not held, the request names it, even when a lower index has reached the
threshold meanwhile. Without this the lower index would take the request over
and release the stop on the first index's banks, whose RFMSB could then be put
off once for each index (design review, Findings from top-level runs, rows 4
and 18). The name is loaded when the request is raised with no usable name,
and it survives the cycles in which the request is low for another index's
decrement walk, a power-down or a run of the command list. It ends at the
events listed under Activation counters in the specification: a placed REF or
RFM that covers it, an owed refresh that holds its index, SRE, a threshold
write, ``RFM_SAME_BANK`` cleared, and reset.

A covering REF or RFM is taken from ``issue_q``, the registered copy of the
placed maintenance command that also starts the decrement walks, so the name
ends one cycle after the placement. That is early enough, because the walk
the same register starts keeps the request low from that cycle on, and it
keeps the placed bit off the name's flops. SRE ends the name in the same way,
from the self-refresh flag in the cycle after it is placed. For example, with index 3 named
and index 2 waiting, an urgent REFSB 0 placed in cycle t shows in ``issue_q``
in t + 1, leaves the name alone because it does not cover index 3, and its
walk keeps the request low until about t + 9. The request then rises naming
index 3 again. RFMSB 3 ends the name in the cycle after its placement, and the
request that rises after its walk names index 2. With the name kept this way
the unit comes to 3,432 cells on the edge build, against 3,311 when the name
ended at every REF or RFM, and its line is 3,200 (both figures from
``make synth-unit UNIT=cmb_refresh_rh BUILD_KIND=edge``).

The packer reports its placements late in the cycle, after the engine's bank
lookup and its four placements, while the command fields of each pick come
straight from the scheduler's stage-three register. The manager therefore
decodes refreshes, RFMs and power commands from the maintenance pick's fields
alone, works out the next debt, interval count, round flags and self-refresh
state both for the pick placed and for it withheld, and lets the pick's placed
bit choose at the flops. The activation side only registers the placed
commands, as before. We did not register the report and update the debt a
cycle later instead. The request would then show a placed refresh one cycle
after the scheduler's two-cycle pause following its pick has ended, so it could
pick the same REFsb index twice, or a refresh that is no longer owed.

In the unit alone (``make synth-unit`` and ``make sta-unit``) the placed bit of
the maintenance pick now reaches the debt flops through 351 ps of logic,
against 657 ps before, and the round flags through 135 ps, against 415 ps.
The unit alone comes to 3,296 cells in either build, against 3,356 before the
rework and the reset rule, because only the maintenance pick is decoded now.
Other syntheses of nearly the same logic gave up to 451 ps to the debt, so
the mapping moves these figures by about 100 ps from run to run. In the whole
server build (``make synth-server`` and ``make sta-server``) the worst path
into the debt counter has 225 ps of slack, where it had -107 ps.

The request toward the scheduler is ``cmb_ref_req_t``. In the cycle after a
command is placed every field already accounts for it, except that an RFM
request caused by an ACT rises one cycle later and a block lowered by a REF or
RFM falls only when the walk of its index is done. The scheduler registers the request before it
picks, so it must not pick a second refresh or RFM in the two cycles after
picking one, or it would act on a copy that does not yet show the first.

=================  ================================================================
Field              Meaning
=================  ================================================================
``pending``        A refresh may be sent: owed, pulled in, or a round partly done
``urgent``         Debt at the limit, or owed with a bank of the refresh wanting an RFM
``same_bank``      The refresh is a REFsb, to index ``ba``
``rfm_pending``    An RFM is needed, RFMsb to index ``rfm_ba`` if ``rfm_same_bank``
``act_block``      Per bank, no ACT may be placed
=================  ================================================================

Data paths
----------

A WR's data is fetched from the port's write buffer ``WR_DLY - 2`` cycles after
the WR goes out. The port returns the line and its strobes in the next cycle,
and the data path merges it with a merge buffer (partial writes), encodes it
and registers it so that it reaches the PHY exactly ``WR_DLY`` cycles after
the WR. Because one port's buffer serves one fetch a cycle, subchannel s may
fetch port p only in cycles where the cycle parity plus p plus s is even. Each
subchannel can then still fetch from half of the ports in every cycle. The
scheduler applies the rule when it places the WR, since the fetch cycle follows
from it.

A RD pushes a tag (port and return slot, merge buffer or scrub) into the read
tag FIFO. The word that comes back ``RD_LAT`` cycles later is registered as it
arrives and, in the next cycle, decoded and sent on to the port's return bank
for that subchannel or to a merge buffer. Decode and route share that cycle, so
no 512-bit register sits between the decoder and the return bank. Each port has
one return bank per subchannel, so both subchannels can deliver to one port in
the same cycle. A bank is built from eight 64-bit register files with one
write and one read port, so a returning line never waits for R and R never
waits for a return. R reads the beat it shows from the bank in the cycle before,
and there is no output buffer.

Each subchannel has two merge buffers. A merge read issues only with a free
buffer, and the buffer is held until its write has fetched it. A partial write
whose merge read was uncorrectable or poisoned is written as the poison line,
never with fresh check symbols, because fresh check symbols would turn bad data
into good-looking data.

Three small arrays of the data path sit in register file macros behind
``cmb_ram_rf``, because in flops they would cost more than the ECC logic. The
read tag FIFO (32 tags of 40 bits) and the write descriptor FIFO (32 of 13
bits) use ``cmb_line_fifo`` with its register file option, whose output comes
one cycle after the pop. The tag is popped as the read word arrives, so both
reach the decoder together. Write descriptors leave their FIFO one cycle before
their fetch, and a shift register of due bits, one per cycle of ``WR_DLY``,
says when. At ``WR_DLY`` 3 the fetch follows the WR directly, so the descriptor
is taken from a register instead. The two merge buffers are eight 64-bit
slices, read in the fetch cycle so that the line arrives together with the
port's write data. The read word and the write word registers are loaded in
every cycle, since an enable would cost a mux per bit and the valid flags say
which cycles count.

Patrol scrub
------------

``cmb_scrub`` walks the line indices below ``CAPACITY`` and offers each line to
the arbiter of its subchannel as a partial write with no strobes and QoS 0.
After each accepted request it waits ``SCRUB_CTRL.INTERVAL`` cycles. The
subchannel bit is the parity of the line bits in a mask that follows from the
map registers alone (the bit ``sc_sel`` picks and the bits ``row_sel`` picks
for the row bits in ``sc_xor``). The scrubber rebuilds that mask one line bit
per cycle while traffic is enabled, so it needs no address mapper of its own.
Its bound checker compares the result with ``cmb_addr_map`` on every request.

The queues treat the scrub as a partial write, so its merge read lands in a
merge buffer. The data path decides at the route stage. A corrected line stays
in the buffer and the scrub's WR writes it back with fresh check symbols. A
clean, uncorrectable or poisoned line is dropped: one cycle later the data path
hands the buffer back and tells the scheduler, which frees the write entry and
clears its dependants as a WR would. The dependency rules give the ordering.
Every later write to the line waits for the scrub's WR or drop, and the merge
read waits for every earlier one, so nothing can write the line between the
scrub's RD and its WR and the write-back never overwrites newer data.

ECC
---

The RS(10,8) code over GF(2^8) has its two check symbols at positions 0 and 1
and corrects one symbol per codeword. In the server build each x4 device
supplies one symbol of every codeword, so a dead device is one symbol error per
codeword and is corrected. The edge build groups each x8 device's byte of a
beat into one symbol, so a dead device hits two symbols per codeword and is
only detected. The line decoder registers the PHY word and decodes it in the
next cycle. Poison is a set of eight different fixed words, chosen so that no
single device stuck at any value can make the whole line read as good.

In the server build the line decoder also checks that all corrected codewords
of a line were corrected at one position, which is what a failed device looks
like. Corrections at two positions are more likely two faults, or a
multi-symbol error that one codeword miscorrected, so the line is reported
uncorrectable. The check ORs and ANDs the four position bits of the corrected
codewords and compares the two, which is a few gates deep.

Initialization, power and reset
-------------------------------

Firmware writes a 64-entry command list through APB and starts it. The list
drives ``dram_reset_n``, sends mode-register writes, ZQ calibration, precharges
and refreshes through the packer's maintenance pick, and ends by enabling
traffic. While it runs the schedulers issue nothing of their own. The list
lives in a 64 x 64 register-file macro with one read and one write port. An
APB write of one word needs the other word of its entry, so the register block
reads the entry in the setup phase of a full-strobe write (or in the extra cycle
that a partial write already takes) and the access phase writes the merged
entry. The bus timing of the list window did not change when the list moved out
of flops.

The power states reuse the list's command path. A second state machine in
``cmb_init_power`` holds the schedulers and hands PDE, PDX, PREA, SRE or SRX to
both subchannels, and the packer places them like list commands, in a cycle of
their own. One idle count serves both timers. It restarts whenever a port holds
work, because every new request shows up in a port first, and it only pauses
while a subchannel alone is busy, so the refreshes that wake power-down and the
patrol scrub requests do not keep the block out of self-refresh. The scrubber's
interval stands still outside the active state (``init_scrub_pause``), so scrub
never wakes the DRAM by itself. A refresh falling due wakes power-down, and
the count, which kept its value, sends the DRAM back as soon as the refresh is
done.

Self-refresh entry waits, with the schedulers free, until the block is idle and
both refresh managers report the debt below its limit with no same-bank round
open. The sequencer then holds the schedulers, closes every bank with PREA and
checks once more before it sends SRE, because an interval can expire while the
banks close. The refresh manager stops its interval on SRE by itself, and the
sequencer keeps it stopped after SRX until tXS has passed
(``init_ref_freeze``), so an exit cannot leave a subchannel past its debt
limit. The exit waits are counted in controller cycles, rounded up from
tXP and tXS, and the timing engine keeps its own exact tCK check on top. The
same counter holds the DRAM in power-down for tPD and in self-refresh for
tCSSR (``POWER_TIM``) before any exit is decided, because it is idle in those
states.

Register commands can be refused. SR_ENTER while the list runs, or a list start
while the DRAM is in or leaving self-refresh, would make the two machines fight
over the command path, so the register block answers those writes with
PSLVERR instead of queuing them.

The block has two resets. The controller reset ``rst_n`` clears every queue,
slot, counter and register, but not the DIMM. The power-on reset ``por_n`` does
the same and also clears the ``dram_reset_n`` flops in ``cmb_init_power``, the
only control flops of the controller that ``rst_n`` does not reach. We AND the
two inputs in front of the controller's synchronizer and give ``por_n`` a
synchronizer of its own, so a controller reset leaves ``dram_reset_n`` where
the list put it and a DIMM that keeps running never sees a reset pulse.
``STATUS.DRAM_RESET_N`` then tells firmware whether to run the power-up list or
the recovery list. APB works right after the synchronized reset is released,
and the AXI ports stay closed until traffic is enabled. The power sequencer
comes out of reset active, whatever state the DIMM is in. The recovery list of
the specification therefore first sends both power exits, which an awake device
ignores, and waits tXS before it closes any bank, so the controller never needs
to know whether the DIMM was asleep when it was reset.

In silicon the controller reset reaches its flops over a short spread of time,
and while it spreads the sequencer's state and entry bits can show any mix of
old and cleared values. SeqWait with op 26 or 31, for example, can pass
through SeqExec with op 24. The pin flops therefore never decode the
sequencer. When an op 24 or 25 entry loads, we compare the level it asks for
with each pin it names and register a one-bit toggle request per pin, which is
set through the op's cycle and enables the pin flop, whose data is its own
inverse. The controller reset can only clear a request, so a reset that lands
in any other cycle leaves the pins alone, and one that lands in the op's cycle
leaves each pin at its old or its new level. A request, or a slot's valid bit,
that catches a wrong value at a clock edge inside the spread is cleared by the
same reset before the next edge, because the reset tree reaches every flop
within a cycle, as its timed release needs anyway. ``make elab`` checks the
structure on the flattened design of every build. Each pin flop must be reset
by ``por_n`` alone, have its enable straight from one flop that ``rst_n``
clears to 0, and take its data from nothing but that flop and itself.

Interrupts
----------

The register block turns error reports, the refresh debt and the end of the
command list into six sticky status bits, cleared by writing 1. The data paths
report every decoded read, so patrol scrub and merge reads raise the error
sources like port reads. The refresh debt source compares the debt itself with
its limit and does not look at the manager's urgency, which the command list
holds back, so a list that keeps refresh out past the limit still raises it. A
status bit that is set in the cycle of its clearing write stays set, so no
event is lost. The corrected-error source compares the 16-bit counter with its
threshold one cycle after the count, to keep the add and the compare in
separate cycles. ``irq`` is a flop, the OR of the enabled status bits.

RAMs
----

=========================  ==================  =========  ===========================
RAM                        Instances (server)  Size       Kind
=========================  ==================  =========  ===========================
Write buffer, per half     8                   32 x 256   single-port macro
Write strobes              4                   32 x 64    register-file macro
Return bank slice          64                  32 x 64    register file (64 x 64)
Return slot fields         4                   32 x 33    register file (32 x 46)
Return slot successor      4                   32 x 5     register file (32 x 46)
Command list               1                   64 x 49    register-file macro (64 x 64)
Queue payload              4                   32 x 46    register file (32 x 46)
Queue row                  4                   32 x 17    register file (32 x 46)
Open rows                  2                   32 x 17    register file (32 x 46)
Read tag FIFO              2                   32 x 40    register file (32 x 46)
Write descriptor FIFO      2                   32 x 13    register file (32 x 46)
Merge buffer slice         16                  2 x 64     register file (64 x 64)
=========================  ==================  =========  ===========================

Budgets
-------

An idle page-hit read, with cycle 0 the AR handshake:

=====  ==========================================
Cycle  Stage
=====  ==========================================
1      split and address map
2      arbiter grant
3      queue insertion, hazard compare, row hit
4      eligibility
5      select
6      pack into the slot output register
7      RD on ``phy_slot``
7+L    read word at the block, registered (L is ``RD_LAT``)
8+L    decoded and written into the port's return bank
9+L    picked for R and read from the bank
10+L   first R beat valid
=====  ==========================================

The target is at most 10 cycles beyond L, which this meets with no cycle
spare. The cycle of the bank read was the spare one. The row must
still be open, which the open-page policy and its timeout provide.

=============================================  ============  ==========
Unit group                                     Server cells  Edge cells
=============================================  ============  ==========
Ports with mappers                             48,000        22,000
Port arbiters                                  8,000         3,000
Queues and schedulers                          56,000        26,000
Bank and timing engines                        20,000        20,000
Packers                                        4,000         4,000
Refresh and row hammer                         8,000         8,000
Data paths with ECC, merge and scrub           28,000        28,000
Init, power, registers, error log, interrupt   8,000         8,000
Total                                          180,000       119,000
=============================================  ============  ==========

Two-channel build
-----------------

The two-channel build joins two DDR5 channels behind eight AXI4 ports and
interleaves lines over them, so that one stream uses both. It is the same RTL
with ``Channels`` = 2 beside ``Edge`` = 0, built from ``rtl/cmb_ddrc_dual.f``,
and the server and edge builds keep their ports, behaviour and figures. We kept
the rule that a subchannel is a memory of its own, so a channel is just two
subchannels and a reset pin. Subchannel s is local subchannel s % 2 of channel
s / 2, and nothing below the arbiter knows about channels except the data path,
which takes its PHY delays from its channel.

=============================  ===================  ==========================
Item                           Server build         Two-channel build
=============================  ===================  ==========================
Channels, subchannels          1, 2                 2, 4
AXI ports                      4                    8
AXI address, line index        36 bits, 30 bits     37 bits, 31 bits
Write buffer per port          32 lines             16 lines per channel
Return banks per port          2 of 32 lines        4 of 32 lines
Heads per arbiter              8 and the scrubber   16 and the scrubber
Peak                           2 lines per cycle    4 lines per cycle
Synthesized cells (no macros)  below 250,000        below 500,000
=============================  ===================  ==========================

Every subchannel keeps its own address mapper, arbiter, queues, scheduler,
timing engine, packer, refresh manager and data path, unchanged but for the
wider port index and a ``ScIndex`` of 0 to 3. What is shared is what was
shared before: the ports, ``cmb_bw_cap``, the patrol scrubber, the register
block and ``cmb_init_power``. Both channels hold the same DIMM type, so every
timing, refresh and row-hammer register is shared, and only ``RD_LAT`` and
``WR_DLY`` are kept per channel (``PHY_DLY`` and ``PHY_DLY1``), because the two
PHYs are trained apart.

Interleaving
~~~~~~~~~~~~

The port works out the channel bit exactly as it works out the subchannel bit,
as the parity of the line address under a mask folded from ``MAP_CH.CH`` and
the row selects under ``XOR_CH``. Both masks are built in the same 17 cycles
after traffic is enabled, so the ports open no later than before. The two bits
pick one of four FIFO pairs, index 2 x ch + sc. Behind the arbiter each
subchannel's mapper simply leaves both bits out of the bank, row and column,
so each subchannel sees a quarter of the capacity. The map is one-to-one as
long as the selects differ, because the XOR masks only cover row bits, which
are selected bits themselves. Firmware picks the interleave granularity by its
choice of bit, and a high channel bit with no XOR gives two channels that are
not interleaved at all.

The map registers, ``MAP_CH`` and ``XOR_CH`` included, are refused while
traffic is enabled or the block is busy, as they always were, so the ports,
the scrubber and the four mappers can never use two different maps. A map
change in self-refresh with traffic enabled would otherwise leave the ports on
the old folded mask while the mappers dropped a new bit, and two lines would
land on one DRAM location (design review, Review of the two-channel build,
row 23).

Storage in the port
~~~~~~~~~~~~~~~~~~~

The write buffer is split by channel, 16 lines for each, and each half keeps
the strobes of its own lines. A write line takes a free line in the buffer of
its channel, and the request's ``wbuf`` field carries the channel in bit 4 and
the line in bits 3:0. The fetch rule applies inside each channel unchanged:
local subchannel s of a channel fetches port p only when cycle + p + s is even.
The two channels can therefore fetch one port in the same cycle, and they need
to, because a fetch cannot wait once its WR is on the slots. Each fetch reads
only its own channel's RAMs and strobes and has a read path of its own toward
the subchannels of that channel, so the two never meet. A shared strobe table
would have let one channel's merge take the other channel's strobes and write
wrong bytes under fresh check symbols (row 20 of the same review).

The return storage grows to one bank of 32 lines per subchannel, and slot s
keeps its line at entry s of the bank of the subchannel that serves it, as
before. All four subchannels can then write into one port in the same cycle,
every returning line goes to its bank entry, and R reads each beat from the
bank as it does in the other builds. There is no output buffer and no direct
path that four returning lines could overrun (row 19). A port keeps 32 reads
outstanding whatever subchannels they go to. We paid for that with two more
banks per port, because banks of 16 lines with paired slots would have
stopped a port at 16 reads on one subchannel (row 21).

Arbitration and caps
~~~~~~~~~~~~~~~~~~~~

Each arbiter picks among sixteen FIFO heads and the scrubber with the same
single comparison matrix, so the pick only grows by its width. The bandwidth
caps still live in one place. ``cmb_bw_cap`` adds up a port's grants from all
four arbiters, and when the port has fewer lines left in its window than
arbiters that may grant it, only that many arbiters may, chosen by the
rotation and the turns as in the one-channel builds. With L lines left and no
turn of the port, the arbiters of the L subchannels from the rotation position
on may grant it, and the rest are capped for that cycle.

We let the rotation advance every cycle rather than on each grant. Advancing
on grants would leave it stuck on a subchannel whose queue is full, and that
queue would hold a capped port's last lines away from the other three
subchannels for as long as it stayed full. Advancing every cycle, each
subchannel gets its turn within four cycles and the window still never
overshoots.

Scrub, initialization and errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scrubber walks the whole capacity, 2^31 lines at reset, and builds the
channel mask beside the subchannel mask, so each line goes to the one of four
arbiters that the map gives it. One command list serves both channels. Its
subchannel mask grows to four bits, the new high bits taking the two reserved
bits of the entry, so single-channel lists keep their encoding. A DRAM-reset
entry drives the pin of each channel that its mask names, and of every channel
when it names none. Power-down and self-refresh cover the whole block. The
sequencer waits until every refresh manager allows self-refresh, sends each
command to all four subchannels, and wakes both channels on any new work, so
one channel never sleeps while the other serves traffic. The error log and the
counters record the channel with the subchannel.

Timing and size
~~~~~~~~~~~~~~~

No pipeline stage is added, so the idle page-hit budget above holds as it is.
The build must meet 333 MHz on ASAP7 and stay below 500,000 cells, and its
targets are those of the server build over four subchannels and eight ports,
measured with same-bank refresh and patrol scrub on. The 512-bit paths between
the four subchannels and the eight ports cross unit boundaries, so they are
timed by the static timing of the whole flat netlist, and the port's layout
constrains its pins with the delays that netlist shows.
