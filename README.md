# Cumbrae-DDRC

Cumbrae-DDRC is a DDR5 RDIMM memory controller in SystemVerilog. It connects
four 256-bit AXI4 ports (two in the edge build) to one DDR5 channel of two
40-bit subchannels at 333 MHz, and ends at a decoded command-slot and data
interface to the PHY. Each subchannel has its own queues, scheduler, timing
engine, slot packer, refresh manager and RS(10,8) ECC data path.

```
  AXI4 x4 ──► cmb_axi_port (split, subchannel bit, return slots, write buffer, return banks)
                 │ rd/wr line FIFOs per subchannel          ▲ lines     ▲ fetch
                 ▼                                           │           │
  ┌──────────── subchannel 0 / 1 ────────────────────────────┴───────────┴──┐
  │ cmb_port_arb (QoS, aging, caps, address map) ─► cmb_sched (queues,      │
  │   age matrix, hazards, first-ready oldest-first, read/write batches)    │
  │                    s1 eligibility ─► s2 select ─► s3 cmb_slot_packer ───┼─► phy_slot[8]
  │ cmb_bank_timing ◄──────────── slots used ◄────────┘                     │
  │ cmb_refresh_rh ──► all-bank and same-bank refresh, RFM, activate blocks │
  │ cmb_datapath: fetch, merge, ECC encode ─────────────────────────────────┼─► phy_wrdata
  │               ECC decode, route to ports and merge buffers ◄────────────┼── phy_rddata
  └─────────────────────────────────────────────────────────────────────────┘
  cmb_bw_cap (per-port caps over both subchannels)   cmb_scrub (patrol scrub) ──► arbiters
  APB4 ──► cmb_regs (errors, interrupts) ──► cmb_init_power (command list, power-down,
           self-refresh) ──► maintenance commands, dram_reset_n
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

- `doc/interface.rst`: ports, AXI behaviour, ordering, port arbitration,
  scheduling bounds, PHY interface, ECC, patrol scrub, refresh and row hammer,
  power states, interrupts, command list, reset and targets.
- `doc/registers.rst`: the register map.
- `doc/architecture.rst`: how the design works.
- `doc/design_review.rst`: faults found in review and the tests that cover them.
- `doc/protocol_models.rst`: the Murphi models of the ordering rules.
- `doc/formal.rst`: the SymbiYosys proofs.
- `doc/coverage.rst`: how coverage is measured, and its exclusions.
- `doc/physical.rst`: the unit-by-unit layout flow and the gate-level checks.
- `dv/mutants/README.rst`: the mutant table of deliberate test bugs.

## Running

```
make lint      # Verilator -Wall and slang, both builds
make test      # unit benches and top-level tests, both builds
make elab      # Yosys read_slang: no latch, loop, undriven or multiply driven net
make formal    # SymbiYosys proofs
make model     # Murphi models (outside CI)
make synth     # OpenROAD flow synthesis on ASAP7 (outside CI)
make sta       # static timing of the synthesized netlists at 333 MHz (outside CI)
make synth-unit UNIT=<module> [BUILD_KIND=edge]   # one unit alone, as the flow does it
make coverage  # line, branch and cover-point coverage (outside CI)
make test-seeds                    # random top-level tests on 20 seeds, both builds (outside CI)
make pnr [BUILD_KIND=edge]         # unit-by-unit layout with the stock flow (outside CI)
make pnr-unit UNIT=<module>        # one unit's layout and its report check
make gate-xcheck-<build>           # netlist from X in Icarus: control outputs known after reset
make gate-smoke-<build>            # netlist against the ASAP7 cell models, smoke test
make mutant-proof MUTANT=m39       # sequential miter of a surviving mutant
```

CI runs `.ci/run`, which installs the Debian package `ccache` and the Python
package `galois` and runs `make lint`, `make elab`, `make test` (with
`TB_JOBS` set to half the cores, so the two top-level builds compile side by
side), `make formal` and the mutants of the ECC, register and scheduler
testbenches (`make mutants-unit UNIT=ecc`, `UNIT=regs`, and `UNIT=sched JOBS=2
MUTANT_UNIT_OPT=-O0`). Every Verilator build in CI goes through one ccache
folder (`build/ccache`), and `scripts/mutants.py` points the mutant copies at
the same folder, so a copy recompiles only the C++ files of the module its
fault changed. Top-level tests listed in `dv/tests/known_failures.txt` are
reported as known failures and do not fail `make test`.

The top-level testbench is built at `-O0` (`TB_OPT`), and every generated C++
file is compiled on its own (`--output-groups 0`). Each test runs in an
initial block of its own, which keeps the generated function of a test below
about 13,000 lines (the design's own largest is about 36,000). The slot
monitor of the scheduler tests is the exception at about 160,000 lines,
because Verilator ran its loops wrongly when they were kept rolled. The run log of a
top-level test ends with its wall-clock time (`RUN TIME`).

The table gives the time of each part as measured in this release. The
machine has 8 cores and was shared with other work, at the load average
given (8 means fully busy), so an idle machine is faster.

| part | make target | time | load |
|---|---|---|---|
| lint, both builds | `make -j2 lint` | 108 s | 19 |
| elaboration, both builds | `make -j2 elab` | 74 s | 17 |
| ECC bench | `make -j4 test-ecc` | 32 s | 15 |
| register bench, both builds | `make -j4 test-regs` | 65 s | 15 |
| DIMM model self-test | `make -j4 test-dimm` | 66 s | 18 |
| ECC vectors regenerated and compared | `make ecc-vectors-check` | 449 s | 43 |
| SymbiYosys proofs, 7 passed | `make formal` | 877 s | 26 to 43 |
| top-level builds at `-O0`, both at once with `TB_JOBS=4` | `make -j2 tb-build TB_OPT=-O0 TB_JOBS=4` | 1,203 s (server), 1,173 s (edge) | 25 to 38 |
| top-level runs at `-O0`, six at a time (15 tests of the server build) | `make -j6 test-top TB_OPT=-O0` | 9 to 76 s for 10 tests, 146 s (`out_of_range`), 214 s (`watermark_qos`), 470 s (`backpressure`), over the 540-second limit (`random_mix`, `random_hot`) | 25 to 38 |

A later partial run of `.ci/run` on the integrated RTL, at a load of about 10,
built both top-level testbenches in about 9 minutes with a cold object cache,
and its longest top-level runs took 559 to 606 s (`random_mix`, `perf_random`
and `perf_stream` on the server build). The scheduler's mutant share took 24
minutes with two rows at a time, most of it the eqy proof of m19 (961 s). The
whole of `.ci/run` was not timed end to end in this release, so the aim of
about half an hour is not shown. Most figures above were taken at a load of 30
to 45, where a run gets about a tenth of a core (which is why `random_mix` and
`random_hot` passed the old 540-second limit there), so they overstate an idle
machine by several times.

## Measured results

These figures were measured on the integrated RTL of this release, except
where a row says otherwise. The top-level runs used the testbench built with
`TB_OPT=-O0`, which changes speed only.

| measurement | figure | make target |
|---|---|---|
| Lint, both builds | clean | `make lint` |
| Elaboration, both builds | no latch, loop, undriven or multiply driven net | `make elab` |
| ECC testbench against galois vectors (with the line check) | 2,242 passed, 0 failed | `make test-ecc` |
| Scheduler testbench (queues, scheduler, timing engine, packer; 14 server and 12 edge runs) | 26 passed, 0 failed | `make test-sched` |
| Register test through the C header (DPI-C), both builds | 1,601 passed, 0 failed each | `make test-regs` |
| DIMM model self-test (with tREFSBRD, tPD, tCSSR and its own `dram_reset_n` pin) | 137 passed, 0 failed | `make test-dimm` |
| Top-level tests, 50 per build, 100 runs | 84 passed, 10 failed, 6 known failures in the full run; the 10 failed and 2 known then rerun on the rebuilt testbench: 18 passed, 0 failed, 2 known failures | `make test-top`, then `make test-top TB_TESTS="..."` |
| SymbiYosys proofs (queues, scheduler, per-bank and group timing with the maintenance pick and tREFSBRD, port same-ID order bounded at 12 cycles, refresh debt, activation counts, counts across a controller reset bounded at 24 cycles) | 8 of 8 passed (4 to 209 s each) | `make formal` |
| Mutants of the ECC testbench's units (7 rows) | 7 killed | `make mutants-unit UNIT=ecc` |
| Mutants of the register testbench's units (3 rows) | 2 killed, m39 proven equivalent by a sequential miter | `make mutants-unit UNIT=regs JOBS=1 MUTANT_UNIT_OPT=-O0` |
| Mutants of the scheduler testbench's units (6 rows) | 5 killed, m19 proven equivalent by eqy | `make mutants-unit UNIT=sched JOBS=2 MUTANT_UNIT_OPT=-O0` |
| Mutants checked by top-level tests (14 rows) | not rerun this release; last result 11 killed, m30 equivalent, m06 and m38 waived | `make mutants-unit UNIT=top` |
| Coverage | not rerun this release; last result 97.2% of lines, 95.0% of branches, 32 of 32 cover points | `make coverage` |

Of the 10 failed top-level runs, four (`random_mix`, `perf_stream`,
`perf_random` and `perf_mix` on the server build) reached the old 540-second
wall-clock limit of a run on a machine at a load of 10 to 15, and the limit is
now 1,200 s (`TB_LIMIT`). Four (`rh_rfm_hammer` and `ref_rh_corner` on both
builds) failed on the scheduler tests' slot monitor, whose loops Verilator ran
wrongly while they were kept rolled. They are unrolled again. The last two are
listed below (`edge.reset_ctrl_alone`, `server.sched_watermark_share`). On the
rebuilt testbench those ten, with `rh_reset` and `list_act_queued`, were run
again on both builds, and every one passed except the two listed.

Performance, over 50,000 cycles after warm-up, with the reference timing set,
same-bank refresh at the fine-granularity interval (650 cycles), patrol scrub
on at one pass a day over a 32 GiB channel (interval 53,600 cycles) and the
same AxQOS on every port, from `make test-top` (tests `perf_*` and
`watermark_qos`), on the RTL of this release, which keeps tREFSBRD.

| measure | target (server) | server | edge (of its two-port ceiling) |
|---|---|---|---|
| streaming reads, all ports | 90% of peak | 90.3% | 48.4% (96.7%) |
| uniformly random 64-byte reads | 65% | 72.6% | 47.5% (95.1%) |
| random 2:1 read-write mix | 55% | 54.1% | 41.2% (82.3%) |
| idle page-hit read, AR to first R beat minus RD_LAT | at most 10 cycles | 10 | 10 |
| reads under a write stream (`watermark_qos`), read and write bursts per 1,000 cycles | none stated | 159.2 and 357.8 | 130.5 and 304.0 |

Cells, SRAM and register-file macros excluded, from the whole-build synthesis
(`make synth-edge`, `make synth-server`). Synthesis maps ASAP7's reset flops
with the inversion on D (`syn/dff_map.v`), so the inverter that the QN-only
flop needs folds into the logic in front of it. The per-unit column gives one
instance of each module as the synthesis report lists it.

| unit (one instance) | budget server / edge | server | edge |
|---|---|---|---|
| whole build | below 250,000 / 130,000 | 219,780 | 145,399 |
| queues and scheduler | 40,000 / 20,000 | 51,970 | 27,708 |
| timing engine | 9,000 | 13,170 | 13,010 |
| slot packer | 2,500 | 2,403 | 2,328 |
| refresh and row hammer | 4,000 / 3,200 | 3,296 | 3,242 |
| port arbiter with its address mapper | 2,500 + 2,500 / 1,200 + 2,100 | 3,940 | 3,012 |
| data path with ECC and merge buffers | 14,000 / 11,000 | 11,146 | 9,264 |
| patrol scrub (one) | part of the data path | 1,328 | 1,329 |
| registers, error log and interrupts | 8,000 / 7,500 with init and power | 5,397 | 5,475 |
| init and power | | 1,033 | 1,036 |

Static timing at 333 MHz (3,000 ps), data pins only, setup at the ASAP7 slow
corner and hold at the fast corner (`make sta-edge`, `make sta-server`):

| build | worst setup slack | path | worst hold slack |
|---|---|---|---|
| edge, integrated RTL | +254.7 ps | scheduler pick register to the engine's group read counter | +1.9 ps (scheduler read tag into the data path's tag FIFO macro) |
| server, integrated RTL | +329.8 ps | scheduler pick register to the engine's subchannel read counter | +1.9 ps (the same tag FIFO path) |

Both builds meet 333 MHz before layout. The worst path of the last release
(-106.9 ps server, -29.0 ps edge) ran from the scheduler's pick register
through the engine's bank lookup and the packer into the refresh manager's
debt counter. The engine now looks banks up without a command select and
takes tRCD from a registered per-bank flag, and the refresh manager takes the
placed bit last.

Layout (`make pnr-unit`, stock OpenROAD flow, ASAP7, one config and SDC, 25%
utilization, port delays taken from the clock at one of the unit's own flops;
see `doc/physical.rst`):

| unit (build) | reached | setup WC | hold BC | cells | macros | utilization |
|---|---|---|---|---|---|---|
| AXI port (server) | global route, not converged | +223.7 ps | 0.0 ps | 14,580 | 21 | 26.0% |
| data path (server) | global route, not converged | +693.2 ps | +0.4 ps | 16,917 | 10 | 27.8% |

| gate-level check | server | edge |
|---|---|---|
| `make gate-xcheck-<build>`: netlist from X in Icarus, control outputs known after reset | pass (netlist of the RTL before tREFSBRD) | pass |
| `make gate-smoke-<build>`: netlist against the ASAP7 cell models, `smoke` | not run | not run |

## Known issues

Misses against the requirements.

- Cell count of the edge build: 145,399 against its limit of 130,000
  (`make synth-edge`), down from 149,903. The queues and scheduler (27,708
  per subchannel against 20,000) and the timing engine (13,010 against 9,000)
  are over their lines. A restructure of the scheduler's stage one (per-bank
  flags kept up to date by events, one lookup per entry) was designed,
  reviewed and built to 23,469 per subchannel (`make synth-unit UNIT=cmb_sched
  BUILD_KIND=edge`), but its top-level run was not clean in time, so it is not
  in this release. The engine keeps its 32 open rows both in flops and in the
  new register file until the scheduler reads the row from there. With both
  the build would come to about 135,000. This is the fourth attempt at the
  edge limit, so the miss is listed here.
- The 2:1 read-write mix reaches 54.1% against 55% (server), down from 54.5%
  now that every same-bank refresh holds ACTs for tREFSBRD.
- The idle page-hit latency is 10 cycles, exactly the limit.
- `make pnr` has no unit through detailed routing. The AXI port and the data
  path meet setup at the slow corner and hold at the fast corner after clock
  tree synthesis but stall in global routing on pin crowding at the die edge.
  The queues, timing engine and small units were not laid out. The server
  netlist of the X check predates tREFSBRD, and `make gate-smoke-*` has not run.
  Release 1.0 waits for these.

Failing tests, each listed in `dv/tests/known_failures.txt`.

- `rh_rfm_block`: with one read outstanding per row the count reaches
  `RFM_THRESH`, but no RFM is sent, because the RFM waits behind a pulled-in
  refresh, which waits for the bank's queued miss, which waits for the RFM,
  until the interval end makes the debt positive. The rule that makes a
  refresh urgent when an RFM waits behind it covers only an owed refresh. A
  fix was tried and taken back, because it changed what `ref_rh_corner` and
  `rh_rfm_hammer` check.
- `server.sched_watermark_share`: since the timing engine rework, write runs
  of 36 and 51 WR commands with no RD between them are seen against
  `STARVE_CAP` + 3. The test counts every run with no RD, while the
  specification bounds runs only while reads stay ready, and whether reads
  were ready during those runs was not traced. The edge build passes.
- `sr_entry_open_page` (new): its traffic leaves no page open before the
  self-refresh command, so the case it was written for is not reached.
- `edge.reset_ctrl_alone` (new): on the edge build the reset does not land
  while the DRAM owes a refresh, so its precondition fails. The server build
  passes.

Open checks and weaknesses.

- The top-level share of the mutants and `make coverage` are not in CI and
  were not rerun this release. The testbench builds at `-O0` in about 10
  minutes per build on a quiet machine, and a mutant copy recompiles only the
  C++ files that its fault changes when ccache is present, but neither was
  timed end to end.
- The slot monitor of the scheduler tests is one generated function of about
  160,000 lines. It compiles in minutes at `-O0`, but an `-O1` build of the
  testbench would take far longer.
- Design review of the port rework: a 64-byte WRAP write that starts inside a
  line is two partial writes, so it does not clear a poisoned line (the
  specification says so). A port takes W at about two thirds of a beat per
  cycle. Reads whose IDs share a 4-bit chain key (`ARID[7:4]` XOR `ARID[3:0]`)
  wait for each other, which AXI allows and which neither the Murphi model nor
  the proof exercises. R runs at half rate for one-beat lines of one key.
- Design review of the engine rework: no test enters self-refresh with a page
  left open (`sr_entry_open_page` does not reach it yet), and no test counts
  the ACTs of a read stream beside a merge read that waits for a buffer.
- Timing registers may only be written with traffic off, the block idle, no
  command list running and every bank closed, so firmware changes timings
  through self-refresh. The closed-bank state is not readable in `STATUS`.
- The chipkill line check reports a line uncorrectable when its corrections
  name two devices, as the specification requires, which also turns two
  independent correctable symbol errors into a lost line.
- The merge buffers sit in sixteen 64 x 64 register files per build for 2 Kbit
  of data, and the return banks use 64 x 64 register files at half their
  depth, which saves cells but not silicon.
- After a controller reset alone the activation counts restart at 511, so the
  first ACTs after recovery wait for RFMs (about 400 cycles without ACTs with
  the typical setting). The proof of the rule is bounded at 24 cycles with
  thresholds up to 7.
- Activate blocking is proven at thresholds up to 31 only and with ACTs to
  four of the 32 banks, and the refresh proofs leave the command list's own
  refreshes out. The port same-ID proof is bounded at 12 cycles, because
  k-induction fails from states that reset cannot reach and closing it needs
  per-ID chain invariants over the slot files.
- Only seed 1 of each top-level test runs in `make test`. `make test-seeds`
  (20 seeds of the random tests on both builds, about 42,000 processor-seconds
  at `-O0`) was not completed this release.
