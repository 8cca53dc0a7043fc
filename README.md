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

## Running

```
make lint      # Verilator -Wall and slang, both builds
make test      # unit benches and top-level tests, both builds
make elab      # Yosys read_slang: no latch, loop, undriven or multiply driven net
make model     # Murphi models (outside CI)
make synth     # OpenROAD flow synthesis on ASAP7 (outside CI)
```

CI runs `.ci/run`, which installs the Python package `galois` and runs
`make lint`, `make test` and `make elab`.

## Measured results

| measurement | figure | make target |
|---|---|---|
| ECC testbench against galois vectors | 2,122 passed, 0 failed | `make test-ecc` |
| ECC vectors regenerated and compared | identical | `make ecc-vectors-check` |
| Scheduler testbench (queues, scheduler, timing engine, packer; both builds) | 10 passed, 0 failed | `make test-sched` |
| Register test through the C header (DPI-C), both builds | 1,033 passed, 0 failed each | `make test-regs` |
| DIMM model self-test | 79 passed, 0 failed | `make test-dimm` |
| SymbiYosys proofs (queues, scheduler dependencies, per-bank and group timing unbounded; port same-ID order bounded at 12 cycles) | 5 passed, 0 failed | `make formal` |
| Murphi models (port 5,863 states, pipeline 109,599, starvation 215,853) | no error, no deadlock | `make model` |
| Mutants of the ECC and register units | 10 of 10 killed | `make mutants-unit UNIT=ecc`, `UNIT=regs` |
| Mutants of the scheduler testbench's units | 5 of 8 killed (see known issues) | `make mutants-unit UNIT=sched` |
| Server build cells, SRAM macros excluded (RTL of an earlier commit, see known issues) | 498,301 (limit 250,000) | `make synth-server` |

Top-level results (`make test-top`) and the performance figures are listed
below the known issues when their run is complete.

## Known issues

Features not built yet. Their registers are not in the register map yet.

- The scheduler selects in order. First-ready oldest-first selection, QoS,
  aging and per-port bandwidth caps in the arbiter are not built.
- Same-bank refresh (with debt kept in whole rounds of four REFsb), row-hammer
  activation counters, RFM and activate blocking are not built. Refresh is
  all-bank only.
- Patrol scrub is not built. Its arbiter input and data path hooks are tied off.
- Power-down and self-refresh entry by idle timers or register command are not
  built. SRE, SRX, PDE and PDX can be sent by the command list only.
- Interrupts are not built, and `irq` is held low. The error log and counters
  are built.
- `make coverage` and `make pnr` are not part of this release's checks.

Misses and open checks.

- Cell count. The server build synthesized to 498,301 cells without SRAM
  macros against a limit of 250,000 (`make synth-server`, on the RTL of an
  earlier commit whose register block was not complete). The largest parts are
  the two schedulers with their queues (about 123,000), the four ports (about
  112,000) and the two timing engines (about 74,000). The edge build has not
  been synthesized to completion. Timing at 333 MHz has not been analysed.
- Mutants m04 (`cmb_bank_timing.sv`), m05 (`cmb_sched.sv`) and m19
  (`cmb_slot_packer.sv`) survive `make test-sched`. The scheduler share of the
  mutants is therefore not in CI. The twelve rows checked by top-level tests
  have not been run.
- The port same-ID proof is bounded at 12 cycles. Deeper runs did not finish
  within five minutes.
- `cmb_sched.sv` is about 850 lines, past the 600-line guide for one module.
