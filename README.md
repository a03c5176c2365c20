# Cretonne-TAM

Cretonne-TAM is a packetized scan-test access network for up to 136 embedded cores, each on its own
clock. A tester drives packets into a 64-bit port. The network clock carries them through a framer
with a CRC-32 check and a sequencer onto a fabric of eight branches of 17 hops. Every endpoint
takes its group's bits from each bus word, crosses into its core's clock, pulses the core's scan
chains, compares the scan-out stream with expected values under a mask, and writes the core's
common registers. One CFG packet writes a common register in every clock domain at once, and the
block reports whether every domain took it. WRAP packets drive the IEEE 1500 wrapper that you place
around each core. A second build takes the same packets from memory over AXI4, under APB4 control.

```
 tck ─► ctm_tap ── TAM_CTRL ──────────────────────────────────────────────┐
                                                                          ▼
 tester port ─► ctm_tp_ingress ─┬─► ctm_framer ─► ctm_sequencer ─► ctm_fab_root ─► 8 branches × 17 ctm_fab_hop
 (64 b, tp_clk)  FIFO, 64→32    │    CRC-32, hunt    buffer, masks      lockstep fork     │
 AXI4 read ─► ctm_axi_reader ───┘                         ▲                               ▼
 (128 b)      4 KB buffer, 128→32           ctm_bcast_root ◄── ack chain ──  136 × ctm_endpoint
                                                                              slicer │ core clock
 tester out ◄─ ctm_tp_egress ◄─┬─ ctm_egress ◄── return merges ◄────────────  shift, compare,
 (64 b, tp_clk)  32→64, FIFO   │   CRC-32                                      common registers,
 AXI4 write ◄─ ctm_axi_writer ◄┘                                              ctm_ep_wrap ─► ctm_wrapper
 APB4 ─► ctm_apb_regs (descriptors, ring, interrupts)                                          around the core
```

The pin-fed top level is `ctm_top_pin` and the memory-fed one is `ctm_top_mem`. Only the upper
inputs (TAP and tester port, or APB4 and AXI4 read) and the response path's last stage differ.
What you see at their ports is specified in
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
- IEEE 1500 wrapper control from WRAP packets (WIR, WDR, UPDATE, CAPTURE, TRANSFER and RESET) in
  order with the endpoint's other commands, with WRCK gated from the core clock and the shifted-out
  bits returned in numbered WRAP_DATA chunks. `ctm_wrapper` provides the WIR with WS_BYPASS,
  WS_EXTEST, WS_INTEST, WS_SAFE and WS_CLAMP, the bypass register, one-bit boundary cells with
  separate shift, capture and update flops, and the two-bit cell with transfer for clock and mode
  pins.
- Memory-fed build `ctm_top_mem` with an APB4 register block (one wait state, PSLVERR on refused
  accesses), a four-entry descriptor queue, network enable and soft reset, status and descriptor
  counters, write-1-to-clear interrupts on `irq_o`, and the response ring registers. The AXI4
  reader issues 256-byte bursts, up to eight outstanding, into a 4 KB buffer, and the writer puts
  every response into a ring in memory. The register map is in `sw/ctm_regs.h`.

## Open items

`make pnr` has not passed on every unit, and `doc/known_issues.rst` says which units failed and why.
It lists every feature not yet built, every missed target and every failing test.

## Using the repository

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, with the waivers and reasons in `rtl/lint_waivers.vlt` and the Makefile |
| `make test` | every testbench in `dv/tb_*`, closing with `N passed, N failed` |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets (the memory-fed build with two hops per branch) |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy, with the equivalence proofs of `dv/mutants/proofs` for the survivors marked proved |
| `make model` | the Murphi models of `model/` (installs the Debian package rumur) |
| `make synth` | full-size synthesis of the pin-fed build on ASAP7 in three parts, timed at the slow and fast corners (`build/synth/cells.txt`, `build/synth/timing.txt`) |
| `make timing` | synthesis of the layout configuration (`make synth-layout`) and its timing at both corners |
| `make coverage` | line, branch and cover-point coverage of `rtl/` from the data of the last `make test` (`build/coverage/summary.txt`) |
| `make formal` | the SymbiYosys proofs of `dv/formal`, and the same properties in Verilator |
| `make pnr` | the OpenROAD flow on ASAP7 for each unit of the layout configuration, routed and timed at both corners (`build/pnr/summary.txt`) |
| `make gate` | `tb_top_smoke` on the synthesized netlist in Verilator, and a reset check of the netlist from unknown state in Icarus |

The test command is `make test`. `.ci/run` installs what the tests use, including ccache and lcov,
and runs `make lint`, `make elab`, `make formal`, `make mutants-ci` and `make test` side by side,
then `make coverage` on the data of the tests, with a log of each in `build/ci/`. It fails when any
of them fails. Testbenches are built with Verilator's split C++ output through ccache, so a mutant's
copy recompiles only the files that its changed line reaches. Every testbench but the full-size
`tb_top_targets` is built with coverage unless `CTM_COVERAGE=0` is set.

The tests need Verilator 5, slang, Yosys with `read_slang`, zlib and Python 3 with kyupy. The
requirements name kyupy 0.0.6, which the package index does not serve, so the nearest served
version, 0.0.5, is used (`dv/requirements.txt`).

`make pnr` lays out the layout configuration, eight endpoints on one branch (`NUM_BRANCHES = 1`,
`HOPS = 8`), not the full block. At about 200,000 cells that configuration is past what the flow
routes here, so each of its units is placed, routed and timed alone from the same `syn/config.mk`
(`CTM_SIZE = layout`, with the unit in `CTM_UNIT`) and `syn/constraint.sdc`. The units are the
endpoint, the sequencer, the fabric root, an ordinary and a last fabric hop, the tester port
ingress and egress, the framer, the egress, the broadcast root and the TAP. Every port has a
maximum delay of 20 % of its own clock's period and a hold window of 83 ps. Timing is taken after
routing, with extracted parasitics and propagated clocks, at the slow (WC) and fast (BC) corners.
The glue of `ctm_top_pin` between the units (the reset synchronizers and the reset gate) is not laid
out, and the paths between units are checked only against the port budgets.

One Yosys run cannot hold the full-size block, so `make synth` synthesizes three parts apart from
the same `syn/config.mk` (selected by `CTM_UNIT`) and `syn/constraint.sdc`: the endpoint
(`ctm_endpoint` with the full-size parameters, endpoint 135), the fabric (`ctm_fabric`, eight
branches of 17 hops) and the root (`ctm_top_pin` at full size with the endpoints and the fabric as
blackboxes). The full-size figure is 136 endpoints plus the fabric plus the root. Each part is
synthesized flat for timing and the sum, and again with its hierarchy kept for the cell table.

The clocks are asynchronous. Every crossing goes through `ctm_sync` or the storage of
`ctm_async_fifo` and carries a maximum datapath delay of one network period (`set_max_delay
-ignore_clock_latency`, which is OpenSTA's form of `-datapath_only`), with its hold check removed.
The timing script checks that no path between two clocks is timed any other way.

## Results

Each figure names the make target that measured it. Timing is after synthesis, before placement,
with ideal clocks and unbuffered resets. The full-size timing is in its own table below.

| figure | target | measured | make target |
|---|---|---|---|
| worst setup slack, network clock, slow corner, layout configuration | 0 ps or more at 600 MHz | +384 ps | `make timing` |
| worst setup slack, core clocks, slow corner, layout configuration | 0 ps or more at 600 MHz | +460 ps | `make timing` |
| worst setup slack, tester clock, slow corner, layout configuration | 0 ps or more at 300 MHz | +2370 ps | `make timing` |
| worst setup slack, TCK, slow corner, layout configuration | 0 ps or more at 50 MHz | +5911 ps | `make timing` |
| worst hold slack between flops, both corners, layout configuration | 0 ps or more | +31 ps | `make timing` |
| clock crossings with a maximum delay, layout configuration | every crossing | 3071 endpoints, worst +690 ps | `make timing` |
| cells of the layout configuration | | 199,501 (254,669 before the storage changes) | `make timing` |
| CI run: lint, elab, formal, mutants and tests side by side on 8 cores, then coverage, from a clean clone with an empty HOME | half an hour | 1245 s, and 20 min 47 s with the package installation, beside a layout run | `.ci/run` |
| RTL lines and branches run by the tests | 90 % each | 99.4 % of 2,768 lines, 98.6 % of 1,069 branches, 43 of 43 cover points | `make coverage` |
| formal proofs | every proof passes | 12 SymbiYosys tasks and 4 Verilator runs pass, two of the proofs bounded | `make formal` |
| synthesized netlist of the `tb_top_smoke` size: smoke test, and every output known after reset from X | both pass | 154,136 cells, `2 passed, 0 failed` | `make gate` |
| cells of the full-size block (136 endpoints, the fabric and the root) | | 3,974,954 (before the storage changes) | `make synth` |
| broadcast write model | no violation, under 5 minutes | 3.1 million states, 54 s | `make model` |
| fabric credit model | no violation, under 5 minutes | 186,000 states, 53 s | `make model` |
| payload efficiency, 128 tiles in broadcast and four cores | at least 94 % | 97.51 % (before the storage changes) | `make targets-full` |
| shift stalls, 128 tiles at 200 MHz and four cores at 100 MHz, tester at full rate | 0 | 0 (before the storage changes), and 0 in the CI-sized run | `make targets-full`, `make test` (`tb_top_targets`) |
| words per network cycle into the framer of the memory-fed build, 500 cycles of read latency | 1 | 0.990 (missed), 0.9906 on the reader alone | `make test` (`tb_mem_rate`, `tb_axi_rate`) |
| broadcast write to all 136 domains | 64 network cycles plus 4 cycles of the slowest core, 76.1 cycles here | at most 75.0 network cycles (86.0 at the ports) | `make test` (`tb_top_targets`) |
| the same writes sent one domain at a time | | 8595 network cycles (before the storage changes) | `make targets-full` |

The broadcast figure is the time at the ports less the smallest possible ingress and egress
crossings, so it is an upper bound. Hold slack on ports is negative before layout. The misses are
listed in `doc/known_issues.rst`.

### Full-size synthesis

The figures of this section were measured by `make synth` before the storage rows, the slicer
accumulator and the response storage changed, and the full-size run was not repeated after that.
Only the endpoint rows of the cell table below are from the current design, from its part of
`make synth` (the `synth-run-endpoint-parts` and `synth-run-endpoint` steps), which gives 21,518
cells for the flat endpoint.

`make synth` gives the worst slack per clock over the three parts below, in picoseconds and over
every path, ports included. Between flops the worst hold slack is +67 ps at the slow corner and
+31 ps at the fast corner on every clock, so the negative hold figures are all on ports, whose
external hold time the flops cannot meet before layout. The worst setup path of the core clocks is
between flops, at +415 ps at the slow corner and +1095 ps at the fast corner, and the fast-corner
figure in the table is set by a port.

| clock | setup, slow corner | setup, fast corner | hold, slow corner | hold, fast corner |
|---|---|---|---|---|
| network, 600 MHz | +628 | +885 | -1 | -44 |
| core, 600 MHz | +415 | +494 | -71 | -77 |
| tester, 300 MHz | +2400 | +2627 | -86 | -128 |
| TCK, 50 MHz | +5911 | +5960 | +67 | +31 |

The crossings carry 55,007 constrained endpoints at full size (403 in each endpoint and 199 in the
root). Their worst slack is +896 ps at the slow corner and +1306 ps at the fast corner. No path
between two clocks is timed as a synchronous path, and no path fails within a clock domain, so no
unit needed a further pipeline stage.

The parts and their units have these cell counts. The unit rows come from the runs that keep the
hierarchy. The full-size figure in the results table is 136 flat endpoints plus the flat fabric
and root.

| unit | cells |
|---|---|
| endpoint | 20,936 (27,659 before) |
| endpoint slicer | 4,686 (4,808 before) |
| endpoint network side | 1,479 |
| endpoint response | 1,474 (1,959 before) |
| endpoint command queue (32 entries of 52 bits) | 4,529 (9,679 before) |
| endpoint response queue | 583 (1,630 before) |
| endpoint core side, with shift, compare, cfg and wrapper control | 8,159 |
| endpoint shift control | 1,345 |
| endpoint response compare | 1,253 |
| endpoint common registers (cfg) | 288 |
| endpoint wrapper control | 2,266 |
| fabric | 290,261 |
| hop | 2,081 |
| last hop of a branch | 1,982 |
| fabric root | 8,030 |
| root, without the endpoints and the fabric | 25,383 |
| TAP | 496 |
| tester port ingress | 6,737 |
| framer | 1,977 |
| sequencer | 10,743 |
| broadcast root | 1,077 |
| egress | 846 |
| tester port egress | 3,493 |
| endpoint, flat | 21,518 (27,027 before) |
| fabric, flat | 274,870 |
| root, flat | 24,412 |
