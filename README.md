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

Results are filled in from the make target named in each row.

## Known issues
