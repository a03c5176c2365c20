Known issues
============

This list holds the features not yet built, the targets not met, the tests that fail and the
weaknesses known from tests, reviews and reasoning. ``make test`` reads the failing
tests from the list below and reports them without failing the run.

Failing tests
-------------

Each line names a testbench that fails on the design as it stands, with the reason. Lines of the
form ``:tb_name: reason`` are read by ``make test``.

:tb_mem_rate: the memory-fed reader feeds the framer fewer than one word per network cycle with
   the first read beat 500 cycles after its request (Targets not met).
:tb_axi_rate: the same measurement on the reader alone misses one word per cycle in the same way
   (Targets not met).

Targets not met
---------------

.. list-table::
   :header-rows: 1

   * - target
     - best figure
     - state
   * - memory-fed reader at one word per network cycle with 500 cycles of read latency
     - 0.990 words per cycle into the framer at the top level (``tb_mem_rate``) and 0.9906 on the
       reader alone (``tb_axi_rate``), with the first beat 500 cycles after its request, in the
       ``.ci/run`` of the README's Release status. Full rate holds up to 495
       cycles at the top level and 484 cycles on the reader alone. When each burst is outstanding
       500 cycles in all, from its AR handshake to RLAST, the reader alone gives 1.0000 words per
       cycle (``tb_axi_rate_burst``).
     - missed under the first reading. Eight outstanding bursts of 256 bytes hold 512 words, and
       each burst keeps its slot for its latency plus its 16 beats, so no reader with eight
       outstanding bursts can reach full rate at 500 cycles (design review row 27).
   * - ``.ci/run`` within half an hour, and within the CPU time of two cores with margin
     - 1857 s from a clean clone with an empty HOME on this machine's 8 cores, every check
       passing, with 14,012 s of user and system CPU time, beside ``make commit-full`` at low
       priority (Verification, What was run). Release 1.2.1 took 1182 s with 8,141 s alone on the
       machine. A run with the full-size commit tests in ``make test`` took 2317 s with 18,187 s of
       CPU time alone on the machine, so they were moved to ``make commit-full``.
     - missed on two cores. The CPU time is 3 % under the 14,400 s that two cores give in the CI
       limit of 7,200 s, which is no margin, and on two cores the run would take at least 7,006 s,
       not half an hour. The share that the run beside it took was not measured, and ``.ci/run``
       was not repeated alone after the move. ``tb_top_targets`` took 1,816 s of wall time with its
       build in this run.

The other three targets of the interface specification (Performance) are met by
``make targets-full`` on seeds 1, 2 and 3 (README, Results). The stall margin of the cores rests on
the ATE compiler's estimate of the tile period. The broadcast write passes by 0.1 network cycle in a
measurement that moves in steps of 2 network cycles, and the measured figure is an upper bound
(Verification, Figures).

Features not built or not passing
---------------------------------

Every feature of the interface specification is built, signature compaction and run-length
decompression included. The README's Release status gives the release and its sign-off runs.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - weakness
     - reason and effect
   * - run-length figures
     - the tester word counts come from synthetic stimulus with care bits placed at random at 5 %
       and zero fill, and kyupy's responses hold no unknown values, so only the first load of each
       group is masked as unknown. The stall count with run-length coding at full size comes from
       ``make targets-full`` on three seeds, with the mixed set sent with the ATE's run-length
       option, which codes a SHIFT as an RLSHIFT only where that is shorter.
   * - run-length tests
     - ``tb_top_rlshift_resets`` and ``tb_mem_rlshift_errors`` place a network reset (and, in the
       pin-fed build, a tester reset) after 150 body words of a REPEAT of 239 words, counted by a
       probe bound to the decoder's output ports. Most of that REPEAT goes to a group that no
       endpoint holds, and the token at the reset is inferred from the packet as sent. Their first
       network reset is still placed by time, and nothing shows that its REPEAT of 39 words was
       running. The ``tp_stop_o`` check of ``tb_top_rlshift_resets`` sends its REPEATs to a
       group that no endpoint holds. ``tb_top_rlshift_stop`` sends full-rate REPEATs of 117 words
       to held groups in compare mode, but no port shows that the decoder and the fabric held at
       once, so the test relies on its stimulus for that. ``tb_sequencer`` sends type 14 in the form
       that its model expects from the decoder, so the sequencer and ``ctm_rl_decode`` are checked
       together only by the top-level tests. The hunt's REPEATs of 100 words or more come only from
       the fill lines of its 9 x 200 tiles, in signature mode or in compare mode after a fill load,
       and some seeds have none. An encoding fault can fall on any packet that a line asks for, but
       not on a packet that the compiler adds for a group riding along.
   * - root counts in an owed status answer
     - after a cut the scoreboard accepts the root's link error count with or without that cut until
       the answer arrives, slightly past the moment the answer is built, and after a header error it
       ignores the header error count of every owed root answer. It has no such allowance for the
       lost response and overflow counts, which no test moves while an answer is owed.
   * - counts after a network reset that cuts a pattern start
     - the reset clears the fabric and the queues, so a start that the framer had taken may or may
       not have reached the core side. The model leaves that endpoint's abort and unchecked counts
       unchecked until the next CLEAR or core reset, rather than keeping the two outcomes as a pair.
   * - link events in the memory-fed build
     - the test environment waits for the framer to take every presented word before a link event
       only in the pin-fed build. The memory-fed environment keeps fixed waits before its events,
       and no test checks whether the reader still holds words when they fall.
   * - reset sweep of the hunt
     - the fixed-time rounds of ``tb_top_hunt_reset_cut`` reach a tile's shift, LAUNCH and capture
       handshake only at endpoint 1, the slowest short tile on seed 1, and reset the other short
       tiles after their handshake has completed. Each 9 x 200 tile gets 46 rounds of its own with
       the reset placed on its own last shift pulse, and the other 9 x 200 tile is left out of
       them, so the pair is not swept as a broadcast group. The sweep takes 100 s with coverage.
   * - run-length decoder proof
     - the ``rl_decode`` proof is bounded at 10 cycles with a history of 4 words and a 3-bit count.
       With 4 words the history has one candidate group, so the second-stage select and the
       first-stage reads of entries 4 to 31 are checked by simulation only.
   * - decoder paths past the per-cycle budget
     - the first history stage follows the control-word checks, and E - 2G passes through the body
       count's decrement in the cycle that word 0 is accepted, so two paths hold more than one add
       or select. ``make synth`` and ``make pnr-rl_decode`` time them (README, Release status).
   * - cover properties
     - ``make coverage`` judges the cover properties of ``ctm_rl_decode`` only. Those of the other
       modules are counted in ``build/coverage/properties.txt`` and not judged.
   * - mutants of type 14
     - one row (M108) lies on the sequencer lines changed for type 14, and none on the decoder
       instance in ``ctm_core``, which has no line that an operator faults. The type 14 length rule
       spans two lines, which ``scripts/draw_mutants.sh`` does not read as one statement, so it has
       no row.
   * - run-length checker inputs
     - ``tb_top_rlshift_log`` checks the RLSHIFT log of ``rlshift.tam`` in ``make test``, and the
       logs of ``tb_top_rlshift_errors``, ``tb_top_rlshift_resets`` and the hunt were checked by
       hand (Verification, Packets from the ATE compiler). The code of a faulty packet comes from
       the compiler's table of injections and its endpoint words from the reference model's
       decoder, so the checker meets the RTL decoder only through what the tests check at the
       ports. RLSHIFT packets cut by a network reset or NET_SRST, and those whose type an injection
       changed, are logged as comments and not checked. The memory-fed tests were not run with the
       log.
   * - decoder bypass
     - outside an RLSHIFT, a beat that finds the decoder's buffer empty passes to the sequencer in
       the cycle that it arrives, so there is one combinational path from the framer's output
       registers through the decoder to the sequencer. A testbench that drives the decoder's input
       and samples its output in one time step can race it.
   * - SIGN in mid-pattern
     - a SIGN waits for the shift and compare pipelines to drain, and no command is dispatched from
       its take until its completion has been written. A SIGN between the shift cycles of a pattern
       therefore leaves at least six core cycles without a pulse, more while the response queue is
       full. The stall target of the interface specification is measured without SIGNs inside
       patterns.
   * - signature tests
     - no proof covers the MISR or SIGN execution on the core side. ``tb_misr`` tests the MISR
       against its own model, and ``tb_ep_core``, ``tb_endpoint`` and the top-level signature tests
       check every verdict against a model. The top-level signature tests run on the CI fabric
       (four tiles and two cores), apart from the signature run of ``tb_top_targets`` (signature
       mode at full size). The mutant table holds 24 rows on the
       signature logic, and 10 more on the endpoint lines changed for release 1.1.1. The assertion
       ``misr_moves_on_sample_or_sign`` sits in ``ctm_ep_sign`` and sees only the step that it is
       given, so mutant M073 is killed by the SIGN answers of ``tb_ep_core`` rather than by an
       assertion. The dispatcher assertions of ``ctm_ep_core`` rest on the busy flag of
       ``ctm_ep_sign``, so they would not catch a busy flag that ends too early.
   * - environment of the SIGN ownership proof
     - the proof has no WRAP queries and offers no core word while the domain is down. After a
       heartbeat time-out the core side's response queue can still hold words until the flush
       clears it, and those cycles are not covered. The harness reads the unit's missed check
       pulse, query queue, assembly state and send flags by name, and the assembly states by their
       encoding. It also counts a completion without REPORT by the unit's own rule (the domain is
       still up two cycles after the last word). A renamed signal, a reordered state or a change
       to the timing of that rule makes the proof fail until the harness is updated.
   * - missed check at a clean completion
     - ``ctm_ep_rsp`` counts a missed check for the completion of a SIGN that was taken whole less
       than one network cycle before a core reset, as it does for a torn one, because it cannot
       tell the two apart. The reset clears that SIGN's verdict, so the SIGN still ends in exactly
       one outcome. ``tb_ep_sign_reset`` forces torn words into the unit's inputs, because a
       simulation without delays cannot tear them.
   * - failed checks in the drawn hunt programs
     - the drawn programs of the four ``tb_top_hunt`` folders reach a failed signature check twice
       and a SIGN_RSP with code 1 once, on their ``make test`` seeds. A change to the signature
       draws can leave either cover point unhit.
   * - hold slack on ports before layout
     - ``make timing`` and ``make synth`` report negative hold slack on ports, because the
       constraints give the ports a hold window of 83 ps against the ideal clock, which the flops
       next to them cannot meet before layout. ``make synth`` shows it at both corners
       (Verification, Sign-off runs). Between flops every clock meets hold. After layout every unit
       of ``make pnr`` meets hold at both corners, ports included.
   * - timing of resets
     - before layout, ``make timing`` and ``make synth`` use ideal clocks and unbuffered resets and
       check no recovery or removal. After layout the reset ports of every unit are false paths. A
       reset that reaches a unit already synchronized, such as the network reset, comes from the
       reset synchronizers and reset gates of ``ctm_top_pin`` and ``ctm_top_mem``, which are not
       laid out, so its release at the unit's flops is not timed anywhere.
   * - paths between the full-size parts
     - ``make synth`` times the endpoint, the fabric and the root apart, so a path from one part into
       another is checked only against the port budget of 20 % of the period on each side. The
       layout configuration, which is one netlist, has every such path.
   * - Gray code skew
     - OpenSTA has no bus skew check. The skew between the bits of a Gray-coded pointer or counter is
       bounded only by their common maximum delay of one network period, with no minimum.
   * - clock pin switching rules
     - a two-bit cell with ``CLOCK_CELL2`` set is glitch-free only under the rules of the interface
       specification (Core wrapper, Clock pins), which the hardware does not enforce. A running
       functional clock must complete five periods within ``STOP_PULSES`` WRCK pulses, and no WIR
       update or UpdateWR may come within five functional periods of a move. The cell cannot tell a
       slow clock from a stopped one. WRSTN can cut the phase in which it falls short, and the top
       pin monitor leaves that phase out.
   * - two-bit cells without ``CLOCK_CELL2``
     - keep the plain output mux, so a clock pin left on such a cell can still glitch at a WIR
       update.
   * - clock pin at the top level
     - ``tb_top_lifo_clock`` runs the LIFO's functional clock at one period (7318 ps) and never stops
       it, and the other top-level tests tie it low. Stopping and restarting a running clock is
       checked in ``tb_wrapper`` and in the wrapper proof only.
   * - capture on a clock pin
     - a ``CLOCK_CELL2`` cell samples its functional clock at a capture, as any two-bit cell
       samples its input. With the clock running the sample is asynchronous to WRCK, so the captured
       bit is unknown and the primary flop can go metastable. It has a whole WRCK period to settle
       before the next cell samples it, so only that bit of WRAP_DATA is affected. The interface
       specification (Core wrapper, Clock pins) states that the bit is unknown. The tests capture a
       clock pin only with the clock stopped, or treat the bit as unknown.
   * - wrapper cells in test mode
     - ``test_mode_i`` forces only the clock pins. Input, output and mode pin cells still follow the
       WIR, so their outputs can change when a scan load of the block changes the wrapper's own
       flops.
   * - ``one_path_on_wrck`` sampling
     - this assertion of the clock pin cell samples at WRCK edges, so where WRCK rises together with
       the functional clock it sees only the low phase and cannot fail. The test-mode assertions are
       clocked by the functional clock for this reason.
   * - clock merge cell
     - that one AO22 cell gives at most one output edge when one input changes is a property of the
       cell. No gate-level simulation checks it.
   * - writer buffer read
     - the writer's W register loads through a 32-to-1 select of 128-bit rows, more than the one
       8-way select per stage of the timing budget. The routed host meets setup with
       +388.1 ps at the slow corner (``make pnr-host``), so the select is left as it is.
   * - stopped ring
     - after a write error the egress, and through it the return lane, is held until you write
       RING_BASE or RING_SIZE or reset the network. Responses taken but not yet published when the
       error came are lost.
   * - early close under load
     - with four or more bursts outstanding, the last response of a program can wait up to one
       write latency before its burst is written.
   * - root counters in the memory-fed build
     - the STATUS register gives only the TAM_STATUS summary. The full 16-bit root counters are read
       with a STATUS packet that has ROOT set.
   * - wrapper timing at the top level
     - the reference model of the top-level tests does not model WRCK timing. Pulse spacing and the
       lead of ``wrstn_o`` before the first pulse are checked by ``tb_ep_core`` and by assertions, and
       the pin monitors of the top-level harness check only that no wrapper control changes at a WRCK
       edge and that scan and WRCK pulses keep the order of the model.
   * - return path share of far endpoints
     - each hop merges its own endpoint with the hops behind it by round robin, so when the return
       path is saturated hop h gets about 1/2^(h+1) of its branch. A long unload from a near endpoint
       delays the responses of far endpoints until it ends. Nothing is lost and nothing deadlocks.
   * - heartbeat timeout and slow clocks
     - the domain flush is asserted asynchronously once the heartbeat is lost. A core clock slower
       than EP_TIMEOUT covers (10 MHz at its reset value of 256 network cycles) is taken for
       stopped, and the asynchronous flush can then meet one of its edges. Raise EP_TIMEOUT for
       such a core.
   * - FIFO outputs under a one-sided reset
     - every consumer of a FIFO output that the other side's reset can change takes it through a
       flop of its own, or confirms it at the next edge, as the Microarchitecture document
       lists (Clock crossings). Each such flop must settle within one period. The races
       cannot be provoked in zero-delay simulation, so the fixes rest on reading and on the
       assertions that state each invariant, and no CDC or RDC tool has checked them.
       ``tb_mem_host`` asserts the AXI reset 1 ps after an edge, so a reset that lands on the edge
       itself is not simulated.
   * - storage of the endpoint
     - the command queue of 32 entries of 52 bits in flops is the largest part of the endpoint, and
       the assembly buffer of ``ctm_ep_rsp`` is kept so that responses stay whole when the core
       domain goes down (Microarchitecture, Command queue). The layout configuration is past what
       the layout flow routes here as one block.
   * - aborts after a network reset with an unconfirmed launch
     - when a program resets the network before an endpoint has answered a command sent after its
       last LAUNCH, the reference model cannot tell whether that pattern was captured or aborted.
       It then stops checking the endpoint's abort count and allows its capture count to fall short
       by the captures that the reset could have dropped. ``egress_reset.tam`` confirms each launch
       with a status answer first, so its checks stay exact.
   * - commits across flushes
     - only the three ``tb_top_commit_*`` tests set the model's ``timed_commits``. In the other
       tests the model takes a commit as reached at once, so a flush early enough to drop one, which
       the interface specification (Compare) allows, would fail them. The three tests time each
       flush from the last scan pulse, which comes one core cycle after the endpoint has executed
       its last shift cycle, so their flush at the bound lies one core cycle past it. They stop the
       clock of tile 41 alone, run the idle endpoints at 50 MHz on one phase, and take a domain as
       up 512 network cycles after a reset or a clock start, a figure derived from the heartbeat
       timeout rather than stated in the specification.
   * - network input model of the unit layouts
     - a unit's network inputs are timed as if the neighbour's network flops were clocked at the
       latency of this unit's own ungated network flops, as one balanced tree would give in the
       block. Each unit layout has its own tree, so skew between units is not checked, and only
       the clock-to-port part (at least 11 ps) of what a neighbour's input assumes is checked at the
       driving unit. Output minimum delays are still 83 ps against the ideal clock.
   * - read timing of the macro model
     - the 218 ps read clock-to-output time of the register file macros is checked by static timing
       only, not by the simulation model in ``dv/models``.
   * - bounded and narrowed proofs
     - ``make formal`` proves the hop at DEPTH 4 only to 20 solver steps and the broadcast root at
       eight branches only to 12 cycles, and several proofs compare only some data bits or run at
       reduced sizes (Verification, Formal). The hop's return path is not proved.
   * - formal time limit
     - the asynchronous FIFO proof took 607 s at a load of about 25. The limit of ``make formal`` is
       1800 s, and a heavily loaded run can still time a proof out, which counts as a failure.
   * - mutant proofs
     - the M014 invariant names every flop of the tester port egress and of its FIFO, so a renamed
       flop makes the proof fail until it is updated. The M027 and M028 miters assume that flops
       without a reset power up alike in both copies and that the network side never sends a SHIFT
       request, and their invariant names every slicer flop in the same way. They hold the slicer at
       its default width of five bits for the free queue count, where ``ctm_endpoint`` gives it six,
       so the count of an empty queue (32) is not among their inputs. The M045 invariant
       names every flop of the ring writer, the M074 invariant every flop and latch of the core
       side and the M090 invariant every flop of the sequencer. The M090 invariant also reads the
       sequencer's state, step and kind by their encodings. The six proofs are SymbiYosys miters
       written for their rows, not eqy or mcy runs, so each rests on its own miter and invariant.
       The eqy checks of M110 and M117 leave chosen nets out of the matched points. The M117 check
       repeats the wiring of the slicer and the commit stage in ``ctm_endpoint`` and their
       parameters in a wrapper of its own, so a change of that wiring must be copied into it.
   * - mutants in the top level
     - no row of the mutant table lies in ``rtl/top``. These modules mostly connect the units, and
       the only line there that ``scripts/draw_mutants.sh`` can fault is the network reset gate of
       ``ctm_top_mem``, which was not among the six lines drawn over ``rtl/fabric`` and
       ``rtl/top``.
   * - coverage of the full-size tests
     - ``tb_top_targets`` and ``tb_top_commit_reset`` are built without coverage (``no_coverage``
       in their folders), so the coverage figure comes from the smaller tests alone. The three
       full-size commit tests run in ``make commit-full``, outside CI.
   * - unload at equal clocks
     - with the core clock as fast as the network clock, an unload of 16 chains at divider 1 fills a
       chunk in 10 network cycles against the 13 that the endpoint needs to send it, so some pulses
       come late. ``tb_endpoint`` checks dividers 1 to 4 with a 200 MHz core clock and divider 3 at
       equal clocks, with no late pulse. Dividers 1 and 2 at equal clocks are not measured.
   * - repeated code
     - both top-level harnesses still map the same endpoint ports into ``ctm_tb_endpoints``, and
       ``ctm_tb_top`` and ``ctm_tb_top_mem`` repeat their parameter headers, because sharing them
       would need a macro or parameters in the module body. ``tb_top_targets`` keeps its own module
       for its sequence of runs, ``tb_top_wrap_behind`` for its layout of 16 chains and per-core clock
       periods, and ``tb_top_hunt`` for its clock draw, so the three repeat the instance of
       ``ctm_tb_harness``. Their chain layouts come from ``banded_chains``, ``banded_lengths`` and
       ``set_layout`` of the environment package, and ``tb_top_hunt`` and ``tb_fabric_ep`` draw from
       ``ctm_random``. The ATE model, the tester clock pauses, the AXI memory and the APB driver keep
       their own xorshift step. The Gray-code helpers of ``ctm_async_fifo``, ``ctm_tp_ingress`` and
       ``ctm_tp_egress`` are left as they are, ``tb_tap_resets`` repeats the JTAG tasks of
       ``tb_tap``, the wrapper proof's testbench keeps its own closing block, and the gate-level
       shell repeats the port list of ``ctm_top_pin`` to wrap the netlist. The harness of the shift
       control proof repeats the command buffer of ``ctm_ep_core`` that feeds the shift control, so
       a change there must be made in both, and the AXI writer and reader repeat the shape of their
       channel registers.
   * - zero-cycle unload in the endpoint testbench
     - the unit model of ``tb_endpoint`` expects an answer to an UNLOAD of zero cycles, which the
       interface specification (Unload) rules out. ``tb_endpoint`` never sends one, so its runs are
       not affected.
   * - testbench lint
     - the testbenches are linted with Verilator ``-Wall`` in ``make lint``, with the waivers and
       reasons in ``dv/lint_waivers.vlt``, but not with slang. The top-level testbenches that are
       only the shared harness with other parameters are not linted one by one, and most waivers
       of the environment and the unit testbenches cover a whole rule per file. ``gate_smoke`` is
       linted against a stand-in for the netlist, so the netlist and the cell models are not
       linted. The testbenches are linted with the assertions compiled in, so SYNCASYNCNET is
       waived for all of their code.
   * - reset use in lint
     - SYNCASYNCNET is checked only in the passes with ``SYNTHESIS`` defined, because the
       assertions' disable conditions trigger it on every reset. Its waivers name the side resets
       of ``ctm_async_fifo`` and ``trst_hold_n`` of ``ctm_tap``, so a new register that takes the
       up flag, ready, valid, free or fill of a FIFO, or the stretched TRST, as data passes
       unreported and must be added to Microarchitecture (Clock crossings) by hand. Verilator
       reports a reset only when a flop without it in its sensitivity list reads it. A flop that
       reads its own asynchronous reset as data passes, as a copy of ``ctm_wby`` that gated its
       shifted bit with ``wrstn_i`` showed.
   * - known values
     - Verilator simulates two states, so no assertion checks that an address, an enable or read
       data of ``ctm_ram_1r1w`` is known. Its read data is checked against a model of the written
       rows instead.
   * - clock checks between edges
     - the assertions of ``ctm_sync``, ``ctm_clock_gate`` and ``ctm_clock_merge`` sample at the edges
       of their own clock, so a glitch that starts and ends within one phase is not seen.
   * - gate-level smoke test
     - ``gate_smoke`` replaces each cell but the clock gate by its Liberty function, because
       Verilator did not finish on the platform's Verilog cell models at this size. Only the Icarus
       reset check runs on the cell models.
   * - order of scan and WRCK pulses around resets
     - the order check stops for an endpoint after a reset, a domain loss or a WRAP sent while the
       domain may be coming back up, and restarts at the next ``wait idle``. The order in those
       windows is checked only by the design's assertions.
   * - scan-port stall monitor
     - the monitor of each endpoint tells patterns apart only by their pulse count and by
       ``scan_en_o`` falling. After an abort that leaves scan enable high, or an unload inside an
       open pattern, its list of announced patterns can fall out of step with the ports, so only
       tests without such events (the target runs and the END marker tests) check its totals and
       its slot grid. Unloads are followed but not measured, and patterns that the memory-fed
       directed tests send through the ATE model directly are not announced and not measured.
   * - fields left open by the model
     - the scoreboard ignores the stall count outside the target runs and the END marker tests,
       the dropped count of a domain
       that has been down, and, after a cut or a network reset, the root's count of words accepted
       by the framer.
   * - missed checks of SIGNs dropped at a down domain
     - a SIGN with CHECK set that arrives while the domain is down is counted as missed when its
       entry reaches the head of the outstanding list of ``ctm_ep_rsp``, after the queries ahead of
       it are answered. If the domain comes back up and a CLEAR reaches the endpoint before that,
       the count is taken after the clear, as for a SIGN retired by a loss of domain.
   * - domain loss inside a SIGN completion
     - ``tb_endpoint`` never takes the domain down between the header and the data word of a SIGN
       completion, so it does not reach the branch of ``ctm_ep_rsp`` that leaves such a completion
       for the local answer (line coverage of its seed 1 run). The same holds there for status
       answers and unload chunks. The coverage of the other tests was not read for this branch.
   * - owed SIGNs without REPORT in the endpoint testbench
     - the core side answers such a SIGN with nothing that leaves the endpoint, so the unit model of
       ``tb_endpoint`` takes it as executed once a later response arrives or the test waits for its
       responses. The directed cases that take a domain down with such a SIGN keep it behind slow
       shift data, so that it cannot have executed.
   * - pattern start with the last pattern open
     - the interface specification (Where requests meet) now gives the outcome, and the unit
       models of ``tb_ep_core`` and ``tb_endpoint`` and the ``ep_shift`` proof follow it. The unit
       model of ``tb_endpoint`` still stops checking the counts after such a start, because it was
       written before the specification said that the replaced pattern counts no abort.
   * - runs outside the make targets
     - the reader rate on the macro models and the ``targets_tiles.tam`` and ``targets_cores.tam``
       programs are run by hand only.
   * - SIGNs retired by a domain loss
     - the model takes a SIGN as completed only when an answer of the same endpoint to it or to a
       later command has arrived. Every other SIGN may count a missed check at a domain loss or
       core reset, so a design that counts a miss for a SIGN with CHECK and no REPORT that completed
       long before the loss passes. Programs that check the missed count exactly must follow such a
       SIGN with a STATUS and ``wait idle`` before they stop the clock.
   * - missed checks around a CLEAR
     - the model accepts a missed check count of the misses still uncounted when a CLEAR reaches an
       up endpoint, or zero, because the specification does not say when the network side counts
       the miss of a SIGN that it drops or retires while answers are owed ahead of it.
   * - expected signatures of the ATE compiler
     - the compiler enters a group's load only when the group launched a pattern before it, and
       does not follow aborts, unloads or domain losses. The check of an interval with an abort, a
       domain loss or an unload is void in the model and in the design, so the expected value sent
       with it has no effect. The compiler does not warn when a program checks an interval that
       cannot pass.
   * - one MISR function
     - the ATE compiler and the reference model step the signature with the same function, which
       only the worked example of the interface specification checks at the start of each test. The
       design's MISR is written apart from both.
   * - scan-out noise after a reset
     - the model writes noise only while it knows the scan pulse count, but a tile model holds the
       noise of its next pulse from its last pulse. After a network reset or domain loss that value
       can reach the first pulse of the next load, which starts with chain-valid clear, so neither
       its compares nor its signature use it. An unload right after such an event can return it,
       where the model leaves the unload data unknown in any case.
   * - signature mode at full size
     - only the signature run of ``tb_top_targets`` puts the 128 tiles in signature mode. Every tile
       there has the good response and every check must pass, so no full-size test puts noise on
       masked bits, a defect in a tile or a void or missed check on the 128 tiles.
       ``tb_top_sign_bcast`` runs those cases on the four tiles of the CI fabric, because a second
       full-size simulator beside that of ``tb_top_targets`` does not fit the CI time. The
       simulator of the full-size commit tests runs in ``make commit-full`` for the same reason.
   * - SIGN behind a response mode change
     - ``tb_top_sign_meet`` changes the response mode of the tiles while a SIGN waits behind 24
       shift cycles at divider 32, and relies on timing for the SIGN to be still queued when the
       write lands, because no port shows the queue. A design that stepped the queued cycles in the
       mode that EP_SHAPE holds after the write would be caught only while those cycles wait.
   * - unlisted bits of a SIGN
     - the interface specification (SIGN) gives no rule for bits 29:16 of word 0 and bits 31:16
       of word 1, and no top-level test sets them. ``tb_sequencer`` sends them random.
   * - core reset with shift data queued
     - no port shows how many of the shift cycles queued at a core reset pulsed before the flush.
       After a core reset behind shift data or a launch that no answer has confirmed, the model
       checks the tile's scan pulse and capture counts against a range for the rest of the test,
       and it writes no more noise for that endpoint and leaves the order of its scan and WRCK
       pulses unchecked. The range reaches down by every cycle and launch sent since the last
       answer, so a design that flushes cycles it had already taken passes too.
   * - verdict after a SIGN that may have been dropped
     - the model leaves the void flag and the MISR unknown after a SIGN sent while a domain may
       still be coming back up, until the next load in a signature mode, which starts with
       chain-valid clear and sets the flag. A second SIGN sent before any such load accepts pass,
       fail or void, and the first failure then stays unknown until a CLEAR, although the answer to
       the first SIGN, when it has REPORT set, shows whether it was dropped. The model predicts
       both before either answer arrives. No test sends two SIGNs in that order.
   * - abort and unchecked counts after a network reset behind a held first pulse
     - an endpoint holds the first pulse of an incomplete pattern until the rest arrives or its
       queue has not grown for 64 pulse slots. The abort of a pattern cut by a tester reset and the
       start of the next pattern then wait in the queue behind its data, and a network reset in
       that time drops them before the core side counts them. The endpoint reports one abort and
       one unchecked load fewer than the packets give (seed 93 of ``tb_top_hunt_weighted``, and
       the last case of ``resets.tam``). The interface specification does not say whether such
       queued markers count, so the reference model stops checking the endpoint's abort and
       unchecked counts from that reset until the next CLEAR, unless an answer to a later command
       has confirmed the markers first.
   * - CLEAR at a stopped clock left open
     - the reference model accepts both missed check counts after a CLEAR sent before the endpoint
       has found a stopped clock, and keeps the one that the first answer telling them apart shows.
       A status answer that may come from a restarted domain still coming up is checked against one
       range that spans both counts. A second clock stop before that answer opens no new window, so
       the model takes a CLEAR sent behind it as missed.
   * - signature cover points of the hunt
     - ``tb_top_hunt`` counts the response mode at a load, the SIGN_RSP codes, the missed checks and
       the events that set a void flag from the reference model's state around each program line.
       A SIGN_RSP code is counted when the model predicts it, and a void flag is put down to the
       kind of line that set it, so a line that carries two events (a SHIFT with a CRC error that
       also starts a load with chain-valid clear) counts only one of them. No directed test counts
       these points, because the model does not.
   * - opening of later intervals in the hunt
     - ``tb_top_hunt`` opens only the first interval of each signature group correctly. After a
       regroup, a reset, an abort or a lost domain its SIGN packets fall where the draw puts them,
       so many later checks are void by design and the share of checks that pass or fail depends
       on the seed.
   * - expected signatures in the efficiency
     - the ATE compiler counts no payload bits in a SIGN packet, so ``tb_top_targets`` adds 32
       expected bits for each SIGN line with CHECK set inside the window of its program. A SIGN
       line that names groups with different expected signatures compiles into several packets and
       would be undercounted. The programs of the targets run name one group per SIGN.
   * - commit of a packed entry after a pattern ends inside it
     - the shift control executes the commit that a packed entry carries at lane 0. A pattern that
       ended inside a packed entry would leave the lane index on a later lane, and a flagged packed
       entry taken next without a live pattern would then not commit. The slicer never sends such
       an entry, because it ends every pattern on whole entries, and the proof of
       ``ctm_ep_shift`` leaves this one commit unchecked.
   * - proofs of the commit flag
     - the proofs of ``ctm_ep_shift`` model the core side's offer of a good END ahead of a flagged
       command in their queue model, and no proof covers the compare unit taking a commit and a
       sample in one event. ``tb_ep_core`` and mutant M111 cover both in simulation.
   * - stall counts around a pattern closed early
     - the slot in which a LAUNCH, ABORT or bad END closes a pattern that is not fully shifted
       counts as a stall. ``tb_ep_core`` allows up to 4 / divider such slots after an early close,
       and the scan-port monitor stops at a pattern's last pulse, so trailing slots of a pattern
       that is fully shifted are checked only by the proof.
   * - stall counts during an unload in the endpoint testbench
     - ``tb_endpoint`` cannot tell unload pulses from pattern pulses on the pins, so it stops
       counting empty slots while an unload meets an open pattern and only requires that the
       status adds no stall there.
   * - lost responses after a tester reset at the top level
     - the environment leaves the lost response count open after a tester reset placed by a link
       event. ``tb_top_rsp_reset`` checks it by placing each reset from the words that its
       receiver has taken, and clears the count with a network reset before each round, so a count
       built up over several tester resets is checked only in ``tb_tp_port``. Responses that
       arrive whole after a tester reset are accepted, because the ports do not show which ones
       were still in the output queue.
   * - skip condition of the commit stage
     - ``skip_end`` of ``ctm_ep_commit`` requires both no uncommitted entry and no held commit,
       although a commit is held only while an uncommitted entry is remembered, so the second term
       adds nothing. The commit stage proof shows this, because a copy without the term passes it.
       The term was left in, because the released layout was made with it.
   * - EP_LENGTH 0
     - the interface specification (Registers) gives EP_LENGTH a range of 1 to 65535, and 0 is its
       reset value. A pattern start with EP_LENGTH 0 opens a pattern of no shift cycles, so the
       endpoint pulses nothing, sets chain-valid at the LAUNCH and counts one unchecked load in
       compare mode, while the reference model takes the length as 1. No test sends it (design
       review row 89).
   * - size of the slicer
     - ``ctm_ep_slicer`` has 602 lines that are not comments, with its declarations and
       assertions, at the guide of about 600 lines of logic for one module.
