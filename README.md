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
make coverage  # line, branch and cover-point coverage, from the runs of make test
make formal    # SymbiYosys proofs
make mutants-unit UNIT=<ecc|regs|sched|top>       # one share of the mutant table
make model     # Murphi models (outside CI)
make synth-<build>            # flat synthesis on ASAP7, the whole-build cell count (outside CI)
make synth-<build>-units      # hierarchical synthesis, the per-unit table (outside CI)
make sta-<build>              # static timing of the flat netlist at 333 MHz (outside CI)
make synth-unit UNIT=<module> [BUILD_KIND=edge]   # one unit alone, as the flow does it
make test-seeds               # random top-level tests on 20 seeds, both builds (outside CI)
make pnr                      # unit-by-unit layout with the stock flow (outside CI)
make pnr-unit UNIT=<module> [BUILD_KIND=edge]     # one unit's layout and its report check
make gate-xcheck-<build>      # flat netlist from X in Icarus: control outputs known after reset
make gate-smoke-<build>       # flat netlist against the ASAP7 cell models, smoke test
make mutant-proof MUTANT=m39  # sequential miter of a surviving mutant
```

CI runs `.ci/run`, which installs the Debian package `ccache` and the Python
package `galois`. It runs four lanes side by side: the two top-level testbench
builds, then `make test` and `make coverage`; the top-level share of the
mutants once those builds are done; the scheduler's share; and `make lint`,
`make elab`, the unit benches with coverage, `make formal` and the ECC and
register shares. The top-level testbench is built once per build with coverage
instrumentation, so the passing runs of `make test` give `make coverage` its
data. Every Verilator build goes through one ccache folder (`build/ccache`),
and a mutant copy builds only the build kind its test needs, through the same
folder, so it recompiles only the C++ files its fault changed. Top-level tests
listed in `dv/tests/known_failures.txt` are reported as known failures and do
not fail `make test`. At the end `.ci/run` prints the time of each part.

The top-level testbench is built at `-O0` (`TB_OPT`), and every generated C++
file is compiled on its own (`--output-groups 0`). Each test runs in an
initial block of its own, which keeps the generated function of a test below
about 13,000 lines. The slot monitor of the scheduler tests is the exception
at about 160,000 lines, because Verilator ran its loops wrongly when they were
kept rolled. A top-level run has a wall-clock limit of 2,400 s (`TB_LIMIT`)
and a proof one of 1,800 s (`FORMAL_LIMIT`), because the lanes share the
machine. A time-out fails.

The last full `.ci/run` on record took 46 minutes (the previous release,
without coverage and the top-level mutants). A run of the new `.ci/run` on a
clean clone of this release's RTL was started on the 8-core machine while a
layout and a synthesis run shared it, and had not finished when this README
was written. The parts it had finished took:

| part | make target | time | load |
|---|---|---|---|
| lint, both builds | `make -j2 lint` | 377 s | 20 to 30 |
| elaboration, both builds | `make -j2 elab` | 294 s | 20 to 30 |
| scheduler mutants, 6 rows | `make mutants-unit UNIT=sched JOBS=2 MUTANT_UNIT_OPT=-O0` | 1,309 s | 15 to 30 |
| top-level testbench builds with coverage, cold object cache | `make -j2 tb-build TB_JOBS=4` | 1,813 s | 15 to 30 |
| unit benches with coverage (ECC, register, scheduler) | `make -j2 coverage-units` | 2,096 s | 15 to 20 |
| longest top-level runs, eight at a time beside the other lanes | `make -j8 test` | 1,197 s (`server.random_mix`), 497 s (`server.random_hot`), 406 s (`server.backpressure`) | about 17 |

Measured by parts earlier in this release at a load of 20 to 37, the coverage
instrumentation adds about 12% to the processor time of a top-level run, the
100 top-level runs take about 7,000 processor-seconds and the 14 top-level
mutant rows about 6,400, of which the five rows whose fault changes the
generated root header rebuild the whole testbench. The estimate for an
otherwise idle 8-core machine is 40 to 50 minutes, so the aim of half an hour
is not reached.

## Measured results

Unless a row says otherwise, these figures come from one run of `.ci/run` on a
clean clone of the release RTL with an empty HOME, on an 8-core machine that
other work (a layout and a synthesis run) shared at the same time.

| measurement | figure | make target |
|---|---|---|
| Lint, both builds | clean | `make lint` |
| Elaboration, both builds | no latch, loop, undriven or multiply driven net | `make elab` |
| ECC vectors regenerated with galois and compared, poison proof | vectors identical to the generator, poison proof passed | `make ecc-vectors-check` |
| Scheduler testbench (14 server and 12 edge runs) | 26 passed, 0 failed (on the integrated RTL, outside `.ci/run`) | `make test-sched` |
| Register test through the C header (DPI-C), both builds | 1,601 passed, 0 failed each (on the area branch before integration) | `make test-regs` |
| DIMM model self-test (with tREFSBRD on the refreshed index, tPD, tCSSR and its own `dram_reset_n` pin) | 139 passed, 0 failed (run on the test branch before integration) | `make test-dimm` |
| Top-level tests, 51 per build | 58 of the 102 runs had finished in `.ci/run` when this was written, and all passed, among them `random_mix`, `random_hot`, `backpressure`, `reset_traffic` and the `perf_*` tests but `perf_mix` on both builds. The tests changed or fixed in this release passed on their branches: `rh_rfm_block`, `rh_rfm_hammer`, `ref_rh_corner`, `rh_refsb_decrement`, `ref_same_bank`, `rh_reset`, `sched_watermark_share`, `sr_entry_open_page`, `reset_ctrl_alone`, `reset_traffic`, `watermark_qos` and `power_sr_debt` on both builds. No test is listed as a known failure | `make test-top` |
| SymbiYosys proofs, 9 (queues, scheduler, per-bank and group timing, port same-ID order bounded at 12 cycles, refresh debt, activation counts, counts across a controller reset bounded at 24 cycles, RFM service bound at 24 cycles) | not finished in `.ci/run`. In separate runs `timing_bank` passed on the integrated RTL (469 s), `timing_group`, `sched` and `sched_rfm` passed on their branches (166 to 690 s) and again in the review of the look-ahead, and `timing_group` once reached the old 900-second limit at a load of about 30, which is why the limit is now 1,800 s | `make formal` |
| Coverage of lines and of if, case and `?:` arms on both builds, and the 32 cover points | not finished in `.ci/run`. A partial measure on the RTL before integration gave 97.5% of lines and 93.1% of arms on the edge build with all its top-level runs, and 95.4% and 88.3% on the server build with 7 of its 50 | `make coverage` |
| Mutants of the scheduler testbench's units (6 rows) | 5 killed, m19 proven equivalent by eqy | `make mutants-unit UNIT=sched JOBS=2 MUTANT_UNIT_OPT=-O0` |
| Mutants checked by top-level tests (14 rows, one build and one test each) | in `.ci/run` when this was written: m12, m16, m18, m21, m22, m29, m35 and m36 killed, m30 proven equivalent by eqy, m06 and m38 survived as waived, m02, m15 and m33 still running. Before integration m15 and m33 were killed and m02 had no verdict | `make mutants-unit UNIT=top` |
| Mutants of the ECC (7 rows) and register (3 rows) testbenches' units | not rerun. Last result all killed, with m39 proven equivalent by a sequential miter | `make mutants-unit UNIT=ecc`, `UNIT=regs` |

Performance, over 50,000 cycles after warm-up, with the reference timing set,
same-bank refresh at the fine-granularity interval (650 cycles), patrol scrub
on at one pass a day over a 32 GiB channel (interval 53,600 cycles) and the
same AxQOS on every port, from `make test-top` (tests `perf_*` and
`watermark_qos`) in the same run. The testbench is built with coverage, which
changes speed only.

| measure | target (server) | server | edge (of its two-port ceiling) |
|---|---|---|---|
| streaming reads, all ports | 90% of peak | 90.5% | 48.4% (96.8%) |
| uniformly random 64-byte reads | 65% | 69.2% | 48.1% (96.1%) |
| random 2:1 read-write mix | 55% | 57.4% (branch run, see below) | 45.2% (90.4%) |
| idle page-hit read, AR to first R beat minus RD_LAT | at most 10 cycles | 10 | 10 |
| reads under a write stream (`watermark_qos`), read and write bursts per 1,000 cycles | none stated | 173.0 and 385.0 | not finished |

The server's `perf_mix` had not finished in `.ci/run` when this was written.
Its figure was measured with `make test-top` on the branch that made the two
scheduler changes below, on the RTL of the start of this release with a
testbench built without coverage.

The 2:1 mix gained from two scheduler changes of this release. Stage one now
judges the CAS counters and bank waits at the cycle its picks are placed in,
two cycles later, rather than at its own cycle, which took about two cycles off
every write-to-read turn and one off every tRCD. A miss of the other direction
now closes a bank only when no hit of either direction is left, which cut the
ACTs wasted on rows reopened within a batch from 19% to 11%. An accounting of
every data-bus cycle of the mix (a throwaway monitor, not in the repository)
put the largest remaining losses in the stage-two bank and group masks (about
16%, where the only candidate was the CAS just picked), the write-data fetch
parity (7%), write-to-read turns (6%) and refresh (3%).

Cells, SRAM and register-file macros excluded. The whole-build figure comes
from the flat netlist that a whole-block layout starts from (`make
synth-<build>`). Synthesis maps ASAP7's reset flops with the inversion on D
(`syn/dff_map.v`), so the register block keeps its flops in plain polarity.

| build | cells | macros | limit | make target |
|---|---|---|---|---|
| edge | 127,385 | 71 | below 130,000 | `make synth-edge` |
| server | 194,090 | 113 | below 250,000 | `make synth-server` |

These flat figures are of the RTL at the start of this release. Since then the
timing engine lost its 32 open-row flops (about 2,000 cells per subchannel),
the register block went back to plain polarity and the readiness look-ahead
added one compare per counter, and a flat synthesis of the release RTL had not
finished when this was written. Per unit, one instance, with `make synth-unit`
after the open-row change:

| unit | line server / edge | server | edge |
|---|---|---|---|
| timing engine (`cmb_bank_timing`) | 9,000 | 11,408 (was 13,311) | 11,287 (was 13,269) |
| queues and scheduler (`cmb_sched`) | 40,000 / 20,000 | 52,180 before the change | 26,324 (was 27,484) |

The other units were last measured in the previous release by a hierarchical
synthesis (now `make synth-<build>-units`), server and edge: slot packer 2,403
and 2,328, refresh and row hammer 3,296 and 3,242, port arbiter with its
address mapper 3,940 and 3,012, data path 11,146 and 9,264, patrol scrub 1,328
and 1,329, registers 5,397 and 5,475, init and power 1,033 and 1,036. All are
within their lines except refresh and row hammer on the edge build (3,242
against 3,200).

Static timing at 333 MHz (3,000 ps), data pins only, of the flat netlist.
Before layout the clock is ideal, so `make sta-<build>` fails on setup at the
slow corner only and reports hold at the fast corner, which is signed off
after clock tree synthesis in `make pnr`.

`make sta-edge` and `make sta-server` were not run on the flat netlists in
this release. The last figures, from the hierarchical netlists of the previous
release, were +254.7 ps (edge) and +329.8 ps (server) of setup slack at the
slow corner and +1.9 ps of hold slack at the fast corner. The open-row file's
read address now comes from the arbiter's grant through the address mapper,
a path that synthesis used to remove because nothing read the file, and it
has not been timed.

Layout (`make pnr-unit`, stock OpenROAD flow, ASAP7, one config and SDC, see
`doc/physical.rst`). A unit's die is sized for its pins as well as its cells,
with pins on all four sides and two layer pairs. The figures come from `make
pnr-check`. A run that reached the final report gives its slack with
parasitics extracted from the routed wires, and a stopped run its slack after
clock tree synthesis with placement parasitics (`make pnr-stage`). Run time
and peak memory are the sum and the largest of the finished steps, on the
shared machine. The third run of the data path was made on commit 8122060,
and the runs after it on 9b516dd, which differs from it only in the refresh
manager.

| unit (build), run | reached | routed nets | DRC | setup WC | hold BC | cells | macros | utilization | run time | peak memory |
|---|---|---|---|---|---|---|---|---|---|---|
| AXI port (server), first | clock tree; global route left about 3,000 overflowing places beside the two write-buffer macros | 0 of 17,284 | not run | +233.6 ps | +0.1 ps | 14,104 | 21 | 25.9% | 20 min | 0.7 GB |
| AXI port (server), second, with a wider macro halo | stopped during clock tree synthesis to free the machine | | | | | | | | | |
| data path (server), second | global route with no overflow; detailed route killed by the out-of-memory killer after 54 minutes (9.9 GB) while other work ran | 0 of 19,601 | not run | +618.8 ps | +0.2 ps | 16,101 | 10 | 9.9% | 50 min | 1.3 GB |
| data path (server), third | final report, pass | 19,399 of 19,399 | 0 | +654.6 ps | +6.9 ps | 15,900 | 10 | 9.9% | 83 min | 11.5 GB |
| timing engine (server), first | final report, pass | 12,379 of 12,379 | 0 | +71.1 ps | +37.3 ps | 12,152 | 1 | 25.9% | 29 min | 6.0 GB |
| queues and scheduler (edge), first | global route with no overflow; detailed route still in its second pass after 35 minutes (11.3 GB) when this was written | 0 of 29,275 | 13,008 after the first pass | +414.5 ps | +35.8 ps | 28,827 | 4 | 25.9% | 22 min | 1.1 GB |
| AXI port (server), third; refresh and row hammer, slot packer, port arbiter, registers, init and power (server) | not run | | | | | | | | | |

| gate-level check | netlist | server | edge |
|---|---|---|---|
| `make gate-xcheck-<build>`: netlist from X in Icarus, control outputs known after reset | release RTL (9b516dd, 189,672 and 122,842 cells) | pass | pass |
| `make gate-smoke-<build>`: netlist against the ASAP7 cell models, `smoke` with the same testbench and reference model | release RTL (9b516dd) | pass (708 cycles) | pass (684 cycles) |
| `make gate-xcheck-<build>` | start of this release (194,090 and 127,385 cells) | pass | pass |
| `make gate-smoke-<build>` | start of this release | pass | pass (689 cycles) |

## Known issues

This is not release 1.0. A release passes `make pnr`, and two of its nine
units have been routed so far.

Misses against the requirements and the unit lines.

- `make pnr` has two of its nine units through (see the layout table). The
  data path, on its third attempt, and the timing engine, on its first, have
  every net routed, no router violation and positive slack at WC and BC. The
  queues and scheduler (edge) were in detailed routing when this was written.
  The AXI port's first attempt overflowed beside its write-buffer macros, its
  second, with a wider macro halo, was stopped during clock tree synthesis,
  and its third has not run. Refresh and row hammer, the slot packer, the port
  arbiter, the registers and the init and power sequencer have not run, and
  neither has `make pnr` as a whole.
- The unit lines of the queues with scheduler (40,000 server and 20,000 edge
  per subchannel) and the timing engine (9,000) are missed: the scheduler is 52,180 (server, before the open-row change) and 26,324 (edge) per subchannel, and the timing engine 11,408 and 11,287 (`make synth-unit`). Refresh and row hammer on the edge build is 3,242 against 3,200.
  A restructure of the scheduler's stage one (per-bank flags kept up to date
  by events, one lookup per entry) was built to 23,469 edge cells per
  subchannel in the last release but did not land, its sources did not
  survive, and it was not rebuilt in this one. The whole-build limits are met
  by the flat netlists. After more than two attempts each, these lines are
  listed here.
- The idle page-hit latency is 10 cycles, exactly the limit.
- Uniformly random reads fell from 72.6% to 69.2% of peak with the readiness look-ahead (target 65%, met). The cause was not found, and the look-ahead of the bank waits for ACT is the suspect.
- Static timing of the release RTL's flat netlists has not been run (see above), so 333 MHz is shown only for the previous release's hierarchical netlists.
- `.ci/run` aims at about half an hour and is estimated at 40 to 50 minutes on an idle 8-core machine.

Row hammer.

- A lower bank index that reaches `RFM_THRESH` later still takes the RFMSB
  request over from a higher index already being served, so that index's RFMSB
  can be put off past the RFM service bound (design review, findings from
  top-level runs, row 4). The specification keeps the index. The RTL fix, its
  assertion and proof passed lint, `make test-sched` and the refresh and RFM
  proofs, but its top-level runs did not finish, so it is not in this release.
  The slot monitor of the top-level tests checks the bound as first written
  (a lower index may go first, a fixed 40-cycle allowance after a threshold
  write, no new stretch after a power-state exit or a list run), not the
  revised text. A directed test of rows 3 and 4 is written but its runs did
  not finish, so it is not in the suite.
- The RFM service bound is proven for 24 cycles only, against a contract of
  the refresh manager and four banks (`sched_rfm`).
- Power-down can be entered with an RFM requested, because the power
  sequencer waits only for an owed refresh. The RFM then waits for the wake,
  which is safe, since no ACT goes out in power-down, and the bound exempts it.
- After a controller reset alone the activation counts restart at 511, so the
  first ACTs after recovery wait for RFMs (about 400 cycles without ACTs with
  the typical setting). The proof of the rule is bounded at 24 cycles with
  thresholds up to 7. Activate blocking is proven at thresholds up to 31 only
  and with ACTs to four of the 32 banks, and the refresh proofs leave the
  command list's own refreshes out.

Open checks and weaknesses.

- The readiness look-ahead and the new close rule of this release were
  reviewed after they were built, not before. The review found one low finding, which is open: a PRE or ACT judged ready two cycles ahead can lose its slots to the CAS and ACT placed before it in the placement cycle, which costs it one cycle (design review, Review of the readiness look-ahead).
- `make test-seeds` (20 seeds of the random tests on both builds, about
  42,000 processor-seconds) was not run in this release either, so only seed 1
  of each top-level test has run.
- The testbench built with coverage sees different random traffic from one
  built without it on the same seed (`random_mix` on the server build ran
  32,286 cycles against 39,235), so a seed's traffic is tied to the build
  flags.
- Verilator counts an `if` arm whose only statement is `return` as never
  taken, which lowers the branch figure slightly (`doc/coverage.rst`).
- The port same-ID proof is bounded at 12 cycles, because k-induction fails
  from states that reset cannot reach and closing it needs per-ID chain
  invariants over the slot files.
- Design review of the port rework: a 64-byte WRAP write that starts inside a
  line is two partial writes, so it does not clear a poisoned line (the
  specification says so). A port takes W at about two thirds of a beat per
  cycle. Reads whose IDs share a 4-bit chain key (`ARID[7:4]` XOR `ARID[3:0]`)
  wait for each other, which AXI allows and which neither the Murphi model nor
  the proof exercises. R runs at half rate for one-beat lines of one key.
- No test counts the ACTs of a read stream beside a merge read that waits for
  a buffer.
- Timing registers may only be written with traffic off, the block idle, no
  command list running and every bank closed, so firmware changes timings
  through self-refresh. The closed-bank state is not readable in `STATUS`.
- The chipkill line check reports a line uncorrectable when its corrections
  name two devices, as the specification requires, which also turns two
  independent correctable symbol errors into a lost line.
- The merge buffers sit in sixteen 64 x 64 register files per build for 2 Kbit
  of data, and the return banks use 64 x 64 register files at half their
  depth, which saves cells but not silicon.
- Yosys runs ABC in the flow's synthesis even with `SYNTH_ARGS = -noabc`, and
  a flat synthesis of the server build took 58 minutes on the shared machine.
