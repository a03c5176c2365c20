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
   reader feeds the framer 0.990 words per cycle (``tb_mem_host`` with ``+programs=stream``), not the
   one word per cycle that the requirements ask. Eight outstanding bursts of 64 words cover at most
   512 cycles, which at 500 cycles of latency leaves no room for the burst itself (design review
   rows 10 and 27).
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
     - 0.990 words per cycle into the framer at the top level (``tb_mem_rate``) and 0.9906 on the
       reader alone (``tb_axi_rate``), with the first beat 500 cycles after its request. Full rate up
       to 495 cycles, at the top level and on the reader alone.
     - missed. Eight outstanding bursts of 256 bytes hold 512 words, and each burst keeps its slot
       for its latency plus its 16 beats, so no reader within the requirements' eight bursts can
       reach full rate at 500 cycles (design review row 27).

The three targets of the requirements' Targets list are met in the last runs. The stall target was
missed with up to 317 stalls per endpoint over the full mixed set until the changes of design review
row 26. ``make targets-full`` (seed 1) now counts no stall. Only seed 1 was run at full size, and
the stall margin of the cores rests on the ATE compiler's estimate of the tile period.

Features not built or not passing
---------------------------------

.. list-table::
   :header-rows: 1

   * - feature
     - state
   * - ``make pnr``
     - fails. On the design before the storage rows were clock-gated, eight of the eleven units
       (TAP, broadcast root, egress, framer, fabric root, both hops and the tester port egress) were
       routed with no unrouted net, no router violation and no negative setup or hold slack at either
       corner. The endpoint's detailed route was stopped by the out-of-memory killer at 9.1 GB, the
       sequencer did not finish its detailed route in the time available, and the tester port
       ingress missed hold by 47 ps on one input that was placed under an earlier hold window. On
       the current design the tester port ingress passes (4,582 cells, worst setup +724 ps on the
       network clock and hold +21 ps, both at the slow corner). The fabric root fails in clock tree
       synthesis: hold repair at the data inputs of its clock-gated buffer rows (worst -101 ps)
       reaches the flow's buffer limit (RSZ-0060 after 207 hold buffers). The endpoint, the sequencer
       and the remaining units had not finished when this list was last updated.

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
       comes at least three core cycles later, which covers that pipeline in every run so far. The
       order monitor of the top-level harnesses checks the two pins on every endpoint, and
       ``tb_top_wrap_order`` sends a WRAP right behind the last SHIFT packet of a pattern at 200 MHz
       with dividers 1 and 4 and passes. The margin itself is not proved.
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
       the pin monitors of the top-level harness check only that no wrapper control changes at a WRCK
       edge and that scan and WRCK pulses keep the order of the model.
   * - return path share of far endpoints
     - each hop merges its own endpoint with the hops behind it by round robin, so when the return
       path is saturated hop h gets about 1/2^(h+1) of its branch. A long unload from a near endpoint
       delays the responses of far endpoints until it ends. Nothing is lost and nothing deadlocks.
   * - heartbeat timeout and slow clocks
     - the domain flush is asserted asynchronously once the heartbeat is lost. A core clock slower
       than the timeout covers (10 MHz at the default of 256 network cycles) is taken for stopped,
       and the asynchronous flush can then meet one of its edges.
   * - queue crossings under a one-sided reset
     - when one side of an asynchronous FIFO resets, the other side's valid or ready changes at a
       time unrelated to its clock. The units were written to register these signals before use,
       but no CDC tool has checked the crossings and the consumers were not reviewed one by one.
   * - test mode inside the FIFOs
     - the reset synchronizers inside ``ctm_async_fifo`` are not bypassed by ``test_mode_i``.
   * - storage of the endpoint
     - the command queue keeps 32 entries of 52 bits in flops, now written through one clock gate per
       row instead of a per-bit enable mux, and is still the largest part of the endpoint. The slicer
       accumulator is 80 bits, the response queue 4 entries and the assembly buffer of
       ``ctm_ep_rsp`` 5 words. The buffer stays, because it keeps responses whole on the return path
       when the core domain goes down. The layout configuration is still past what the layout flow
       routes here as one block.
   * - figures from before the storage changes
     - ``make synth`` at full size and ``make targets-full`` were not run again after the storage rows,
       the slicer accumulator and the response storage changed, so the README marks their figures as
       measured before. On the current design the CI-sized ``tb_top_targets`` run counts no stall, a
       payload efficiency of 97.27 % and a broadcast write of at most 75.0 network cycles.
   * - hold at the clock-gated storage rows
     - a row of ``ctm_regfile`` is clocked one clock gate later than the flops that launch its data.
       In the unit layouts of ``make pnr`` the data of the fabric root's buffer rows comes from
       ports whose minimum input delay is taken against the ideal clock, and hold repair needs more
       buffers than the flow allows. Whether the clock tree balances the gated rows against their
       data sources in a whole-block layout was not checked, and the hold buffers the rows need can
       take back part of the cells that the clock gates saved.
   * - test enable of the storage rows
     - the row clock gates of ``ctm_regfile`` have their test enable tied low, like the reset
       synchronizers inside ``ctm_async_fifo``, because these modules have no test-mode port. In the
       block's own scan test the rows are clocked only when written.
   * - bounded and narrowed proofs
     - ``make formal`` proves the hop inside a branch only to 20 steps and the broadcast root at eight
       branches only to 12 cycles. The unbounded hop proof compares bit 0 of each word, the
       broadcast root proof masks its tag, missed-count and id fields to 3 bits, and the FIFO proof
       uses 2-bit data. The lockstep fork of the fabric root, the acknowledgment chain over several
       hops and the hop's return path are not proved.
   * - mutant proofs
     - the M014 miter compares the egress's ready, lost count and FIFO writes, not the tester-side
       outputs, which the same writes feed. The M027 and M028 miters assume that flops without a
       reset power up alike in both copies and that the network side never sends a SHIFT request,
       and their invariant names every slicer flop, so a renamed flop makes them fail until it is
       updated.
   * - coverage of the full-size test
     - ``tb_top_targets`` is built without coverage (``dv/tb_top_targets/no_coverage``), so the
       coverage figure comes from the smaller tests alone.
   * - unload rate at chunk starts
     - the core side starts an unload chunk once six words wait and keeps room for two more, so an
       unload loses about one pulse slot per chunk. ``tb_endpoint`` counts 19 late pulses in 200 at
       a divider of 3 (16 chains), with the response queue at 4 entries and at 8 alike.
   * - repeated code
     - the tile and clock controller wiring of ``ctm_tb_harness`` and ``ctm_tb_harness_mem`` is the
       same code twice, and so are the wrapper, core model and monitor instances of the two core
       kinds in ``ctm_tb_wrapped_core``. The Gray-code helpers
       of ``ctm_async_fifo``, ``ctm_tp_ingress`` and ``ctm_tp_egress`` and the near-identical
       top-level testbench wrappers are also left as they are. The Verilator testbenches of
       ``dv/formal`` share the same closing block, and ``dv/gate_smoke/ctm_top_pin.sv`` repeats the
       port list of ``ctm_top_pin`` to wrap the netlist.
   * - testbench lint
     - the testbenches build with Verilator's lint and style warnings off, and are not linted with
       ``-Wall`` or slang.
