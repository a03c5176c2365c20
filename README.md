# Cretonne-TAM

Cretonne-TAM is a packetized scan-test access network for up to 136 embedded cores, each on its own
clock. A tester drives packets into a 64-bit port. The network clock carries them through a framer
with a CRC-32 check and a sequencer onto a fabric of eight branches of 17 hops. Every endpoint
takes its group's bits from each bus word, crosses into its core's clock, pulses the core's scan
chains, compares the scan-out stream with expected values under a mask, and writes the core's
common registers. One CFG packet writes a common register in every clock domain at once, and the
block reports whether every domain took it.

```
 tck ─► ctm_tap ── TAM_CTRL ──────────────────────────────────────────────┐
                                                                          ▼
 tester port ─► ctm_tp_ingress ─► ctm_framer ─► ctm_sequencer ─► ctm_fab_root ─► 8 branches × 17 ctm_fab_hop
 (64 b, tp_clk)  FIFO, 64→32       CRC-32, hunt    buffer, masks      lockstep fork     │
                                                        ▲                               ▼
                                               ctm_bcast_root ◄── ack chain ──  136 × ctm_endpoint
                                                                                  slicer │ core clock
 tester out ◄─ ctm_tp_egress ◄─ ctm_egress ◄── return merges ◄──────────────────  shift, compare,
 (64 b, tp_clk)  32→64, FIFO     CRC-32                                          common registers
```

The pin-fed top level is `ctm_top_pin`. What you see at its ports is specified in
[doc/interface.rst](doc/interface.rst), the internal formats in
[doc/microarchitecture.rst](doc/microarchitecture.rst), and the tests in
[doc/verification.rst](doc/verification.rst).

## Features

- IEEE 1149.1 TAP with IDCODE, BYPASS and the private TAM_CTRL and TAM_STATUS registers.
- Tester port of 64 bits per 300 MHz cycle with an asynchronous FIFO, a 4-word stop allowance and
  a gearbox to one 32-bit word per 600 MHz network cycle.
- Packets with an 8-bit header check and a CRC-32 equal to zlib's. The framer hunts for a 96-bit
  SYNC sequence after any error, reset or cut of the link.
- Control packets wait in the sequencer until their CRC checks. SHIFT packets stream through at one
  word per cycle, and their END marker carries the CRC verdict to every endpoint.
- Credit-based fabric with four words per hop, one word per cycle to the last hop, packet-atomic
  round-robin return merges and an acknowledgment chain.
- Endpoints follow up to eight interleaved groups per packet with their own frame width, unpack 1 to
  16 chains with or without compare, hold the first pulse of each pattern to absorb clock drift,
  and count stalls rather than pulsing stale data.
- Response compare with pending and committed results, sticky fail, fail count, first failing
  pattern, cycle and channel, aborts on a bad CRC and a chain-valid flag.
- Broadcast configuration of four 16-bit common registers per core domain, completed or reported
  incomplete with the missed count and first missed endpoint. Stopped or reset domains are detected
  by a heartbeat and skipped.

## Not built yet

The 1500 wrapper controller and the memory-fed build (AXI4 and APB4 host) are not built.
`doc/known_issues.rst` lists every feature not yet built, every missed target and every failing
test.

## Using the repository

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the pin-fed build, with the waivers and reasons in `rtl/lint_waivers.vlt` and the Makefile |
| `make test` | every testbench in `dv/tb_*`, closing with `N passed, N failed` |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy |
| `make model` | the Murphi models of `model/` (installs the Debian package rumur) |
| `make synth`, `make pnr` | the OpenROAD flow on ASAP7 for the layout configuration of `syn/config.mk` |

The test command is `make test`. `.ci/run` installs what the tests use and runs `make lint`,
`make elab`, `make test` and `make mutants-ci`.

The tests need Verilator 5, slang, Yosys with `read_slang`, zlib and Python 3 with kyupy. The
requirements name kyupy 0.0.6, which the package index does not serve, so the nearest served
version, 0.0.5, is used (`dv/requirements.txt`).

`make pnr` runs eight endpoints on one branch (`NUM_BRANCHES = 1`, `HOPS = 8`), not the full block.

## Results

Each figure names the make target that measured it. Timing is of the layout configuration after
synthesis, before placement, with ideal clocks.

| figure | target | measured | make target |
|---|---|---|---|
| worst setup slack, network clock, slow corner | 0 ps or more at 600 MHz | +478 ps | `make timing` |
| worst setup slack, core clocks, slow corner | 0 ps or more at 600 MHz | +518 ps | `make timing` |
| worst setup slack, tester clock, slow corner | 0 ps or more at 300 MHz | +2369 ps | `make timing` |
| worst setup slack, TCK, slow corner | 0 ps or more at 50 MHz | +5911 ps | `make timing` |
| worst hold slack of internal paths, fast corner | 0 ps or more | +31 ps | `make timing` |
| cells of the layout configuration | | about 225,000 | `make synth` |
| broadcast write model | no violation, under 5 minutes | 3.1 million states, 54 s | `make model` |
| fabric credit model | no violation, under 5 minutes | 186,000 states, 53 s | `make model` |
| payload efficiency, 128 tiles in broadcast and four cores | at least 94 % | 97.42 % | `make targets-full` |
| shift stalls, 128 tiles at 200 MHz and four cores at 100 MHz, tester at full rate | 0 | up to 317 per endpoint over the mixed set (missed) | `make targets-full` |
| shift stalls, the same 128 tiles alone | 0 | 0 | `TEST_ARGS=+program=targets_tiles.tam make test-tb_top_targets` |
| broadcast write to all 136 domains | 64 network cycles plus 4 cycles of the slowest core, 76.1 cycles here | at most 75.0 network cycles (86.0 at the ports) | `make test` (`tb_top_targets`) |
| the same writes sent one domain at a time | | 8595 network cycles | `make targets-full` |

The broadcast figure is the time at the ports less the smallest possible ingress and egress
crossings, so it is an upper bound. Hold slack on output ports is negative before layout. Both
misses are listed in `doc/known_issues.rst`.
