Known issues
============

This list holds every feature that is not built yet, every target that is not met, every test that
fails and every weakness found by a probe, a review or by reasoning. ``make test`` reads the failing
tests from the list below and reports them without failing the run.

Failing tests
-------------

Each line names a testbench that fails on the design as it stands, with the reason. Lines of the
form ``:tb_name: reason`` are read by ``make test``. The run below is not part of ``make test``.

- ``make targets-full`` (``tb_top_targets`` with ``+full``) fails the stall target, see below.

Targets not met
---------------

.. list-table::
   :header-rows: 1

   * - target
     - best figure
     - state
   * - zero shift stalls with 128 tiles at 200 MHz and four cores at 100 MHz, tester at full rate
     - up to 317 stalls per endpoint over the full mixed set (``make targets-full``). With the
       tiles alone (``targets_tiles.tam``) and with the cores alone, no stall.
     - missed. The first measurement gave 304 to 435 stalls per tile, and 1 to 8 on 49 tiles with
       the tiles alone. The tiles-alone stalls came from a fast tile's lead carried into each pattern
       and were removed by a 32-entry command queue (design review row 25). The stalls of the mixed
       set remain. Their cause is not found; they appear only when tiles and cores share the lane,
       which points at how the ATE compiler sets W and N around the launch gaps of the other
       group (design review row 8).

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - feature
     - state
   * - 1500 wrapper controller (WIR, WBY, WBR cells, WS_* instructions, transfer)
     - not built. ``wrstn_o`` is held low and WRAP packets have no effect. The LIFO example of the
       wrapper reference document has no test yet.
   * - memory-fed build (AXI4 reader and writer, APB4 registers, descriptors)
     - not built, and no register header for it exists yet
   * - ``coverage`` and ``formal`` make targets
     - not built. They join CI once every unit runs at the top level.
   * - ``make pnr``
     - not run. The layout configuration synthesizes to about 225,000 cells, which is past what the
       flow routes in the time available here.
   * - full-size synthesis and timing
     - not run. ``make timing`` covers the layout configuration only.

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
     - the setup slacks of ``make timing`` use ideal clocks and unbuffered resets. Recovery and
       removal are not checked.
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
       slower than that still starts early and can stall.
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
   * - testbench lint
     - the testbenches build with Verilator's lint and style warnings off, and are not linted with
       ``-Wall`` or slang.
