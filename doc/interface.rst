Cumbrae-DDRC interface specification
====================================

Cumbrae-DDRC connects up to eight AXI4 masters to one or two DDR5 RDIMM
channels, each of two independent 40-bit subchannels. Toward the PHY it
presents eight decoded command slots per controller cycle and one 640-bit data
word per subchannel. This document gives everything that can be seen at the
ports and registers. A testbench written from it, with no knowledge of the RTL,
must be able to predict every response and check every command on the PHY
side.

A 64-byte line is the unit of storage. Every AXI access is cut into the lines it
touches, and each line lives on exactly one subchannel of one channel as one
BL16 burst protected by eight RS(10,8) codewords.

Builds
------

Three builds come from one source, selected by the top-level parameters
``Edge`` and ``Channels``. Each has its own file list, and all three lists name
the same sources.

============================  =========================  ========================  ========================
Item                          Server build               Edge build                Two-channel build
============================  =========================  ========================  ========================
Top parameters                ``Edge=0, Channels=1``     ``Edge=1, Channels=1``    ``Edge=0, Channels=2``
File list                     ``rtl/cmb_ddrc_server.f``  ``rtl/cmb_ddrc_edge.f``   ``rtl/cmb_ddrc_dual.f``
AXI ports                     4                          2                         8
Channels, subchannels         1, 2                       1, 2                      2, 4
AXI address                   36 bits                    36 bits                   37 bits
DRAM devices per subchannel   10 x4                      5 x8                      10 x4
Symbol mapping                x4 chipkill                x8, one symbol per beat   x4 chipkill
Failed device                 corrected                  detected (SLVERR)         corrected
Read and write queue entries  32 and 32 per subchannel   16 and 16 per subchannel  32 and 32 per subchannel
Banks per subchannel          32 (8 groups of 4)         32 (8 groups of 4)        32 (8 groups of 4)
Column bits per line          7 (column 10:4)            6 (column 9:4)            7 (column 10:4)
Write buffer per port         32 lines                   32 lines                  16 lines per channel
Return slots per port         32                         32                        32
============================  =========================  ========================  ========================

One controller clock ``clk`` runs at 333 MHz, one eighth of the DRAM clock, and
APB shares it. Every shipped build has one rank, and the rank field of every
slot is zero. ``Channels`` = 2 is built only with ``Edge`` = 0.

Subchannels are numbered across the whole block. Subchannel s belongs to
channel s / 2 and is local subchannel s mod 2 of that channel, so channel 0
holds subchannels 0 and 1 and channel 1 holds subchannels 2 and 3. In the
single-channel builds subchannels 0 and 1 form channel 0. What this document
says of a subchannel holds for each subchannel of the build. Both channels hold
DIMMs of one type, so every DRAM timing, refresh and row-hammer register
applies to both, and only the PHY delays are kept per channel (see PHY
interface).

Top-level ports
---------------

The top has the localparams ``NumPorts`` (4, 2 or 8), ``NumSc`` (2 x
``Channels``) and ``AddrW`` (36, or 37 in the two-channel build). Per-port
signals are packed arrays indexed by port, per-subchannel signals are indexed
by subchannel (0 to ``NumSc`` - 1), and per-channel signals by channel.

=========================  =========  ============================  ==============================================
Port                       Direction  Width                         Meaning
=========================  =========  ============================  ==============================================
``clk``                    in         1                             Controller clock
``rst_n``                  in         1                             Controller reset, asynchronous, active low
``por_n``                  in         1                             Power-on reset, asynchronous, active low.
                                                                    Resets the controller and the DRAM reset
``s_axi_aw*``              in/out     ``NumPorts`` x field          AW channel: valid, ready, id (8), addr
                                                                    (``AddrW``), len (8), size (3), burst (2),
                                                                    lock, cache (4), prot (3), qos (4)
``s_axi_w*``               in/out     ``NumPorts`` x field          W channel: valid, ready, data (256), strb (32),
                                                                    last
``s_axi_b*``               out/in     ``NumPorts`` x field          B channel: valid, ready, id (8), resp (2)
``s_axi_ar*``              in/out     ``NumPorts`` x field          AR channel, same fields as AW
``s_axi_r*``               out/in     ``NumPorts`` x field          R channel: valid, ready, id (8), data (256),
                                                                    resp (2), last
``psel`` ... ``pslverr``   in/out     APB4                          PSEL, PENABLE, PWRITE, PADDR (12), PWDATA (32),
                                                                    PSTRB (4), PPROT (3), PRDATA (32), PREADY,
                                                                    PSLVERR
``phy_slot``               out        ``NumSc`` x 8 x               Command slots of the cycle per subchannel
                                      ``cmb_slot_t``
``phy_wrdata``             out        ``NumSc`` x 640               Write word per subchannel
``phy_wrdata_valid``       out        ``NumSc``                     Write word valid
``phy_rddata``             in         ``NumSc`` x 640               Read word per subchannel
``phy_rddata_valid``       in         ``NumSc``                     Read word valid
``dram_reset_n``           out        ``Channels``                  DRAM reset per channel, driven by the command
                                                                    list, low after ``por_n``. Bit c resets the
                                                                    DIMM of channel c (subchannels 2c and 2c + 1)
``irq``                    out        1                             Interrupt, level, registered (see Interrupts)
=========================  =========  ============================  ==============================================

In the server and edge builds ``AddrW`` is 36, ``NumSc`` is 2 and
``dram_reset_n`` is one bit wide.

Where a rule below depends on the cycle number, cycles are counted from 0 in
the first cycle in which the controller is out of reset. That cycle begins at
the second rising edge of ``clk`` after the later of ``rst_n`` and ``por_n``
is released, because the release passes a two-flop synchronizer.

AXI behaviour
-------------

Every port is an AXI4 slave with a 256-bit data bus, ``AddrW``-bit addresses
and 8-bit IDs. AR and AW are accepted independently. The ready signals
``awready``, ``wready`` and ``arready`` are low during reset and stay low until
traffic is enabled (``CTRL.TRAFFIC_EN``), so no port accepts a transfer while
the logic behind it is held. Each port then derives its subchannel hash, and in
the two-channel build its channel hash, from the map registers, so ``arready``
and ``awready`` stay low for the first 17 cycles in which traffic is enabled,
in every build. A port derives them after reset and after any cycle in which
traffic was disabled while it held no work. A port whose traffic is enabled
again while it still holds work keeps its hashes and accepts at once.

Clearing ``CTRL.TRAFFIC_EN`` stops only new AR and AW handshakes. Bursts
already accepted run to completion: their read lines are returned, ``wready``
stays open for the W beats of every accepted AW, and their B responses are
sent. Once the master has delivered those W beats, ``STATUS.IDLE`` is therefore
reached with traffic disabled. The map registers may change only while traffic
is disabled and ``STATUS.IDLE`` is set, because a port keeps the hashes of
bursts it is still splitting and derives new ones only when it is idle (see
Address map).

Bursts
~~~~~~

INCR (1 to 256 beats), WRAP (2, 4, 8 or 16 beats) and FIXED (1 to 16 beats)
bursts of every size from 1 to 32 bytes are supported, including narrow and
unaligned transfers. A burst is cut into the 64-byte lines it touches, in beat
order. Byte lanes follow the AXI rules, so a narrow beat uses the lanes of its
address within the 32-byte bus.

* A FIXED write of N beats is written as one line in which later beats override
  earlier ones, byte by byte.
* A FIXED read reads its line once and returns that data on every beat.
* A WRAP burst that starts in the middle of a line and spans more than one line
  touches its start line twice, first and last, and each run of beats is its
  own line request. A 64-byte WRAP write that starts inside a line is also two
  requests to that line (for example 4 beats of 16 bytes from offset 16 give
  the runs 16 to 63 and 0 to 15), while such a read is one.
* W beats are accepted only from the cycle after their burst's AW handshake,
  and the number of W beats comes from AWLEN. WLAST is not checked, and
  strobes outside a narrow beat's own byte lanes are ignored.
* Reserved burst type 3 is treated as INCR. A burst that crosses a 4 KB boundary
  is not checked, and its addresses simply continue.
* Exclusive accesses (``AxLOCK`` = 1) are treated as normal accesses and are
  answered OKAY, never EXOKAY, so the master sees the exclusive fail.
* ``AxCACHE`` and ``AxPROT`` are ignored. ``AxQOS`` is carried to the arbiter.

Outstanding reads
~~~~~~~~~~~~~~~~~

Each port holds 32 return slots, one per outstanding read line, in every
build. A read line is released toward a subchannel only after it has reserved
a slot, so returning data always has a place and the read data path never
stalls. A burst longer than the free slots simply waits for them. The slots
are not divided among subchannels. In the two-channel build all 32 may wait on
one subchannel, and all four subchannels may deliver a line to one port in the
same cycle. Every line that returns is kept until its last beat has left on R,
in the order given under Ordering, whatever else returns in that cycle.

Write buffer
~~~~~~~~~~~~

A write line takes a line of its port's write buffer when its first W beats are
stored, and frees it when its data is fetched for its WR. A line out of range
takes none. The
server and edge builds have one buffer of 32 lines per port. In the two-channel
build each port has a buffer of 16 lines for each channel (32 in all), and a
line takes its place in the buffer of the channel that the address map gives
it. Each channel's buffer keeps the strobes of its own lines, so partial writes
from one port to both channels merge correctly even when both are fetched in
the same cycle.

W beats are taken in order. When the buffer of the channel of the line that
the next beat belongs to is full, ``wready`` stays low until that buffer frees
a line, and the lines behind it wait as well, whatever their channel. A port
never holds W for lack of buffer space while that channel's buffer has a free
line. For example, a port whose buffers are empty takes the W beats of 16
lines to channel 0 and 16 lines to channel 1, in any interleaving, while the
write queues have room, whether or not a WR has gone out meanwhile. A 17th line
to one channel may then wait for a WR of that channel.

Responses
~~~~~~~~~

=============================================  ===============================================
Case                                           Response
=============================================  ===============================================
Normal read line, clean or corrected           RRESP OKAY on every beat of that line
Read line uncorrectable or poisoned            RRESP SLVERR on every beat of that line
Read line at or above ``CAPACITY``             RRESP DECERR on every beat of that line, data 0
Write burst with every line in range           BRESP OKAY
Write burst with any line at or above          BRESP DECERR. Out-of-range lines are dropped
``CAPACITY``                                   after their W beats are taken. In-range lines
                                               of the same burst are written.
=============================================  ===============================================

The line index is ``addr[35:6]``, or ``addr[36:6]`` in the two-channel build,
and a line is out of range when its index is at or above ``CAPACITY``. RLAST
marks the last beat of each read burst. B is sent, in AW order per port, once
every line of the burst has been accepted into a subchannel queue (or dropped
as out of range).

Address map
-----------

Each line index L is mapped by bit selection. Every bit of a line's DRAM
location takes one bit of L, named by a 5-bit select in the map registers,
whose fields and reset values are given in the register reference. The
selected bits are the subchannel bit (``MAP_SEL0.SC``), the channel bit
(``MAP_CH.CH``, two-channel build only), three bank group bits, two bank bits,
seven column bits and 17 row bits. A select of 31 gives a constant zero in
every build. The single-channel builds have no line bit 30, because their
address has 36 bits, so a select of 30 gives zero there too.

The row is taken first, row bit i being L[``ROWi``]. The channel, subchannel,
bank group and bank bits are then each XORed with the parity of the row bits
under their own 17-bit mask:

* ch = L[``CH``] XOR parity(row AND ``XOR_CH``)
* sc = L[``SC``] XOR parity(row AND ``XOR_SC``)
* bg bit i = L[``BGi``] XOR parity(row AND ``XOR_BGi``), for i = 0 to 2
* ba bit i = L[``BAi``] XOR parity(row AND ``XOR_BAi``), for i = 0 and 1
* column bits 10:4 = L[``COL6``] ... L[``COL0``], and column bits 3:0 are zero

The line goes to subchannel 2 x ch + sc, which is sc in the single-channel
builds, and there to bank group bg, bank ba, the row and the column. Its RD and
WR carry the column as given under Command slots. The channel and subchannel
bits are not part of the location within the subchannel, so in the two-channel
build each subchannel holds a quarter of the capacity.

The map is one-to-one when the selects name different line bits, because the
XOR masks cover row bits only and every row bit is itself a selected bit.
Choosing such selects, and selects that cover every line bit below
``CAPACITY``, is up to firmware, and the block does not check them. With a map
that is not one-to-one two lines share a DRAM location, and the per-byte rule
under Ordering no longer holds.

The ports, the patrol scrubber and every subchannel use the map in force when
traffic was enabled. A write to a map register (``MAP_SEL0`` to ``XOR_BA1``,
and ``MAP_CH`` and ``XOR_CH`` in the two-channel build) or to ``CAPACITY`` is
refused with PSLVERR while ``CTRL.TRAFFIC_EN`` is set or ``STATUS.IDLE`` is
clear. This holds in every build, and self-refresh and power-down are no
exception. Refreshes, RFMs and page-timeout closes are subchannel work that
clears ``STATUS.IDLE`` while a subchannel picks and sends them, also with
traffic disabled, so a map write shortly after a read of ``STATUS.IDLE`` as set
can still be refused. Firmware repeats a refused write until it completes
without PSLVERR. In the single-channel builds the addresses of ``MAP_CH`` and
``XOR_CH`` are unmapped.

Two-channel map
~~~~~~~~~~~~~~~

The two-channel build's line index is ``addr[36:6]``, 31 bits, and
``CAPACITY`` resets to 2^31 lines (128 GiB), which two channels of one-rank
RDIMMs with 32 Gb x4 devices hold. Its reset map uses every line bit once, and
lines 0, 1, 2 and 3 go to subchannels 0, 1, 2 and 3:

===========  =============================================  ============================
Field        Line bits at reset                             Selects
===========  =============================================  ============================
sc           0                                              ``MAP_SEL0.SC``
ch           1                                              ``MAP_CH.CH``
column 10:4  8 to 2 (column bit 4 + i from line bit 2 + i)  ``MAP_COL0``, ``MAP_COL1``
bank group   11, 10, 9                                      ``MAP_SEL0``
bank         13, 12                                         ``MAP_SEL1``
row          30 to 14 (row bit i from line bit 14 + i)      ``MAP_ROW0`` to ``MAP_ROW4``
===========  =============================================  ============================

Every XOR mask resets to 0. As an example, take the AXI address
0x19_8765_4340, whose line index is 0x661D_950D. At reset it maps as follows.

============  ==================  ======
Field         Line bits           Value
============  ==================  ======
sc            0                   1
ch            1                   0
column 10:4   8 to 2              0x43
bank group    11 to 9             2
bank          13, 12              1
row           30 to 14            0x19876
============  ==================  ======

The line is on subchannel 2 x 0 + 1 = 1, the second subchannel of channel 0,
so it appears on ``phy_slot[1]`` as an ACT to bank group 2, bank 1, row 0x19876
and a RD or WR with ``addr`` 0x430. With ``XOR_CH`` = 0x00002 the channel bit
becomes line bit 1 XOR row bit 1 (line bit 15), which is 0 XOR 1 = 1, so the
same line goes to subchannel 3 at the same bank, row and column. Its neighbour
line 0x661D_950F, which went to subchannel 3 before, then goes to subchannel 1,
so no two lines meet. The top address bit is row bit 16, so the address
0x10_0000_0080 (line 0x4000_0002) lands on subchannel 2, bank group 0, bank
0, row 0x10000, column 0.

Ordering
--------

The point of order is the insertion of a line into its subchannel queue.
Requests to one line are compared once there, against the newest queued write
to that line. A line lives on exactly one subchannel of one channel, so
requests to different subchannels never meet on a line, and the rules are the
same across the two channels as across the subchannels of one channel.

=================================================  ==============================================
Requests that meet                                 Outcome
=================================================  ==============================================
Write then read, one line, one port or two ports   If the write's B came before the read's AR
                                                   handshake, the read returns the written bytes
                                                   (or newer ones). Otherwise the order is free.
Read then write, one line                          Free. AXI does not order the read and write
                                                   channels.
Two writes to one line from one port               Take effect in AW order.
Two writes to one line from two ports              In order of their queue insertion. If one
                                                   burst's B came before the other's AW
                                                   handshake, that one is first. Otherwise free.
Partial writes to one line                         Merged one after another in insertion order.
                                                   Each merges onto the bytes the previous left.
Same-ID reads split over subchannels or channels   R bursts and the lines inside them leave in
                                                   AR order, whatever order the data returns in.
Lines of one port that return in one cycle         All are kept, up to one from each subchannel.
                                                   They leave on R by the rows above, and their
                                                   order is free between different keys.
Different-ID reads                                 Free. R beats of different IDs interleave only
                                                   at line boundaries. Reads whose IDs give the
                                                   same key (``ARID[7:4]`` XOR ``ARID[3:0]``)
                                                   leave in AR order, as same-ID reads do.
B responses                                        In AW order per port, whatever subchannels
                                                   and channels the lines of each burst go to.
Patrol scrub against an AXI access                 A scrub never changes a value visible at AXI
                                                   (see Patrol scrub).
Refresh or RFM against traffic to one bank         Free. Refresh delays traffic, never reorders
                                                   data.
Reset in mid-burst                                 See Reset.
=================================================  ==============================================

Per-byte rule
~~~~~~~~~~~~~

The testbench checks each byte of each read beat with this rule. A read R may
return the value written by write W (the initial memory contents count as a
write that completed before time zero) only if both hold:

1. W's AW handshake came before R's last R beat, and
2. W is not superseded before R's AR handshake. W is superseded by another write
   W' to the same byte when W' completed (its B handshake) before R's AR
   handshake and W' is ordered after W, which means that W' started (its AW
   handshake) after W's B handshake, or W' came from the same port as W with its
   AW handshake after W's.

A write W whose B came before R's AR therefore always supersedes the initial
value, and two completed writes in sequence leave only the second acceptable. A
read never returns a value that was never written, and writes from one port
take effect in AW order.

Port arbitration
----------------

Each subchannel takes at most one line per cycle into its queues. The
candidates are the read head and the write head of every port for that
subchannel, and the patrol scrubber. A candidate may go in a cycle when all of
these hold:

* its queue has a free entry (a partial write and a scrub also need a free read
  entry, for their merge read), or two free entries where the head that has
  the turn keeps one (see below),
* its port is not capped in the current bandwidth window (the scrubber is never
  capped).

Among the candidates that may go, the winner is chosen by these rules, the
first rule that separates two candidates deciding:

1. The head that has the turn wins over every other head.
2. A head that has waited at least ``ARB_AGE.AGE_LIMIT`` cycles (an aged head)
   wins over every head that has not. Aged heads do not compare QoS.
3. A higher QoS wins. A line carries the ``AxQOS`` of its burst. The scrubber
   has QoS 0, whatever the value its request carries.
4. Ties are broken round-robin over the ports, in the order port 0, port 1
   and so on with the scrubber last. The ports after the port of the last
   winner come first, in that order, and then the others from port 0. Between
   the read and the write head of one port, the head of the direction that
   did not have the port's last grant on this subchannel comes first (the read
   after reset).

A bandwidth cap therefore beats aging, and aging beats QoS. A head's wait is
the number of cycles since it reached the head of its FIFO, and it counts
cycles in which the head could not go for want of queue space or because its
port was capped. ``AGE_LIMIT`` = 0 turns aging off.

Aged heads take turns, so that a head that needs both queues is not passed for
good by heads that need one entry each. The turn belongs to the first aged head
in the order port 0 read, port 0 write, port 1 read and so on with the
scrubber last, counted from the head after the one whose turn ended last (from
port 0's read head after reset). The head with the turn keeps one free entry
of each queue it needs: another head may go into that queue only while it has
at least two free entries. The turn ends when its head is granted, and passes
on at once. While its port is capped the head keeps the turn and its entries,
also after its port has used up the window. From the cycle after a head takes
the turn, the bandwidth caps let the subchannels on which its port holds a
turn take the port's last lines before any other subchannel (see Bandwidth
caps). As a result, for a head that has held the turn since the cycle before:

* it is granted in the first cycle in which its port may be granted on that
  subchannel and its queues have a free entry,
* when its port is capped and its queues have a free entry, it is granted by
  the first cycle of the next window if its port holds turns on no more
  subchannels than ``LINES`` of the port, and otherwise by the first cycle of
  the first window whose rotation starts at its subchannel, so within N
  windows (N being the number of subchannels).

An aged head gets the turn after at most 2 x ``NumPorts`` other turns have
ended, so no port, direction or the scrubber starves while aging is on, with
or without caps. Each of those turns lasts until its head is granted. A turn
of an uncapped head waits only for a queue entry, but a turn whose port is
capped can also wait for the next window, or for up to N windows, as above,
and it keeps one entry of each queue it needs all that time. With caps on, the
other ports' aged heads on that subchannel therefore wait longer for their
turn.

For example, with port 0's partial write aged and holding the turn, a read
entry that frees while the write queue is full stays free, and the other
ports' reads take only the entries that free after it. When a write entry
frees too, the partial write goes. With two subchannels, ``CAP_LINES`` 1 for
port 0 and port 0's own reads waiting for subchannel 1, an aged partial write
of port 0 that holds the turn on subchannel 0 keeps its read and write
entries, and from the next cycle port 0's reads on subchannel 1 get no line
while the turn stands and subchannel 1 holds no turn of port 0. The write is
granted in the first cycle in which its port has a line left and both queues
have a free entry, at the latest in the first cycle of the next window. A
scrub request that the scrubber withdraws while it has the turn (see Patrol
scrub) still keeps its entries in that cycle.

With aging off, a partial write or scrub can wait as long as other heads keep
one of its queues full, whatever their QoS. A capped port whose read and write
heads on one subchannel both wait gets its lines there for each head in turn,
by rule 4, even when it is allowed in only one cycle of each window.

As an example, take the server build with ``AGE_LIMIT`` = 64. Port 0's read
head has QoS 15 and has waited 3 cycles, port 1's write head has QoS 2 and has
waited 70 cycles, and port 2's read head has QoS 15, has waited 90 cycles and
its port has used up its window. The turn belongs to port 1's write. Port 2 is
capped, so it cannot go, even though it is aged. Port 1's write is aged and
port 0's read is not, so port 1's write wins, although its QoS is lower. In
the next cycle the turn passes to port 2's read, which keeps a read entry
until its port's next window although it cannot go, so port 0's read wins if
the read queue has at least two free entries and no other head has become aged
meanwhile.

What the ports see
~~~~~~~~~~~~~~~~~~

The arbiter orders only the entry of lines into the queues. Once queued, lines
of every QoS and age are scheduled alike (see Scheduling), so QoS and aging show
at the ports only while a queue is full and heads wait for it.

Under that load QoS decides each port's share of the lines. Take every port
reading one subchannel with the same random pattern, fast enough to keep its
read queue full, with aging and caps off. Each entry that frees goes to the
waiting head of highest QoS, so every port completes at least as many lines as
any port of lower QoS, and the port of highest QoS completes more than an even
share (a quarter in the server build, half in the edge build, an eighth in the
two-channel build). Ports of lower QoS still get the entries that free while no
higher head waits, because each port has at most 32 reads outstanding.

Aging bounds the wait for a grant, not the time in the queue after it. When
every waiting head is a write, no port is capped and the write queue is full,
each write entry that frees goes to the head with the turn, so an aged write is
granted with one of the first 2 x ``NumPorts`` + 1 write entries that free
after it is aged. Every
WR of a subchannel frees one write entry, and B follows the insertion of a
burst's last line, so a write shows the bound at its port. A write line with
no line ahead of it in its port and its W beats sent without gaps reaches the
head of its FIFO within 8 cycles of its AW handshake, and while BREADY is high its B handshake comes within 8 cycles of the entry it
takes being freed. For example, with ``AGE_LIMIT`` = 128, a single-line write
at QoS 0 behind a write queue that ports at QoS 15 keep full gets its B at most
8 + 128 cycles after its AW handshake, plus the time until the subchannel has
sent 2 x ``NumPorts`` + 1 more WR commands, plus 8. A read's time from AR to R
adds its time in the queue, which the scheduling bounds limit only in the cases
they name.

Bandwidth caps
~~~~~~~~~~~~~~

Each port p may be given at most ``LINES[p]`` lines per window of
``CAP_WINDOW.WINDOW`` cycles, counted over every subchannel and both
directions together. ``LINES[p]`` is the field of port p in ``CAP_LINES``, or
in ``CAP_LINES1`` for ports 4 to 7 of the two-channel build. A line is counted
when it is granted into a queue, and a partial write counts once although it
also takes a read entry for its merge read. Scrubs are not counted. Once a port
has been granted its lines for the window, no subchannel grants it again until
the next window starts, even when it is aged.

Windows are back-to-back runs of ``WINDOW`` cycles. They run whenever
``WINDOW`` is not zero, the first starting in the cycle after ``WINDOW``
becomes nonzero. A new nonzero ``WINDOW`` takes effect at the next window
boundary. ``WINDOW`` = 0 turns every cap off, and ``LINES[p]`` = 0 turns the
cap of port p off. Over n whole windows port p therefore gets at most n x
``LINES[p]`` lines into the queues, and in any run of ``WINDOW`` consecutive
cycles at most 2 x ``LINES[p]``. Lines the port has already accepted wait in
its FIFOs, so a capped port stops accepting new bursts only when its return
slots, write buffer or FIFOs fill.

Several arbiters can grant one port in the same cycle, so the last lines of a
window are shared out by a rotation, which also keeps lines for the port's
turns. Let L be the lines that port p has left at the start of cycle c, which
is ``LINES[p]`` less the lines granted to p in the earlier cycles of the
window, N the number of subchannels, r the rotation position of cycle c, and K
the number of subchannels whose arbiter gave its turn (see Port arbitration) to
a head of port p in cycle c - 1. Subchannel s lies at distance (s - r) mod N
from the rotation position. Which arbiters may grant p in cycle c follows from
these alone:

* With L of N or more, every arbiter may.
* With L between 1 and N - 1, the arbiter of a subchannel counted in K may
  when fewer than L of the other subchannels counted in K lie at a smaller
  distance, and any other arbiter when its distance is below L - K.
* With L of 0 or below (after ``LINES[p]`` was lowered), none may until the
  next window starts.

The rotation position is (k + j) mod N in cycle j of window k, both counted
from 0, with the windows counted from the first one after ``WINDOW`` last
became nonzero. It advances every cycle, whether or not the port was granted,
and each window starts one subchannel further on than the window before it,
whatever its length. L and K come from cycle c - 1, and so does ``LINES[p]``,
so a write of ``CAP_LINES`` or of ``WINDOW`` = 0 applies from the second cycle
after its APB access cycle.

Each arbiter grants at most one line per cycle and at most L arbiters may grant
p, so the window never overshoots. The subchannels that hold a turn of p take
the last lines first, up to L of them in rotation order, and the others take
no more than L - K of them, so from the cycle after a head takes the turn it is
not passed by its own port's lines elsewhere. With K no larger than
``LINES[p]``, every subchannel that holds a turn of p may take a line in the
first cycle of a window. In the first cycle of a window the subchannel at
distance 0 may take a line in any case, so a head that may go in every cycle in
which its port is allowed on its subchannel, and wins there, is granted by the
first cycle of the first window whose rotation starts at its subchannel, that
is within N windows. This holds for a head that has held the turn since before
that window began and whose queues have a free entry, and for any head while
no subchannel holds a turn of its port, which is always the case with aging
off. With aging off and all QoS equal, a port's read and write heads on one
subchannel take its lines there in turn (rule 4 of Port arbitration), so each
of them is granted within 2N windows while no other port's head wins over
them.

With two subchannels and one line left, for example, a subchannel with no turn
of the port may take it in the cycles whose rotation position is its own index
while the other subchannel holds no turn of the port, and never while it does.
A subchannel that holds a turn of the port may take it in every cycle while the
other holds none, and in the cycles whose position is its own index while both
do.
Take ``CAP_WINDOW`` 64, ``CAP_LINES`` 1 for port 0 and aging off, with port 0
keeping reads waiting for subchannel 1 from the first cycle of window 0, and a
single write of port 0 reaching its FIFO head for subchannel 0 in window 0.
Window 0 starts at subchannel 0, which has nothing of port 0 in that cycle, and
subchannel 1 takes the line in the next. Window 1 starts at subchannel 1, so a
read takes its line, and window 2 starts at subchannel 0, whose write is
granted in the first cycle of the window. As an example in the two-channel
build, take ``LINES[p]`` = 6, aging off and a port with lines waiting for all
four subchannels from cycle 100, the first of a window whose rotation starts
at subchannel 0. All four arbiters grant it in cycle 100. In cycle 101, with
two lines left, only subchannels 1 and 2 may, and if subchannel 2's queue is
full only subchannel 1 does. With one line left, only subchannel 2 may take it
in cycle 102, only subchannel 3 in cycle 103, only subchannel 0 in cycle 104,
and so on until one of them does.

A cap holds back only its own port, apart from the entries and the turn that
a capped head with the turn keeps (see Port arbitration). The other ports are
granted as if the capped port offered no more than the lines it is granted, so together they
take what the subchannels leave, up to what they reach with the capped port
idle. Their own limits still apply. In the edge build, for example, port 1 with
port 0 capped takes no more than its 32 outstanding reads allow on its own,
which is less than the channel peak.

Scheduling
----------

Each subchannel reorders its queued lines freely within the ordering rules
above. Which request goes first is otherwise not specified, but the bounds
below hold, and a testbench may check them on the command slots. A request is
ready when it waits for no earlier write to its line and, for the merge read of
a partial write, a merge buffer is free.

=======================================  ============================================
Situation                                Bound
=======================================  ============================================
Reads and writes both ready              The scheduler works in batches of one
                                         direction. A write batch places at most
                                         ``STARVE_CAP`` + 2 WR commands while reads
                                         stay ready. ``STARVE_CAP`` = 0 means no
                                         cap, and then this bound and the next do
                                         not apply.
A write batch ended at its cap           The next read batch places at least
                                         ``STARVE_CAP`` RD commands before the next
                                         WR, unless a cycle comes with no ready
                                         read. The high watermark cannot end it.
A miss waits on a bank with open hits    At most ``HIT_CAP`` + 3 hits that arrived
                                         after the miss are served before the bank
                                         is closed for it. Hits queued before the
                                         miss are served first.
Urgent refresh or RFM on a bank          No new ACT or hit to the banks that the
                                         requested command covers (for RFMSB those
                                         of the named index) from three cycles
                                         after the request is raised. Other banks
                                         at ``RFM_THRESH`` still take ACTs up to
                                         ``BLOCK_THRESH``.
Refresh below its postponement limit     Sent only while no ready request targets
                                         its banks and no RFM is requested.
A bank requests an RFM                   A REF or RFM is on the slots by cycle
                                         max(R + T_RFM, M + ceil(t_M / 8) + 4),
                                         as defined below. It covers the bank
                                         unless it is one named below.
``act_block`` of a bank                  No ACT to the bank while it is asserted.
Open bank with no queued hit             Its PRE is on the slots between 7/8 and
                                         all of ``PAGE_TIMEOUT`` cycles after its
                                         last ACT, RD or WR, from the scheduler
                                         or the command list. 0 means never, and
                                         1 to 7 act as 8.
Close-page mode                          A RD or WR carries auto-precharge when no
                                         other ready request hits its row.
Open-page mode                           A RD or WR carries auto-precharge when no
                                         other ready request hits its row and a
                                         ready miss waits on its bank.
=======================================  ============================================

The page timeout is counted between the cycles of the two commands on
``phy_slot``. With ``PAGE_TIMEOUT`` 64, for example, a read to a closed bank
whose RD is on the slots in cycle 1000 leaves its PRE in a cycle from 1056 to
1064. The PRE can come later only while one of these holds it back: the
bank's own timing (tRAS, tRTP or write recovery), the command list or a power
state holding the scheduler, or the PREs of other banks, of a refresh or of an
RFM, because the scheduler picks one PRE per cycle.

An ACT, RD or WR of the command list restarts the timeout of its bank like
one of the scheduler's. The timeout keeps running while the list holds the
scheduler, and no PRE of the scheduler is placed then, so a bank whose timeout
passes during the run is closed after the list ends. Its PRE is on the slots
in cycle d + 2, where d is the first cycle in which ``STATUS.LIST_DONE`` is
set, unless one of the causes above holds it back further. With
``PAGE_TIMEOUT`` 64, for example, a list of ACT, ``WAIT`` 200, RD and END
leaves the PRE 56 to 64 cycles after its RD, while a list that ends with an
ACT and ``WAIT`` 300 leaves the bank open until cycle d + 2, about 300 cycles
after the ACT.

A write that changes ``PAGE_TIMEOUT`` in APB access cycle w applies in full
to banks whose last ACT, RD or WR is in cycle w + 4 or later. A bank whose last command came earlier is
closed no later than the new ``PAGE_TIMEOUT`` after cycle w + 4.

The batching bound means that while both directions have ready work, each turn
gives reads at least a starvation cap's worth of CAS commands against at most
``STARVE_CAP`` + 2 writes, so reads keep close to half of the data bus under a
steady write stream. In same-bank refresh mode, traffic to the other bank
indices continues while a REFsb runs. Refreshes and RFMs that share a bank go
in the order given under Refresh and RFM order.

The RFM bound is counted from a request cycle R of the bank. A testbench finds
R from the commands on the slots alone. In cycle R all of these hold, and in
the cycle before at least one does not:

* The bank's count, kept by the table under Activation counters over the
  commands of earlier cycles, is at or above ``RFM_THRESH``.
* No decrement is outstanding. A REF or RFM on the slots in cycle m owes 8 walk
  steps for each bank index it covers (8 for a same-bank command and 32 for an
  all-bank one), and from cycle m on one owed step is made in each cycle with
  no ACT on the slots. A decrement is outstanding in every cycle that starts
  with a step owed, which includes cycle m itself. The compare walk owes 32
  steps in the same way, from the first cycle after reset and from cycle
  w + 1 after a write in APB access cycle w that changes ``RFM_THRESH`` or
  ``BLOCK_THRESH``. These follow the steps still owed, except that compare
  steps still owed for a bank index the earlier walk has not reached are not
  owed twice.
* If the ACT that took the count from ``RFM_THRESH`` - 1 to ``RFM_THRESH``
  opened the bank's row, that row has had a RD or WR, or the bank has been
  closed since by a PRE, PREA or PRESB.

R is therefore at the earliest the cycle after the first RD or WR of the row
that the ACT taking the count to ``RFM_THRESH`` opened, or after the PRE, PREA
or PRESB that closes that row unused. Every REF or RFM on
the slots, including one from the command list, ends the stretch that began
at R, and the bound holds again from the first cycle of the next stretch. The compare walk is part of the second
condition, so a stretch begins only once its 32 steps are done, however long
draining traffic delays them. A refresh that becomes urgent during the
stretch (see Refresh and RFM order) can hold the RFM back or share the PREs
with it, so R moves to the cycle after it became urgent. A testbench finds the
urgency from the debt and the counts. The other terms are:

==========  =====================================================================
Term        Value
==========  =====================================================================
T_RFM       ceil(max(tRAS, tRTP, CWL + 8 + tWR) / 8) + ceil(tRP / 8) + N + 8
            cycles. N counts the banks that the RFM and every refresh that is
            urgent in the stretch cover together, one PRE per cycle for each:
            8 for an RFMSB alone, 16 for an RFMSB and an urgent REFSB of
            another index, and 32 when either is all-bank. The 8 covers the
            three-cycle stop of new ACTs and hits and the pipeline cycles of
            the PREs and the RFM.
M           The last cycle before R with a REF or RFM on the slots.
t_M         The least time from that command to the bank's RFM in the DIMM
            model's timing table: tRFC_ab after REFAB or RFMAB, tRFC_sb after
            REFSB or RFMSB of an index that the RFM covers or that the RFMSB
            request names at any time in the stretch, and tREFSBRD after one
            of another index.
==========  =====================================================================

With the reference timing set T_RFM is 17 + 6 + 32 + 8 = 63 cycles for RFMAB
and 39 cycles for an RFMSB alone. The command that ends a stretch covers the
bank unless it is one of these:

* an RFMSB to an index that was requested before R, or to a lower index
  requested from cycle R,
* an urgent refresh (see Refresh and RFM order), or an RFMSB to another index
  while an urgent refresh holds back the bank's own RFM,
* a REF or RFM on the slots in cycle R + 1 or R + 2, which was chosen before
  the request.

An index counts as requested from the first cycle of the earliest stretch
among its banks that is still running, before any move of R, and that cycle
is compared with the bank's R after any move. The index that the RFMSB
request names (see Activation counters) also counts as requested from the
cycle it was named until its name ends. Take RFMSB mode with bank 31 (index 3)
starting a stretch in R3 and bank 5 (index 1) starting one in a later cycle
R1. The request names index 3 from R3.
RFMSB 3 still goes out by R3 + T_RFM and ends bank 5's stretch without
covering it. Bank 5 starts a new stretch once that RFMSB's decrement is done,
and RFMSB 1 follows within the bound of the new stretch.

A REF or RFM of another index ends the stretches but not the name. If an
urgent REFSB 0 goes out before RFMSB 3 in the example, both banks start new
stretches in the same cycle X once its decrement is done. Index 3 is still
named, so it was requested before X, and RFMSB 3 may end bank 5's new stretch
without covering it. A power-down or a run of the command list between R1 and
RFMSB 3 works the same way, with X the first cycle of the stretches that start
after the hold (see below), unless the list places a REF that covers index 3.

The bound does not apply while ``RFM_THRESH`` is 0 or while the command list
or the power sequencer holds the scheduler. A stretch that overlaps a run of
the command list, that is running when a write changes ``RFM_THRESH`` or
``BLOCK_THRESH``, or in which a PREA, PDE or SRE from the power sequencer goes
out before the bank's REF or RFM, is not checked. Nor is the first stretch
after a threshold write made while compare steps were still owed. The power
sequencer holds the scheduler from its entry decision, which can come some
cycles before the first of those commands, and no RFM is requested in
self-refresh.

A bank for which both conditions hold when the hold is released starts a new
stretch in the first cycle without the hold. After a list run that is the
first cycle in which ``STATUS.LIST_DONE`` is set, a cycle before the list-end
interrupt source. After PDX or SRX, or a self-refresh entry abandoned after
its PREA, it is the cycle in which ``POWER`` returns to 0 (see Power states).
The stretch after PDX or SRX is checked in full. The end of a list run cannot
be seen on the slots, so the stretch after it is checked from the first
``STATUS`` read that shows ``LIST_DONE``, and not at all if its REF or RFM
comes before that read. An abandoned entry leaves no mark on the slots, so no
stretch running when its hold is released, or beginning before the scheduler
places its next command, is checked.

An ACT, RD, WR or PRE is never placed in the cycle right after a command that
covers its bank (ACT, RD, WR, PRE, PREA or PRESB), even where the timings would
allow it. For example, after a RD to bank group 1, bank 2 in slot 0 of cycle t,
a second RD to that bank would meet tCCD_L = 14 tCK in slot 6 of cycle t + 1,
but it is placed in cycle t + 2 at the earliest. With the reference timing set
only two CAS commands to one bank could otherwise be that close.

PHY interface
-------------

Every subchannel has its own command slots and data words. The PHY of channel
c serves subchannels 2c and 2c + 1, and the DIMM of channel c is reset by
``dram_reset_n[c]``. No DRAM timing couples two subchannels, within a channel
or across the two.

Command slots
~~~~~~~~~~~~~

Each cycle carries eight slots per subchannel, ``phy_slot[s][k]`` for slot k = 0
to 7. Slot k is DRAM clock k of the cycle, so a command in slot k of cycle t
happens at DRAM clock 8t + k. The slot struct ``cmb_slot_t`` is, from the most
significant bit:

=========  =====  ====================================================
Field      Bits   Meaning
=========  =====  ====================================================
``valid``  1      A command starts in this slot
``cmd``    5      Command type, see below
``rank``   1      Rank, always 0
``bg``     3      Bank group
``ba``     2      Bank within the group
``addr``   17     Row (ACT), {column 10:4, 4'b0000} (RD, WR), {MR
                  address, operand} in bits 15:0 (MRW), opcode in bits
                  7:0 (MPC)
``ap``     1      Auto-precharge (RD, WR)
=========  =====  ====================================================

A command occupies ``OCC[cmd]`` consecutive slots. It sits in the first, with
``valid`` set, and the slots it occupies after the first carry ``valid`` low. A
command never straddles two cycles. All slots are invalid while reset is
asserted. The fields of a slot with ``valid`` low are undefined.

======  ===========  ===================================================
Code    Command      Notes
======  ===========  ===================================================
0       NOP          Never sent
1       ACT          Activate ``bg``, ``ba``, row ``addr``
2       RD           BL16 read
3       WR           BL16 write
4       PRE          Precharge one bank
5       PREA         Precharge all banks
6       PRESB        Precharge the same bank in every group
7       REFAB        All-bank refresh
8       REFSB        Same-bank refresh of bank ``ba`` in every bank group
9       RFMAB        All-bank refresh management
10      RFMSB        Same-bank refresh management of bank ``ba`` in every
                     bank group
11      MRW          Mode register write
12      MPC          Multi-purpose command (ZQ calibration and others)
13      SRE          Self-refresh entry
14      SRX          Self-refresh exit. An awake device treats it as NOPs.
15      PDE          Power-down entry
16      PDX          Power-down exit. An awake device treats it as NOPs.
======  ===========  ===================================================

The controller issues ACT, RD, WR, PRE, REFAB, REFSB, RFMAB and RFMSB by
itself, and the power sequencer issues PREA, SRE, SRX, PDE and PDX (see Power
states). Every other command comes only from the command list.

Data
~~~~

A write word belongs to the WR that was on ``phy_slot`` exactly ``WR_DLY``
cycles earlier, and ``phy_wrdata_valid`` marks it. Read words return with
``phy_rddata_valid`` exactly ``RD_LAT`` cycles after their RD was on
``phy_slot``, in the order of the RD commands of that subchannel. The block
needs no tag from the PHY. ``RD_LAT`` covers CL and the PHY's own delay, and
``WR_DLY`` covers CWL and the PHY's own delay. ``RD_LAT`` may be 1 to 31 and
``WR_DLY`` 3 to 31. A read word that arrives with no RD pending is counted as
a PHY protocol error and dropped.

The two PHYs are trained apart, so each channel has its own delays. Channel 0
takes ``RD_LAT`` and ``WR_DLY`` from ``PHY_DLY``, and channel 1 of the
two-channel build from ``PHY_DLY1``, which has the same fields and resets.
Every subchannel uses the delays of its channel.

A WR's data is read from its port's write buffer ``WR_DLY`` - 2 cycles after
the WR is on ``phy_slot``. Each channel's buffer in a port serves one such
fetch per cycle, so subchannel s may fetch port p only in cycles f where f + p
+ (s mod 2) is even. The two subchannels of one channel therefore fetch
different ports in any cycle, while the two channels of the two-channel build
may fetch one port in the same cycle. A testbench can check the rule on every
WR that carries data from port p: with the WR on ``phy_slot[s]`` in cycle t
and ``WR_DLY`` of its channel, t + ``WR_DLY`` + p + (s mod 2) is even. A
scrub's WR fetches nothing and is exempt. As an example, with ``WR_DLY`` = 6
subchannel 0 places WRs of port 1's lines only in odd cycles, and subchannel 1
only in even ones.

The 640-bit word holds 16 beats of 40 bits. Beat b is bits 40b+39 down to 40b,
with DQ[31:0] in its low 32 bits and the check bits CB[7:0] above. Byte i of
the line (0 to 63) travels in beat i/4 on DQ byte i mod 4, so AXI beat 0 of an
aligned line is DRAM beats 0 to 7.

ECC
---

The code is RS(10,8) over GF(2^8) with field polynomial 0x11D (x^8 + x^4 + x^3
+ x^2 + 1) and primitive element alpha = 0x02. A codeword has ten symbols at
positions j = 0 to 9. Positions 0 and 1 hold the check symbols and positions 2
to 9 the data symbols. The code is systematic with generator roots alpha^0 and
alpha^1, so the syndromes

* S0 = sum of c_j
* S1 = sum of c_j alpha^j

are both zero for a valid codeword. Each line is eight codewords, and codeword
k (0 to 7) lives in beats 2k and 2k+1.

Symbol mapping
~~~~~~~~~~~~~~

========================  ===================================================  =============
Build                     Symbol at position j of codeword k                   Devices
========================  ===================================================  =============
Server, x4 chipkill       Device d gives one symbol: its nibble of beat 2k+1   d = 0..7 on
                          (high) and of beat 2k (low). Data device d is at     DQ[4d+3:4d],
                          position d+2, device 8 at position 0 and device 9    8 on CB[3:0],
                          at position 1.                                       9 on CB[7:4]
Edge, x8                  Position 2+i (i = 0..7) is line byte 8k+i, that is   d = 0..3 on
                          beat 2k + i/4, DQ byte i mod 4. Position 0 is the    DQ bytes,
                          CB byte of beat 2k and position 1 that of beat       4 on CB
                          2k+1.
========================  ===================================================  =============

In the server build a whole failed device corrupts one symbol of every codeword
and is corrected. In the edge build a failed x8 device corrupts two symbols of
every codeword, so it is detected and the line returns SLVERR.

Decoding
~~~~~~~~

Each codeword decodes to one of four results, checked in this order:

1. Poisoned: (S0, S1) equals the poison syndrome.
2. Clean: S0 = S1 = 0.
3. Corrected: S0 is nonzero and S1 = alpha^j S0 for one position j. The symbol at
   j is corrected by adding S0.
4. Uncorrectable: any other syndrome.

A line takes the worst result of its eight codewords, in the order poisoned,
uncorrectable, corrected, clean, and the x4 chipkill builds (server and
two-channel) add the line check below.
A corrected line returns OKAY with the corrected data and is logged. An
uncorrectable or poisoned line returns SLVERR on every beat and is logged. The
data of an SLVERR beat is not specified.

Line check (x4 chipkill builds)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A failed x4 device puts its error at the same position in all eight codewords.
Errors that the decoder corrects at different positions in one line are
therefore not a device failure, and are more likely two failures or a
miscorrected multi-symbol error. These builds report such a line as
uncorrectable rather than corrected. When no codeword of a line is poisoned or
uncorrectable, the line result is:

======================================================  ===============  ==============
Codeword results                                        Line result      Logged device
======================================================  ===============  ==============
All clean                                               clean            none
Corrected codewords, all at one position j              corrected        device of j
Corrected codewords at two or more different positions  uncorrectable    none
======================================================  ===============  ==============

For example, a line with codeword 0 corrected at position 4 and codeword 5
corrected at position 4 is corrected and logs device 2. With codeword 5
corrected at position 7 instead, it returns SLVERR and is logged as
uncorrectable. A poisoned or uncorrectable codeword decides the line as before,
whatever the corrected ones show.

The edge build has no line check. Each codeword is corrected on its own, and the
logged device is the one of the lowest corrected codeword. A failed x8 device
is detected there because it hits two symbols of every codeword.

Poison
~~~~~~

A line is written poisoned when it is a partial write whose merge read was
uncorrectable or poisoned. Its data is discarded, and the eight codewords are
written as eight fixed words W0 to W7. Each is a valid codeword of fixed data
D_k with a fixed pattern (p0, p1) added to its two check symbols, so every
codeword reads as poisoned. The words differ from each other at every position,
so that no single device stuck at any constant value can turn all eight
codewords into clean or corrected ones. The pattern is (p0, p1) = (0xB5, 0xD5)
and the poison syndrome (S0, S1) = (0x60, 0x02), which is not itself a
correctable syndrome.

=====  =============================================
Word   Symbols at positions 0 to 9 (hex)
=====  =============================================
W0     41 1b 8a 56 b1 d6 c7 45 ae ad
W1     9f 69 c2 c8 08 7c 50 01 c4 7d
W2     46 b7 95 d8 66 bc 65 d1 f2 40
W3     68 ca 46 1f e7 df 89 4d bc db
W4     2e 49 32 c6 72 fd 64 d8 0e ce
W5     62 e4 e5 11 78 ab 4b ab a2 83
W6     a6 a6 af b9 89 58 17 a6 af b9
W7     fd 16 39 48 5d fa f6 dc 5f 28
=====  =============================================

The ECC vector generator chose these words and checks exhaustively that a
device stuck at any value (x4 or x8) leaves at least one codeword poisoned or
uncorrectable, and that a single symbol error in one codeword leaves the line
poisoned. The RTL holds them as a constant table in ``cmb_pkg``
(``EccPoisonWord``). A poisoned line read with a failed device usually decodes
as uncorrectable rather than poisoned, and returns SLVERR either way. A full write of a poisoned line writes fresh check symbols and
clears the poison. A full write is one line request whose strobes cover all
64 bytes. The two runs of a WRAP write that touches its start line twice (see
Bursts) are two partial writes even when together they cover the line, so on a
poisoned or uncorrectable line both are merged with a bad read, their data is
dropped and the line stays poisoned, while B is OKAY. Software that rewrites a
bad line must therefore use one aligned INCR burst or a WRAP that starts at the
line's first byte.

Patrol scrub
------------

The patrol scrubber reads every line of the configured capacity in turn, so
that a correctable error stored in the DRAM is found and written back before
a second error in the same codeword makes it uncorrectable. While
``SCRUB_CTRL.ENABLE`` and ``CTRL.TRAFFIC_EN`` are both set, it walks the line
indices 0, 1, ..., ``CAPACITY`` - 1, then starts again at 0 and increments
``SCRUB_PASS``. Each line goes to the subchannel that the address map gives it,
as a request with QoS 0, and competes in that subchannel's arbiter with the
port requests. There is one scrubber for the whole block, so in the
two-channel build one walk covers both channels and sends each line to the one
of the four subchannels that the map gives it.

A request is presented ``SCRUB_CTRL.INTERVAL`` cycles after the arbiter accepted
the previous one, and never sooner than 2 cycles after it. The arbiter may hold
it longer. A pass therefore takes at least ``CAPACITY`` x max(``INTERVAL``, 2)
cycles. For example, one pass a day over a 32 GiB channel (2^29 lines) at
333 MHz needs ``INTERVAL`` of about 53,600, and over the 2^31 lines of the
two-channel build about 13,400.

Clearing ``SCRUB_CTRL.ENABLE`` (or ``CTRL.TRAFFIC_EN``) stops the walk after the
request in progress. The position is kept, and setting the bit again resumes
at ``SCRUB_ADDR``. If ``CAPACITY`` is lowered below ``SCRUB_ADDR``, the walk
restarts at line 0 without counting a pass. The first request comes no sooner
than 30 cycles after traffic is enabled. A scrub request that the arbiter has
accepted is subchannel work, so it ends power-down and self-refresh, and the
idle count pauses while it is served (see Idle count).

=================  ======  ==========================================================
Register field     Reset   Meaning
=================  ======  ==========================================================
``SCRUB_CTRL``     0       ``ENABLE`` and ``INTERVAL`` (cycles between requests, 16
                           bits)
``SCRUB_ADDR``     0       Line index of the next line to be scrubbed
``SCRUB_PASS``     0       Passes completed, modulo 2^16
=================  ======  ==========================================================

The bit positions are given in the register reference.

Outcome
~~~~~~~

A scrub is a partial write with no strobe set. It is queued like one, with its
merge read, and the merge read is decoded like any read (including the line
check of the x4 chipkill builds). The result decides what happens to the line.

=====================  ====================================================  ==================
Merge read result      Action                                                Logged as
=====================  ====================================================  ==================
Clean                  Dropped. No WR is sent.                               nothing
Corrected              WR of the corrected line with fresh check symbols     corrected
Uncorrectable          Dropped. The line is left as it is.                   uncorrectable
Poisoned               Dropped. The line is left as it is.                   poisoned
=====================  ====================================================  ==================

The scrub's own read is logged and counted like a port read, because finding
such lines is what the scrubber is for. Its result sets the ``ERR_STATUS`` bit
of its kind, adds one to the counter of its kind, is captured by the error log
if the log is empty, and sets the ``IRQ_STATUS`` source of its kind (``CORR``
only once the count is above ``CORR_THRESH``). An uncorrectable or poisoned
line is reported again on every pass. The merge read of a partial write is
reported in the same way. A scrub never writes poison
and never turns an uncorrectable line into a clean one. A stored error is
cleared by the scrub's WR, so after one pass a line with a single-symbol error
in the DRAM array reads clean. A failed device is corrected again on every
pass.

Ordering against AXI accesses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A scrub is ordered by the insertion rules of a partial write (see Ordering):

1. Its merge read depends on the newest write to the line queued before it, so
   it reads the data left by every earlier write.
2. Every write to the line queued after the scrub depends on the scrub's write,
   and cannot issue its WR before the scrub's WR has issued or the scrub has
   been dropped. Every read queued after it waits in the same way.

No WR to the line can therefore issue between the scrub's RD and its WR, and
the scrub writes back exactly the data its RD returned, corrected. A scrub never
rewrites a line with data older than a write from a port, and never changes a
byte visible at AXI. The cost is that an access to a line under scrub waits
until the scrub's read data has come back and its WR has issued or it has been
dropped.

A testbench can check this at two levels. At AXI, the per-byte rule holds with
scrub running. With a small ``CAPACITY`` (for example 64 lines), ``INTERVAL`` 2
and a failed device in the server build, every scrub corrects its line and
writes it back, so when several ports write (full and partial) and read those
lines, a scrub that overtook a port write would make a later read return stale
bytes. At the PHY,
every WR that carries no AXI write data is a scrub. It is preceded on its
subchannel by a RD of the same line with no other WR to that line in between,
and it stores the corrected data that this RD returned.

Refresh and row hammer
----------------------

Each subchannel has its own refresh manager, with its own interval counter,
debt and activation counters. Nothing in it is shared between subchannels,
within a channel or across the two.

Refresh interval and debt
~~~~~~~~~~~~~~~~~~~~~~~~~

The interval counter counts controller cycles while ``REFRESH.REF_EN`` is set.
The first interval ends ``REF_INTERVAL.INTERVAL`` + 1 cycles after ``REF_EN``
takes effect, and then one ends every ``INTERVAL`` counted cycles. Each end of
an interval adds one to the subchannel's refresh debt. Each refresh the
controller sends pays one back:

================  ===================================================================
Mode              What pays one unit of debt
================  ===================================================================
All-bank          One REFAB
Same-bank         One round, which is one REFSB to each of the bank indices 0, 1, 2 and
                  3. A REFAB (sent only by the command list) also pays one unit and
                  ends a partly done round.
================  ===================================================================

``REFRESH.SAME_BANK`` selects same-bank mode. A REFSB with bank index i
(``ba`` = i, ``bg`` = 0) refreshes bank i of every bank group, and needs only
those eight banks closed. The REFSB commands of a round go out in index order
0, 1, 2, 3, and no index gets a second REFSB before all four have had one,
because the device moves on to its next refresh row only after the whole set.
A REFSB from the command list in all-bank mode opens a same-bank round as in
same-bank mode, and the controller ends that round with a REFAB. A round
partly done when ``SAME_BANK`` is cleared is also ended by a REFAB.

The debt never exceeds ``REFRESH.POSTPONE``, which must be 1 to 15, except
through a command list (see below). It can go below zero down to minus
``REFRESH.PULLIN`` when refreshes are pulled in ahead. ``STATUS`` reports the
debt of each subchannel, or zero while it is zero or below. ``POSTPONE``,
``PULLIN`` and ``SAME_BANK`` may be changed only while ``REF_EN`` is 0.

Clearing ``REF_EN`` stops the interval and drops any credit, so a negative debt
becomes zero in the next cycle. An owed debt is kept, stays requested and is
paid by the refreshes the controller or a list sends. While ``REF_EN`` is 0 a
refresh pays only owed debt and never creates credit. Setting ``REF_EN`` again
therefore starts from a debt of zero or from what was still owed. For example,
a controller that pulled in two refreshes and is then reprogrammed with
``PULLIN`` = 0 owes its first refresh one interval after ``REF_EN`` is set
again, not three. The device can then be up to the dropped credit plus
``PULLIN`` refreshes ahead, which firmware keeps within what the device
allows.

A refresh is requested while the debt is above zero, while it is above minus
``PULLIN`` with ``REF_EN`` set, or while a same-bank round is partly done. The
request stays raised until a refresh is sent, like the refresh counter of the
reference design (A Design of DDR SDRAM Controller, section 2.2). Below the
postponement limit the scheduler sends a refresh only when no queued request
needs the banks it covers and no RFM is requested, so pulled-in refreshes use
idle time. The order of refreshes and RFMs is given under Refresh and RFM
order. When the debt
reaches ``POSTPONE`` the request is urgent. The scheduler then sends no new ACT
and no further row hit to the covered banks, closes them, and sends the refresh
before the next interval ends.

As an example, take ``POSTPONE`` = 2, ``PULLIN`` = 2 and same-bank mode under
a steady stream to every bank. The first two intervals leave the debt at 2,
which makes the request urgent. REFSB 0, 1, 2 and 3 follow, and the fourth
brings the debt back to 1. The request is no longer urgent, so round two waits
until the traffic leaves idle time or the debt reaches 2 again.

Refresh and the command list
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The command list owns the DRAM while it runs. It may leave banks open between
entries or wait out timings the controller does not keep, so the controller
sends no refresh and no RFM of its own until the list ends. A bank left open
at the end of a list is served and closed by the scheduler like one that
traffic opened. The interval keeps
running and the debt keeps counting, and a REFAB or REFSB that the list sends
pays debt like any other. Firmware is responsible for the debt during a list
that runs with ``REF_EN`` set: the list must end before the debt would pass
``POSTPONE``, or send its own refreshes.

The refresh-debt interrupt does not depend on the cause. ``IRQ_STATUS.REF_DEBT``
is set in every cycle in which the debt is at or above ``POSTPONE``, also while
the list runs. When the list ends with the debt at or above ``POSTPONE`` the
request is urgent at once, and the controller pays back one unit per refresh
until the debt is below the limit again. Outside a list the debt never grows
while it is above ``POSTPONE``. For example, with ``POSTPONE`` = 1, an
interval of 300 cycles and a list that only waits 400 cycles, the debt reaches
1 during the list, ``REF_DEBT`` is set, and the REFAB follows within a few
cycles of the list's end. A list that waited 700 cycles would leave the debt
at 2, past the limit, which the testbench's DIMM model reports.

Self-refresh and power-down
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The interval counter and the debt stand still from the cycle before the SRE is
on a subchannel's ``phy_slot`` until tXS after its SRX, and counting then
resumes where it stopped, because the device keeps its own count of postponed
refreshes unchanged while it refreshes itself. No refresh and no RFM is
requested in self-refresh. Self-refresh is entered only when the debt of every
subchannel is below ``POSTPONE`` and no same-bank round is partly done, so an
exit can never take the debt past its limit. An owed refresh ends power-down.

Activation counters
~~~~~~~~~~~~~~~~~~~

Every bank has a rolling activation count from 0 to 511, which reset
restarts as given under Counts across a controller reset below.
Every command on the subchannel's slots changes it, including those sent by the
command list:

==========================  ==============================================================
Command                     Change to the count of each bank it covers
==========================  ==============================================================
ACT                         plus 1 (the count stops at 511)
REFAB, REFSB                minus ``ROW_HAMMER1.REF_DEC``, not below 0
RFMAB, RFMSB                minus ``ROW_HAMMER1.RFM_DEC``, not below 0
==========================  ==============================================================

A REFAB or RFMAB covers all 32 banks, and a REFSB or RFMSB with index i covers
bank i of every bank group. Self-refresh leaves the counts as they are.

A bank whose count is at or above ``ROW_HAMMER0.RFM_THRESH`` requests refresh
management. With ``ROW_HAMMER0.RFM_SAME_BANK`` set the controller sends RFMSB,
and otherwise RFMAB. The RFM is served like an urgent refresh: no new ACT and
no further row hit to the covered banks, which are closed before it goes out.

The row that the ACT taking a count to ``RFM_THRESH`` opens is used before the
RFM is requested. The request waits until a RD or WR to that row is on the
slots, or until the bank is closed without one. No ACT can go to the open
bank meanwhile, so its count stays where it is. Without the wait the stop of
hits would close the row before its first RD, because tRCD is longer than the
three cycles the stop allows. For example, with ``RFM_THRESH`` 8 and
``RFM_DEC`` 1, the ACT that takes a bank from 7 to 8 opens the row of a queued
read, the RD follows tRCD later, and then the RFM is requested. It brings the
count back to 7, so the next ACT serves the next read in the same way. The
wait applies only to the request. An owed refresh becomes urgent as soon as
the count reaches ``RFM_THRESH`` (see Refresh and RFM order).
How it is ordered against refreshes is given under Refresh and RFM order below.

When the RFMSB request is raised with no index named, it names the lowest bank
index that has such a bank and is not held back (see Refresh and RFM order).
That index stays named until one of these events ends the name:

* its RFMSB is placed,
* a REF or RFM that covers it is placed (REFAB, RFMAB, or a REFSB of that
  index),
* the next refresh is owed and covers it, which makes that refresh urgent and
  holds the index back,
* a controller reset, which restarts the counts,
* SRE,
* a register write that changes ``RFM_THRESH`` or ``BLOCK_THRESH``, which
  starts the compare walk again,
* ``RFM_SAME_BANK`` is cleared.

Nothing else ends the name. A REF or RFM of another index, its decrement walk,
a run of the command list and a power-down leave it in place, and so does a
lower index that reaches the threshold meanwhile. Whenever the request is
raised again, it names the kept index if that index still has a bank at
``RFM_THRESH``. Once the name has ended, the next request again names the
lowest index. How the kept name enters the RFM bound is given under
Scheduling.

No ACT goes to a bank whose count is at or above ``ROW_HAMMER0.BLOCK_THRESH``,
so no count ever exceeds ``BLOCK_THRESH``. Requests to a blocked bank wait in
their queue until a REF or RFM brings its count below the threshold. A
threshold of zero turns its function off. ``BLOCK_THRESH`` should be above
``RFM_THRESH``, so that the RFM unblocks the bank, and a ``REF_DEC`` or
``RFM_DEC`` of zero means the command does not lower the count. Firmware must
keep ``RFM_DEC`` nonzero while ``RFM_THRESH`` is nonzero. With a zero
decrement the RFM leaves the bank at its threshold, so it is requested again
after every decrement walk. The RFMs then stop the traffic to their banks and
hold back every refresh below its limit until an owed refresh brings the count
down, which can take several thousand cycles. The
row-hammer fields may be changed only while traffic is disabled. Counts
gathered before a threshold is turned on are kept, so a bank already at or
above a new ``BLOCK_THRESH`` stays blocked until refreshes bring it down.

The counts are updated one at a time, with the ACT of each cycle first. The
decrement of a REF or RFM is applied to its banks one bank group per cycle,
starting in the cycle the command is on the slots, in each cycle with no ACT on
the slots. It therefore takes at least 8 cycles for a same-bank command and 32
for an all-bank command, normally well inside tRFC, and the decrements of
several commands are applied one after another. Each step subtracts the
``REF_DEC`` or ``RFM_DEC`` in force in its own cycle, so a write to
``ROW_HAMMER1`` applies to the steps still owed. Until the last covered bank of
an index is updated, every bank of that index is blocked for ACT, and while any
decrement is outstanding no RFM is requested. Reset and a change of either
threshold make the block compare every count again in the same way, in 32
steps taken in cycles with no ACT, so draining traffic can stretch the walk
well beyond 32 cycles. The banks of each index stay blocked until their
compare is done, and no RFM is requested until the whole walk is done.

Refresh and RFM order
~~~~~~~~~~~~~~~~~~~~~

An RFM waits for a refresh that covers one of its banks only while that
refresh is urgent. A refresh is urgent when the debt has reached ``POSTPONE``,
or when a refresh is owed (debt above zero) and a bank that the next refresh
covers has reached ``RFM_THRESH``. The second case makes the refresh urgent at
once, whatever the debt, and it goes ahead of every RFM that covers that bank.
The next refresh is the REFAB in all-bank mode and the REFSB of the next index
of the round in same-bank mode. A refresh that is not urgent (pulled in, or the
rest of a same-bank round sent ahead of the debt) never holds back an RFM, and
it waits while an RFM is requested. Among the maintenance commands that are
ready in one cycle, an urgent refresh goes first, then the RFM, then a refresh
that is not urgent. Any other order of refreshes and RFMs on the slots is free.

The scheduler chooses a maintenance command two cycles before it is on the
slots. An RFM on the slots in the cycle a refresh becomes urgent, or in either
of the two cycles after, was chosen before the urgency, and its order against
that refresh is then free.

We chose this rule because every wait it allows ends. An urgent refresh stops
new ACTs and hits to its banks and goes out once they are closed, and so does
an RFM. A refresh that is not urgent would wait for the bank's queued requests,
and those would wait for the RFM, so it is never allowed to hold one back.

After a refresh that covers a bank at ``RFM_THRESH``, the RFM is requested only
if the count is still at or above ``RFM_THRESH`` once the refresh's decrement
is done. Take ``POSTPONE`` = 2, ``PULLIN`` = 2, all-bank refresh and RFMAB,
``RFM_THRESH`` = 40, ``REF_DEC`` = ``RFM_DEC`` = 16, and a stream of reads to
bank 5 in which every read needs an ACT:

* With a debt of 0 the REFAB is requested as a pull-in and is not urgent. The
  RD after the ACT that takes bank 5 to 40 raises the RFM. The pulled-in
  REFAB neither holds it back nor goes while it is requested, so the RFMAB
  goes out once the banks are closed, within the RFM bound under Scheduling. The count falls to 24,
  the reads go on, and the pulled-in REFAB waits for idle time as before.
* With one refresh owed, the same ACT makes the REFAB urgent at once. It goes
  out first, the count falls to 24 and no RFM is sent.

Counts across a controller reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A controller reset (``rst_n`` alone) clears the controller's counts and
thresholds, but the DRAM keeps its own counts. Before the reset no device count
could pass the ``BLOCK_THRESH`` then in force, because the controller blocked
every bank there. After the reset the controller therefore starts from counts
that are at least the device's, and it keeps them at least as high from then
on, because every command changes both by the same table. It never allows an
ACT that the device count would not allow, and the price is a run of RFMs
after the reset.

The counts restart by two rules:

1. The compare walk that reset starts sets each bank's count to 511 if the
   ``dram_reset_n`` of its channel has been high in every cycle since the
   block left reset, and to 0 otherwise. After ``por_n`` the DRAM is in reset,
   so every count starts at 0.
2. Until the first ACT after the reset is on the slots, every change of the
   thresholds that leaves ``BLOCK_THRESH`` nonzero lowers each count above
   ``BLOCK_THRESH`` to ``BLOCK_THRESH``. This happens in the compare walk that
   the change starts, so it is done 32 cycles after the register write.

Rule 2 is safe only if the new ``BLOCK_THRESH`` is at least every device count.
Firmware must therefore write a ``BLOCK_THRESH`` no lower than the one in force
before the reset. Writing back the row-hammer registers it used before the
reset does this, as long as blocking was on and the threshold was never lowered
since the DRAM was last reset. Otherwise firmware leaves ``BLOCK_THRESH`` at 0
until traffic has sent its first ACT, and the counts then come down from 511
by refreshes and RFMs alone. With both thresholds at 0 the restarted counts
have no effect. A power-up list run after a controller reset does not lower the
counts again, which costs RFMs but is safe.

As an example, take the typical setting (``RFM_THRESH`` 80, ``BLOCK_THRESH``
480, both decrements 80) and the recovery list with ``POSTPONE`` = 2, with the
row-hammer registers written before the list starts. The reset walk sets every
count to 511, the register write lowers it to 480, and the two REFAB commands
of the list bring it to 320. No bank is blocked when traffic starts, and every
bank requests an RFM until its count is below 80, so each subchannel sends
four RFMAB commands (or four RFMSB to each bank index) first. With the reference
timing set that holds back the ACTs of each subchannel for about 400 cycles.
If the registers are written after the list instead, its REFAB commands find
``REF_DEC`` still at 0, so the counts stay at 511 until the register write
lowers them to 480, and six RFMAB commands follow.

Registers
---------

The register block is an APB4 slave with 12-bit byte addresses and 32-bit
registers. PREADY and PSLVERR work from the first cycle after reset. An access
to an unmapped address completes with PSLVERR, writes nothing and reads 0.
PSTRB is honoured and PPROT is ignored. A write to a map register (``MAP_CH``
and ``XOR_CH`` included) or to ``CAPACITY`` is accepted only while
``CTRL.TRAFFIC_EN`` is 0 and ``STATUS.IDLE`` is set, and otherwise completes
with PSLVERR and writes nothing. ``PHY_DLY`` and ``PHY_DLY1`` may be changed
only while traffic is disabled and the block is idle. The registers that the
two-channel build adds (``PHY_DLY1``, ``MAP_CH``, ``XOR_CH`` and
``CAP_LINES1``) are unmapped addresses in the single-channel builds. In the
two-channel build ``CAPACITY`` and ``SCRUB_ADDR`` are one bit wider, and
``STATUS`` and ``ERR_LOG0`` gain fields for the second channel, as the
register reference gives. The software header is
``include/cmb_ddrc_regs.h``.

Timing and occupancy changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The timing registers (``TIM``), ``OCC0`` to ``OCC2`` and ``POWER_TIM`` are
locked while a constraint that depends on them may be running. Let w be the
APB access cycle of the write (``psel``, ``penable`` and ``pready`` high). The
write is accepted only if all of these hold in cycle w:

* ``CTRL.TRAFFIC_EN`` is 0, ``STATUS.IDLE`` is set and ``STATUS.LIST_BUSY`` is
  clear.
* On every subchannel, the commands on ``phy_slot`` up to and including cycle
  w - 1 leave every bank closed (the last command that covers it is a PRE,
  PREA, PRESB or a RD or WR with auto-precharge, or there is none since reset).
* No tRFC (after REFab, REFsb or RFM), tXS (after SRX) or tXP (after PDX) of
  a command on ``phy_slot`` up to cycle w - 1 has time left at the first DRAM
  clock of cycle w.

Otherwise the write completes with PSLVERR and writes nothing. An accepted
value times every command on ``phy_slot`` from cycle w + 3. A constraint whose
first command is on ``phy_slot`` in cycle w + 2 or earlier keeps the old value,
so a command already placed is never retimed. Under the lock only the refresh
manager and the power sequencer can place commands in cycles w + 1 and w + 2,
which means a REF, PREA, SRE or exit command there and the tRFC, tRP or
exit wait it starts.

For example, a list opens bank group 0, bank 0 with an ACT and firmware
writes ``tRP`` from 43 to 30 before the RD that follows. Without the lock the
tRCD margin would come from the new tRAS while the bank counter still holds
the old one, and the RD could go out 32 tCK after the ACT although tRCD is 43.
The write is refused, because the list runs and the bank is open. Once the
list has ended and a PRE to that bank is on ``phy_slot`` in cycle p, a write
with access cycle p + 1 or later is accepted, provided traffic is still
disabled, the block is idle, no other bank is open and no wait runs. The next
ACT and RD are then timed with the new values. In the same
way, raising ``OCC`` of MRW from 1 to 2 is refused while a list runs, so a list
command can never straddle a cycle under two occupancies.

Firmware that follows the self-refresh sequence under Power states meets the
rule from the cycle in which the SRE is on ``phy_slot``, because the PREA of
the entry has closed every bank and no wait runs in self-refresh.
``SR_PENDING`` clears when the SRE is handed on, a few cycles before it is
placed (tRP after the PREA). In those cycles the block is not always idle, so
a write made then can be refused and must be repeated.

The full map with every field, reset value and access is in the register
reference below (see :doc:`registers`).

Interrupts
~~~~~~~~~~

``irq`` is a level output driven from a flop. It is high while any bit of
``IRQ_STATUS`` is set together with its bit of ``IRQ_ENABLE``, one cycle
behind the registers. The six sources are corrected errors above
``CORR_THRESH``, uncorrectable reads, poisoned reads, PHY protocol errors,
refresh debt at its limit and the end of the command list. Each is set by its
event, cleared by writing 1, and the event wins over a clear in the same
cycle. The registers give the exact conditions and their cycle timing.

The error sources count every read the data path decodes, whether its line
goes to a port, to the merge of a partial write or to the patrol scrubber.
The refresh debt source follows the debt alone. It is set in every cycle in
which the debt of any subchannel is at ``REFRESH.POSTPONE`` or above,
whatever holds the refresh back, including a running command list, so a
clear does not stick until a refresh has lowered the debt.

``ERR_STATUS`` and the error counters take the reports of every subchannel, and
reports of one kind from several subchannels in one cycle add one each to the
counter. The error log records the subchannel of its event, and in the
two-channel build the channel with it (see ``ERR_LOG0`` in the register
reference). When several subchannels report in the cycle that the log takes an
event, the lowest numbered one is logged and ``OVERFLOW`` is set.

Command list
~~~~~~~~~~~~

Firmware brings the DRAM up, and recovers it after a reset, with a command list
of 64 entries written through the window at 0x800. Entry i is two words, word 0
at 0x800 + 8i and word 1 at 0x804 + 8i.

=====  ========  ==========================================================
Word   Bits      Field
=====  ========  ==========================================================
0      4:0       ``OP``: a command code (1 to 16), or a list operation
0      6:5       ``SC_MASK_LOW``: subchannels 1 and 0 of the mask
0      7         ``AP``
0      10:8      ``BG``
0      12:11     ``BA``
0      13        ``RANK``
0      15:14     ``SC_MASK_HIGH``: subchannels 3 and 2 of the mask
0      31:16     ``WAIT``: cycles to wait after the entry before the next
1      16:0      ``ADDR``: slot address field
=====  ========  ==========================================================

=====  ===================================================================
OP     Action
=====  ===================================================================
0      Wait only
1-16   Send the command to each subchannel in the mask. The packer
       places it at the first legal slot under the timings it keeps
       (for example a REFAB waits out tRP and tRFC). The first RD or WR
       after an ACT is the exception, and can go up to two cycles after its
       first legal cycle. Timings the engine does not keep (tMRD, tZQCAL,
       tINIT) are covered by ``WAIT``.
24     Drive ``dram_reset_n`` low, on the channels given below
25     Drive ``dram_reset_n`` high, on the channels given below
26     Enable traffic (sets ``CTRL.TRAFFIC_EN``)
31     End of list
=====  ===================================================================

The layout is that of ``LIST`` in the register reference. An entry's
subchannel mask is {``SC_MASK_HIGH``, ``SC_MASK_LOW``}, bit s naming
subchannel s. The single-channel builds ignore ``SC_MASK_HIGH``, which was a
reserved field there, so their lists keep their encoding and an ``SC_MASK_LOW``
of 3 names both subchannels as before. A command goes to each subchannel that
the mask names and that the build has, and the list waits until each of them
has placed it. A REFAB, REFSB, RFMAB, RFMSB or SRE is placed only once the
banks it covers are closed, and while the list runs nothing but the list closes
a bank, so a list run after traffic must close the banks first (PREA), as the
recovery list does. A command entry whose mask names no subchannel of the build
is a wait only. Op 24 and op 25 drive the pin of each channel c whose subchannel
bits 2c or 2c + 1 the mask names, and a mask that names no subchannel of the
build drives the pin of every channel. A reset entry with a mask of 0 thus
drives every pin in every build, one with a mask of 3 drives the pin of
channel 0, and one with a mask of 0xC drives that of channel 1.

The list starts at entry 0 on a write of 1 to ``LIST_CTRL.START`` and ends at
op 31 or after entry 63. While it runs, the schedulers issue nothing else and
``STATUS.LIST_BUSY`` is set. Commands they had already chosen can still reach
``phy_slot`` up to the cycle after the access cycle of the start.
``STATUS.LIST_DONE`` is set at the end and stays set until the next start.
Entries reach the schedulers at least five cycles apart, even with ``WAIT`` at
0, so the timing engine has taken in each list command before the next one is
placed.

Power states
------------

The power sequencer puts the DRAM into power-down or self-refresh when the
block has had no work for a while, and wakes it when work arrives. It uses the
command path of the command list. It holds every scheduler, hands its command
to every subchannel, and waits until each has placed it on ``phy_slot``. While
the schedulers are held they send no ACT, RD, WR, PRE or refresh, but the AXI
ports keep accepting requests (while traffic is enabled) and the requests wait
in the queues. ``STATUS.POWER`` reports the state.

Power-down and self-refresh cover the whole block. In the two-channel build
both channels enter together, from one decision taken when every subchannel's
refresh state allows it, and any new work wakes both. There is no state in
which one channel sleeps while the other serves traffic. Each subchannel places
the sequencer's command at the first slot its own timing engine allows, so the
commands of one transition can reach the ``phy_slot`` outputs in different
cycles, and the times below count from the last of them.

============  ==============  ===================================================
POWER         State           Schedulers
============  ==============  ===================================================
0             Active          Free, unless the command list runs
1             Power-down      Held from the entry decision until the exit
2             Self-refresh    Held from the PREA of the entry until the exit
3             Exiting         Held until tXP or tXS after the exit command
============  ==============  ===================================================

Idle count
~~~~~~~~~~

Both timers compare one idle count with ``PD_IDLE`` and ``SR_IDLE``. The count
goes up by one in every cycle in which the block is idle (``STATUS.IDLE``: no
port and no subchannel holds work). It restarts at zero in every cycle in which
any port holds work, which is from an AR or AW handshake until the last R beat
or the B response of that burst has left and its lines have left the port,
while traffic is disabled (``CTRL.TRAFFIC_EN`` clear), while the
``dram_reset_n`` of any channel is low, while the command list runs, and from
the cycle after a self-refresh exit decision until the cycle in which the last
SRX is on ``phy_slot``. It counts again during the tXS hold that follows. In a
cycle in which only a subchannel has work, such as a
refresh, the precharge that closes an open bank at its ``PAGE_TIMEOUT``, or a
patrol scrub request, it neither counts nor restarts, so periodic refreshes,
closes and scrubs do not keep the block out of self-refresh. The count stops
at 2^24 - 1.

The scrub interval does not run while ``POWER`` is not 0, so the scrubber
presents no new request in power-down, in self-refresh or while either is
entered or left. A request presented before the pause is subchannel work once
the arbiter accepts it, so it ends the power state and is served. For example,
with the daily-pass ``INTERVAL`` of about 53,600 and ``SR_IDLE`` of 333,333,
the count pauses briefly for each scrub, reaches ``SR_IDLE`` after about six
intervals, and the DRAM then stays in self-refresh until a port brings work.

Transitions
~~~~~~~~~~~

Each row is one transition of the sequencer. A command "to all" goes to every
subchannel, and each places it at the first slot that its timing engine allows.
A decision taken in cycle t puts the command on ``phy_slot`` in cycle t + 3 at
the earliest.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Transition
     - Taken when
     - Commands and timing
   * - Active to power-down
     - The idle count reaches ``PD_IDLE`` (not 0), the block is idle, no
       refresh is owed on any subchannel (debt 0 or below), no
       self-refresh request is pending, traffic is enabled and the list is not
       running
     - PDE to all. The schedulers are held from the decision, and ``POWER``
       shows 1
   * - Power-down to active
     - The block is not idle (a request arrived), a refresh falls due on any
       subchannel (its debt rises above 0), ``PD_IDLE`` is written to 0, the
       list is started, or a self-refresh request is made, and tPD has passed
       (see below)
     - PDX to all, and ``POWER`` shows 3. If the last PDX is on
       ``phy_slot`` in cycle q, the hold is released and ``POWER`` shows 0
       from cycle q + 1 + max(1, ceil(tXP / 8)). A
       self-refresh request then goes on as below, and a list start runs the
       list
   * - Active to self-refresh request
     - The idle count reaches ``SR_IDLE`` (not 0), or an SR_ENTER command is
       accepted. In power-down, power-down is left first
     - ``STATUS.SR_PENDING`` is set, and the schedulers stay free
   * - Self-refresh request to self-refresh
     - The block is idle, and on every subchannel the debt is below
       ``POSTPONE`` and no same-bank round is partly done
     - PREA to all, then SRE to all. The timing engine places SRE tRP after
       PREA. ``POWER`` shows 2 from the hold, and ``SR_PENDING`` clears when
       SRE is handed on
   * - Self-refresh to active
     - The block is not idle, or an SR_EXIT command is accepted, and tCSSR
       has passed (see below)
     - SRX to all, and ``POWER`` shows 3. If the last SRX is on
       ``phy_slot`` in cycle q, the hold and the refresh freeze end and
       ``POWER`` shows 0 from cycle q + 1 + max(1, ceil(tXS / 8)). The idle
       count restarts

The block is idle, and the count has reached its timer, before any entry is
decided, so PDE reaches ``phy_slot`` no earlier than ``PD_IDLE`` cycles after
the last R beat or B response and no later than ``PD_IDLE`` + 8 cycles after
``STATUS.IDLE`` was last set. An AR or AW accepted after the decision, while
the PDE is on its way to the slots, does not stop it. It wakes the block as
given above, so that PDE can follow that handshake by as little as one cycle. An exit command reaches ``phy_slot`` within 8
cycles of the AR or AW handshake that woke the block, or within ceil(t / 8) +
8 cycles of the entry command, whichever is later, where t is
``POWER_TIM.PD`` after PDE and ``POWER_TIM.CSSR`` after SRE. The timing
engine holds every other command until tXP after PDX or tXS after SRX,
measured in tCK from the slot of the exit. It does so after every SRX and PDX,
also when the device was awake and when the exit came from the command list,
and the timing lock then waits for the same time.

The DRAM must stay in power-down for tPD and in self-refresh for tCSSR before
it is woken. The sequencer counts ceil(t / 8) cycles from the cycle after the
entry command is handed on, and takes no exit decision before the count ends.
Together with the three cycles from a decision to ``phy_slot`` this keeps PDX
at least ``POWER_TIM.PD`` tCK after PDE and SRX at least ``POWER_TIM.CSSR``
tCK after SRE. A wake-up or an SR_EXIT command that comes during the count
takes effect when it ends. Both fields reset to 0, which keeps no minimum.

A self-refresh entry is checked once more in the cycle after its PREA has been
placed on every subchannel, with the same conditions as the entry itself. If the
block is no longer idle, a subchannel's debt has reached ``POSTPONE``, or a
same-bank round has been opened in the meantime, no SRE is sent, and the hold
is released and ``POWER`` returns to 0 in cycle q + 1, q being the cycle of the
last PREA on ``phy_slot``. The second check catches a refresh picked
just before the hold. A refresh already in the scheduler pipeline when the hold
starts is dropped there, so the last one that can go out is placed in the
decision cycle, and the refresh state shows it two cycles before the PREA can
be placed at the earliest. For example, a pulled-in REFsb placed in cycle 101
against a decision in cycle 101 opens a round, PREA goes out in cycle 104 and
the check in cycle 105 sends no SRE. A
request made by SR_ENTER then stays pending, and one made by the timer is
dropped, because the work that arrived also restarted the idle count. A
request made by the timer is also dropped when work arrives while it waits.

Refresh in power states
~~~~~~~~~~~~~~~~~~~~~~~

In power-down the refresh interval and debt keep running, and no refresh is
pulled in. A refresh that falls due on any subchannel wakes the DRAM (both
channels in the two-channel build), is sent, and the block goes back to
power-down as soon as it is idle again with no refresh owed, because the idle
count has kept its value.

In self-refresh the device refreshes itself, so the refresh interval and the
debt of each subchannel stand still from the cycle before the SRE is on its
``phy_slot`` until the hold is released after SRX, that is up to and including
cycle q + max(1, ceil(tXS / 8)) when the last SRX is on ``phy_slot`` in cycle
q. After the exit the controller owes exactly what it owed at entry, and the
interval goes on from where it stopped. Entry waits until the debt is below
``POSTPONE``. An interval can still expire in the few cycles between the last
check and the SRE, so a subchannel can enter self-refresh with its debt at the
limit, but then its interval has just restarted and the refresh owed goes out
in the interval that follows the exit. An exit never leaves a subchannel past
its debt limit.

Commands refused
~~~~~~~~~~~~~~~~

A refused write completes with PSLVERR and has no effect.

.. list-table::
   :header-rows: 1
   :widths: 22 34 44

   * - Write
     - Refused while
     - Effect when accepted
   * - ``POWER_CMD.SR_ENTER``
     - The list runs, the ``dram_reset_n`` of any channel is low, or
       ``POWER`` is 3
     - Makes a self-refresh request, or turns a timer request into a command
       request. No further effect while an entry is under way or in
       self-refresh
   * - ``POWER_CMD.SR_EXIT``
     - ``SR_PENDING`` is clear and ``POWER`` is not 2
     - Cancels a pending request (a PREA already handed on still completes),
       or leaves self-refresh. If the SRE is already handed on, SRX follows
       it
   * - Both bits set
     - Always
     - None
   * - ``LIST_CTRL.START``
     - ``SR_PENDING`` is set, or ``POWER`` is 2 or 3
     - Starts the list and sets ``LIST_BUSY``. In power-down the sequencer
       first leaves power-down (PDX and tXP), then runs the list from entry
       0. A start is ignored without error while the list runs

The sequencer does not follow power commands sent by the command list. A list
must therefore leave the DRAM awake when it ends, and it must not be used to
enter power-down or self-refresh while traffic runs.

To run a list while the DRAM is in self-refresh, firmware writes SR_EXIT, waits
until ``POWER`` reads 0 and then starts the list. To change timing registers,
firmware clears ``CTRL.TRAFFIC_EN``, waits for ``STATUS.IDLE``, writes
SR_ENTER, waits until ``POWER`` reads 2 with ``SR_PENDING`` clear, writes the
registers, writes SR_EXIT and sets ``CTRL.TRAFFIC_EN`` again. A register
write made before the SRE is on ``phy_slot`` can be refused, and firmware
repeats a refused write until it completes without PSLVERR.

Reset
-----

The block has two asynchronous active-low resets, each released through its
own two-flop synchronizer. ``por_n`` is the power-on reset, asserted once when
power comes up. ``rst_n`` is the controller reset, which the system may assert
at any time, also while the DRAM holds data. They differ only in what happens
to the DIMMs. Each reaches the whole block, every port and both channels alike,
and there is no reset of one channel alone.

=================  ==========  =========================  ==================
Reset asserted     Controller  ``dram_reset_n`` pins      Firmware then runs
=================  ==========  =========================  ==================
``rst_n`` alone    cleared     each keeps its level       the recovery list
``por_n``          cleared     all low                    the power-up list
=================  ==========  =========================  ==================

``por_n`` has the same effect whether ``rst_n`` is asserted with it or not.
At power-up the system asserts both, in any order, and may release them in any
order. Because ``por_n`` also resets the controller, the block leaves reset
when the later of the two releases has passed its synchronizer, and APB
accepts transfers from the next cycle.

Either reset clears every queue, slot, counter and register, including
``CTRL.TRAFFIC_EN``, the refresh debt, the error log, the interrupt status and
the power sequencer. The activation counters restart as given under Counts
across a controller reset, at 511 after ``rst_n`` alone while the DRAM runs, so
with row hammer on the first traffic after a controller reset waits for RFMs.
All command slots of every subchannel are invalid from the moment either reset
is asserted. Each slot is held in a register of its own in which only ``valid``
is reset, so a reset that lands near a clock edge can drop a command from a
slot, but it never shows a command in another slot or one mixed from two. The
AXI ready signals of every port are low from the assertion and
stay low until firmware enables traffic, either by writing ``CTRL.TRAFFIC_EN``
or by list op 26, so no port accepts a transfer while the logic behind it is in
reset. The command list keeps its contents through both resets, and is
undefined after power-up.

Of the two resets only ``por_n`` drives the ``dram_reset_n`` pins low. A
controller reset leaves each pin at the level the command list last gave it, so
the DIMMs keep their contents, mode registers, refresh state and power state.
``STATUS.DRAM_RESET_N`` tells firmware which list to run after a reset: 0 means
the DRAM must be brought up with the power-up list, and 1 means it was running
and needs the recovery list below. In the two-channel build ``STATUS`` shows
the pin of each channel (see the register reference), and firmware runs the
recovery list only when both read 1, and the power-up list otherwise. A
controller reset that lands in the cycle in which a list runs op 24 or 25
leaves each pin that the entry drives at its old or its new level. A controller
reset during the power-up list can leave ``DRAM_RESET_N`` at 1 with the mode
registers not yet written, so firmware that resets the controller during
bring-up runs the power-up list again, which drives the DRAM reset low first.

Writes that had not reached the DRAM when ``rst_n`` was asserted are lost,
even if their B was sent, and a line whose write burst the reset cut short is
undefined (old data, new data or a mix). For checking, the testbench treats as
undefined every byte written by a write whose AW handshake came after the last
cycle in which it read ``STATUS.IDLE`` as set.

The power sequencer is reset to active with no request pending, but the DIMM
stays in whatever power state it was in. The recovery list below deals with
that.

Recovery after a controller reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A reset can find the DIMM awake, in power-down or in self-refresh, and with
banks open. After the reset ``STATUS.POWER`` reads 0 whatever the device's
state, so firmware recovers with a list that is safe in every case. It first
waits out every timing that a command sent just before the reset can still be
owed. The longest are tXS after an SRX and tRFC_ab after a REFAB, and tXS is
the longer one (tRFC_ab + 10 ns). Its DRAM commands then begin with the two
exits, SRX and PDX, which an awake device treats as NOPs, and the list waits
tXS before it closes any bank. The ``dram_reset_n`` pins are still high, and
the list must not pulse them. The recovery list is:

1. Wait ceil(max(tXS, tRFC_ab) / 8) + 1 cycles before the first command.
2. Send SRX and then PDX to every subchannel, and wait tXS.
3. Send PREA to every subchannel.
4. Send ``POSTPONE`` REFAB commands, tRFC_ab apart.
5. Enable traffic (op 26) and end.

With the reference timing set and ``POSTPONE`` = 2 the list is as follows. The
waits are in controller cycles, ceil(tXS / 8) + 1 = 103 and ceil(tRFC_ab / 8) +
1 = 100, and the extra cycle covers the slot of the command within its cycle.
For example, an SRX placed in cycle 1000 and a reset in cycle 1001 would let
the list's own SRX out about 11 cycles later, well inside the 814 tCK of tXS,
without the first wait.

=====  ==================  =======  =====  ===========================================
Entry  OP                  SC_MASK  WAIT   Purpose
=====  ==================  =======  =====  ===========================================
0      0 NOP               0        103    Wait out commands owed from before the
                                           reset
1      14 SRX              3        0      Leave self-refresh, a NOP when awake
2      16 PDX              3        103    Leave power-down, then wait tXS
3      5 PREA              3        0      Close every bank
4      7 REFAB             3        100    First owed refresh
5      7 REFAB             3        100    Second owed refresh
6      26 TRAFFIC_ON       0        0      Enable traffic
7      31 END              0        0
=====  ==================  =======  =====  ===========================================

In the two-channel build the same list recovers both channels, with every
``SC_MASK`` of 3 above replaced by 0xF (``SC_MASK_LOW`` and ``SC_MASK_HIGH``
both 3). A list that still used 3 would leave channel 1 unrecovered, with its
banks possibly open and its refresh debt unpaid, while traffic is enabled.

The reset keeps DRAM contents when the time from reset assertion to the first
recovery REFAB is at most (M - L) x tREFI, where L is the programmed
postponement limit (``REFRESH.POSTPONE``) and M is the number of REFab
commands the device allows to be postponed (4 in DDR5 normal refresh mode).
With L = 2 and tREFI = 3.9 us this is 7.8 us. The controller never owes more
than L refreshes, and at most M - L more intervals can pass before the
recovery list pays L back.

Throughput and latency
----------------------

The targets are measured with refresh on and the reference timing set (DDR5
16 Gb x4, tCK 0.375 ns) over 50,000 cycles after warm-up. Peak is two lines per
cycle (42.6 GB/s) for one channel and four lines per cycle (85.3 GB/s) for the
two-channel build, where eight 256-bit ports carry exactly that. The
two-channel build is measured with refresh in same-bank mode and patrol scrub
on.

=========================================  =====================  =====================
Measure                                    Server build           Two-channel build
=========================================  =====================  =====================
Streaming reads from every port            at least 90% of peak   at least 90% of peak
Uniformly random 64-byte reads             at least 65% of peak   at least 65% of peak
Random 2:1 read-write mix                  at least 55% of peak   at least 55% of peak
Idle page-hit read, AR handshake to first  at most 10 cycles      at most 10 cycles
R beat, minus ``RD_LAT``
=========================================  =====================  =====================

Streaming uses four ports in the server build and eight in the two-channel
build, with one ID per port. The random tests draw each burst's ID from 16
values. The edge build runs the same tests and reports against its two-port
ceiling, which is half the channel peak.

Reference timing set
~~~~~~~~~~~~~~~~~~~~

=============  =========  ==========
Parameter      Value      In tCK
=============  =========  ==========
tRCD, tRP      16 ns      43
tRAS           32 ns      86
tRC            48 ns      128
tRRD_S         8 tCK      8
tRRD_L         5 ns       14
tCCD_S         8 tCK      8
tCCD_L         5 ns       14
tWTR_S         2.5 ns     7
tWTR_L         10 ns      27
tFAW           13.333 ns  36
tRTP           7.5 ns     20
tWR            30 ns      80
tRFC1          295 ns     787
tRFCsb         130 ns     347
tREFSBRD       30 ns      80
tREFI          3.9 us     1300 cycles
tREFIsb        1.95 us    650 cycles
CL, CWL        44, 42     44, 42
=============  =========  ==========

Timings the DIMM model checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every timing is measured between the DRAM clocks of the two commands, and a
burst lasts 8 tCK.

==========================  ===================================  ============================
From                        To                                   At least
==========================  ===================================  ============================
ACT                         RD or WR, same bank                  tRCD
ACT                         ACT, same bank                       tRC
ACT                         ACT, same bank group                 tRRD_L
ACT                         ACT, other bank group                tRRD_S
four ACTs                   fifth ACT                            tFAW after the first
ACT                         PRE, same bank                       tRAS
RD                          RD, same / other bank group          tCCD_L / tCCD_S
WR                          WR, same / other bank group          tCCD_L / tCCD_S
WR                          RD, same / other bank group          CWL + 8 + tWTR_L / tWTR_S
RD                          WR, any bank                         tRTW
RD                          PRE, same bank                       tRTP
WR                          PRE, same bank                       CWL + 8 + tWR
PRE                         ACT, same bank                       tRP
PRE or auto-precharge       REFAB, RFMAB or SRE                  tRP, every bank closed
PRE or auto-precharge       REFSB, RFMSB with index i            tRP, bank i of every group
                                                                 closed
REFAB, RFMAB                any ACT, refresh or RFM              tRFC_ab
REFSB, RFMSB with index i   ACT, PRE, refresh or RFM to a bank   tRFC_sb
                            of index i
REFSB, RFMSB                ACT, any bank                        tREFSBRD
REFSB, RFMSB with index i   REFSB or RFMSB with another index    tREFSBRD
SRX                         any valid command                    tXS
PDX                         any valid command                    tXP
PDE                         PDX                                  tPD (``POWER_TIM``)
SRE                         SRX                                  tCSSR (``POWER_TIM``)
==========================  ===================================  ============================

An RFM keeps its banks busy as long as a refresh of the same scope, so RFMAB
is timed with tRFC_ab and RFMSB with tRFC_sb. Only SRX and PDX are legal in
self-refresh and power-down, and SRE and PDE go out in a cycle with no other
command.

A RD or WR with auto-precharge closes its bank at the earliest time a PRE would
be legal there (tRTP after a RD, CWL + 8 + tWR after a WR, and no earlier than
tRAS after the ACT). A CAS to a closed bank, an ACT to an open bank and a
refresh or RFM with a covered bank open are violations. Refresh debt is
counted per subchannel as given under Refresh and row hammer, and it must never
exceed ``POSTPONE``. A REFSB to an index that already had one in the current
round is a violation. The model keeps the activation count of every bank by the
same table, and an ACT to a bank whose count is at or above ``BLOCK_THRESH`` is
a violation.
