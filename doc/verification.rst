Verification
============

The block is verified at two levels. The hardest units have testbenches of their own. The top-level testbenches drive ``ctm_top_pin`` only through its ports and check
every response against one transaction-level reference model, which is written from the interface
specification alone. Expected values never come from the design. Packet CRCs come from zlib through
DPI-C, and scan responses come from kyupy simulating the same gate-level netlist that the tile models
instantiate.

Environment
-----------

The top-level environment lives in ``dv/env``. Every top-level testbench instantiates the harness
``ctm_tb_harness``, which holds the design, the clock generators, one tile model and one clock
controller model per endpoint, and the interface ``ctm_tb_if`` through which the test classes reach
the ports. The classes are plain SystemVerilog in the package ``ctm_env_pkg``.

The ATE compiler (``ctm_ate``) turns pattern programs into packets. It packs stimulus, expected and
mask bits cycle by cycle, sets W and N of every group in every SHIFT packet from the group's shift
rate over the packet's period with the launch gap included, fills unused slots with random padding
and appends zlib CRCs. Programs live in ``dv/tests/cases`` and use the commands of the requirements
(``ir TAM_EN``, ``cfg``, ``group``, ``shift``, ``launch``, ``status``, ``unload``) plus a few for the
testbench, listed below.

The tester driver presents one 64-bit word per ``tp_clk_i``, low half first, and starts a stream only
while ``tp_stop_o`` is low. After an edge at which ``tp_stop_o`` is high it presents at most four more
words until it sees ``tp_stop_o`` low again. After every reset and cut it presents nothing until it
has seen ``tp_stop_o`` low, because the skid allowance does not cover a port that has just been
reset. The monitor on the tester output checks the header check, the zlib CRC, the 64-bit alignment
and the idle word after an odd response, and hands each response to the scoreboard.

The reference model (``ctm_ref_model``) reads the same 32-bit words that the driver presents and
follows the framer, the sequencer and every endpoint in stream order. It keeps the group registers,
the slicing of every SHIFT packet, the scan chain contents of every tile, pending and committed
compare results, aborts, chain-valid, unchecked loads, common registers, domain state and the root
counters. It predicts every response into a queue per source. The scoreboard compares each received
response with the head of its source's queue, so the order between endpoints is free and the order
within one endpoint is checked. Where a result depends on timing that the specification leaves
open, the model marks the field unknown and the scoreboard ignores it. Examples are the stall count
outside the target run and the dropped count of a domain that has been down.

The model counts every word that the driver presents as a word accepted by the framer. Because the
root can form its STATUS_RSP after a few more words have arrived, word 4 of that response is checked
against a range. The range starts at the count up to the STATUS packet's CRC word and ends at that
count plus the words presented between the CRC word and the arrival of the response. After a cut
or a network reset the count is no longer checked, because words in flight can be dropped.

Each tile model is a set of scan chains clocked by ``scan_clk_o``. Chain c shifts ``scan_in_o[c]``
into flop 0 and drives its last flop on ``scan_out_i[c]``. On every capture pulse the flops load the
next state of ``ctm_tile_logic``, a 64-gate circuit in ``dv/tests/cases`` that Yosys maps at build
time. A capture fault forces one flop to a fixed value after the last capture pulse of a launch, so
that fails appear at a known pattern, cycle and channel. The clock controller model answers
``cc_req_o`` with the requested capture pulses three core cycles apart and then a four-phase
acknowledge with random delays. Both models flag a scan pulse without scan enable or during a
launch, a request with scan enable high and a pulse count that changes during a request.

Every core clock runs within 0.5 % of its nominal period at a random phase, drawn from a fixed seed.
The network clock runs at 600 MHz, the tester clock at 300 MHz and TCK at 50 MHz.

Power-on
~~~~~~~~

The design starts from random flop values, so the harness applies the power-on reset in a fixed
order. Every reset starts high at time 0 and falls at 1 ps, which gives each asynchronous reset a
falling edge. Every clock also starts high and falls at 1 ps, so a clock gate latch is transparent
once before the first rising edge. Design assertions are held off with ``$assertoff`` from time 0
until every reset has fallen and every clock (network, tester, TCK and each core clock) has shown
three rising edges. The harness then calls ``$asserton`` and the resets are released 10 ns later.
From that point every assertion failure and every ``$error`` counts as a failure of the test. The
tile models also ignore scan pulses until that point, since a pulse before the reset has taken hold
comes from the random start-up state.

Generated inputs
~~~~~~~~~~~~~~~~

Each top-level testbench folder has a ``prepare`` script. It runs ``dv/tools/ctm_tile_gen.py``, which
maps ``ctm_tile_logic`` with Yosys, writes the Verilog netlist that the tile models instantiate,
converts the same mapped netlist for kyupy, and writes random stimulus with the states after one,
two and three capture pulses for every chain shape of the testbench. The files are placed in
``build/test/<testbench>/gen``. You must run ``prepare`` before the build, as in this example.

.. code-block:: sh

   export CTM_ROOT=$PWD
   dv/tb_top_shift/prepare build/test/tb_top_shift/gen
   scripts/run_test.sh tb_top_shift

The tool needs kyupy (``pip install -r dv/requirements.txt``) and Yosys on the path.

Program commands
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - command
     - effect
   * - ``sync``, ``idle N``
     - the SYNC sequence, or N pairs of idle words
   * - ``cfg [bcast|serial] dom=LIST reg=NAME val=V``
     - one CFG packet, or one per domain with ``serial``
   * - ``group gN ep=LIST chans=C len=L div=D cmp=on|off``
     - EP_GROUP, EP_SHAPE and EP_LENGTH writes
   * - ``shift gA,gB pat=atpg_K [packets=P] [hold=H] [defer]``
     - starts pattern K in the listed groups. ``packets`` splits it, ``hold`` sends only the first
       H packets now and ``defer`` leaves the data to ride along with later packets
   * - ``launch gA,gB pulses=P``
     - sends what the groups still owe, then the LAUNCH
   * - ``status [all|root|fails|ep=LIST]``, ``unload ep=E cycles=M``, ``wrap ep=E words=W``
     - control packets
   * - ``inject=crc|desc|len|type|typecrc|fit[@n]``
     - option on any packet command that corrupts its n-th packet and sends a SYNC after it
       (``typecrc`` sets an unknown type and a bad CRC)
   * - ``cut=trst|tp_reset|disable|net_reset|srst[@n][:k]``
     - option that sends k words of the n-th packet, waits and applies the event
   * - ``pause=NS[@n][:k]``
     - option that stops ``tp_clk_i`` for NS after k words of the n-th packet
   * - ``clock stop|start ep=LIST [busy]``, ``core_reset ep=LIST ns=T``
     - domain events, where ``busy`` stops a clock without waiting for its queue
   * - ``fault set|clear ep=LIST chain=C flop=F val=V``
     - capture faults in the tile models
   * - ``wait idle``, ``wait ns=T``, ``settle``
     - waits for every predicted response, for a time, or for stopped domains to come back
   * - ``check common|counts|wrapper|tam``
     - compares ``common_o``, scan pulse and capture counts, the wrapper outputs or TAM_STATUS

Testbenches
-----------

.. list-table::
   :header-rows: 1

   * - testbench
     - size
     - checks
   * - ``tb_async_fifo``
     - unit
     - unrelated clocks in both ratios, full and empty limits, order, a reset of either side in mid-
       traffic, no transfer in reset, an access in the first cycle after it
   * - ``tb_framer``
     - unit
     - random streams with idle and SYNC words, header and CRC errors, flipped length bits, the SYNC
       hunt, cuts, backpressure, one word per cycle, counter saturation, every CRC from zlib
   * - ``tb_tp_port``
     - unit
     - full rate, tester clock pauses, the stop allowance, tester and network resets, TAM disable, a
       response cut by a tester reset
   * - ``tb_tap``
     - unit
     - every instruction, the 32 transitions against a table, Test-Logic-Reset from every state,
       TRST, TDO timing and its rest value, the TAM_CTRL crossing
   * - ``tb_sequencer``
     - unit
     - every packet type with the broadcast root and the egress, random masks, CFG holding later
       packets, CFG_DONE, ERROR and abort after every bad packet, SHIFT cut-through rate, root
       status, egress CRC against zlib, resets
   * - ``tb_fabric``
     - unit
     - 8 x 17, 2 x 3 and 1 x 8, every word at every endpoint in order, mask substitution, endpoint
       backpressure, packet-atomic return merges, the acknowledgment chain, throughput
   * - ``tb_fabric_ep``
     - 2 x 4
     - fabric with real endpoints and scan chains: every stimulus bit at every selected chain in
       order, broadcast over eight patterns on clocks 0.5 % apart with no stall, mixed groups,
       lengths 1 to 3, slow cores, a clock stop and a network reset
   * - ``tb_endpoint``
     - unit
     - random group layouts, CFG acknowledgments with the domain up, down and masked, every status
       answered once, heartbeat timeout, a write taken just before a clock stop never lands, network
       reset
   * - ``tb_ep_core``
     - unit
     - chains of length 1 to 3, dividers 1, 2 and 5, stalls, the first-pulse hold, aborts and chain-
       valid, launch, common registers, status and unload answers, flush and core reset
   * - ``tb_top_smoke``
     - 2 x 3
     - IDCODE, Capture-IR, BYPASS on used and unused codes, TAM_CTRL read-back, enable through
       TAM_CTRL, SYNC, STATUS to the root and to every endpoint by ALL and by mask, broadcast and
       unicast CFG with CFG_DONE, ``common_o`` values, a WRAP packet without response, wrapper
       outputs held low, TAM_STATUS
   * - ``tb_top_shift``
     - 2 x 4
     - broadcast shift into four tiles and unicast into cores, five groups in one packet, chains of
       length 1, 2 and 3, groups of lengths 7 and 8, compare off, capture with 1, 2 and 3 pulses,
       patterns over two and three packets, compare against kyupy with four capture faults, status
       of every endpoint (fail, fail count, first failing pattern, cycle and channel, unchecked
       loads), unload data of tiles and cores, scan pulse and capture counts
   * - ``tb_top_bcast``
     - 2 x 3
     - five domains written with 'h26e one at a time and with 'h34d in one broadcast, both times
       printed, TILE_CTL changing after the capture queued ahead of it, a domain whose clock stops as
       the write is issued (incomplete CFG_DONE, missed flag, value never lands after the restart),
       endpoint-register writes to that domain while it is down
   * - ``tb_top_errors``
     - 2 x 3
     - CRC error in packet 2 of a three-packet pattern, a corrupted group id in a descriptor, a
       flipped length bit, a lost LAUNCH whose next load is unchecked, an unknown type and a length
       that does not fit, an unknown type with a bad CRC (reported as CRC), WRAP packets of 63 and
       64 words, each with its ERROR response and followed by a clean program, root counters,
       TAM_STATUS
   * - ``tb_top_resets``
     - 2 x 3
     - tester clock paused mid-packet, tester reset, TRST and TAM disable during shift, network
       reset by pin and by NET_SRST during shift, core reset mid-pattern, a tile clock stopped with
       its queue full while the others finish, regrouping between and during patterns, and an
       access right after each reset ends
   * - ``tb_top_targets``
     - 8 x 17
     - the targets at full size. Payload efficiency and stalls over a mixed pattern set with 128
       tiles of 16 chains by 412 cells in broadcast and four cores of 4 chains at 100 MHz,
       broadcast write latency to all 136 domains and the serial time for the same writes

Each top-level testbench closes with its figures, if any, and one line ``N passed, N failed``. You
can run any of them on another program with ``+program=FILE``, where a name without a leading
slash is looked up in ``dv/tests/cases``.

The design of ``tb_top_targets`` is always built at full size. Its default run is the reduced one
that CI uses: the broadcast latency and ``targets_ci.tam``, which loads two tile patterns against
one core pattern cut to 412 shift cycles (the core compares are then unknown to the model, but
stalls and efficiency are measured). With ``+full`` it also times the serial writes and runs
``targets_full.tam``, three core patterns of 1980 cycles against thirty tile patterns, which
takes several minutes.

Figures
~~~~~~~

The specification measures the broadcast write from the CFG packet's CRC word entering the framer
to CFG_DONE leaving the egress. The testbench sees only the ports, so it measures the time from the
tester edge at which the driver presents the word holding the CRC to the edge at which the monitor
samples the CFG_DONE header, and then subtracts the following, in network cycles (1.667 ns):

.. list-table::
   :header-rows: 1

   * - part
     - cycles
     - reason
   * - driver and monitor offsets
     - 4
     - the port samples the word one tester cycle after the driver presents it, and the monitor
       samples the response one tester cycle after the port launches it
   * - ingress crossing
     - 3
     - at least two synchronizer flops on the write pointer, and one cycle for the high half of the
       tester word, where the CRC of a broadcast CFG packet lies
   * - egress crossing
     - 4
     - at least two tester-clock synchronizer flops on the read side

The crossing figures are the least that a two-flop synchronized queue can take, so the derived
latency is an upper bound of the specified one, and a pass is never claimed too early. The target
uses the slowest core clock as drawn, spread included. The serial time runs from the start of the
program to the last CFG_DONE at the ports and has no target.

Payload efficiency counts every word that the driver presents in the measured window, SYNC and idle
words included, against the stimulus, expected and mask bits it carries. Stalls are read from the
final status of every endpoint and must all be zero.

Cover points
------------

The environment counts these events as it runs and prints the count of each at the end of a test.

.. list-table::
   :header-rows: 1

   * - cover point
     - testbench
   * - every response type except WRAP_DATA, and every ERROR code
     - ``tb_top_smoke``, ``tb_top_errors``, ``tb_top_resets``
   * - CFG_DONE complete and incomplete
     - ``tb_top_bcast``
   * - ``tp_stop_o`` high while the driver uses its skid allowance
     - every testbench with a CFG
   * - a pattern over three packets, and a packet with five groups
     - ``tb_top_shift``, ``tb_top_errors``
   * - chain lengths 1, 2 and 3, and group lengths that differ by one
     - ``tb_top_shift``
   * - capture with 1, 2 and 3 pulses
     - ``tb_top_shift``
   * - committed fail at a known pattern, cycle and channel
     - ``tb_top_shift``, ``tb_top_errors``
   * - unchecked load after an abort, a reset and a lost LAUNCH
     - ``tb_top_errors``, ``tb_top_resets``
   * - domain-down status answer, from a stopped clock and from a core reset
     - ``tb_top_bcast``, ``tb_top_resets``
   * - UNLOAD_DATA in more than one chunk
     - ``tb_top_shift``
   * - a write to a group register during an open pattern
     - ``tb_top_resets``

What was run
------------

Every top-level testbench was built with ``scripts/run_test.sh`` and run with seed 1 against the
current ``ctm_top_pin``. The five reduced testbenches were also run with random initial states 2 to
5, with the same results.

.. list-table::
   :header-rows: 1

   * - testbench
     - closing line
     - run time
   * - ``tb_top_smoke``
     - 208 passed, 0 failed
     - under 1 s
   * - ``tb_top_shift``
     - 227 passed, 0 failed
     - under 1 s
   * - ``tb_top_bcast``
     - 298 passed, 0 failed
     - under 1 s
   * - ``tb_top_errors``
     - 249 passed, 0 failed
     - under 1 s
   * - ``tb_top_resets``
     - 408 passed, 0 failed
     - under 1 s
   * - ``tb_top_targets``
     - 1409 passed, 0 failed
     - 57 s, after a build of about ten minutes

.. list-table:: Figures of the default ``tb_top_targets`` run
   :header-rows: 1

   * - figure
     - measured
     - target
   * - payload efficiency
     - 97.48 % (1854 of 1902 words)
     - at least 94 %
   * - shift stalls
     - 0 at every endpoint
     - 0
   * - broadcast write to 136 domains
     - at most 75.0 network cycles (86.0 at the ports)
     - 76.1 network cycles

The run with ``+full`` took about nine minutes and closed with ``2094 passed, 133 failed``. Every
failure is the stall count. Payload efficiency was 97.42 % (27450 of 28178 words), the broadcast
write again took at most 75.0 network cycles (86.0 at the ports), and the serial writes to all 136
domains took 8595.1 network cycles, 114.6 times the broadcast. Every tile reported between 304 and
435 stalls and every core between 324 and 363, so the zero-stall target is not met over the long
pattern set. Compare results, capture counts and common registers all agreed with the model. The
stalls are a known issue until their cause is found, and the check stays in.

Two shorter programs narrow the stalls down. ``targets_tiles.tam`` (six tile patterns, no cores)
closed with ``1335 passed, 50 failed``: 49 of the 128 tiles reported between 1 and 8 stalls, and
efficiency was 98.41 %. ``targets_cores.tam`` (the four cores alone, one pattern of 1980 cycles
each) closed with ``1409 passed, 0 failed`` and no stall. The tiles therefore stall without any core data on the lanes, which points at the first-pulse hold
rather than at the ATE's sizing of riding core data.

The following are not checked. The model does not follow timing, so the stall count outside
``tb_top_targets``, the first-pulse hold and the moment a down domain is seen are not checked. The
framer word count in the root STATUS_RSP is not checked after a cut or a network reset. An ERROR
response for a packet cut by a tester reset may be sent or counted as lost. Core compares in the
default ``tb_top_targets`` run are unknown to the model, because the core loads are cut short. The
1500 wrapper and the memory-fed build are not built, so only the wrapper outputs held low are
checked.
