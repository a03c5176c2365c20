# Cretonne-TAM

Cretonne-TAM is a packetized scan-test access network for up to 136 embedded cores, each on its own
clock. A tester drives packets into a 64-bit port. The network clock carries them through a framer
with a CRC-32 check and a sequencer onto a fabric of eight branches of 17 hops. Every endpoint
takes its group's bits from each bus word, crosses into its core's clock, pulses the core's scan
chains, compares the scan-out stream with expected values under a mask or compacts it into a
signature, and writes the core's common registers. One CFG packet writes a common register in every
clock domain at once, and the block reports whether every domain took it. WRAP packets drive the IEEE 1500 wrapper that you place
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
What you see at their ports is specified in the [Interface specification](doc/interface.rst), the
internal formats in [Microarchitecture](doc/microarchitecture.rst), and the tests in
[Verification](doc/verification.rst).

## Features

- IEEE 1149.1 TAP with IDCODE, BYPASS and the private TAM_CTRL and TAM_STATUS registers.
- Tester port of 64 bits per 300 MHz cycle with an asynchronous FIFO, a 4-word stop allowance and
  a gearbox to one 32-bit word per 600 MHz network cycle. A network reset cuts the tester output
  after whole words only, and output resumes with the header of a whole response.
- Packets with an 8-bit header check and a CRC-32 equal to zlib's. After a header error, a reset or a
  cut of the link, the framer hunts for a 96-bit SYNC sequence. A CRC error alone keeps the packet
  boundary.
- Control packets wait in the sequencer until their CRC checks. SHIFT packets stream through at one
  word per cycle, and their END marker carries the CRC verdict to every endpoint.
- Credit-based fabric with four words per hop, one word per cycle to the last hop, packet-atomic
  round-robin return merges and an acknowledgment chain.
- Endpoints follow up to eight interleaved groups per packet with their own frame width, unpack 1 to
  16 chains with or without compare, hold the first pulse of each pattern to absorb clock drift,
  and count stalls rather than pulsing stale data.
- Response compare with pending and committed results, sticky fail, fail count, first failing
  pattern, cycle and channel, aborts on a bad CRC and a chain-valid flag.
- Signature compaction: in either signature mode of EP_SHAPE an endpoint compacts its scan-out into
  a 32-bit MISR (polynomial `32'h0040_0007`, chain k at bits k and 31 - k), so identical tiles in
  broadcast share one expected signature and their loads carry stimulus and mask bits, or stimulus
  only. A SIGN packet closes an interval in command order, checks it against the expected
  signature and can answer with a SIGN_RSP. A void flag turns every interval that an abort, a
  reset, a lost domain or an unload between patterns has touched into a void verdict rather than
  a false pass or fail, and the network side counts a missed check for every SIGN that a down
  domain could not execute.
- Broadcast configuration of four 16-bit common registers per core domain, completed or reported
  incomplete with the missed count and first missed endpoint. Stopped or reset domains are detected
  by a heartbeat and skipped.
- IEEE 1500 wrapper control from WRAP packets (WIR, WDR, UPDATE, CAPTURE, TRANSFER and RESET) in
  order with the endpoint's other commands, started only after the last scan pulse ahead of them,
  with WRCK gated from the core clock and the shifted-out bits returned in numbered WRAP_DATA
  chunks. `ctm_wrapper` provides the WIR with WS_BYPASS,
  WS_EXTEST, WS_INTEST, WS_SAFE and WS_CLAMP, the bypass register, one-bit boundary cells with
  separate shift, capture and update flops, and the two-bit cell with transfer for clock and mode
  pins. On a clock pin (`CLOCK_CELL2`) the two-bit cell switches between the functional clock and
  its held value without a glitch, and a stopped functional clock does not hang the switch. Drive
  the wrapper's `test_mode_i` from the signal that drives the block's `test_mode_i`, so that every
  clock pin passes its functional clock in scan test of the chip.
- Memory-fed build `ctm_top_mem` with an APB4 register block (one wait state, PSLVERR on refused
  accesses), a four-entry descriptor queue, network enable and soft reset, status and descriptor
  counters, write-1-to-clear interrupts on `irq_o`, and the response ring registers. The AXI4
  reader issues 256-byte bursts, up to eight outstanding, into a 4 KB buffer, and the writer
  gathers responses into bursts of up to 256 bytes, up to eight outstanding, and writes them to a
  ring in memory. An interconnect reset drops at most the responses that it cuts, and RING_WPTR
  only ever moves to the end of a response that has landed. The register map is in
  `sw/ctm_regs.h`.
- Unloads stream their chunks as the words are packed, so an unload of 16 chains pulses on every
  slot at dividers 1 to 4 with a 200 MHz core clock.
- Run-length decompression at ingress: an RLSHIFT packet carries the frame words of a SHIFT packet
  as LITERAL and REPEAT tokens over a 32-word history, and `ctm_rl_decode`, between the framer and
  the sequencer in both builds, expands it at one word per network cycle while a REPEAT runs. The
  endpoints receive exactly the SHIFT packet that it encodes, a faulty encoding is discarded with
  ERROR code 6, and every other packet passes the decoder with no added cycle.
- Scan test of the block itself: `test_mode_i` reaches every clock gate of the storage rows and
  every reset synchronizer, the FIFOs' included.

## Release status

This is release 1.2.2, whose code is that of commit 05697cc. It mends one fault of release 1.2.1
(commit 774207d), which had mended two faults of release 1.2 (commit 0da06a5), the release that
added run-length decompression, and one more fault that its sign-off found.

- Release 1.2.1 stopped queuing the END of a SHIFT packet and set a commit flag on the next entry
  that the endpoint queued instead. When nothing followed the END at an endpoint, its commit stayed
  on the network side, so a network reset, NET_SRST or a lost domain then discarded results that the
  END had committed, and a failing core read as passing (design review row 83). A new stage,
  `ctm_ep_commit`, now sits between the slicer and the command queue. An END that closes the
  endpoint's load is queued behind the load's last shift cycle and commits by itself. An END inside
  a load is still carried by the next entry, so it takes no pulse slot, and the stage queues it on
  its own once the queue and the core side's command buffer are empty. A good END with nothing to
  commit takes no queue entry. The interface specification (Compare) bounds the time until a commit
  reaches the core side, and states what a reset or a lost domain keeps.
- Two reviews of the change found four more faults, which were mended before the release (design
  review rows 84 to 90). Among them, a stream of other groups' packets could keep a held commit
  from ever being queued, and the ENDs of such packets could fill the queue of a busy endpoint and
  stop the lane.
- `make hunt` in the sign-off found that a status answer offered its stall count live, so the word
  changed while the response queue held it back inside a stalled pattern (row 91). The answer now
  takes the count of the cycle in which it begins.

The RTL of release 1.2.1 changed in the endpoint only: `ctm_ep_commit` is new, `ctm_ep_slicer`
marks each END with whether the load stays open (a new `cmd_end_t` in the package) and reports when
only ENDs are on their way, `ctm_ep_core` flags an empty command buffer to the network side and
holds the stall count of a status answer, and `ctm_endpoint` connects them through one more
synchronizer. `ctm_ep_core` also gates its head once for the takes that wait behind a commit, and
`ctm_ep_sign` carries the commit bit in its unused-signal sink, both without a change of logic.

The sign-off runs were made on the commits below, which have the `rtl/`, `syn/` and `dv/env/`
files of 05697cc (Verification, Sign-off runs, Release 1.2.2).

| run | commit | result |
|---|---|---|
| `.ci/run` from a clean clone with an empty HOME: `make lint`, `make elab`, `make misr-distance`, `make formal`, `make mutants-ci`, `make test`, `make coverage` | 05697cc | every check passes, in 1857 s of wall time with 14,012 s of user and system CPU time, beside `make commit-full` at low priority. The two tests listed as failing in the Known issues document do not fail `make test` |
| `make pnr-endpoint` | f1d9f66 | `1 passed, 0 failed`, 24,451 cells, setup slack +93.4 ps (core clocks, slow corner), hold +15.2 ps (network clock, fast corner) |
| `make synth`, all three parts | f1d9f66 | every clock meets setup at both corners at full size, and hold between flops |
| `make timing` | f1d9f66 | every clock meets setup at both corners in the layout configuration, and hold between flops |
| `make gate` | f1d9f66 | `2 passed, 0 failed` |
| `make targets-full`, seeds 1, 2 and 3 | f1d9f66 | `3249 passed, 0 failed` on each seed, with 0 empty pulse slots at the scan ports in the compare, signature and run-length passes, equal to the counts that the endpoints report |
| `make hunt` | f1d9f66 | `600 passed, 0 failed` (seeds 1 to 200 in the default, weighted and signature configurations) |
| `make commit-full` | 05697cc | `3 passed, 0 failed` (`tb_top_commit_reset`, `tb_top_commit_open` and `tb_top_commit_bound`), beside `.ci/run` |

The first sign-off runs, on commits 0df1573 and 74d47e6, had the `rtl/` of the release but for the
stall count of a status answer. Their `make hunt` found that fault on one seed, and every run above
was repeated after the mend. The other twelve units of `make pnr` were not laid out again, because
their RTL is that of release 1.2.1 but for the package's new `cmd_end_t`, which none of them uses,
so their figures are those of releases 1.2.1, 1.2 and 1.1 (Verification, Sign-off runs). The Known
issues document lists the missed targets (the memory-fed reader at 500 cycles of read latency, and
half an hour of CI on two cores), the failing tests and the other known weaknesses.

## Using the repository

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds and on the wrapper, with the waivers and reasons in `rtl/lint_waivers.vlt` and the Makefile, a Verilator pass of each with `SYNTHESIS` defined that checks the synchronous use of asynchronously asserted resets (SYNCASYNCNET), waived only on the listed reset-domain crossings, Verilator `-Wall` on the testbenches with the waivers in `dv/lint_waivers.vlt`, `tb_top_targets` at full size and `gate_smoke` against a stand-in for its netlist, and a check that every file of `rtl/` is as `verible-verilog-format` writes it with its default options |
| `make test` | every testbench in `dv/tb_*` but the three full-size commit tests, closing with `N passed, N failed`. A test listed under Failing tests in the Known issues document is reported and does not fail the run |
| `make commit-full` | the full-size commit tests `tb_top_commit_reset`, `tb_top_commit_open` and `tb_top_commit_bound`, outside CI, on one simulator built once |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets (the memory-fed build with two hops per branch) |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy, with the equivalence proofs of `dv/mutants/proofs` for the survivors marked proved |
| `make targets-full` | `tb_rl_figures` with `+full` (the tester words of the full-length pattern sets with and without run-length coding), then `tb_top_targets` with `+full`: the mixed pattern set at full size, again with the tiles in signature mode, the serial writes, and the stall-target mix with run-length coding, on the seed in `SEED` (1 by default) |
| `make hunt` | `tb_top_hunt` built once without coverage and run on seeds 1 to 200 in its default configuration and in those of `tb_top_hunt_weighted` and `tb_top_hunt_signature`, `HUNT_JOBS` runs at a time (4 by default), with one log per run in `build/hunt/logs`, every failing run named, and the signature checks of each configuration summed as passed, failed, void, missed and undecided |
| `make mutants-ci` | the mutants that CI runs, which are every row of `dv/mutants/mutants.tsv` |
| `make model` | the Murphi models of `model/` (installs the Debian package rumur), then the run-length checker `dv/tools/ctm_rl_check.py` on the worked example of the interface specification and on 2000 random packets |
| `make rl-check` | the run-length checker alone |
| `make synth` | full-size synthesis of the pin-fed build on ASAP7 in three parts, timed at the slow and fast corners (`build/synth/cells.txt`, `build/synth/timing.txt`) |
| `make timing` | synthesis of the layout configuration (`make synth-layout`) and its timing at both corners |
| `make coverage` | line, branch and cover-point coverage of `rtl/` from the data of the last `make test`, and the cover properties of `ctm_rl_decode`, each in the testbenches named for it (`build/coverage/summary.txt`) |
| `make formal` | the SymbiYosys proofs of `dv/formal`, and the same properties in Verilator |
| `make pnr` | the OpenROAD flow on ASAP7 for each unit of the layout configuration, routed and timed at both corners (`build/pnr/summary.txt`) |
| `make gate` | `tb_top_smoke` on the synthesized netlist in Verilator, and a reset check of the netlist from unknown state in Icarus |

The test command is `make test`. `.ci/run` installs zlib, ccache, lcov and kyupy,
checks that Verilator, slang, Yosys, SymbiYosys, eqy and Verible are on the path, and runs `make lint`, `make elab` with `make misr-distance`, `make formal`, `make mutants-ci` and `make test` side by side,
then `make coverage` on the data of the tests, with a log of each in `build/ci/`. The build of
`tb_top_targets`, the longest single job, starts first at normal priority, and lint, formal and the
mutants run two nice steps below it, with two parts of lint at a time and four mutants at a time. It fails when any
of them fails. Testbenches are built with Verilator's split C++ output through ccache, so a mutant's
copy recompiles only the files that its changed line reaches. The C++ that runs only once, such as
the constructors and the coverage point tables, is compiled at `-O0` and the rest at `-O1`, which
halves the compile time of a top-level testbench built with coverage. `.ci/run` sets `CTM_PRUNE_OBJECTS=1`,
which keeps only each test's simulator once it is built, and each mutant's copy drops its build
once judged, so the run needs a few GB of disk rather than the 27 GB of every object file. Every testbench but the full-size
`tb_top_targets` is built with coverage unless `CTM_COVERAGE=0` is set.

The tests need Verilator 5, slang, Yosys with `read_slang`, zlib and Python 3 with kyupy. The newest kyupy,
0.0.6, needs Python 3.12 or later, so `dv/requirements.txt` pins 0.0.5 for Python 3.11.

`make pnr` lays out the layout configuration, eight endpoints on one branch (`NUM_BRANCHES = 1`,
`HOPS = 8`), not the full block. At about 233,000 cells that configuration is past what the flow
routes here, so each of its units is placed, routed and timed alone from the same `syn/config.mk`
(`CTM_SIZE = layout`, with the unit in `CTM_UNIT`) and `syn/constraint.sdc`. The units are the
endpoint, the sequencer, the fabric root, an ordinary and a last fabric hop, the tester port
ingress and egress, the framer, the run-length decoder, the egress, the
broadcast root and the TAP, and the memory-fed host, whose read buffer is laid out on four ASAP7 `fakeregfile_128x64` macros. Every port has a
maximum delay of 20 % of its own clock's period. Tester, JTAG and core ports have a hold window of
83 ps against the ideal clock. The network inputs of a unit are timed from the clock arrival at one
of its own ungated network flops, as the neighbour's launch would be in the block, plus 11 ps, the
shortest clock-to-port delay measured in the hop's layout. Every routed unit reports its own figure
and fails below it. Timing is taken after
routing, with extracted parasitics and propagated clocks, at the slow (WC) and fast (BC) corners.
The glue of `ctm_top_pin` between the units (the reset synchronizers and the reset gate) is not laid
out, and the paths between units are checked only against the port budgets.

One Yosys run cannot hold the full-size block, so `make synth` synthesizes three parts apart from
the same `syn/config.mk` (selected by `CTM_UNIT`) and `syn/constraint.sdc`: the endpoint
(`ctm_endpoint` with the full-size parameters, endpoint 135), the fabric (`ctm_fabric`, eight
branches of 17 hops) and the root (`ctm_top_pin` at full size with the endpoints and the fabric as
blackboxes). The full-size figure is 136 endpoints plus the fabric plus the root. Each part is
synthesized flat for timing and the sum, and again with its hierarchy kept for the cell table.

The clocks are asynchronous. Every crossing goes through `ctm_sync`, the storage of
`ctm_async_fifo` or the reset pin of a reset synchronizer that the other side clears (the FIFOs'
own synchronizers and the endpoint's flush), and carries a maximum datapath delay of one network
period (`set_max_delay -ignore_clock_latency`, which is OpenSTA's form of `-datapath_only`), with
its hold check removed. The timing script checks that no path between two clocks is timed any other
way.

## Results

Each figure names the make target that measured it, in the run of the Release status. The two
`make model` rows come from the Models document, since `model/` has not changed since release 1.0.
The timing
rows of `make timing` are after synthesis, before placement, with ideal clocks and unbuffered resets.

| figure | target | measured | make target |
|---|---|---|---|
| worst setup slack, network clock, slow corner, layout configuration | 0 ps or more at 600 MHz | +456 ps | `make timing` |
| worst setup slack, core clocks, slow corner, layout configuration | 0 ps or more at 600 MHz | +243 ps | `make timing` |
| worst setup slack, tester clock, slow corner, layout configuration | 0 ps or more at 300 MHz | +2420 ps | `make timing` |
| worst setup slack, TCK, slow corner, layout configuration | 0 ps or more at 50 MHz | +5911 ps | `make timing` |
| worst hold slack between flops, both corners, layout configuration | 0 ps or more | +31 ps | `make timing` |
| clock crossings with a maximum delay, layout configuration | every crossing | 3062 endpoints, worst +941 ps | `make timing` |
| cells of the layout configuration | | 235,319 | `make timing` |
| layout of every unit of the layout configuration, routed at both corners | every net routed, no DRC, no negative slack | all 13 units pass, the endpoint on the release 1.2.2 code, the tester port egress on that of release 1.2.1, the run-length decoder and the sequencer on that of release 1.2, and the others on that of release 1.1. The smallest setup slack is +93.4 ps (the endpoint, core clocks, slow corner) and the smallest hold slack +2.6 ps (the host, fast corner) | `make pnr`, `make pnr-endpoint`, `make pnr-tp_egress`, `make pnr-rl_decode`, `make pnr-sequencer`, `make pnr-host` |
| CI run: lint, elab, formal, mutants and tests side by side on 8 cores, then coverage, from a clean clone with an empty HOME | half an hour, and within the 14,400 s of CPU time that two cores give in 7,200 s, with margin | 1857 s beside `make commit-full` at low priority, every check passing, with 14,012 s of CPU time, 3 % under the 14,400 s of two cores, so the margin is missed; on two cores the run would take at least 7,006 s, so the half hour is missed there | `.ci/run` |
| RTL lines and branches run by the tests | 90 % each | 99.4 % of 3,637 lines, 98.6 % of 1,448 branches, 99 of 99 cover points, 4 of 4 cover properties of the decoder | `make coverage` |
| formal proofs | every proof passes | 31 SymbiYosys tasks and 11 Verilator runs pass (`42 passed, 0 failed`), four of the proofs bounded (the hop at DEPTH 4, inside and at the end of a branch, the broadcast root at eight branches, and the run-length decoder at 10 cycles) | `make formal` |
| mutants | every one killed, proved equivalent or waived (at most two) | 113 rows: 103 killed, 8 proved equivalent, 2 waived (`113 passed, 0 failed` on the current design) | `make mutants-ci` |
| synthesized netlist of the `tb_top_smoke` size: smoke test, and every output known after reset from X | both pass | 183,078 cells, `2 passed, 0 failed` | `make gate` |
| cells of the full-size block (136 endpoints, the fabric and the root) | | 3,620,574, of which 7,228 in the run-length decoder | `make synth` |
| worst slack at full size, every clock, both corners | 0 ps or more at the stated clocks, every crossing with a maximum delay | setup +469.7 ps (network clock in the root part, slow corner), +487.2 ps for the core clocks, hold between flops +30.8 ps, 48,886 crossing endpoints with a maximum delay, worst +1006.2 ps in the endpoint and +1326.0 ps in the root | `make synth` |
| signature mode, full-size mixed pattern set with the 128 tiles in signature mode and the cores in compare mode | reported beside the compare-mode figures | payload efficiency 96.41 %, 22,092 tester words against 28,152 in compare mode (78.5 %), 0 empty pulse slots at the scan ports, on seeds 1, 2 and 3 | `make targets-full` |
| the same, CI-sized | reported beside the compare-mode figures | payload efficiency 95.61 %, 4,530 tester words against 5,718 in compare mode (79.2 %), 0 empty pulse slots at the scan ports | `make test` (`tb_top_targets`) |
| shortest distance at which two single-bit errors in two chains cancel in the MISR | reported for every chain pair | 3,281,448 cycles (chain 7, then chain 13), and 2^32 - 1 cycles within one chain | `make misr-distance` |
| broadcast write model | no violation, under 5 minutes | 3.1 million states, 47 s on four threads | `make model` |
| fabric credit model | no violation, under 5 minutes | 186,000 states, 53 s on four threads | `make model` |
| tester words of the mixed pattern set without and with run-length coding, 5 % care bits with zero fill, kyupy's responses with unknown responses masked | reported beside the targets | full size: compare mode 28,152 and 20,574 (ratio 1.37), signature mode 22,092 and 12,366 (1.79), signature mode unmasked 16,026 and 10,264 (1.56). CI-sized: 5,718 and 4,198 (1.36), 4,530 and 2,520 (1.80), 3,294 and 2,036 (1.62) | `make targets-full`, `make test` (`tb_rl_figures`) |
| shift stalls of the stall-target mix with run-length coding, 128 tiles at 200 MHz and four cores at 100 MHz, tester at full rate | 0 | 0 empty pulse slots at the scan ports on seeds 1, 2 and 3 (20,574 tester words), and 0 over the CI-sized and the full-length mix on four tiles and four cores | `make targets-full`, `make test` (`tb_top_rl_targets`) |
| payload efficiency, 128 tiles in broadcast and four cores | at least 94 % | 97.51 % on seeds 1, 2 and 3, 97.27 % in the CI-sized run | `make targets-full`, `make test` (`tb_top_targets`) |
| shift stalls, 128 tiles at 200 MHz and four cores at 100 MHz, tester at full rate, counted at the scan ports | 0 | 0 empty pulse slots on seeds 1, 2 and 3 and in the CI-sized run, equal to the stall count of every endpoint | `make targets-full`, `make test` (`tb_top_targets`) |
| broadcast write to all 136 domains | 64 network cycles plus 4 cycles of the slowest core, 76.1 cycles here | at most 76.0 network cycles (88.0 at the ports) on seeds 1, 2 and 3 and in the CI-sized run | `make targets-full`, `make test` (`tb_top_targets`) |
| the same writes sent one domain at a time | | 8597.1, 8583.1 and 8571.1 network cycles on seeds 1, 2 and 3 | `make targets-full` |
| words per network cycle into the framer of the memory-fed build, first read beat 500 cycles after its request | 1 | 0.990 (missed), 0.9906 on the reader alone | `make test` (`tb_mem_rate`, `tb_axi_rate`) |
| the same, each read burst 500 cycles from its AR handshake to RLAST | 1 | 1.000, and 1.0000 on the reader alone | `make test` (`tb_mem_rate_burst`, `tb_axi_rate_burst`) |
| words per network cycle into the response ring, write response 500 cycles after AW, unload data streaming | | 1.000 at the top level, 1.0000 on the writer alone, 0.8877 with one idle cycle after each 8-word response | `make test` (`tb_mem_ring_rate`, `tb_axi_host`) |
| empty pulse slots at a packet END inside a pattern whose next packet is queued, divider 1 to 3, 16, 8 and 4 chains, SHIFT and RLSHIFT, both builds | 0 | 0, and every stall count equal to the empty slots at the scan ports | `make test` (`tb_top_end_stall`, `tb_top_end_stall_rl`, `tb_mem_end_stall`, `tb_mem_end_stall_rl`) |
| results committed by a good END with nothing queued behind it, after a network reset, NET_SRST, a lost domain or a stopped clock past the bound of the interface specification (Compare), complete and open loads, both builds | kept every time | kept in every case, at full size in the pin-fed build and on the smallest memory-fed build, and at the endpoint; lost in every such case on the RTL of release 1.2.1 | `make commit-full` (`tb_top_commit_reset`, `tb_top_commit_open`, `tb_top_commit_bound`), `make test` (`tb_mem_commit_reset`, `tb_endpoint`) |
| late unload pulses, 16 chains, 200 MHz core clock, return path free, dividers 1 to 4 | 0 | 0 in 200 at each divider | `make test` (`tb_endpoint`) |
| first WRCK pulse after the last scan pulse, WRAP right behind shift data at divider 1 | after it | 6 to 7 core cycles after | `make test` (`tb_ep_core`) |
| shortest phase on a `CLOCK_CELL2` clock pin across WIR updates, functional half periods 2 to 10 ns | half the functional period | 2025 ps, against a shortest half period of 2000 ps (2017 ps in the test-mode phase) | `make test` (`tb_wrapper`) |

The `make test` figures come from the `.ci/run` of the Release status. The two framer rows are the
two readings of the memory-fed target's read latency, and the Known issues document gives the reason for the miss. The
broadcast figure is an upper bound, as Verification (Figures) explains.

The figures of each unit of `make pnr`, and the slack of each clock, the crossings and the cell
count of each part of `make synth`, are in [Verification](doc/verification.rst), section Sign-off
runs.
