# Cumbrae-DDRC

Cumbrae-DDRC is a DDR5 RDIMM memory controller in SystemVerilog. It connects
four 256-bit AXI4 ports (two in the edge build) to one DDR5 channel of two
40-bit subchannels at 333 MHz, and ends at a decoded command-slot and data
interface to the PHY. Each subchannel has its own queues, scheduler, timing
engine, slot packer, refresh manager and RS(10,8) ECC data path.

```
  AXI4 x4 ──► cmb_axi_port (split, map, return slots, write buffer, return banks)
                 │ rd/wr line FIFOs per subchannel          ▲ lines     ▲ fetch
                 ▼                                           │           │
  ┌──────────── subchannel 0 / 1 ────────────────────────────┴───────────┴──┐
  │ cmb_port_arb ─► cmb_sched (read/write queues, age matrix, hazards)      │
  │                    s1 eligibility ─► s2 select ─► s3 cmb_slot_packer ───┼─► phy_slot[8]
  │ cmb_bank_timing ◄──────────── slots used ◄────────┘                     │
  │ cmb_refresh_rh ──► refresh requests                                     │
  │ cmb_datapath: fetch, merge, ECC encode ─────────────────────────────────┼─► phy_wrdata
  │               ECC decode, route to ports and merge buffers ◄────────────┼── phy_rddata
  └─────────────────────────────────────────────────────────────────────────┘
  APB4 ──► cmb_regs ──► cmb_init_power (command list) ──► maintenance commands, dram_reset_n
```

## Builds

| build | parameter | ports | devices | queues per subchannel |
|---|---|---|---|---|
| server | `Edge=0` | 4 | x4, chipkill | 32 read, 32 write |
| edge | `Edge=1` | 2 | x8, single symbol correction | 16 read, 16 write |

File lists: `rtl/cmb_ddrc_server.f` and `rtl/cmb_ddrc_edge.f` (the same
sources; the build is chosen by the top-level parameter `Edge`). Bound
assertion checkers are listed in `rtl/chk/cmb_chk.f`. Software sees the
registers through `include/cmb_ddrc_regs.h`.

## Documents

- `doc/interface.rst`: ports, AXI behaviour, ordering, PHY interface, ECC,
  command list, reset and targets.
- `doc/registers.rst`: the register map.
- `doc/architecture.rst`: how the design works.
- `doc/design_review.rst`: faults found in review and the tests that cover them.
- `doc/protocol_models.rst`: the Murphi models of the ordering rules.
- `doc/formal.rst`: the SymbiYosys proofs.
- `doc/coverage.rst`: how coverage is measured, and its exclusions.
- `dv/mutants/README.rst`: the mutant table of deliberate test bugs.

## Running

```
make lint      # Verilator -Wall and slang, both builds
make test      # unit benches and top-level tests, both builds
make elab      # Yosys read_slang: no latch, loop, undriven or multiply driven net
make model     # Murphi models (outside CI)
make synth     # OpenROAD flow synthesis on ASAP7 (outside CI)
make coverage  # line, branch and cover-point coverage (outside CI)
```

CI runs `.ci/run`, which installs the Python package `galois` and runs
`make lint`, `make elab`, `make test`, `make formal` and the mutants of the
ECC and register units (`make mutants-unit UNIT=ecc` and `UNIT=regs`).

## Measured results

| measurement | figure | make target |
|---|---|---|
| ECC testbench against galois vectors | 2,122 passed, 0 failed | `make test-ecc` |
| ECC vectors regenerated and compared | identical | `make ecc-vectors-check` |
| Scheduler testbench (queues, scheduler, timing engine, packer; both builds) | 14 passed, 0 failed | `make test-sched` |
| Register test through the C header (DPI-C), both builds, including interrupts and power states | 1,567 passed, 0 failed each | `make test-regs` |
| DIMM model self-test | 79 passed, 0 failed | `make test-dimm` |
| SymbiYosys proofs (queues, scheduler dependencies, per-bank and group timing unbounded; port same-ID order bounded at 12 cycles) | 5 passed, 0 failed | `make formal` |
| Murphi models (port 5,863 states, pipeline 109,599, starvation 215,853) | no error, no deadlock | `make model` |
| Mutants of the ECC units (last run before this round) | 6 of 6 killed | `make mutants-unit UNIT=ecc` |
| Mutants of the register units (two rows left the table when the sequencer was rewritten and their lines were gone) | 2 of 2 killed | `make mutants-unit UNIT=regs` |
| Mutants of the scheduler testbench's units | 7 of 8 killed, 1 proven equivalent (see known issues) | `make mutants-unit UNIT=sched` |
| Coverage of `rtl/*.sv` over every bench and top-level test, both builds (two exclusions, each with its reason) | 97.2% of lines, 95.0% of branches, 32 of 32 cover points | `make coverage` |
| Registers with error log and interrupts, and the init and power sequencer, alone (budget 8,000 together; the list macro excluded) | server 6,927 + 1,025 = 7,952, edge 6,811 + 1,025 = 7,836 | `make synth-unit UNIT=cmb_regs` and `UNIT=cmb_init_power`, each also with `BUILD_KIND=edge` |
| Server build cells, SRAM macros excluded (see known issues) | 518,506 (limit 250,000) | `make synth-server` with `ABC_AREA=1` |
| Edge build cells, SRAM macros excluded (see known issues) | 329,713 (limit 130,000) | `make synth-edge` |
| Refresh and row-hammer manager, one subchannel (budget 4,000) | 4,584 | `make synth-unit UNIT=cmb_refresh_rh` |
| Port arbiter without its address mapper, server / edge (budget 2,500 / 1,500) | 2,123 / 1,043 | `make synth-unit UNIT=cmb_port_arb` (`BUILD_KIND=edge`) |
| Bandwidth caps, server | 699 | `make synth-unit UNIT=cmb_bw_cap` |

The top-level tests (`make test-top`) run 18 tests on each build (smoke,
registers, random mixes with and without backpressure, a hot-line mix, a write
stream against a top-QoS read stream, out-of-range accesses, same-ID reads
returning in reverse order, poison after an uncorrectable merge read, partial
write chains, ECC symbol and device faults, both subchannels returning to one
port in one cycle, reset in mid-traffic and in mid-burst with the recovery
list, and the four performance tests). All 36 pass with no DIMM timing
violation.

Performance, over 50,000 cycles after warm-up with refresh on and the
reference timing set (`make test-top`, tests `perf_*`):

| measure | target (server) | server | edge (of its two-port ceiling) |
|---|---|---|---|
| streaming reads, all ports | 90% of peak | 85.1% | 46.2% of peak (92.4%) |
| uniformly random 64-byte reads | 65% | 8.8% | 7.6% (15.2%) |
| random 2:1 read-write mix | 55% | 8.9% | 7.8% (15.6%) |
| idle page-hit read, AR to first R beat minus RD_LAT | at most 10 cycles | 10 | 10 |

## Known issues

Features not built yet. Their registers are in the map, and their fields have
no effect until the unit is built.

- The scheduler selects in order. First-ready oldest-first selection is not
  built.
- The arbiter's QoS, aging and bandwidth caps and the refresh manager's
  same-bank rounds, activation counters, RFM requests and activate blocking are
  built, but their register fields are not in the register map yet, so they
  run with aging, caps and row hammer off and all-bank refresh. The scheduler
  of this release sends only REFab and does not act on RFM requests or
  activate blocks.
- Patrol scrub is not built. Its arbiter input and data path hooks are tied off.
- `make coverage` meets its thresholds but takes about 30 minutes, so it is
  not in CI yet. In its last run one test (`random_mix`, server) passed its
  540 s limit on a loaded machine, which makes the target fail, and it passed
  in 262 s when run alone. `make pnr` is not written yet.

Misses and open checks.

- Power-down, self-refresh and interrupts are covered by the register test
  (`make test-regs`, with stand-ins for the rest of the controller). No
  top-level test with AXI traffic covers them yet.
- Throughput misses every bandwidth target (table above). The in-order
  scheduler serves one request at a time per subchannel, so random reads wait
  out tRCD and tRP for each line. Reordering is the planned fix.
- The streaming figure fell when the arbiter started to apply QoS. The AXI
  agents draw a random AxQOS per burst, so the highest-QoS burst fills the
  queues and the scheduler sees one stream, in one bank group, at a time.
  With aging off (its register field is not in the map yet) `perf_stream`
  gave 38.6% of peak on the server build and 71.1% of the ceiling on the edge
  build, and with the age limit forced to 16 cycles in a local copy it gave
  44.6% on the server build. The table above still shows the round-robin
  figures. Running the performance tests with one QoS on every port is the
  likely fix, since the targets say nothing about QoS.
- The refresh manager is over its cell budget (4,584 against 4,000). Its 64
  per-bank threshold compares cost about 720 cells in a trial synthesis with
  the flow's mapping script (not a make target), and a count can only
  cross a threshold upward by one ACT at a time, so a shared compare on the
  activated bank, with the compares after a REF or RFM done a bank index per
  cycle, is the planned saving.
- Reads get a small share against a steady write stream. In `watermark_qos`
  a top-QoS read stream completes 2.8 read bursts per 1,000 cycles against 176
  write bursts, about one read line per starvation cap of writes. The turn
  rules of the second design review are in the RTL, but the scheduler appears
  to turn back to writes whenever its oldest read is not yet ready, so read
  starvation under writes is treated as open.
- The refresh of the performance runs is all-bank at the normal interval, and
  patrol scrub is off, because same-bank refresh and scrub are not built. The
  reference conditions of the targets (same-bank refresh, scrub on) are
  therefore not met by these runs.
- Cell count. Two synthesis runs of the server build both miss the limit of
  250,000 cells (SRAM macros excluded). With the flow's default mapping, on an
  earlier commit whose register block was not complete, it gave 498,301 cells.
  With area-oriented mapping (`ABC_AREA=1`) on the RTL of this release it gave
  518,506 cells. The largest parts are the two schedulers with their queues
  (101,091), the two timing engines (85,620), the four port read sides
  (82,496), the two data paths (45,629) and the four port write sides
  (37,263). The edge build, with the flow's default mapping on the RTL of
  this release, gave 329,713 cells against its limit of 130,000. Timing at
  333 MHz has not been analysed. Reaching the limits needs a rework of the
  per-bank timing counters, the queue entries and the port slot arrays.
- Mutants m04 and m05 survived `make test-sched` at first and are now killed
  by its `ccdl` and `openpage` cases. Mutant m19 (`cmb_slot_packer.sv`)
  survives: its line is overwritten by the loop that follows, and a Yosys
  miter of the packer against the mutant proved them equal by induction (run
  by hand, not yet a make target, and not eqy). The mutant runner has no state
  for a proven-equivalent row, so the scheduler share of the mutants is not in
  CI yet. The twelve rows checked by top-level tests have not been run.
- Tests not written yet: controller reset while the DIMM is in self-refresh or
  power-down (second review, case 5), the REF-against-ACT same-cycle case at
  the top level, a scoreboard self-check with a planted stale value (second
  review, case 3), and the directed cases of the Murphi models
  (`doc/protocol_models.rst`).
- The port same-ID proof is bounded at 12 cycles. Deeper runs did not finish
  within five minutes.
- `cmb_sched.sv` is about 850 lines, past the 600-line guide for one module.
