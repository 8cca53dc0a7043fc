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
                                       order in its return slots, holds write data and
                                       returned lines in single-port RAMs, drives B and R
``cmb_addr_map``       one per port    Bit selection of subchannel, bank group, bank, row
                                       and column, XOR of row bits into the bank bits,
                                       capacity check
``cmb_port_arb``       one per sc      One insertion per cycle from the ports' FIFOs
``cmb_sched``          one per sc      Read and write queues (``cmb_txn_queue``), hazards,
                                       row-hit tracking, three-stage selection
``cmb_bank_timing``    one per sc      Bank state and every DRAM timing counter
``cmb_slot_packer``    one per sc      Places the picks into eight slots, last legality check
``cmb_refresh_rh``     one per sc      Refresh interval and debt
``cmb_datapath``       one per sc      Write fetch, merge and encode, read decode and
                                       routing, merge buffers, read tag FIFO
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
to one read line and one write line per cycle. The address mapper picks every
mapped bit from the line address by a register selector and then folds selected
row bits into the subchannel, bank-group and bank bits, which spreads a stream
that strides through rows over all banks. The request lands in one of four small
FIFOs (read or write, subchannel 0 or 1), so a full queue on one subchannel never
holds up the other.

A read line first reserves one of the port's 32 return slots. The slot records
the AXI ID, a stored head flag and whether it is the youngest line of its ID. A
new line links behind the youngest slot of the same ID, and becomes head if
there is none. Note that a slot sending its last beat in the same cycle is left
out of that match, because otherwise the new line would link behind a slot that
is about to be freed and reused, and two slots of one ID could end up waiting
on each other.

Write beats are gathered in a one-line assembly register and written to the
32-line write buffer in one access. A line with all 64 strobes set is a full
write. Anything else is a partial write and keeps its strobes in a four-entry
table. The write line request leaves once its data is in the buffer, and B goes
out in AW order when every line of the burst has entered a subchannel queue.

Each subchannel's arbiter takes at most one line per cycle from the ports'
FIFO heads, round-robin over ports and directions in this release. It counts
queue space itself, and a partial write needs a read entry too, for its merge
read.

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
updates its counters from the exact slots used at the end of that cycle.
Eligibility therefore lags issue by two cycles. Stage two masks every bank
picked in the two previous cycles (and the bank group, for CAS and ACT), and
the packer has the last word. It checks every pick against the timing state
and against what it has already placed in the same cycle, and withholds any
command that would break a rule. A withheld command stays queued and costs a
retry, never a violation.

The timing engine keeps every constraint as DRAM clocks (tCK) remaining,
eight per controller cycle. Per bank it holds the open row and the earliest ACT,
CAS and PRE; per bank group tRRD_L, tCCD_L and tWTR_L; across the subchannel
tRRD_S, tCCD_S, tWTR_S, the read-to-write turnaround and a four-deep tFAW window.
A command is eligible in a cycle when its earliest slot plus its slot occupancy
fits in eight.

The first scheduler is in order. It serves the oldest entry of the current
direction with its PRE, ACT and CAS. The direction turns to writes at the high
watermark or when no read is queued, and back at the low watermark or when no
write is queued, with a starvation cap so that neither direction holds the bus
forever. Turns are decided on requests that are free of dependencies and buffer
waits, never on DRAM timing. After a turn the scheduler keeps the new direction
until one of its CAS commands has gone out, because right after a write burst
no read meets tWTR for several cycles, and a rule that turned back at once
would let a steady write stream hold off every read.

Pages stay open. A bank is closed when a miss to it waits and no queued entry
hits its row, for refresh, or after the page timeout. A CAS carries
auto-precharge when it is the last queued hit to its row and a miss waits. A
close-page mode puts auto-precharge on every CAS without a further queued hit.

Refresh
-------

The refresh manager counts the interval in controller cycles and keeps the
debt. The request stays raised until a REFab is placed, like the refresh counter
of the reference paper (A Design of DDR SDRAM Controller, section 2.2). Below
the postponement limit the scheduler sends the refresh when nothing is queued
for the subchannel. At the limit the request is urgent: no new ACT, the banks
are closed, and the REFab goes out before the next interval, so the debt never
passes its limit.

Same-bank refresh is not built yet. When it is, its debt is counted in whole
rounds of four REFsb, one per bank index, with a done flag per index. No index
gets a second REFsb before all four have had one, because the device advances
its row counter only after the full set, and a debt kept per index would let
one busy index fall behind while a quiet one is refreshed twice for nothing.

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

A RD pushes a tag (port and return slot, or merge buffer) into the read tag
FIFO. The word that comes back ``RD_LAT`` cycles later is decoded and goes to
the port's return bank for that subchannel, or to a merge buffer. Each port has
one return bank per subchannel, so both subchannels can deliver to one port in
the same cycle, and subchannel writes always win the bank. The R side reads
whole lines into a two-line output buffer in free bank cycles, and a returning
line that heads its ID chain goes straight into an empty output buffer.

Each subchannel has two merge buffers. A merge read issues only with a free
buffer, and the buffer is held until its write has fetched it. A partial write
whose merge read was uncorrectable or poisoned is written as the poison line,
never with fresh check symbols, because fresh check symbols would turn bad data
into good-looking data.

ECC
---

The RS(10,8) code over GF(2^8) has its two check symbols at positions 0 and 1
and corrects one symbol per codeword. In the server build each x4 device
supplies one symbol of every codeword, so a dead device is one symbol error per
codeword and is corrected. The edge build groups each x8 device's byte of a
beat into one symbol, so a dead device hits two symbols per codeword and is
only detected. The decoder is one register stage. Poison is a set of eight
different fixed words, chosen so that no single device stuck at any value can
make the whole line read as good.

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
tXP and tXS, and the timing engine keeps its own exact tCK check on top.

Register commands can be refused. SR_ENTER while the list runs, or a list start
while the DRAM is in or leaving self-refresh, would make the two machines fight
over the command path, so the register block answers those writes with
PSLVERR instead of queuing them.

A reset clears every queue, slot, counter and register, but not the DIMM. APB
works right after the synchronized reset is released, and the AXI ports stay
closed until traffic is enabled. The power sequencer comes out of reset
active, whatever state the DIMM is in. The recovery list of the specification
therefore first sends both power exits, which an awake device ignores, and
waits tXS before it closes any bank, so the controller never needs to know
whether the DIMM was asleep when it was reset.

Interrupts
----------

The register block turns error reports, the refresh debt and the end of the
command list into six sticky status bits, cleared by writing 1. A status bit
that is set in the cycle of its clearing write stays set, so no event is lost.
The corrected-error source compares the 16-bit counter with its threshold one
cycle after the count, to keep the add and the compare in separate cycles.
``irq`` is a flop, the OR of the enabled status bits.

RAMs
----

=========================  ==================  =========  ===========================
RAM                        Instances (server)  Size       Kind
=========================  ==================  =========  ===========================
Write buffer               4                   32 x 512   single-port macro
Return bank                8                   32 x 512   single-port macro
Command list               1                   64 x 49    register-file macro (64 x 64)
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
7+L    read word at the block (L is ``RD_LAT``)
8+L    decoded, registered
9+L    routed into the port's R output buffer
10+L   first R beat valid
=====  ==========================================

The target is at most 10 cycles beyond L, so there is no spare cycle. The
row must still be open, which the open-page policy and its timeout provide.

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
