Registers
=========

The register block is an APB4 slave with a 12-bit byte address and 32-bit
data. It holds every DRAM timing, the slot occupancy of each command, the PHY
data delays, the address map, the scheduler, refresh, row-hammer, arbiter,
scrub and power settings, the error log and counters, the interrupt
registers, and a window onto the command list. The units read the
configuration as one struct, so a new value takes effect in the cycle after
the write. The timing engine and the packer register the timings and slot
occupancies once more, so those take effect one cycle later there. PHY_DLY
must only be changed while traffic is disabled and STATUS.IDLE is set. The
block enforces its own rules for the timings and for the address map, given
below. Software sees the same map in ``include/cmb_ddrc_regs.h``.

The two-channel build (Channels = 2) adds four registers for its second
channel and its channel bit (PHY_DLY1, MAP_CH, XOR_CH and CAP_LINES1), widens
CAPACITY to 32 bits, and reports the second channel in free bits of ID, STATUS
and ERR_LOG0. In the server and edge builds the four addresses are unused
addresses, and every other register has the same fields and reset values in
all three builds except where a table gives a two-channel value.

Bus behaviour
-------------

PREADY is low while the block is in reset and high from the first cycle
after reset is released, so firmware can load and start the command list
before any traffic is enabled. Ordinary registers complete without wait
states. Read data is taken in the setup phase, so a read returns the value
the register held in that cycle.

A read of the command list window takes one wait state. A list write with
all four strobes set completes without a wait state. A list write with some
strobes clear takes one wait state, because the block reads the word, merges
the new bytes and writes it back.

An access to any address not listed below, including an address that is not
a multiple of four, completes with PSLVERR. A write there is ignored and a
read returns zero. A write to a read-only register is ignored without an
error. PSTRB selects the bytes written in every read-write register and in
the list window. PPROT is ignored.

Two command writes can be refused by the power sequencer: a write to
POWER_CMD and a start written to LIST_CTRL. The cases are listed with each
register below and in the power section of the specification. A write to a map
register (MAP_SEL0 to XOR_BA1, 0x100 to 0x144, and MAP_CH and XOR_CH in the
two-channel build) or to CAPACITY is accepted only while CTRL.TRAFFIC_EN is 0
and STATUS.IDLE is set, because the ports map every request with the live
registers and a request in flight must keep its channel and subchannel.
Self-refresh does not lift the rule, so firmware disables traffic before it
changes the map.

A write to a timing register (TIM, 0x040 to 0x08C), to OCC0 to OCC2 or to
POWER_TIM is accepted only while CTRL.TRAFFIC_EN is 0, STATUS.IDLE is set,
STATUS.LIST_BUSY is clear and the timing engines of both subchannels are
quiet. An engine is quiet when every bank is closed and no tRFC, tXS or tXP
is running. We need this because a bank opened under the old tRAS would have
its tRCD checked against the new value. Banks left open by traffic close only
at the page timeout or a refresh, and the quiet state is not in STATUS, so
firmware changes timings in self-refresh, where it always holds. The exact
cycles, and which commands keep the old value, are in the Registers section
of the specification.

Every refused write completes with PSLVERR and has no effect.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 12 22 12 54

   * - Address
     - Name
     - Access
     - Contents
   * - 0x000
     - ID
     - RO
     - Identification
   * - 0x004
     - CTRL
     - RW
     - Traffic enable
   * - 0x008
     - STATUS
     - RO
     - Command list, DRAM reset, idle, refresh debt and power state
   * - 0x00C
     - LIST_CTRL
     - WO
     - Command list start
   * - 0x040 + 4i
     - TIM (i = 0 to 19)
     - RW
     - DRAM timings in tCK
   * - 0x0A0, 0x0A4, 0x0A8
     - OCC0 to OCC2
     - RW
     - Slot occupancy per command code
   * - 0x0B0
     - PHY_DLY
     - RW
     - PHY read latency and write delay (channel 0)
   * - 0x0B4
     - PHY_DLY1
     - RW
     - PHY read latency and write delay of channel 1 (two-channel build)
   * - 0x100
     - MAP_SEL0
     - RW
     - Subchannel and bank group bit selects
   * - 0x104
     - MAP_SEL1
     - RW
     - Bank bit selects
   * - 0x108, 0x10C
     - MAP_COL0, MAP_COL1
     - RW
     - Column bit selects
   * - 0x110 to 0x120
     - MAP_ROW0 to MAP_ROW4
     - RW
     - Row bit selects
   * - 0x130
     - XOR_SC
     - RW
     - Row bits hashed into the subchannel bit
   * - 0x134, 0x138, 0x13C
     - XOR_BG0 to XOR_BG2
     - RW
     - Row bits hashed into each bank group bit
   * - 0x140, 0x144
     - XOR_BA0, XOR_BA1
     - RW
     - Row bits hashed into each bank bit
   * - 0x148
     - MAP_CH
     - RW
     - Channel bit select (two-channel build)
   * - 0x14C
     - XOR_CH
     - RW
     - Row bits hashed into the channel bit (two-channel build)
   * - 0x150
     - CAPACITY
     - RW
     - Number of lines behind the controller
   * - 0x160
     - SCHED
     - RW
     - Write watermarks and starvation cap
   * - 0x164
     - PAGE
     - RW
     - Page policy
   * - 0x170
     - REFRESH
     - RW
     - Refresh enable and debt limits
   * - 0x174
     - REF_INTERVAL
     - RW
     - Refresh interval
   * - 0x178
     - ROW_HAMMER0
     - RW
     - RFM and activate blocking thresholds
   * - 0x17C
     - ROW_HAMMER1
     - RW
     - Activation count decrements of REF and RFM
   * - 0x180
     - ARB_AGE
     - RW
     - Arbiter aging limit
   * - 0x184
     - CAP_WINDOW
     - RW
     - Bandwidth cap window
   * - 0x188
     - CAP_LINES
     - RW
     - Bandwidth cap of ports 0 to 3
   * - 0x18C
     - CAP_LINES1
     - RW
     - Bandwidth cap of ports 4 to 7 (two-channel build)
   * - 0x190
     - SCRUB_CTRL
     - RW
     - Patrol scrub enable and interval
   * - 0x194
     - SCRUB_ADDR
     - RO
     - Patrol scrub position
   * - 0x198
     - SCRUB_PASS
     - RO
     - Completed patrol scrub passes
   * - 0x1A0
     - PD_IDLE
     - RW
     - Power-down idle timer
   * - 0x1A4
     - SR_IDLE
     - RW
     - Self-refresh idle timer
   * - 0x1A8
     - POWER_CMD
     - WO
     - Self-refresh entry and exit commands
   * - 0x1B0
     - POWER_TIM
     - RW
     - Least time in power-down and self-refresh, in tCK
   * - 0x200
     - ERR_STATUS
     - W1C
     - Error kinds seen
   * - 0x204 to 0x210
     - ERR_COUNT_CORR, ERR_COUNT_UNCORR, ERR_COUNT_POISON, ERR_COUNT_PHY
     - RO, write clears
     - Error counters
   * - 0x214
     - ERR_LOG0
     - RO, write clears VALID and OVERFLOW
     - First error since the log was cleared
   * - 0x218
     - ERR_LOG1
     - RO
     - Row of the logged error
   * - 0x220
     - IRQ_STATUS
     - W1C
     - Interrupt sources seen
   * - 0x224
     - IRQ_ENABLE
     - RW
     - Interrupt enable per source
   * - 0x228
     - CORR_THRESH
     - RW
     - Corrected error count above which CORR interrupts
   * - 0x800 + 8i, 0x804 + 8i
     - LIST (i = 0 to 63)
     - RW
     - Command list entry i, word 0 and word 1

Fields
------

Bits not listed read as zero and ignore writes. Reset values differ between
the server build (Edge = 0), the edge build (Edge = 1) and the two-channel
build (Channels = 2) only where the tables give more than one, in that order
(server / edge / two-channel). Both resets, ``rst_n`` and ``por_n``, load the
reset values, except that STATUS.DRAM_RESET_N (and DRAM_RESET_N1) keeps its
value through ``rst_n`` alone.

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 10 18 10 46

   * - Register
     - Bits
     - Field
     - Reset
     - Description
   * - ID
     - 31:16
     - CODE
     - 0x0DD5
     - Block code
   * - ID
     - 15:8
     - VERSION
     - 0x01
     - Register map version
   * - ID
     - 7:4
     - PORTS
     - 4 / 2 / 8
     - Number of AXI ports
   * - ID
     - 2:1
     - CHANNELS
     - 0 / 0 / 1
     - Number of channels minus one, so the single-channel ID is unchanged
   * - ID
     - 0
     - EDGE
     - 0 / 1 / 0
     - Set in the edge build
   * - CTRL
     - 0
     - TRAFFIC_EN
     - 0
     - The AXI ports accept transfers while set. The TRAFFIC_ON list operation also sets it
   * - STATUS
     - 0
     - LIST_BUSY
     - 0
     - The command list is running and the schedulers are held
   * - STATUS
     - 1
     - LIST_DONE
     - 0
     - The last started list has finished. Cleared by the next start
   * - STATUS
     - 2
     - DRAM_RESET_N
     - 0
     - Level of the ``dram_reset_n`` output (of channel 0 in the two-channel
       build). Only the power-on reset (``por_n``) clears it, so after a
       controller reset 1 means the DRAM is still running and needs the
       recovery list
   * - STATUS
     - 3
     - TRAFFIC_EN
     - 0
     - Copy of CTRL.TRAFFIC_EN
   * - STATUS
     - 4
     - IDLE
     - (input)
     - No port or subchannel holds any work
   * - STATUS
     - 5
     - DRAM_RESET_N1
     - 0
     - Level of channel 1's ``dram_reset_n`` output, like DRAM_RESET_N
       (two-channel build)
   * - STATUS
     - 11:8
     - REF_DEBT0
     - 0
     - Refresh debt of subchannel 0
   * - STATUS
     - 15:12
     - REF_DEBT1
     - 0
     - Refresh debt of subchannel 1
   * - STATUS
     - 17:16
     - POWER
     - 0
     - Power state: 0 active, 1 power-down (entering or in), 2 self-refresh
       (entering or in), 3 exiting
   * - STATUS
     - 18
     - SR_PENDING
     - 0
     - A self-refresh entry has been requested and its SRE has not yet been
       handed to the schedulers
   * - STATUS
     - 23:20
     - REF_DEBT2
     - 0
     - Refresh debt of subchannel 2 (two-channel build)
   * - STATUS
     - 27:24
     - REF_DEBT3
     - 0
     - Refresh debt of subchannel 3 (two-channel build)
   * - LIST_CTRL
     - 0
     - START
     - 0
     - Writing 1 starts the list at entry 0. Ignored while the list runs.
       Refused while SR_PENDING is set or POWER is 2 or 3. Reads 0

DRAM timings
~~~~~~~~~~~~

Each timing has its own register at 0x040 + 4i, counted in DRAM clocks (tCK).
The field starts at bit 0 and is only as wide as the largest value a DDR5
device needs at tCK = 0.375 ns, with some margin. The widest are tRFC
all-bank, which is 410 ns (1,094 tCK) for a 32 Gb device, and tXS, which is
tRFC all-bank plus 10 ns. Bits above the field read as zero and ignore writes.
The reset values are the reference timing set (DDR5 16 Gb x4 at
tCK = 0.375 ns), rounded up. tREFSBRD is the least time from a same-bank
refresh to an ACT of any bank, or to a same-bank refresh of another bank
index, in the same subchannel (30 ns in the reference set).

.. list-table::
   :header-rows: 1
   :widths: 8 10 24 10 10 10

   * - i
     - Address
     - Timing
     - Bits
     - Largest
     - Reset
   * - 0
     - 0x040
     - tRCD
     - 5:0
     - 63
     - 43
   * - 1
     - 0x044
     - tRP
     - 5:0
     - 63
     - 43
   * - 2
     - 0x048
     - tRAS
     - 6:0
     - 127
     - 86
   * - 3
     - 0x04C
     - tRC
     - 7:0
     - 255
     - 128
   * - 4
     - 0x050
     - tRRD_S
     - 4:0
     - 31
     - 8
   * - 5
     - 0x054
     - tRRD_L
     - 4:0
     - 31
     - 14
   * - 6
     - 0x058
     - tCCD_S
     - 4:0
     - 31
     - 8
   * - 7
     - 0x05C
     - tCCD_L
     - 5:0
     - 63
     - 14
   * - 8
     - 0x060
     - tWTR_S
     - 4:0
     - 31
     - 7
   * - 9
     - 0x064
     - tWTR_L
     - 5:0
     - 63
     - 27
   * - 10
     - 0x068
     - tFAW
     - 6:0
     - 127
     - 36
   * - 11
     - 0x06C
     - tRTP
     - 4:0
     - 31
     - 20
   * - 12
     - 0x070
     - tWR
     - 6:0
     - 127
     - 80
   * - 13
     - 0x074
     - tRFC all-bank
     - 10:0
     - 2047
     - 787
   * - 14
     - 0x078
     - tRFC same-bank
     - 9:0
     - 1023
     - 347
   * - 15
     - 0x07C
     - Read to write turnaround
     - 5:0
     - 63
     - 14
   * - 16
     - 0x080
     - CWL
     - 6:0
     - 127
     - 42
   * - 17
     - 0x084
     - tXS
     - 10:0
     - 2047
     - 814
   * - 18
     - 0x088
     - tXP
     - 5:0
     - 63
     - 20
   * - 19
     - 0x08C
     - tREFSBRD
     - 7:0
     - 255
     - 80

Slot occupancy and PHY delays
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The occupancy of command code c is the 4-bit field at bits 4(c mod 8) + 3
down to 4(c mod 8) of OCC0, OCC1 or OCC2 (word c / 8). For example, MRW
(code 11) is OCC1 bits 15:12. ACT, RD, WR and MRW reset to 2 and every other
code to 1, so OCC0 resets to 0x11112221, OCC1 to 0x11112111 and OCC2 to
0x00000001. Only bits 3:0 of OCC2 exist.

.. list-table::
   :header-rows: 1
   :widths: 16 10 18 10 46

   * - Register
     - Bits
     - Field
     - Reset
     - Description
   * - PHY_DLY
     - 5:0
     - RD_LAT
     - 8
     - Cycles from a RD on the slot output to its read word (1 to 31)
   * - PHY_DLY
     - 13:8
     - WR_DLY
     - 6
     - Cycles from a WR on the slot output to its write word (3 to 31)
   * - PHY_DLY1
     - 5:0
     - RD_LAT
     - 8
     - RD_LAT of channel 1 (two-channel build)
   * - PHY_DLY1
     - 13:8
     - WR_DLY
     - 6
     - WR_DLY of channel 1 (two-channel build)

In the two-channel build PHY_DLY serves subchannels 0 and 1 and PHY_DLY1
subchannels 2 and 3, because the two PHYs are trained apart. Like PHY_DLY,
PHY_DLY1 must only be changed while traffic is disabled and STATUS.IDLE is set.

Address map
~~~~~~~~~~~

Every mapped bit takes one line address bit, named by a 5-bit select in its
own byte lane (bits 4:0, 12:8, 20:16 or 28:24). Select 31 gives a constant
zero in every build. The server and edge builds have a 30-bit line address
(bits 0 to 29), so select 30 gives zero there too, while in the two-channel
build it takes line address bit 30. After the selection, the bits of each XOR
mask pick row bits that are XORed into the channel, subchannel, bank group or
bank bit.

The two-channel build has one more mapped bit, the channel, which picks the
channel of a line as the subchannel bit picks the subchannel within it
(subchannel index = 2 x channel + subchannel). Its reset map interleaves lines
over the channels at line address bit 1, above the subchannel bit at bit 0,
and moves every other bit up by one. The selects of a map must all differ and
the XOR masks may only name row bits, so that the map stays one-to-one. In the
server and edge builds the channel bit is always zero.

.. list-table::
   :header-rows: 1
   :widths: 16 12 20 12 12 14

   * - Register
     - Bits
     - Field
     - Server reset
     - Edge reset
     - Two-channel reset
   * - MAP_SEL0
     - 4:0
     - SC
     - 0
     - 0
     - 0
   * - MAP_SEL0
     - 12:8, 20:16, 28:24
     - BG0, BG1, BG2
     - 8, 9, 10
     - 7, 8, 9
     - 9, 10, 11
   * - MAP_SEL1
     - 4:0, 12:8
     - BA0, BA1
     - 11, 12
     - 10, 11
     - 12, 13
   * - MAP_COL0
     - 4:0 to 28:24
     - COL0 to COL3
     - 1, 2, 3, 4
     - 1, 2, 3, 4
     - 2, 3, 4, 5
   * - MAP_COL1
     - 4:0 to 20:16
     - COL4 to COL6
     - 5, 6, 7
     - 5, 6, 31
     - 6, 7, 8
   * - MAP_ROWn (n = 0 to 3)
     - 4:0 to 28:24
     - ROW4n to ROW4n+3
     - 13 + row bit
     - 12 + row bit
     - 14 + row bit
   * - MAP_ROW4
     - 4:0
     - ROW16
     - 31
     - 31
     - 30
   * - XOR_SC, XOR_BG0 to XOR_BG2, XOR_BA0, XOR_BA1
     - 16:0
     - ROW_MASK
     - 0
     - 0
     - 0
   * - MAP_CH
     - 4:0
     - CH
     - (none)
     - (none)
     - 1
   * - XOR_CH
     - 16:0
     - ROW_MASK
     - (none)
     - (none)
     - 0

As an example, the server reset value of MAP_ROW0 is 0x100F0E0D (row bits 0
to 3 from line address bits 13 to 16), and the two-channel value is 0x11100F0E.
The other two-channel reset values are MAP_SEL0 0x0B0A0900, MAP_SEL1
0x00000D0C, MAP_COL0 0x05040302, MAP_COL1 0x00080706, MAP_ROW1 to MAP_ROW4
0x15141312, 0x19181716, 0x1D1C1B1A and 0x0000001E, and MAP_CH 0x00000001.

Capacity, scheduler and refresh
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 10 18 16 40

   * - Register
     - Bits
     - Field
     - Reset
     - Description
   * - CAPACITY
     - 30:0 (31:0)
     - LINES
     - 2^29 / 2^28 / 2^31
     - Lines behind the controller. Higher line addresses are out of range.
       The field is 32 bits wide in the two-channel build
   * - SCHED
     - 5:0
     - WQ_HIGH
     - 24 / 12
     - Write queue level that turns the scheduler to writes
   * - SCHED
     - 13:8
     - WQ_LOW
     - 8 / 4
     - Write queue level that turns it back to reads
   * - SCHED
     - 23:16
     - STARVE_CAP
     - 32
     - Longest batch while the other direction waits, 0 for no cap
   * - PAGE
     - 15:0
     - PAGE_TIMEOUT
     - 64
     - Idle cycles before an open bank is closed, 0 for never
   * - PAGE
     - 23:16
     - HIT_CAP
     - 8
     - Row hits served once a miss or refresh waits on the bank
   * - PAGE
     - 24
     - PAGE_CLOSE
     - 0
     - Close-page mode
   * - REFRESH
     - 0
     - REF_EN
     - 0
     - Refresh interval counting enabled
   * - REFRESH
     - 1
     - SAME_BANK
     - 0
     - Same-bank refresh. Each interval owes one round of four REFsb, one per
       bank index. When clear, each interval owes one REFab
   * - REFRESH
     - 7:4
     - POSTPONE
     - 2
     - Debt limit, at which the refresh becomes urgent
   * - REFRESH
     - 11:8
     - PULLIN
     - 2
     - Refreshes that may be pulled in while idle. POSTPONE and PULLIN
       may be changed only while REF_EN is 0.
   * - REF_INTERVAL
     - 15:0
     - INTERVAL
     - 1300
     - Refresh interval in controller cycles. With SAME_BANK set it is the
       interval of one round (650 for the reference set)

Row hammer
~~~~~~~~~~

Every bank keeps a rolling activation count. An ACT adds one, a refresh that
covers the bank subtracts REF_DEC and an RFM that covers it subtracts RFM_DEC,
both saturating at zero. At RFM_THRESH the bank requests an RFM, and at
BLOCK_THRESH ACTs to the bank are held until its count falls below it. A
threshold of zero turns its action off, so after reset the counts have no
effect. BLOCK_THRESH must be above RFM_THRESH when both are used. A typical
setting is RFM_THRESH 80, BLOCK_THRESH 480 and both decrements 80 (ROW_HAMMER0
0x01E00050, ROW_HAMMER1 0x00500050).

.. list-table::
   :header-rows: 1
   :widths: 16 10 18 10 46

   * - Register
     - Bits
     - Field
     - Reset
     - Description
   * - ROW_HAMMER0
     - 8:0
     - RFM_THRESH
     - 0
     - Activation count at which the bank requests an RFM, 0 for never
   * - ROW_HAMMER0
     - 24:16
     - BLOCK_THRESH
     - 0
     - Activation count at which ACTs to the bank are blocked, 0 for never
   * - ROW_HAMMER0
     - 31
     - RFM_SAME_BANK
     - 0
     - Send RFMsb (the bank index in every group) instead of RFMab
   * - ROW_HAMMER1
     - 8:0
     - REF_DEC
     - 0
     - Subtracted from the count of each bank a refresh covers
   * - ROW_HAMMER1
     - 24:16
     - RFM_DEC
     - 0
     - Subtracted from the count of each bank an RFM covers. Must be nonzero
       while RFM_THRESH is nonzero

Arbiter
~~~~~~~

Each subchannel's arbiter grants the request of highest AXI QoS. A request
that has waited AGE_LIMIT cycles at the head of its port's FIFO is aged, and an
aged head wins over every head that is not aged, whatever their QoS. The
specification gives the full order (section Port arbitration). The bandwidth
caps are a budget of lines per port, shared by every subchannel. Every
CAP_WINDOW cycles each port's budget is reloaded from its CAP_LINES or
CAP_LINES1 field, every line granted to the port uses one, and a port with an
empty budget is not granted until the next reload. As an example, CAP_WINDOW
256 with a port's CAP_LINES at 128 holds that port to a quarter of the peak of
one channel, which is two lines per cycle. Zero turns aging or all caps off,
and a cap field of zero leaves its port uncapped.

.. list-table::
   :header-rows: 1
   :widths: 16 10 18 10 46

   * - Register
     - Bits
     - Field
     - Reset
     - Description
   * - ARB_AGE
     - 9:0
     - AGE_LIMIT
     - 0
     - Cycles of waiting before a head is aged and wins over unaged heads,
       0 for never
   * - CAP_WINDOW
     - 11:0
     - WINDOW
     - 0
     - Cycles between budget reloads, 0 for no caps
   * - CAP_LINES
     - 8p+7:8p
     - PORTp
     - 0
     - Lines port p (0 to 3) may be granted per window, 0 for no cap. The
       fields of ports 2 and 3 read as zero in the edge build
   * - CAP_LINES1
     - 8(p-4)+7:8(p-4)
     - PORTp
     - 0
     - The same for port p (4 to 7), two-channel build

Patrol scrub
~~~~~~~~~~~~

When EN is set, one scrubber walks the line indices from 0 to CAPACITY - 1,
hands each line to the subchannel that the address map gives it, and writes
back a line whose read was corrected. SCRUB_ADDR and SCRUB_PASS report its
progress. The walk, the spacing of its requests and its pause in the power
states are described in the specification (section Patrol scrub). Changing
INTERVAL takes effect at the next scrub request.

.. list-table::
   :header-rows: 1
   :widths: 16 10 18 10 46

   * - Register
     - Bits
     - Field
     - Reset
     - Description
   * - SCRUB_CTRL
     - 0
     - EN
     - 0
     - Patrol scrub enabled
   * - SCRUB_CTRL
     - 31:16
     - INTERVAL
     - 0
     - Cycles between two scrub requests
   * - SCRUB_ADDR
     - 29:0 (30:0)
     - LINE
     - 0
     - Line index (``addr[35:6]``, or ``addr[36:6]`` in the two-channel build)
       the scrubber visits next
   * - SCRUB_PASS
     - 15:0
     - PASSES
     - 0
     - Completed passes over the capacity, wrapping at 2^16

Power
~~~~~

The sequencer puts the DRAM into power-down after PD_IDLE idle cycles and into
self-refresh after SR_IDLE idle cycles or on an SR_ENTER command. The states,
their timing and the exact idle count are in the specification (section
Power states). A timer of zero never starts an entry, so both are off after
reset. SR_IDLE should be larger than PD_IDLE, and PD_IDLE must cover the write
to power-down time (CWL + 8 + tWR tCK, 17 cycles with the reference set). As
an example, PD_IDLE 64 and SR_IDLE 333,333 enter power-down after 192 ns and
self-refresh after 1 ms without traffic.

.. list-table::
   :header-rows: 1
   :widths: 16 10 18 10 46

   * - Register
     - Bits
     - Field
     - Reset
     - Description
   * - PD_IDLE
     - 15:0
     - CYCLES
     - 0
     - Idle cycles before power-down entry, 0 for never
   * - SR_IDLE
     - 23:0
     - CYCLES
     - 0
     - Idle cycles before self-refresh entry, 0 for never
   * - POWER_CMD
     - 0
     - SR_ENTER
     - 0
     - Writing 1 requests self-refresh. Refused while the list runs, while
       ``dram_reset_n`` is low or while STATUS.POWER is 3 (exiting). Reads 0
   * - POWER_CMD
     - 1
     - SR_EXIT
     - 0
     - Writing 1 cancels a pending self-refresh request or leaves
       self-refresh. Refused unless STATUS.SR_PENDING is set or STATUS.POWER
       is 2. Reads 0

A write with both bits set is refused. A write with neither set has no effect
and no error.

POWER_TIM holds two DRAM timings in tCK, the least time from PDE to PDX (tPD)
and from SRE to SRX (tCSSR). The sequencer takes no exit decision until
ceil(PD / 8) or ceil(CSSR / 8) cycles after the state began, and an SR_EXIT
written in that time waits for it. Both reset to 0, which keeps no minimum, so
firmware sets them from the device data sheet together with the TIM
registers.

.. list-table::
   :header-rows: 1
   :widths: 16 10 18 10 46

   * - Register
     - Bits
     - Field
     - Reset
     - Description
   * - POWER_TIM
     - 7:0
     - PD
     - 0
     - tPD, least time from PDE to PDX
   * - POWER_TIM
     - 23:16
     - CSSR
     - 0
     - tCSSR, least time from SRE to SRX

Errors
~~~~~~

The data path of every subchannel (two, or four in the two-channel build)
reports at most one event per cycle. Every read they decode reports its result, whether its line goes to a port, to
the merge of a partial write or to the patrol scrubber, so a scrub that finds
an uncorrectable or poisoned line is logged, counted and raises the interrupt
source of its kind like a port read. ERR_STATUS and the counters take every
event, so events of one kind in the same cycle add one each (up to four in the
two-channel build). A write to a
counter clears it, and events in the clearing cycle are counted after the
clear. A counter has 16 bits and stops at 0xFFFF.

The log keeps the first event after it was cleared. A write of any value to
ERR_LOG0 clears VALID and OVERFLOW, and an event in that same cycle is logged.
When several subchannels report in one cycle, the lowest subchannel index is
logged (0, then 1, 2 and 3). OVERFLOW records that an event was not logged: it
is set by an event that arrives while VALID is set, and by the events beyond
the first of a cycle in which several arrive while the log is empty. The log
names the subchannel by its channel (CH) and its subchannel within that
channel (SC), so subchannel index 3 is logged as CH 1, SC 1. For example, a
poisoned read on subchannel 2 and another on subchannel 3 in one cycle, with
the log empty, log subchannel 2 (CH 1, SC 0) with OVERFLOW set and add two to
ERR_COUNT_POISON.

.. list-table::
   :header-rows: 1
   :widths: 18 10 14 10 48

   * - Register
     - Bits
     - Field
     - Reset
     - Description
   * - ERR_STATUS
     - 0
     - CORR
     - 0
     - A corrected error was seen. Write 1 to clear
   * - ERR_STATUS
     - 1
     - UNCORR
     - 0
     - An uncorrectable error was seen. Write 1 to clear
   * - ERR_STATUS
     - 2
     - POISON
     - 0
     - A poisoned line was read. Write 1 to clear
   * - ERR_STATUS
     - 3
     - PHY
     - 0
     - A read word came back with no read outstanding. Write 1 to clear
   * - ERR_COUNT_*
     - 15:0
     - COUNT
     - 0
     - Saturating count of the kind
   * - ERR_LOG0
     - 31
     - VALID
     - 0
     - The log holds an event
   * - ERR_LOG0
     - 30
     - OVERFLOW
     - 0
     - An event arrived that the log could not hold
   * - ERR_LOG0
     - 29:28
     - KIND
     - 0
     - 0 corrected, 1 uncorrectable, 2 poisoned, 3 PHY protocol
   * - ERR_LOG0
     - 25
     - CH
     - 0
     - Channel, always 0 in the server and edge builds
   * - ERR_LOG0
     - 24
     - SC
     - 0
     - Subchannel within the channel
   * - ERR_LOG0
     - 19:16
     - DEVICE
     - 0
     - Device of the first corrected codeword (corrected errors only)
   * - ERR_LOG0
     - 12:10
     - BG
     - 0
     - Bank group (zero for PHY protocol events)
   * - ERR_LOG0
     - 9:8
     - BA
     - 0
     - Bank
   * - ERR_LOG0
     - 6:0
     - COL
     - 0
     - Column line
   * - ERR_LOG1
     - 16:0
     - ROW
     - 0
     - Row

Interrupts
~~~~~~~~~~

Each source sets its bit of IRQ_STATUS, and a bit stays set until software
writes 1 to it. A source that sets its bit in the cycle of the clearing write
wins. ``irq`` is a registered OR of the bits set in both IRQ_STATUS and
IRQ_ENABLE, so it rises in the cycle after an enabled bit is set (or enabled)
and falls in the cycle after the last one is cleared (or disabled). Interrupts
are all disabled after reset.

.. list-table::
   :header-rows: 1
   :widths: 16 10 14 10 50

   * - Register
     - Bits
     - Field
     - Reset
     - Set by
   * - IRQ_STATUS
     - 0
     - CORR
     - 0
     - A corrected error after which ERR_COUNT_CORR is above CORR_THRESH.
       Set two cycles after the error's report, one cycle after the counter
   * - IRQ_STATUS
     - 1
     - UNCORR
     - 0
     - An uncorrectable error, one cycle after its report
   * - IRQ_STATUS
     - 2
     - POISON
     - 0
     - A poisoned line read, one cycle after its report
   * - IRQ_STATUS
     - 3
     - PHY
     - 0
     - A PHY protocol error, one cycle after its report
   * - IRQ_STATUS
     - 4
     - REF_DEBT
     - 0
     - Every cycle in which a subchannel's refresh debt (STATUS.REF_DEBT0 to
       REF_DEBT3) is nonzero and at least REFRESH.POSTPONE, whatever holds the
       refresh back, including a running command list. A clear does not
       stick while the debt stays there
   * - IRQ_STATUS
     - 5
     - LIST_DONE
     - 0
     - The command list ending, in the cycle after STATUS.LIST_DONE rises
   * - IRQ_ENABLE
     - 5:0
     - ENABLE
     - 0
     - One enable per IRQ_STATUS bit
   * - CORR_THRESH
     - 15:0
     - COUNT
     - 0
     - CORR interrupts once ERR_COUNT_CORR is above this value, so 0 reports
       every corrected error. 16 is a typical value

Command list
~~~~~~~~~~~~

Entry i occupies two words. Word 0 is at 0x800 + 8i and word 1 at
0x804 + 8i. The list is held in a 64 x 64 register-file macro, which has no
reset, so its contents survive a controller reset and are undefined after
power-up.

.. list-table::
   :header-rows: 1
   :widths: 12 10 16 62

   * - Word
     - Bits
     - Field
     - Description
   * - 0
     - 4:0
     - OP
     - DRAM command code (1 to 16) or list operation
   * - 0
     - 6:5
     - SC_MASK
     - Subchannels 1 and 0 that receive the command
   * - 0
     - 7
     - AP
     - Auto-precharge bit of the command slot
   * - 0
     - 10:8
     - BG
     - Bank group
   * - 0
     - 12:11
     - BA
     - Bank
   * - 0
     - 13
     - RANK
     - Rank
   * - 0
     - 15:14
     - SC_MASK_HIGH
     - Subchannels 3 and 2 that receive the command, in the two-channel build.
       Stored and read back, and ignored in the server and edge builds
   * - 0
     - 31:16
     - WAIT
     - Cycles to wait after the entry
   * - 1
     - 16:0
     - ADDR
     - Slot address (row, column or mode register address and operand)

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - OP
     - Name
     - Action
   * - 0
     - NOP
     - Waits only
   * - 1 to 16
     - DRAM command
     - Sent to every subchannel in the mask, and the list waits until each has placed it
   * - 24
     - DRAM_RESET_LOW
     - Drives ``dram_reset_n`` low
   * - 25
     - DRAM_RESET_HIGH
     - Drives ``dram_reset_n`` high
   * - 26
     - TRAFFIC_ON
     - Sets CTRL.TRAFFIC_EN
   * - 31
     - END
     - Ends the list without waiting
   * - others
     - (reserved)
     - Treated as NOP

A write of 1 to LIST_CTRL.START runs the list from entry 0. While it runs,
STATUS.LIST_BUSY is set and the schedulers issue nothing else. Each entry is
read, acted on, and then followed by WAIT idle cycles, so WAIT is a lower
bound on the spacing of two list commands. The list ends at an END entry or
after entry 63, and STATUS.LIST_DONE is then set. ``dram_reset_n`` is low
from the power-on reset until a DRAM_RESET_HIGH entry runs, and a controller
reset does not change it.

In the two-channel build a DRAM_RESET entry drives the pin of each channel that
has a subchannel in its mask (channel 1 for subchannels 2 and 3), and an entry
whose mask names no subchannel drives both pins, as in the one-channel builds.

A typical power-up list drives the DRAM reset low, waits, releases it, waits
again, writes the mode registers with MRW entries (SC_MASK 3, and SC_MASK_HIGH
3 in the two-channel build), runs ZQ calibration with MPC entries, and ends
with TRAFFIC_ON and END. The list can
be read and rewritten through the window while it runs, and APB accesses
take the RAM ahead of the sequencer.
