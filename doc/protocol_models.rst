Protocol models
===============

Two Murphi models check the ordering rules of the block before and beside the RTL. The port model
covers the return slots of one AXI port, where reads with one ID split across both subchannels must
leave in AR order. The pipeline model covers one subchannel's insertion, hazard and issue pipeline,
where the queues read the write queue's hazard state at insertion and change it at issue. Both run
under rumur with ``make model``, which compiles the generated C with ``-O2 -mcx16 -pthread`` and
fails if a model reports an error, a violated liveness property, or runs past 300 s.

Each model takes one rule per clock cycle. The rule's parameters are every input and free choice of
that cycle, so each cycle sees every combination the plan allows. Idle fields are undefined in every
rule, which keeps equal states equal.

Results
-------

Measured by ``make model`` with other jobs sharing the host, so an idle host is faster.

.. list-table::
   :header-rows: 1

   * - run
     - configuration
     - states
     - rules fired
     - time
   * - ``cmb_port``
     - 3 slots, 2 IDs, 2 subchannels
     - 6,835
     - 56,677
     - 7 s
   * - ``cmb_pipe``
     - 2 read and 2 write entries, 2 lines, every request kind
     - 109,599
     - 612,795
     - 53 s
   * - ``cmb_pipe_starvation``
     - 3 read and 3 write entries, 3 lines, partial writes only
     - 215,853
     - 860,256
     - 157 s

All three runs end with no error. Each model also has a constant that switches off one rule of the
plan, and with it switched off the model finds the counterexample given below.

Port model
----------

``model/cmb_port.m`` holds one port with three return slots, two AXI IDs and two subchannels. Each
slot stores its ID, a head flag, a youngest flag, a link to the next slot of its ID and the line
data once it has arrived. The model's IDs stand for the RTL's ID keys, since the RTL chains slots
by key. In a cycle the port can accept one AR line (a read to either subchannel, or a line outside
the capacity, which gets a slot marked complete with DECERR at once), each subchannel can return
any one of the lines it holds, the line on R can send its last beat, and a ready head can be picked
for R when R is empty or its line is finishing. RREADY is free in every cycle.

An accepted line takes the lowest free slot and links behind the slot of its ID that is marked
youngest. A slot picked for R in that cycle is left out of the match, so the new line is head at
once. A picked slot gives up its head and youngest flags at once, and its linked successor, read
from the link in that cycle, becomes head at the end of the next cycle, as the RTL's next-index
register file delivers it. The picked slot stays on R and is free from the cycle after its last
beat.

The model checks the following:

* Ownership. Every waiting slot has exactly one request in flight on exactly one subchannel, and
  the waiting slots of every ID form one chain from a single head (or the successor about to take
  over) through its links to a single youngest slot, visiting each of them once. The slot on R
  belongs to no chain.
* Data. A returned line must land in a waiting slot, and a line picked for R must carry the
  address of the oldest outstanding AR line of its ID.
* Order. The same check, against a reference list of each ID's lines in AR order, gives same-ID
  order across both subchannels.
* Deadlock. A liveness property requires that from every reachable state a state with every slot
  free can be reached.

A message that a state does not expect (a return to a slot that is not waiting, a pick of a slot
that is not a ready head) is an error.

Decisions where the plan is silent:

* The link is stored in the older slot, so a picked slot names its successor. The youngest flag
  tells whether a link exists.
* A slot freed in a cycle can be reserved from the next cycle on.
* A line is named by the slot it reserved, and the subchannel returns that name with the data, so
  the model needs no address counter.
* Lines of different IDs are not interleaved on R. A line keeps R from its first beat to its last.

The model leaves out the return banks (a line's data is kept in its slot), write responses, burst splitting (a burst is a run of lines with one ID) and the
slot count of 32. Three slots is the smallest number in which a freed slot can be reused while two
other lines of one ID wait.

Pipeline model
--------------

``model/cmb_pipe.m`` holds one subchannel with these tables:

.. list-table::
   :header-rows: 1

   * - table
     - contents
   * - read queue
     - valid, merge flag, line, dependency (write index), partner write of a merge read
   * - write queue
     - valid, kind (full, partial, scrub), line, dependency, latest-for-line flag, merge state
       (waiting, ready, drop), merge buffer
   * - merge buffers (2)
     - busy, owning write, filled, fresh
   * - stage one register
     - eligibility of every entry, computed from last cycle's state
   * - stage three register
     - the entry picked last cycle, now at the packer
   * - age order
     - queued entries, oldest first
   * - bank
     - closed, or the open row

Lines 0 to n-2 sit in row 0 of one bank and the last line in row 1. In a cycle the arbiter can
present a read, a full write, a partial write (inserted with its merge read) or a scrub for any
line. Stage two may pick any entry whose registered eligibility is set, that is still queued and
is not in stage three, so every selection order is covered. The packer may place or withhold the
stage three entry, because withholding stands for any timing rule. A PRE or ACT can go out in a
cycle without a CAS.

Insertion compares the line once against the write entries marked latest for their line. A read
records the match, a write records it and takes the latest mark, and a merge read records the same
write as its partner. A write that is broadcast in the insertion cycle is not recorded. The WR
issue, or the drop of a clean scrub, broadcasts the write index and clears every dependant, and the
entry is freed at the end of that cycle.

Data is kept as versions. Each line counts the versioned writes (full and partial) still ahead of
memory, each write carries its place in that count, and each read records the count at insertion.
A WR moves every version of its line down by one and marks the line's filled merge buffers stale.
The model checks the following:

* Ownership. Dependencies point to a queued write of the same line, each busy line has exactly one
  latest write, each merge buffer has exactly one owner and each waiting merge exactly one merge
  read, stage three holds a queued entry, and the age order holds every queued entry once.
* Data. A plain read must find every write inserted before it in memory. A partial write or scrub
  must be written from a merge buffer that is filled and that no other write has overtaken.
* Order. A write must be the next versioned write of its line when its WR issues, so writes to one
  line reach memory once each, in insertion order.
* Deadlock. A liveness property requires that the queues can always drain.

Decisions where the plan is silent:

* A partial write or scrub is eligible only once its merge data is in the buffer.
* The buffer is taken when stage two picks the merge read and is kept if the packer withholds it.
  Stage two rechecks for a free buffer, because the registered eligibility is a cycle old.
* Stage two qualifies registered eligibility with the entry's current valid bit, so a stale bit of
  a freed entry is never used.
* A scrub's drop uses the issue broadcast in a cycle with no WR, so one broadcast per cycle is
  enough.
* An entry asks the bank for its row (ACT to the oldest such entry, PRE when one misses the open
  row) only when nothing but the row holds it back. A merge read asks only if it owns a buffer or
  one is free.

The model leaves out the read and write batching with its watermarks and caps, the timing engine
and bank and bank group masks (all covered by the packer's freedom to withhold), refresh and page
timeout precharges, the ECC outcome of merge reads other than a scrub's clean or corrected result,
poisoning, and the read data path after the RD. It checks at queue sizes of two and three, not 32.

The second run, ``cmb_pipe_starvation``, is the same file with three entries per queue, three lines
and only partial writes presented. It is generated by ``make model`` and is the smallest case in
which two younger merge reads can hold both buffers while an older partial write to another row
waits.

Counterexamples
---------------

**Slot chain race** (port model, ``PICKED_EXCLUDED`` false). A DECERR line with ID 0 takes slot 0
and is complete at once. In the cycle slot 0 is picked for R, a new read with ID 0 is accepted into
slot 1 and links behind slot 0, which is still marked youngest. Slot 0 was the youngest when picked,
so it names no successor, ID 0 has no head and slot 1 never goes to R. The rule was kept: the
picked slot is excluded from the match and the new line becomes head at once.

**Broadcast race** (pipeline model, ``BROADCAST_EXCLUDED`` false). A full write W0 to line 1 is
inserted, its row is opened and it is picked. In the cycle its WR issues, a second full write W1 to
line 1 is inserted, matches W0 as latest and records it. W0 is freed after the broadcast, so W1
holds a dependency on a free entry and waits for a write that never comes (or, after the index is
reused, for an unrelated one). The rule was kept as planned: an entry inserted in the broadcast
cycle does not record the write being broadcast, and it still takes the latest mark.

**Merge buffer starvation** (starvation run, ``BLOCKED_MERGE_IDLE`` false). A partial write P0 to
line 2 (row 1) is inserted, then partial writes P1 to line 0 and P2 to line 1 (row 0). Row 0 is
open, so the merge reads of P1 and P2 are picked and take both buffers. The bank is precharged. The
oldest entry asking for a row is P0's merge read, so the ACT opens row 1, but P0 has no buffer. The
merge reads of P1 and P2 need row 0 and never issue, so their buffers are never freed, and PRE and
ACT to row 1 repeat forever. The rule was settled as above: a merge read that can get no buffer does
not ask for ACT or PRE, so the ACT goes to row 0, P1 and P2 finish and free their buffers, and P0
follows.

Cases for the testbench
-----------------------

Each case is a top-level directed test. The reference model supplies the expected data.

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
     - expected
   * - last beat meets a new link
     - On one port, issue a read with ID 1 to an address outside the configured capacity, then hold
       RREADY so that its last R beat is accepted in the same cycle as the AR handshake of a second
       read with ID 1 to a valid address. Then issue a third read with ID 1 once the first slot is
       free, and repeat the pattern with the second read's last beat.
     - The first read gets DECERR on both beats, the second and third return their data with OKAY
       in AR order, and R never stalls with data waiting.
   * - same-ID reads across subchannels, last beat race
     - Issue three reads with one ID whose lines map to subchannel 1, 0 and 1, with the first line a
       page miss and the others page hits, and time a fourth read with the same ID to be accepted
       in the cycle the first line's last beat leaves.
     - All four lines return in AR order with their own data, and the fourth read completes.
   * - write inserted in the WR cycle of a write to the same line
     - Write line A (full strobes), then issue a second full write to line A so that its queue
       insertion falls in the cycle the first write's WR is placed (sweep the AW gap over a range
       of cycles). Follow with a read of line A.
     - Both writes reach the DIMM model once, in AW order, the read returns the second write's
       data, and the second write's B arrives within the cycle watchdog.
   * - read inserted in the WR cycle
     - As above, but the second request is a read of line A.
     - The read returns the first write's data and completes within the watchdog.
   * - scrub dropped in an insertion cycle
     - Enable patrol scrub on a clean line A and sweep a write to line A across the cycles around
       the scrub's drop.
     - The write reaches the DIMM once and a later read returns its data.
   * - older partial write to another row
     - With one bank's row R0 open, issue a partial write to row R1 of that bank, then partial
       writes to two different lines of row R0, with no other traffic.
     - All three writes complete within the watchdog, and a read of each line returns its merged
       bytes.
