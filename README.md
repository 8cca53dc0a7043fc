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
```

CI runs `.ci/run`, which installs the Python package `galois` and runs
`make lint`, `make elab`, `make test`, `make formal` and the mutants of the
ECC, register and scheduler testbenches (`make mutants-unit UNIT=ecc`,
`UNIT=regs`, and `UNIT=sched JOBS=1 MUTANT_UNIT_OPT=-O0`). Top-level tests
listed in `dv/tests/known_failures.txt` are reported as known failures and do
not fail `make test`.

## Measured results

These figures were measured on the integrated RTL of this release, except
where a row says otherwise. The top-level runs used the testbench built with
`TB_OPT=-O0` to save build time, which changes speed only.

| measurement | figure | make target |
|---|---|---|
| ECC testbench against galois vectors (with the line check) | 2,242 passed, 0 failed | `make test-ecc` |
| ECC vectors regenerated and compared | identical | `make ecc-vectors-check` |
| Scheduler testbench (queues, scheduler, timing engine, packer; 14 server and 12 edge runs) | 26 passed, 0 failed | `make test-sched` |
| Register test through the C header (DPI-C), both builds, with interrupts and power states | 1,567 passed, 0 failed each | `make test-regs` |
| DIMM model self-test | 118 passed, 0 failed | `make test-dimm` |
| Top-level tests, 41 per build | see below | `make test-top` |
| SymbiYosys proofs (queues, scheduler, per-bank and group timing, port same-ID order bounded at 12 cycles, refresh debt, activation counts) | 6 of 7 passed within 300 s on a loaded machine; the per-bank timing proof passed in 671 s in an earlier run on the same RTL, and the limit is now 900 s | `make formal` |
| Murphi models (port 6,835 states, run again on the port's new hand-over; pipeline 109,599 and starvation 215,853, last run before this round) | no error, no deadlock | `make model` |
| SymbiYosys proofs (queues, scheduler, per-bank and group timing, port same-ID order bounded at 12 cycles, refresh debt, activation counts) | 6 of 7 passed within 300 s on a loaded machine; the per-bank timing proof passed in 671 s in an earlier run on the same RTL, and the limit is now 900 s. On the reworked timing engine and packer the per-bank and group timing proofs were run again and pass (52 s and 19 s), and the formal mutant of each is caught | `make formal`, `make formal-mutants` |
| Murphi models (port 5,863 states, pipeline 109,599, starvation 215,853; last run before this round) | no error, no deadlock | `make model` |
| Mutants of the ECC testbench's units (6 rows) | 6 killed, 222 s | `make mutants-unit UNIT=ecc JOBS=1` |
| Mutants of the register testbench's units (2 rows) | 2 killed, 61 s | `make mutants-unit UNIT=regs JOBS=1 MUTANT_UNIT_OPT=-O0` |
| Mutants of the scheduler testbench's units (queues, scheduler, timing engine, packer; 8 rows) | 7 killed and m19 proven equivalent by eqy, 2,413 s in all | `make mutants-unit UNIT=sched JOBS=1 MUTANT_UNIT_OPT=-O0` |
| Mutants checked by top-level tests (14 rows) | 12 run, 10 killed, m32 and m33 survive; m06 and m30 not run on this release | `make mutants-unit UNIT=top JOBS=1 MUTANT_JOBS=2 MUTANT_TB_OPT=-O0` |
| Coverage (last run before this round) | 97.2% of lines, 95.0% of branches, 32 of 32 cover points | `make coverage` |

Top-level results: 41 tests per build, 82 runs, on the integrated RTL before
the last power-sequencer and register fixes, with the testbench built with
`TB_OPT=-O0` on a heavily loaded machine. 63 passed and 15 failed as listed
in the known issues. The edge build's `perf_stream`, `perf_random`, `perf_mix`
and `arb_cap` hit the 540 s limit in that run and were run again alone: the
three performance tests pass and `arb_cap` fails (listed). On the final RTL
the server build's `smoke`, `regs`, `power_idle` and `power_sr_debt` were run
again and pass. The edge build was not run again. After the timing engine and
packer were reworked, the server build's `smoke`, `perf_stream`, `perf_random`,
`perf_mix` and `perf_latency` were run again and pass with the figures below
unchanged.
again and pass. The edge build was not run again. After the port rework the
server build's `smoke`, `random_mix`, `backpressure`, `same_id_reverse`,
`same_id_split`, `out_of_range`, `partial_chain`, `same_cycle_return`,
`perf_stream` and `perf_latency` were run and pass.
again and pass. After the queue payload moved into register files, the
server build's `smoke`, `sched_reorder`, `sched_watermark_share`,
`perf_random` and `perf_mix` were run again and pass, with the same
performance figures. The edge build was not run again.
`perf_stream`, `perf_random`, `perf_mix` and `perf_latency`, and the edge build's `smoke`,
`random_hot`, `perf_stream`, `perf_random`, `perf_mix` and `perf_latency`, and the edge build's `smoke`,
`same_id_reverse` and `perf_latency`, were run and pass.

Mutant rows ran one at a time on a loaded machine, on the RTL of this release.
The scheduler's eight rows were run singly with the settings of their make
target, so 2,413 s is the sum of the eight runs (176 to 770 s each, the
longest being m19, which runs every test and then its proof). The top-level
rows were run singly as well, with the testbench built at `-O0`. The last
column of `dv/mutants/mutants.tsv` gives each row's result, time and the
check that caught it.

Performance, over 50,000 cycles after warm-up, with the reference timing set,
same-bank refresh at the fine-granularity interval (650 cycles) and patrol scrub
on (interval 32,768 cycles), from `make test-top` (tests `perf_*`):

| measure | target (server) | server | edge (of its two-port ceiling) |
|---|---|---|---|
| streaming reads, all ports | 90% of peak | 90.9% | 48.7% (97.4%) |
| uniformly random 64-byte reads | 65% | 73.1% | 48.1% (96.3%) |
| random 2:1 read-write mix | 55% | 53.9% | 41.7% (83.4%) |
| idle page-hit read, AR to first R beat minus RD_LAT | at most 10 cycles | 10 | 10 |
| reads under a write stream (`watermark_qos`), read and write bursts per 1,000 cycles | none stated | 159.2 and 378.0 | 120.2 and 355.8 |

The port rework moved R onto the return banks, which costs the one spare cycle
of the latency budget. After it, every server row but the last and the edge
build's latency were measured again; the other edge rows and the last row
predate the rework.

Cells, SRAM and register-file macros excluded. Budgets are per instance.

| unit | budget server / edge | server | edge | make target |
|---|---|---|---|---|
| whole build | below 250,000 / 130,000 | 449,224 (see known issues) | 181,104 | `make synth-server`, `make synth-edge` |
| AXI port, read and write sides with splitters | 12,000 / 11,000 | 9,971 | 10,313 | `make synth-unit UNIT=cmb_axi_port`, with `BUILD_KIND=edge` for the edge build |
| address mapper | 2,500 | 2,014 | 2,026 | `make synth-unit UNIT=cmb_addr_map`, `make synth-edge` |
| port arbiter without its mapper | 2,500 / 1,500 | 2,123 | 1,043 | `make synth-unit UNIT=cmb_port_arb` |
| bandwidth caps (one) | none | 699 | | `make synth-unit UNIT=cmb_bw_cap` |
| queues and scheduler | 36,000 / 16,000 | 55,373 | 29,314 | `make synth-unit UNIT=cmb_sched`, with `BUILD_KIND=edge` |
| timing engine | 8,000 | 10,668 | 10,856 | `make synth-server` (earlier copy), `make synth-edge` |
| slot packer | 2,500 | 2,141 | 2,205 | as above |
| refresh and row hammer | 4,000 | 3,302 | 3,302 | `make synth-unit UNIT=cmb_refresh_rh`, with `BUILD_KIND=edge` for the edge build |
| queues and scheduler | 36,000 / 16,000 | 47,056 (own Yosys script, see known issues) | about 36,000 | `make synth-edge` |
| timing engine | 8,000 | 14,258 | 13,910 | `make synth-unit UNIT=cmb_subchannel` (and `BUILD_KIND=edge`) |
| slot packer | 2,500 | 2,373 | 2,385 | as above |
| refresh and row hammer | 4,000 | 4,584 | 4,492 | `make synth-unit UNIT=cmb_refresh_rh`, `make synth-edge` |
| data path with ECC and merge buffers | 14,000 / 13,000 | 11,040 | 9,527 | flow synthesis of the unit, `make synth-edge` |
| patrol scrub (one) | part of the data path | 1,294 | 1,232 | as above |
| registers, error log, interrupts, init and power | 8,000 | 7,172 | 7,177 | `make synth-unit UNIT=cmb_regs`, `UNIT=cmb_init_power`, each also with `BUILD_KIND=edge` |

Static timing at 333 MHz (3,000 ps), ASAP7 slow corner, data pins only
(`make sta`): the edge build's worst setup slack is -890.2 ps, on the
path from the power sequencer's state through the scheduler hold and the
CAS pick into a bank counter of the timing engine. The server build, on the
earlier copy named in the known issues, gave -835.5 ps on the same kind of path
starting at the read tag FIFO. Worst hold slack was +56.6 ps (edge, earlier
copy) and +67.2 ps (server, earlier copy). Timing at 333 MHz is not met.
The AXI port alone (`make sta-unit UNIT=cmb_axi_port` after `make synth-unit`)
has a worst setup slack of +436.3 ps in the server build and +453.8 ps in the
edge build, on the path from the capacity register through the read slot
reservation to ARREADY.
copy) and +67.2 ps (server, earlier copy). These whole-build figures predate
the timing engine and packer of this release and were not run again.

One subchannel alone, with the port constraints of `syn/constraints.sdc` on
its ports (`make synth-unit UNIT=cmb_subchannel` then `make sta-unit
UNIT=cmb_subchannel`, and the same with `BUILD_KIND=edge`):

| build | worst setup slack | total negative slack | worst hold slack |
|---|---|---|---|
| server, before this release's timing engine and packer | -1,445.7 ps | -1,448,430.6 ps | +56.7 ps |
| server | -252.5 ps | -2,723.6 ps | +56.7 ps |
| edge | -346.2 ps | -5,068.4 ps | +56.7 ps |

Timing at 333 MHz is not met.

## Known issues

Misses against the requirements.

- Cell count. The edge build synthesizes to 181,104 cells against its limit
  of 130,000 (`make synth-edge`), down from 329,713. The server build gave
  449,224 on a copy taken before the scheduler, port, data path and refresh work of this release were integrated. Both
  whole-build figures predate the port rework, which took the AXI port from
  about 19,600 to 9,971 (server) and 10,313 (edge) cells per instance. Over
  their budgets are the queues and scheduler (see below), the timing engine
  (about 10,700 against 8,000, of which 1,330 is the open-row store) and the
  refresh manager (4,584 against 4,000). This was the second attempt at the
  limits, so the miss is listed here.
- Queues and scheduler. `make synth-unit UNIT=cmb_sched` gives 55,373 cells
  for the server build and 29,314 for the edge build (with `BUILD_KIND=edge`)
  against 36,000 and 16,000, down from 69,688 and 35,653 by the same target
  before the queue payload moved into register files. Nearly all of it grows
  with the queue depth, so the edge build is about half the server build and
  only about 6,500 cells do not scale (the per-bank hit counters and page
  timers, the insertion's open-row lookup and the PRE choice). Stage one is
  22,606 of the server figure, because it builds six per-bank summaries from
  every entry and looks up three per-bank conditions for every entry, which
  costs depth times 32 banks each. The read and write queues are 11,879 and
  13,159, mostly their entry flops, the age matrices and the two oldest-entry
  searches of each. Meeting the budgets needs a stage one whose cost does not
  grow with depth times banks, for example per-bank summaries kept up to date
  at insertion and issue instead of rebuilt every cycle.
  449,224 on a copy taken before the scheduler, port, data path and refresh work of this release were integrated, so it overstates the release; the server build of the integrated RTL had not finished synthesizing when this release was cut against 250,000. Over their budgets are the AXI
  port (about 19,600 against 12,000, where the two-line R output buffer is
  about 6,400 and a 512-bit register with an enable costs about three cells a
  bit in this flow), the queues and scheduler (47,056 server, about 36,000
  edge, against 36,000 and 16,000; the payload that only the issued entry reads
  is still in flops) and the timing engine (about 10,700 against 8,000, of which
  1,330 is the open-row store).
  is still in flops), the timing engine (14,258 server and 13,910 edge
  against 8,000, up from about 10,700 in the earlier copy, see the timing item
  below) and the refresh manager (4,584 against 4,000).
  This was the second attempt at the limits, so the miss is listed here.
  The scheduler figure was taken with the designer's own Yosys and ABC script
  on the slow-corner library, which gave 58,764 for the earlier scheduler,
  close to the flow's figure.
- Timing at 333 MHz is not met. One subchannel alone has a worst setup
  slack of -252.5 ps (server) and -346.2 ps (edge), against -1,445.7 ps before
  the timing engine and packer were reworked (table above). Both worst paths
  start at the scheduler's stage-three pick register, whose fan-out takes about
  0.3 ns, then take about 1.0 ns in the timing engine's bank lookup and 1.0 ns
  in the packer's four placements, and end in the scheduler: at
  `sched_init_cmd_done`, which is combinational from the maintenance pick's
  placement and meets a 900 ps output budget, and, 46 ps short, at the queue
  entries that the placements update. No path ends in the timing engine's
  counters any longer. The rework costs cells: the registered timing spans,
  the one-cycle-late bank counters and the module boundaries that keep the
  engine file short put the engine at about 14,300 cells against 8,000.
- The 2:1 read-write mix reaches 54.2% against 55% (server).
- Timing at 333 MHz is not met. The edge build's worst setup slack is -890.2 ps (`make sta-edge`), and the server build gave -835.5 ps on the earlier copy. The worst path runs from the read
  tag FIFO's state through the CAS pick's valid bit, the timing engine's bank
  lookup and the packer's four placements back into the bank counter update.
  The planned fix selects the lookup bank by command type alone and adds a
  register stage between placement and the counter update.
- The 2:1 read-write mix reaches 53.9% against 55% (server), and reached
  54.2% before the port rework.
- `dram_reset_n` goes low on every controller reset, because its flop is reset
  by `rst_n`. A real DIMM seeing that pulse loses its mode registers and
  refresh state, so the recovery list of the specification only holds for a
  DIMM that ignores the pulse, as the DIMM model does. A separate power-on
  reset for that flop is the fix, and it needs a new top-level port.

Failing tests, each listed in `dv/tests/known_failures.txt`.

- `ecc` (server): the test still expects single errors at eight different
  positions of one line to be corrected, which the line check of the server
  build now reports as uncorrectable, as the specification says.
- `regs` (edge): the test checked every timing register at 11 bits, and the
  timing registers now have their own widths. The check now follows each
  register's width and passes on the server build, and the edge build has not
  been run again.
- `reset_traffic` (server seed 1, and edge): a line read after the recovery
  list returns SLVERR where the reference model expects OKAY. This test passed
  before this release, and the cause (design, or the reference model's view of
  a partial write cut by the reset) has not been traced.
- `rh_rfm_block`: the test's hammer keeps many reads to two
  alternating rows of one bank queued. The scheduler serves the reads to the
  open row as row hits, up to `HIT_CAP` + 3 per ACT as the specification
  allows, so 120 reads make far fewer than the 68 ACTs that the eight expected
  RFMs need, and the DIMM model's count stays low. The design counts every ACT
  it sends. The test needs a hammer that keeps one read outstanding at a time.
- `arb_qos`, `arb_aging`: the tests measure AR-to-R waits end to end,
  while the specification orders grants at the arbiter only and the scheduler
  does not order by QoS. The expectation is not settled.
- `irq`: the refresh-debt interrupt is not raised, and the DIMM model counts
  two owed refreshes against a limit of one. The interrupt source follows the
  debt itself, so the debt never reached the limit. The test clears REF_EN,
  lowers PULLIN from 2 to 0, enables refresh again and restarts the DIMM
  model's count at zero, while the controller keeps the debt its pulled-in
  refreshes left. The model's violation came 600 cycles (two intervals) after
  its restart, which fits a controller debt of -2 at the restart (server
  build, seed 1). The specification does not yet say what clearing REF_EN does
  to the debt.
- `irq`: the refresh-debt interrupt was not raised while a command list held
  refresh, and the DIMM model flagged the debt. The cause was not the list:
  bring-up leaves the controller two pulled-in refreshes ahead, the test turns
  refresh off and on with `PULLIN` = 0 and restarts the DIMM model's count at
  zero, and the controller kept its credit, so by its own count it never owed
  a refresh in the test's window. Clearing `REF_EN` now drops the credit, as
  the specification states. The test has not been rerun on that RTL.
- `rh_rfm_block`: no RFM is seen and the DIMM's highest activation count stays
  at 5 (server build) and 7 (edge build) against a threshold of 12. Its reads
  keep up to 32 requests for two rows of one bank queued, so the scheduler may
  serve each row's queued hits under one ACT, and the hit-cap bound then asks
  for only about five ACTs for its 120 reads. The count of 12 is therefore not
  implied by the specification. The test is kept as written, and
  `rh_rfm_hammer`, which passes on both builds, checks both thresholds with one
  read outstanding at a time.
- `irq`: the refresh-debt interrupt is not raised when a command list
  holds refresh past its limit, and the DIMM flags that debt. The refresh
  manager holds urgency back while the list runs.
  the specification states. On that RTL `REF_DEBT` is raised and the DIMM
  model sees no violation, but the test checks the clear a few cycles
  before the next interval ends. With `POSTPONE` = 1 that expiry puts the debt
  at its limit again, so the source is set again and `irq` is high after the
  clear, as the register reference specifies. The test's expectation needs
  changing.
- `power_sr_debt` (edge): the slot monitor was not told about same-bank mode
  by this test and flagged every REFSB. The fixed test passes on the server
  build, and the edge build has not been run again.
- `scrub` (server): three uncorrectable reads are counted where the test
  expects two. The run returned only two SLVERR lines at AXI, so the third
  count is a read no port made, a scrub read that landed in the test's
  read-back window. The specification now says that a scrub's own read of an
  uncorrectable or poisoned line is logged and counted like a port read, which
  the data path already did, so the test's expectation is what remains to be
  changed.
- `wrap_poison`: the run on both builds failed in the test's own poisoning
  step. It checked the stored word and cleared the injected faults before the
  posted partial write's merge read had reached the DRAM, so the line was never
  poisoned and the WRAP case was not reached. The test now reads the line
  first, as `poison` does, and has not been run since.

Open checks and weaknesses.

- The PHY-side monitor of the testbench does not yet check scrub reads and
  writes against the specification's scrub rule, and the DIMM model restarts
  refresh debt counting at SRX where the specification holds it until tXS
  after it. These two, the `ecc` test fix and performance runs with one QoS on
  every port were written but not yet run when this release was cut, so they
  are not in it.
- Design review of this round (fourth table in `doc/design_review.rst`):
  the chipkill line check reports a line uncorrectable when its corrections
  name two devices, as the specification requires, which also turns two
  independent correctable symbol errors into a lost line. The scrubber then
  leaves that line as it is.
- The merge buffers sit in sixteen 64 x 64 register files per build for 2 Kbit
  of data, which saves cells but not silicon. The return banks use 64 x 64
  register files at half their depth, sixteen per port, because a line must be
  written whole while R reads another.
- The timing engine does not keep tREFSBRD or the minimum time in power-down
  or self-refresh before an exit (tPD, tCSSR), and the DIMM model does not
  check them.
  of data, which saves cells but not silicon.
- The testbench's DIMM model is given `rst_n` together with `dram_reset_n`,
  because it excuses a write word lost to a reset only while its reset input
  is low. The sequencer's checker asserts that `dram_reset_n` moves only on a
  list op while `por_n` is high, but no test yet looks at the pin across a
  controller reset.
- The timing engine does not keep tREFSBRD, and the DIMM model does not check
  it. The power sequencer keeps the least time in power-down and self-refresh
  (tPD and tCSSR, register `POWER_TIM`), but both reset to 0 and no test
  programs them or has the DIMM model check them, so only the sequencer's
  checker covers them.
- A controller reset clears the activation counters while the DRAM keeps its
  own, so a bank can pass the blocking threshold in the device's true count
  after a reset.
- Activate blocking is proven at thresholds up to 31 only and with ACTs to
  four of the 32 banks, and the refresh proofs leave the command list's own
  refreshes out. The port same-ID proof is
  bounded at 12 cycles.
- Mutants m32 (`cmb_axi_port_rd.sv`) and m33 (`cmb_refresh_rh.sv`) survive
  their top-level tests on both builds and need a test. m06 and m30, which
  survived the top-level tests before integration, were not run on this
  release. The top-level share is not in CI because each row compiles the
  whole testbench.
- `make coverage` and `make model` were not rerun this round, and `make pnr`
  is not written yet.
