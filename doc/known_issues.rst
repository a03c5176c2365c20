Known issues
============

This list holds every feature that is not built yet, every target that is not met, every test that
fails and every weakness found by a probe, a review or by reasoning. ``make test`` reads the failing
tests from the list below and reports them without failing the run.

Failing tests
-------------

Each line names a testbench that fails on the design as it stands, with the reason. Lines of the
form ``:tb_name: reason`` are read by ``make test``.

:tb_mem_rate: with the first read beat 500 network cycles after its request, the memory-fed
   reader feeds the framer 0.973 words per cycle (``tb_mem_host`` with ``+programs=stream``), not the
   one word per cycle that the requirements ask. Eight outstanding bursts of 64 words cover at most
   512 cycles, which at 500 cycles of latency leaves no room for the burst itself (design review
   row 10).
:tb_axi_rate: the same measurement on the reader alone (``tb_axi_host`` with ``+rate``) gives
   0.9906 words per cycle at 500 cycles and full rate up to 495 cycles.

Targets not met
---------------

.. list-table::
   :header-rows: 1

   * - target
     - best figure
     - state
   * - memory-fed reader at one word per network cycle with 500 cycles of read latency
     - 0.973 words per cycle at the top level (``tb_mem_rate``) and 0.9906 on the reader alone
       (``tb_axi_rate``), with the first beat 500 cycles after its request. Full rate on the reader
       alone up to 495 cycles.
     - missed. Eight outstanding bursts of 256 bytes hold 512 words, and each burst keeps its slot
       for its latency plus its 16 beats, so no reader within the requirements' eight bursts can
       reach full rate at 500 cycles (design review row 27). The top-level figure is lower by about
       nine cycles per burst, and the cause of that difference was not found.

The three targets of the requirements' Targets list are met in the last runs. The stall target was
missed with up to 317 stalls per endpoint over the full mixed set until the changes of design review
row 26. ``make targets-full`` (seed 1) now counts no stall. Only seed 1 was run at full size, and
the stall margin of the cores rests on the ATE compiler's estimate of the tile period (see the
first-pulse hold below).

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - feature
     - state
   * - ``coverage`` and ``formal`` make targets
     - not built. Every unit now runs at the top level, so they are the next checks to add to CI.
   * - ``make pnr``
     - not run. The layout configuration's cell count, given in the README, is past what the flow
       routes in the time available here.
   * - gate-level test of the synthesized netlist in Icarus, started from X
     - not run.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - weakness
     - reason and effect
   * - hold slack on output ports
     - ``make timing`` reports negative hold slack at the fast corner on output ports only, because
       the constraints ask for an external hold time and the flops drive the ports directly. The
       layout flow's hold repair is expected to fix it, and has not been run.
   * - timing before layout
     - the setup slacks of ``make timing`` and ``make synth`` use ideal clocks and unbuffered resets.
       Recovery and removal are not checked.
   * - paths between the full-size parts
     - ``make synth`` times the endpoint, the fabric and the root apart, so a path from one part into
       another is checked only against the port budget of 20 % of the period on each side. The
       layout configuration, which is one netlist, has every such path.
   * - Gray code skew
     - OpenSTA has no bus skew check. The skew between the bits of a Gray-coded pointer or counter is
       bounded only by their common maximum delay of one network period, with no minimum.
   * - wrapper cell output on a clock pin
     - a cell's output switches from its functional input to its update value through a two-input
       mux when a new instruction is updated. On a clock pin both inputs can be 1 at the switch, and
       the mux can then glitch. Integrators must hold the functional clock low, or the core idle,
       while the WIR is updated.
   * - wrapper operation after shift data
     - the core side starts a wrapper operation once the shift control is idle, without waiting for
       its pipeline to finish the last pulse of the shift data ahead of it. The first WRCK pulse
       comes at least three core cycles later, which is believed to cover that pipeline, but no test
       or assertion checks the order of the two pins.
   * - response ring writes
     - the writer issues every ring write as a single beat, with at most eight outstanding. With 500
       cycles of write latency that is about eight beats per 500 cycles, so responses and unloads
       that exceed this rate backpressure the egress and, through it, the lane.
   * - root counters in the memory-fed build
     - the STATUS register gives only the TAM_STATUS summary. The full 16-bit root counters are read
       with a STATUS packet that has ROOT set.
   * - wrapper timing at the top level
     - the reference model of the top-level tests does not model WRCK timing. Pulse spacing and the
       lead of ``wrstn_o`` before the first pulse are checked by ``tb_ep_core`` and by assertions, and
       the pin monitor of the top-level harness checks only that no wrapper control changes at a WRCK
       edge.
   * - return path share of far endpoints
     - each hop merges its own endpoint with the hops behind it by round robin, so when the return
       path is saturated hop h gets about 1/2^(h+1) of its branch. A long unload from a near endpoint
       delays the responses of far endpoints until it ends. Nothing is lost and nothing deadlocks.
   * - heartbeat timeout and slow clocks
     - the domain flush is asserted asynchronously once the heartbeat is lost. A core clock slower
       than the timeout covers (10 MHz at the default of 256 network cycles) is taken for stopped,
       and the asynchronous flush can then meet one of its edges.
   * - first-pulse hold
     - the hold also ends after 64 core cycles without the queue growing, so a pattern that is fed
       slower than that still starts early and can stall. At a 600 MHz core clock that is 107 ns,
       which a tile launch gap on the shared lane exceeds. In the full mixed set the cores' second
       and third patterns start with about 7 of the 16 entries that their hold asks for, and their
       margin against an underestimated launch gap is that much smaller. Counting the wait in pulse
       slots instead of core cycles would remove this.
   * - queue crossings under a one-sided reset
     - when one side of an asynchronous FIFO resets, the other side's valid or ready changes at a
       time unrelated to its clock. The units were written to register these signals before use,
       but no CDC tool has checked the crossings and the consumers were not reviewed one by one.
   * - test mode inside the FIFOs
     - the reset synchronizers inside ``ctm_async_fifo`` are not bypassed by ``test_mode_i``.
   * - surviving mutants M014, M027 and M028
     - each survives its catching test and is believed equivalent, with the argument given in
       ``dv/mutants/survivors.tsv``. No proof by eqy or mcy was completed, so they stand as open
       rows. M003 and M010 are the two waived survivors.
   * - storage that could be smaller
     - ``make synth`` shows the command queue at 35 % of the endpoint's cells (32 entries of 52 bits
       in flops), a 7-word response assembly buffer in ``ctm_ep_rsp`` beside the 8-entry response
       queue (about 1,000 to 1,500 cells per endpoint), and a slicer accumulator of 128 bits where
       about 80 would do. None of these was changed, so the layout configuration stays at about
       254,000 cells.
   * - repeated code
     - the tile and clock controller wiring of ``ctm_tb_harness`` and ``ctm_tb_harness_mem`` is the
       same code twice, and so are the wrapper, core model and monitor instances of the two core
       kinds in ``ctm_tb_wrapped_core``. The Gray-code helpers
       of ``ctm_async_fifo``, ``ctm_tp_ingress`` and ``ctm_tp_egress`` and the near-identical
       top-level testbench wrappers are also left as they are.
   * - testbench lint
     - the testbenches build with Verilator's lint and style warnings off, and are not linted with
       ``-Wall`` or slang.
