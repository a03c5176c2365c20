Verification
============

The block is tested at two levels. The hardest units have testbenches of their own. The top-level
testbenches drive ``ctm_top_pin`` or ``ctm_top_mem`` through their ports and check every response
against one transaction-level reference model, which is written from the interface specification
alone. A few measurements read internal signals, namely the framer input count of the memory-fed
rate tests and the ring input monitor of ``tb_mem_host``.
Expected values never come from the design. Packet CRCs come from zlib through DPI-C, and scan
responses come from kyupy simulating the same gate-level netlist that the tile models instantiate.

Environment
-----------

The top-level environment lives in ``dv/env``. The pin-fed top-level testbenches other than
``tb_top_targets`` and ``tb_top_wrap_behind`` are instances of ``ctm_tb_top``, whose parameters set
the size, the chain lengths, the wrapped cores and the default program. It holds the harness
``ctm_tb_harness`` with the design and the tester clock. The other two place ``ctm_tb_harness``
themselves, ``tb_top_targets`` for its full-size layout and its own run of the targets and
``tb_top_wrap_behind`` for 16 chains at each endpoint and a clock period of its own for each wrapped
core. The harness holds ``ctm_tb_endpoints``, which generates the network clock and TCK and places
one core clock, one tile model, one clock controller model and one scan-port stall monitor per
endpoint, with the wrapper pin checks. The memory-fed harness holds the same
``ctm_tb_endpoints``. The test classes reach the ports through the interface ``ctm_tb_if``. The
classes are plain SystemVerilog in the package ``ctm_env_pkg``.

The ATE compiler (``ctm_ate``) turns pattern programs into packets. It packs stimulus, expected and
mask bits cycle by cycle, sets W and N of each group in each SHIFT packet by the rules of the
interface specification (Shift layout), with a launch gap of 72 ns, fills unused slots with random
padding and appends zlib CRCs. Programs live in ``dv/tests/cases`` and use the pattern commands
(``ir TAM_EN``, ``cfg``, ``group``, ``shift``, ``launch``, ``status``, ``unload``) plus a few for
the testbench, listed below. The compiler queues each packet as soon as it has compiled it, in
program order. It does not hold back packets to an endpoint whose unload has not yet drained, so a
program that must keep the stream moving waits with ``wait idle`` after an UNLOAD before it sends
more to that endpoint.

The tester driver presents one 64-bit word per ``tp_clk_i``, low half first, and starts a stream only
while ``tp_stop_o`` is low. After an edge at which ``tp_stop_o`` is high it presents at most four more
words until it sees ``tp_stop_o`` low again. After each reset and cut it presents nothing until it
has seen ``tp_stop_o`` low, because the skid allowance does not cover a port that has just been
reset. The monitor on the tester output checks the header check, the zlib CRC, the 64-bit alignment
and the idle word after an odd response, and hands each response to the scoreboard. It also checks
that ``tp_out_data_o`` is zero while ``tp_out_valid_o`` is low. The tester output has no ready, and
the tester must take each word that the block presents, so the testbench holds the output back
only by stopping ``tp_clk_i``, which stops the input too.

A reset can cut a response on the tester output. The monitor then compares the words that it has
received of that response with the model's words at the same positions and drops the rest. After a
network reset, by pin or by NET_SRST, it keeps the answers that the model owed before the reset
apart, so that words still presented are checked against them, and requires ``tp_out_valid_o`` to be
low after the first tester edge that follows the reset. The first word after that must be the header
of a whole response. A NET_SRST asserts inside the TAM_CTRL access, so its edges are counted from
the end of the access. The program command ``output_cut`` asserts a network reset at a chosen point
of a response: ``output_cut net_reset rsp=N at=F`` waits for the N-th response to start on the
tester output and resets F tester periods after the edge that presented its header.

The reference model (``ctm_ref_model``) reads the same 32-bit words that the driver presents and
follows the framer, the sequencer and the endpoints in stream order. It keeps the group registers,
the slicing of each SHIFT packet, the scan chain contents of each tile, pending and committed
compare results, aborts, chain-valid, unchecked loads, common registers, domain state and the root
counters. It predicts each response into a queue per source. The scoreboard compares each received
response with the head of its source's queue, so the order between endpoints is free and the order
within one endpoint is checked. Where a result depends on timing that the specification leaves
open, the model marks the field unknown and the scoreboard ignores it. Examples are the stall count
outside the target run and the dropped count of a domain that has been down.

The model also keeps each endpoint's MISR and void flag. It steps the MISR for every shift cycle of
a compacted load with the scan-out that its chain contents give, under the mask bits of the packet
in signature mode, and closes the interval at each SIGN in command order. At the start of every
test the environment steps the MISR through the worked example of the interface specification
(Signature compaction), in both signature modes, and stops the test with a failure if any step
differs. The failing and void signature counts of each endpoint and its missed check count are
kept as ranges, and a STATUS_RSP field passes when it lies inside its range. A SIGN_RSP can accept
more than one code, and the MISR word of a void answer is not compared.

The model takes a SIGN with CHECK or REPORT as completed once an answer from the same endpoint to
that SIGN or a later command has arrived. A domain loss or core reset retires every SIGN not yet
completed. Each of them may then have executed, counted its outcome and still been counted missed,
because the network side cannot tell, or it may not have executed at all. The model widens the
counts by one in each direction, accepts the domain-down code for its answer, and leaves the fail
flag and first failure unknown when the check could have failed. A network reset likewise leaves
open whether the SIGNs still queued executed, but counts no miss. After a flush the MISR depends on
how far the core side got, so the model leaves it unknown until the next SIGN, whose check is void
in any case. A SIGN sent while a domain may still be coming back up can be dropped or executed, and
the model accepts both answers. It then leaves the void flag unknown until the next load in a
signature mode. That load starts with chain-valid clear after every reset and domain loss, so it
sets the flag, and the model takes the flag as known and set from there on. The specification does not say when the network side counts the
miss of a SIGN that it drops or retires while answers are still owed ahead of it, so a CLEAR that
reaches the endpoint before those answers have arrived may leave that miss counted.

A pattern start takes effect with the group's first frame word in the packet, as the SHIFT
descriptor defines it. A SHIFT packet cut before that word therefore opens no pattern for the
group, and the model counts no abort and no unchecked load for it.

A capture with no pattern open, or of a pattern not completely loaded, leaves the model's chain
contents unknown, because the model does not hold the tile logic. The exception is a further
capture on a captured pattern in an endpoint without a capture fault, whose result the pattern
generator gives while the pulses add up to three or fewer.

A network reset drops the rest of each endpoint's queue, including a LAUNCH that the endpoint has
not executed yet, and that pattern is then aborted instead of captured. The model takes a launch as
executed only once an answer from the same endpoint to a later command has arrived, because each
endpoint executes its commands in order. At a network reset it marks the aborts of each endpoint
with an unconfirmed launch unknown, and the capture count checked at the end may fall short of the
model's by the number of captures that such resets could have dropped. When an endpoint still has
an unconfirmed launch or an unanswered WRAP or UNLOAD, the pattern starts and END markers queued
behind it may also have been dropped, so its unchecked count and its results become unknown too.

A good END commits the pending results in the model at once, and the model takes every commit as
reached unless a testbench sets its ``timed_commits`` flag. The interface specification (Compare)
gives the time in which a commit reaches the core side, 24 core cycles and 16 network cycles after
the endpoint has executed what was queued ahead of the END, and a flush that comes earlier may drop
it. With the flag set, the testbench calls ``executed`` for an endpoint once the endpoint has fired
every scan pulse that the model gives it, and says whether that time has also passed since the last
pulse. The model then takes the launches and shift cycles sent to the endpoint as executed, and a
failing commit behind them as reached only when the time has passed or an answer to a later command
has arrived. A network reset or a domain loss after a commit not yet reached leaves two predictions
of the status answer, with and without that commit, and the first answer settles which one the
endpoint took. A quiet domain loss at an endpoint whose launches and shift cycles have all executed
counts the abort of its open pattern exactly, where the model otherwise leaves the abort count
unknown.

The first-pulse hold can keep markers waiting in the same way. An endpoint holds the first pulse of
an incomplete pattern until the rest of it arrives or its queue has not grown for 64 pulse slots,
so the abort of that pattern and a pattern start behind it can still be queued when a network reset
drops the queue. The endpoint then counts one abort for the pattern that its core side still has
open, where the packets show an abort for the cut pattern and an unchecked load and an abort for
the next one. The model takes such a marker as executed only once an answer from the same endpoint
to a later command has arrived, and at a network reset it marks the abort and unchecked counts of
an endpoint with an unconfirmed marker unknown until the next CLEAR.

A network reset also clears the fabric, so a pattern start of a SHIFT packet that the reset cuts
may never reach the core side, although the framer has taken it. The model then marks the abort
and unchecked counts of that start's endpoints unknown until the next CLEAR or core reset.

A core reset flushes the endpoint's queue in the same way. The model takes shift cycles as executed
only once an answer from the same endpoint to a later command has arrived, and no port shows how
many of the cycles queued at a core reset had pulsed. From such a reset on, the scan pulse count of
the tile model is checked against a range that reaches down by the cycles that no answer had
confirmed, and the capture count likewise by the unconfirmed launches. The range holds for the rest
of the test, so the model stops writing noise for that endpoint and the order check of scan and WRCK
pulses stays off for it. A program that wants exact counts across a core reset sends a status query
and waits for its answer before the reset.

The specification leaves a few more details open, and the model leaves the fields that they touch
unknown:

* No point is given at which an endpoint's status answer takes its missed flag and dropped count,
  so a packet sent after the query can change what the answer reports. The model ignores the
  missed flag or the dropped count of every answer that the endpoint still owes when a later packet
  changes it.
* Nor is one given at which the root takes its counts for a STATUS_RSP. A header error in the words
  after a STATUS packet with ROOT set can therefore be counted in the root's answer, like the
  accepted word count, and the model then ignores the header error count of that answer.
* A down endpoint counts the commands addressed to it as dropped, but the specification does not
  say whether the END of a SHIFT packet, which reaches every endpoint, or the abort of a discarded
  packet is such a command. Nor does it say how many of the words still on their way when a domain
  goes down with commands queued, or with a WRAP packet outstanding, reach the queue before the
  flush. The model leaves the dropped count unknown from then until the next network reset.
* A corrupted descriptor can name a group that the packet lists again. The model then leaves the
  results, chains, scan pulse count, aborts and unchecked loads of that group's endpoints unknown,
  because the endpoint may follow either descriptor.

The model counts each word that the driver presents as a word accepted by the framer. Because the
root can form its STATUS_RSP after a few more words have arrived, word 4 of that response is checked
against a range. The range starts at the count up to the STATUS packet's CRC word and ends at that
count plus the words presented between the CRC word and the arrival of the response. After a cut
or a network reset the count is no longer checked, because words in flight can be dropped.

Each tile model is a set of scan chains clocked by ``scan_clk_o``. Chain c shifts ``scan_in_o[c]``
into flop 0 and drives its last flop on ``scan_out_i[c]``. On each capture pulse the flops load the
next state of ``ctm_tile_logic``, a 64-gate circuit in ``dv/tests/cases`` that Yosys maps at build
time. A capture fault forces one flop to a fixed value after the last capture pulse of a launch, so
that fails appear at a known pattern, cycle and channel. In a signature mode the same fault changes
the endpoint's signature in every interval whose loads enter the forced bit with a value that
differs from the good response. With noise switched on for an endpoint, the model draws random
values for the scan-out bits that the pattern masks (mask bit 0 in compare and signature mode) and
writes them, keyed by scan pulse number, to ``noise_bits`` of ``ctm_env_pkg``. The tile model drives
each value on ``scan_out_i`` for the pulse of that number, so a signature that changes, or a compare
that fails, shows a masked bit that was used. Signature unmasked mode and mode off get no noise. The
model stops writing noise for an endpoint whose scan pulse count it no longer knows. The clock controller model answers
``cc_req_o`` with the requested capture pulses three core cycles apart and then a four-phase
acknowledge with random delays. Both models flag a scan pulse without scan enable or during a
launch, a request with scan enable high and a pulse count that changes during a request. The clock
controller model also flags a request withdrawn before its acknowledge, unless a network reset by
pin or by NET_SRST has come since the second core edge before the one that raised the request, or a
NET_SRST is on its way through the TAP. It then gives the request up, because a network reset may
cut a capture handshake off. The window starts before the request because a core side stops only
within two core cycles of a network reset, so a request can still rise at either of those edges
and then be cut off.

With the harness parameter ``WRAPPERS`` set, each endpoint of the last hop (ids 128 to 135 at full
size, 4 and 5 in a 2 x 3 fabric) drives a ``ctm_wrapper`` through its wrapper ports, and ``wso_i``
comes back from it. Behind the wrapper on branch 0 sits the 10-byte LIFO of "Design of an IEEE 1500
wrapper for NoC resource nodes" (section 3.4). It has 10 input cells (data, push, pop), 10 output
cells (data, full, empty) and its clock pin behind one two-bit cell. A push or pop happens on a rising
edge of that pin, and the popped byte is registered. The other wrapped endpoints hold a registered
core of 8 inputs and 8 outputs, whose output on a clock edge is its input rotated left by one bit and
XORed with ``8'h96``. The functional inputs of the wrappers are constants and the functional clock
pins are tied low, so the core clocks only through the WBR. The safe values and the constants are
defined in ``ctm_env_util.svh``.

The parameter ``LIFO_CLK_PS`` of ``ctm_tb_top`` runs a functional clock of that period in ps on the
LIFO's clock pin, at a random phase and asynchronous to the core clock. The default of 0 ties the pin
low. With the clock running, the LIFO's functional inputs hold push and pop low
(``LifoFuncInStill``), so the functional edges that reach it in WS_BYPASS and during a switch leave
it as it is. The reference model treats the core as unknown if a switch of a running clock happens
while the core inputs would push or pop, and it treats a captured clock bit as unknown. The pin
monitor then leaves the pin out of its level and shift checks under WS_BYPASS and until five
functional clock rises after each switch. Instead it checks that the pin takes every functional
clock edge and no other under WS_BYPASS, and that no high or low phase on the pin is shorter than
half a functional clock period. A phase in which WRSTN falls is left out, because the specification
(Core wrapper, Clock pins) allows it to be short. With the pin tied low the clock counts as stopped, so after a WIR
update off WS_BYPASS the monitor leaves the pin out of its level and shift checks until the
STOP_PULSES-th counted WRCK pulse, when the held value must be on the pin.

The harness checks these cores on the pins, apart from the design's own assertions. A monitor
follows each wrapper's WIR, WBY and WBR on WRCK from the specification and compares
``core_in_o``, ``func_out_o``, ``core_cell2_o`` and ``wso_i`` with its own values at each falling
core clock edge. It flags any change of a wrapped output while ``shift_wr_o`` is high, and it counts
the sampled cycles of shift during which WS_SAFE or WS_CLAMP held the outputs, so that a test can
show the check ran. For each endpoint the harness also flags a change of ``select_wir_o``,
``shift_wr_o``, ``capture_wr_o``, ``update_wr_o``, ``transfer_dr_o`` or ``wsi_o`` while WRCK is
high or at a WRCK edge, except while ``wrstn_o`` is low. The wrapper's reset pin gets one falling
edge at power-on, because its flops start random and ``wrstn_o`` can start low without an edge.

An order monitor (``ctm_wrap_order_monitor``) on each endpoint checks the scan clock against
WRCK. A wrapper operation is open from its first WRCK pulse until its controls are all low again,
and a scan pulse inside it, or on the same core edge as a WRCK pulse, is an error. The reference
model also records, for each run of WRCK pulses of a WRAP packet, how many scan pulses the packets
ahead of it give that endpoint. Half a core cycle after each pulse of the run, the scan pulse count
of the tile model must equal that figure, so a WRCK pulse that comes before the last pulse of the
shift data ahead of it, or a scan pulse of later data that overtakes the WRAP, fails. Because the
model processes packets when they are queued, it cannot tell which packets reach the pins around a
reset, a domain loss or a WRAP sent while the domain may be coming back up. The check then stops
for that endpoint and restarts at the next ``wait idle`` once no WRAP is in flight and the model
knows the pulse count again.

The reference model keeps each wrapper's registers and its core, runs the operations of each WRAP
packet in stream order and predicts the WRAP_DATA words. Captured output cells are unknown while the
core state is unknown, which happens after a network reset or domain loss with a WRAP packet still
open, or when a core input changes on the same update as its clock pin. A WRAP packet sent while a
domain may still be coming back up may be answered domain-down, and the model then takes back the
wrapper state from before the packet.

Each core clock runs within 0.5 % of its nominal period at a random phase, drawn from ``+seed``,
which ``scripts/run_test.sh`` sets from ``SEED`` (1 by default).
The network clock runs at 600 MHz, the tester clock at 300 MHz and TCK at 50 MHz.

Memory-fed build
~~~~~~~~~~~~~~~~

The memory-fed testbenches are instances of ``ctm_tb_top_mem``. Its harness ``ctm_tb_harness_mem``
holds ``ctm_top_mem`` with the same ``ctm_tb_endpoints``, the AXI memory model ``ctm_axi_mem`` and the interface
``ctm_host_if`` (APB4, ``irq_o`` and ``axi_rst_ni``). Both harnesses take a ``WRAPPERS`` parameter
that places the last hop's endpoints behind ``ctm_wrapper`` through ``ctm_tb_wrapped_core``, with the
LIFO core on branch 0. The environment class ``ctm_env_mem`` in
``ctm_host_env_pkg`` extends the pin-fed one, so the same programs, ATE compiler, reference model and
scoreboard run unchanged. It replaces the tester driver and monitor with these:

* The descriptor feeder copies the compiled packet words into a 1 MB stream area of the memory model
  and pushes them as descriptors of random length (16 bytes to 2 KB) through APB. It pushes only
  while HOST_STATUS shows fewer than four queued descriptors. Each packet is padded with idle words
  to a whole 16-byte beat, and a packet cut or paused by a program is split on a beat boundary.
* The ring reader polls RING_WPTR, takes each whole response between its own read pointer and
  RING_WPTR, checks the header check and the zlib CRC, and writes RING_RPTR. The ring is filled with
  a known pattern before use and after each response is read, so a write with a wrong strobe or
  outside the response shows up as a changed fill word.
* ``ENABLE`` and ``NET_SRST`` of CTRL take the place of TAM_CTRL, and STATUS the place of
  TAM_STATUS. A cut by ``disable``, ``net_reset`` or ``srst`` in a program is applied after the
  descriptor that holds the first part of the packet has completed. While NET_SRST holds the
  network, HOST_STATUS must show the reader busy. TRST and tester resets do not exist in this build, and a tester clock pause becomes a
  descriptor queue that runs dry in the middle of a packet.

The AXI memory model is a sparse store of 128-bit beats with random read latency, random write
response latency, and random ``arready``, ``rvalid``, ``awready``, ``wready`` and ``bvalid`` stalls.
It answers SLVERR or DECERR for any beat inside an injected address range. A test can instead fix
the read latency, counted to the first beat or to the RLAST beat, and the write latency from the AW
handshake to BVALID. Its concurrent assertions check the manager: valid low in reset and always
known, each request and write beat held until its handshake, INCR bursts of 16-byte beats no
longer than 16 beats and not across 4 KB, read bursts inside one 256-byte block, ``m_arvalid_o``
low for a cycle after each handshake, at most eight reads and eight writes outstanding counted from
the rise of the valid, and one ID per direction. Procedural checks flag a WLAST on the wrong beat, a
write beat while no burst is issued and none is on AW, a write response before the last beat of its
burst, a write burst outside the response ring, a read issued for a new descriptor before the reads
that were outstanding at a network reset have returned, and a beat of a burst open at a network
reset that was first offered with strobes set from the third cycle after the reset. With ``+axi_trace``
the model prints the write channels cycle by cycle. The harness adds the rules of the specification:
both IDs 0, write bursts of at most 16 beats, ``m_wvalid_o`` rising only after a cycle with
``m_awvalid_o`` high, the allowed strobe patterns (all zero included, for the beats after a network
reset), and ready held high from the fourth edge after the internal release of ``axi_rst_ni``.

The APB driver (``ctm_apb_driver``) inserts zero to two idle cycles before each transfer.
``ctm_host_if`` checks the requester side (setup then access, stable address and data, no strobes on
reads) and the completer side (exactly one wait state once the register block is out of reset, known
PREADY, PSLVERR and read data, PRDATA zero outside a read's last cycle, known ``irq_o``).

Power-on
~~~~~~~~

The design starts from random flop values, so the harness applies the power-on reset in a fixed
order. Each reset starts high at time 0 and falls at 1 ps, which gives each asynchronous reset a
falling edge. Each clock also starts high and falls at 1 ps, so a clock gate latch is transparent
once before the first rising edge. Design assertions are held off with ``$assertoff`` from time 0
until all resets have fallen and each clock (network, tester, TCK and each core clock) has shown
three rising edges. The harness then calls ``$asserton`` and the resets are released 10 ns later.
From that point any assertion failure or ``$error`` counts as a failure of the test. The
tile models also ignore scan pulses until that point, since a pulse before the reset has taken hold
comes from the random start-up state.

Generated inputs
~~~~~~~~~~~~~~~~

Each top-level testbench folder that builds its own simulator has a ``prepare`` script. It runs
``dv/tools/ctm_tile_gen.py``, which maps ``ctm_tile_logic`` with Yosys, writes the Verilog netlist
that the tile models instantiate, converts the same mapped netlist for kyupy, and writes random
stimulus with the states after one, two and three capture pulses for each chain shape of the
testbench. ``scripts/run_test.sh`` runs it before each build and places the files in
``build/test/<testbench>/gen``, so one command builds and runs a test, for example
``scripts/run_test.sh tb_top_shift``.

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
   * - ``group gN ep=LIST chans=C len=L div=D cmp=on|off|sig|sig_nomask``
     - EP_GROUP, EP_SHAPE and EP_LENGTH writes, with the response mode compare, off, signature or
       signature unmasked. In signature mode each cycle carries stimulus and mask bits, with a mask
       bit of 0 at one position in eight on average, and in signature unmasked mode stimulus only
   * - ``sign gA,gB id=N [check] [report] [exp=V]``
     - SIGN packets that close the interval of the listed groups. The expected signature is ``V``,
       or by default the one that kyupy's responses give through the model's MISR over the cycles
       that the group's loads have sent since its last ``sign``, with masked bits entered as 0. A
       load is entered only when the group launched a pattern before it, because its scan-out is
       that capture's response. Groups whose expected signatures differ get one packet each. Open
       the first interval after the first LAUNCH with a ``sign`` that has no ``check``
   * - ``shift gA,gB pat=atpg_K [packets=P] [hold=H] [defer] [empty=gC,gD] [flip=gA:T:C,...]``
     - starts pattern K in the listed groups. ``packets`` splits it, ``hold`` sends only the first
       H packets now and ``defer`` leaves the data to ride along with later packets. ``empty`` also
       lists each of its groups in the first packet, behind the others, with pattern start set,
       N = 0 and one frame slot of padding. ``flip`` sets the expected bit of shift cycle T and
       chain C of the group's load to the opposite of kyupy's response, with its mask bit 1, so
       that the compare fails there. It needs compare mode and a load that follows a launch
   * - ``launch gA,gB pulses=P [now]``
     - sends what the groups still owe, then the LAUNCH. With ``now`` the LAUNCH goes alone and
       closes a pattern that has been sent only in part
   * - ``status [all|root|fails|ep=LIST]``, ``unload ep=E cycles=M``, ``wrap ep=E words=W``
     - control packets
   * - ``inject=crc|desc|len|type|typecrc|fit|aux[@n]``
     - option on any packet command that corrupts its n-th packet and sends a SYNC after it
       (``typecrc`` sets an unknown type and a bad CRC, and ``aux`` sets aux to 'hA with a good
       header check and CRC)
   * - ``cut=trst|tp_reset|disable|net_reset|srst[@n][:k]``
     - option that sends k words of the n-th packet, waits and applies the event
   * - ``pause=NS[@n][:k]``
     - option that stops ``tp_clk_i`` for NS after k words of the n-th packet
   * - ``clock stop|start ep=LIST [busy]``, ``core_reset ep=LIST ns=T [after=T] [hold|release]``
     - domain events, where ``busy`` stops a clock without waiting for its queue, ``after`` sets
       the wait before the reset and ``hold`` and ``release`` split the reset over two commands
   * - ``wir ep=E WS_xxx|CODE``, ``wir ep=E read [expect=WS_xxx]``
     - WIR shift of the instruction and its update, or a WIR capture and shift that reads it back
   * - ``wbr ep=E load=V|v1..v4|random|ones [bits=N] [out=V]``, ``wbr ep=E read [out=V]``
     - data register shift of N bits (the WBR length by default), where ``out`` also checks the
       model's prediction of the output cells in the bits shifted out. ``wdr`` is the same command.
       ``v1`` to ``v4`` are the LIFO vectors (push 31h, push A8h, pop, pop)
   * - ``update [wir]``, ``capture [wir]``, ``transfer``, ``wreset``, ``skip code=C``
     - the other wrapper operations, and an operation word with an unused code. Wrapper commands
       after a semicolon act on the same endpoint and go into one WRAP packet, as in
       ``wir ep=131 WS_INTEST; wbr ep=131 load=v1; update``
   * - ``fault set|clear ep=LIST chain=C flop=F val=V``
     - capture faults in the tile models
   * - ``noise on|off ep=LIST``
     - random values on the scan-out bits that the patterns mask, from the shift cycles sliced
       after the command
   * - ``check failing ep=LIST``
     - requires that the model predicts a set fail flag at exactly the listed endpoints among those
       whose domain is up, so that a program shows which tile fails
   * - ``wait idle``, ``wait ns=T``, ``settle``
     - waits for all predicted responses, for a time, or for stopped domains to come back
   * - ``check common|counts|wrapper|tam``, ``check held ep=LIST``
     - compares ``common_o``, scan pulse and capture counts, the wrapper controls at rest with
       ``wrstn_o`` and the harness's pin checks, or TAM_STATUS. ``held`` checks that the outputs
       were seen held during a shift under WS_SAFE or WS_CLAMP since the last such check
   * - ``tester_pause count=K ns=A..B gap=C..D``
     - stops ``tp_clk_i`` K times while the program goes on, each time for A to B ns followed by C
       to D ns of running clock, both drawn from ``+seed``. Every other pause starts at the first
       tester edge that leaves a response partly received, within 2 us. ``wait idle`` waits for the
       last pause
   * - ``check stopped ns=T``
     - waits up to 50 us until ``tp_stop_o`` has been high at every tester edge for T ns with words
       waiting, and allows at most the driver's four skid words in that time
   * - ``wait unloading ep=E``
     - waits for all predicted answers but endpoint E's, and requires that E's unload is still
       streaming then, with some but not all of its chunks received
   * - ``mark``, ``check cfg_time``
     - marks the CRC word of the next packet, and compares the time from it to the last CFG_DONE,
       less the port offsets of `Figures`_, with the broadcast write target
   * - ``check ctl_pulses ep=LIST``
     - compares each tile model's scan pulse count at the last change of ``common_o[e][0]`` with the
       pulses that the model orders ahead of the TILE_CTL write
   * - ``masks known|random``, ``padding zero|random``
     - from the next pattern load on, mask bit 0 only where the response is unknown (every position
       of a group's first load, whose scan-out is the power-up state) instead of one position in
       eight at random, and unused frame slots filled with zero words instead of random ones
   * - ``rlshift off|on|always``
     - run-length coding of the SHIFT packets compiled from then on: none, an RLSHIFT wherever it is
       shorter than the SHIFT packet, or an RLSHIFT for every SHIFT packet. ``+rlshift=on`` or
       ``+rlshift=always`` sets it at the start of any test
   * - ``inject=rlflip|rlword0|rlop|rlreserved|rlliteral|rldistance|rlover|rlextra|rlshort|rlelen|rllen[@n][:k]``
     - faults of an RLSHIFT, described in `Run-length coding`_. Several injections joined by ``+``
       are applied in turn, for example ``inject=rlop+crc``
   * - ``idle half``
     - one idle word, which moves the next packet by half a tester word, so that a ``cut`` or
       ``pause`` can fall after an odd number of its words
   * - ``check error_time ns=T``
     - waits for all predicted responses and requires the last ERROR to arrive at most T ns after
       the CRC word marked by ``mark`` was presented (pin-fed build)
   * - ``tester_reset rsp=N|last word=K edge=present|take ps=P [cycles=C]``
     - a tester reset placed under word K of the N-th response owed, as described in
       `Tester resets under a response`_

Run-length coding
~~~~~~~~~~~~~~~~~

With ``rlshift on`` or ``rlshift always`` the ATE compiler codes each SHIFT packet that it has
compiled as an RLSHIFT. It copies the descriptors and codes the body greedily from its first word:
at each word it takes the longest run that a REPEAT of distance 1 to 32 can copy, the nearest
distance winning a tie, and sends a REPEAT when the run is at least two words long. Every other
word joins the current LITERAL. With ``on`` the RLSHIFT is sent only when it has fewer words than
the SHIFT packet, and with ``always`` it is sent in every case, so that a test can rely on it. The
compiler keeps the plain packet of each RLSHIFT that it sends, and the closing summary of a test
gives the words of the SHIFT packets compiled against the words sent for them.

The reference model expands every RLSHIFT with its own decoder, written from the interface
specification (RLSHIFT). The decoder reads the words that the framer received, as far as the CRC
word or a cut, and gives the words that leave it and any fault. Words 1 to 2G pass, each token is
expanded against a history of body words only, and output stops at the first fault with the words
of the specification's fault table. The model then slices those words as a SHIFT packet, complete
or cut short, and gives the verdict on the packet as sent: a cut, then a failing CRC word, then a
length error (E below 2G) and last an encoding error, each with the RLSHIFT header as the ERROR
data word. When a good RLSHIFT expands to anything other than the SHIFT packet that the compiler
coded, the model raises an error, which fails the test. At the start of every test the compiler
also expands the worked example of the specification with the model's decoder and fails the test
if the body differs.

The injections below act on an RLSHIFT. All but ``rlflip`` keep the packet well formed, with its
length field and CRC word computed again. ``k`` selects a bit or a control word where one is named.

.. list-table::
   :header-rows: 1

   * - injection
     - fault
   * - ``rlflip:k``
     - bit k of word 0 flipped under the old CRC word, which then fails (bit 16 by default)
   * - ``rlword0:k``
     - reserved bit k (16 to 31) of word 0 set
   * - ``rlop[:k]``
     - operation 2 in control word k (the middle one by default), or 3 when k is odd
   * - ``rlreserved[:k]``
     - a random reserved bit (29 to 21) set in control word k
   * - ``rlliteral``
     - distance bits set in the first LITERAL
   * - ``rldistance``
     - the first token turned into a REPEAT of distance 1 at body word 0, its literal words removed
   * - ``rlover``
     - the count of the last token one too large
   * - ``rlextra``
     - a REPEAT of one word added behind the last token
   * - ``rlshort``
     - the last payload word removed, so the CRC word arrives before the body is complete
   * - ``rlelen``
     - E set to 2G - 1 (length error)
   * - ``rllen``
     - the payload cut to 2G words (length error)

``aux`` sets G to 10, ``len`` fails the header check and ``type`` gives the RLSHIFT an unknown type,
as for any packet. The unknown type of ``type`` and ``typecrc`` is 13, a response type, because 14
is now RLSHIFT.

The run-length testbenches use tiles of 4 chains of 320 cells and cores of 2 chains of 321 cells,
so the tiles' and the cores' lengths differ by one. Their ``prepare`` runs the generator with
``--care 0.1,0``: the even patterns have care bits at a density of 0.1 with zero fill and the odd
patterns none, so that a load of stimulus alone is a LITERAL of one word and a REPEAT. kyupy gives
the responses of both. The generator's default of ``--care 1`` draws the patterns of the other
testbenches unchanged.

The run-length tests and the existing top-level tests whose environment changed were run one at a
time with ``scripts/run_test.sh``, seed 1 and ``CTM_COVERAGE=0``, on the run-length decoder of
commit dfa6a66 merged with this environment. Each simulator was built with three build jobs, in
52 s for ``tb_top_rlshift`` and 67 s for ``tb_mem_rlshift``, and each run took 4 to 7 s. The five
run-length tests gave the same closing lines on the decoder of commit b43cddc. Coverage builds and
other seeds were not run.

.. list-table::
   :header-rows: 1

   * - testbench
     - closing line
   * - ``tb_top_rlshift``
     - 334 passed, 0 failed
   * - ``tb_top_rlshift_errors``
     - 494 passed, 0 failed
   * - ``tb_top_rlshift_resets``
     - 303 passed, 0 failed
   * - ``tb_mem_rlshift``
     - 1786 passed, 0 failed
   * - ``tb_mem_rlshift_errors``
     - 3201 passed, 0 failed
   * - ``tb_top_smoke``
     - 230 passed, 0 failed
   * - ``tb_top_shift``
     - 241 passed, 0 failed
   * - ``tb_top_errors``
     - 727 passed, 0 failed
   * - ``tb_top_sign_smoke``
     - 167 passed, 0 failed
   * - ``tb_mem_shift``
     - 437 passed, 0 failed

To show that the checks see the words that reach the endpoints, the model's decoder was changed in
a copy to drop the words of a token whose count runs past the body. ``tb_top_rlshift_errors`` then
closed with ``448 passed, 46 failed``, the first failures being the scan pulse counts of every
endpoint. The first network reset of ``rlshift_resets.tam`` and ``rlshift_resets_mem.tam`` falls
500 ns after the last word of the RLSHIFT was presented, while its REPEAT of 39 words still waits
for the tiles, but no port shows that the REPEAT was running when the reset came. Both programs
keep that case and add the resets of the next section.

Resets on the decoder output
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``event net_reset body=N`` waits until N body words of the last RLSHIFT sent have left
``ctm_rl_decode`` and then applies the network reset. ``event tp_reset body=N`` does the same with a
tester reset. On a ``shift`` line, ``cut=tp_reset@n:k body=N`` (or ``net_reset``) sends the first k
words of the n-th packet and applies the reset at that point instead of 1 us after the words.

The body words are counted by ``ctm_tb_rl_probe``, which ``env.f`` binds to every instance of
``ctm_rl_decode``. It sees only the decoder's output ports (``out_valid_o``, ``out_ready_i`` and
``out_o``). At each transfer it follows an RLSHIFT header, passes over the 2G descriptor words and
counts the data beats behind them. The gate-level netlist has no such module, so nothing is bound
in ``gate_smoke`` and a program run there cannot use ``body=``.

The environment reads the count at each falling network clock edge and applies the reset once it
has reached N. It reads the count again 1 ps after the reset pin falls, because the memory-fed
build polls the response ring before the reset and words go on leaving in that time. Each such
reset adds these checks:

* the last header that left the decoder is that of the RLSHIFT sent,
* fewer than E - 2G body words had left when the reset pin fell,
* the next body word belongs to a REPEAT token of the packet as sent.

The log gives the count and the span of the REPEAT, for example ``net_reset after 150 of 240 body
words`` and ``inside the REPEAT of body words 1 to 239, distance 1, 90 words left``.

The programs send the tiles' zero load of pattern 7 (or 5) in signature unmasked mode in one
RLSHIFT with 200 zero words to g9, a group of 16 chains of 400 cells that no endpoint holds, with
zero padding. Its body of 240 words is one LITERAL word and a REPEAT of 239 words of distance 1,
which the tiles hold to their pace once their queues are full. The network reset falls after 150
body words in both programs. In a copy of ``rlshift_resets.tam`` with the reset placed after 200
words, the output took 1,285 ns from word 150 to word 200, about 26 ns a word against 1.7 ns at
full rate, so the REPEAT was waiting for the tiles. ``rlshift_resets.tam`` then places a tester
reset after 150 body words of the same kind of packet, sent up to the REPEAT's control word, so the
REPEAT runs on after the reset and the cut closes the packet with a bad END.

The two tests and the tests that share their environment were run one at a time with
``scripts/run_test.sh`` and seed 1 on commit 83df877, first with ``CTM_COVERAGE=0``. The two
tests were then run again with coverage and gave the same closing lines. Every simulator was built
with three build jobs. ``make test``, the coverage report and other seeds were not run.

.. list-table::
   :header-rows: 1

   * - testbench
     - closing line
   * - ``tb_top_rlshift_resets``
     - 444 passed, 0 failed
   * - ``tb_mem_rlshift_errors``
     - 3693 passed, 0 failed
   * - ``tb_top_rlshift``
     - 334 passed, 0 failed
   * - ``tb_top_smoke``
     - 238 passed, 0 failed

To show that the checks see a REPEAT that has ended, the first of these network resets was placed
after 240 body words in a copy of ``rlshift_resets.tam``. ``tb_top_rlshift_resets`` then closed with
``442 passed, 2 failed``, the failures being the body words left and the REPEAT at the reset.

While the tiles take one word every 53 ns, the fabric alone lets ``tp_stop_o`` fall each time a
FIFO word is freed, so a stop of 2 us at every tester edge also needs the decoder to hold its
input. ``tb_top_rlshift_stop`` relies on this, because no port shows the decoder's state. Run with
``scripts/run_test.sh``, seed 1 and ``CTM_COVERAGE=0`` on the decoder of commit 06aaeb0, it closed
with ``151 passed, 0 failed`` and hit the cover point of a REPEAT of 100 words or more six times.
The same program with ``rlshift off`` in a copy, so that only the fabric held the stream, failed
both stop checks (``147 passed, 2 failed``).

Tester resets under a response
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tester_reset`` places a tester reset by what the receiver of the environment has taken of the
response stream, not by time. It waits for the edge of ``tp_clk_i`` that presents word K (a 64-bit
tester word) of the N-th response that the model owes, or of the last with ``rsp=last``. It lowers
``tp_rst_ni`` P ps after that edge, or with ``edge=take`` P ps from the next edge, at which the
receiver would take the word. A negative P places the reset before that edge. The reset is held for
C tester cycles, 6 by default. When the reset falls, the receiver must hold exactly the words ahead
of word K, or word K too when the reset falls after its taking edge, and ``tp_out_valid_o`` must be
low at every tester edge while the reset is held.

The expected lost count comes from the receiver and the model, never from the design. The response
that the receiver holds in part is lost, and a later copy of it fails as unexpected. Answers still in
the network can come out whole after the reset and are then checked as usual, so the environment
waits until the output has been quiet for 2 us and counts every answer that the model still owes as
lost. The first word after the reset must carry the header of a response. The next root STATUS_RSP
(word 1, bits 15:0) and TAM_STATUS (bits 31:24) must show the new count.

``tb_top_rsp_reset`` runs ``rsp_reset.tam`` in 27 rounds. Each round starts with a network reset,
which clears the lost count, and a STATUS with ALL set, which the six endpoints answer with
STATUS_RSPs of four tester words. The tester reset falls under words 1 to 4 of the first, the
third and the last response, 200 ps after the edge that presents the word in one pass and 200 ps
before the edge that would take it in another. Three more rounds place it 200 ps after the edge that
takes the last word of those responses, which must then count as sent. Each round ends with a SYNC,
a root STATUS and a TAM_STATUS read.

Run with ``scripts/run_test.sh``, seed 1 and ``CTM_COVERAGE=0`` on the RTL of commit 516a961, the
test closed with ``805 passed, 12 failed``. In each of the six rounds with the reset under word 4,
whether after the edge that presents it or before the edge that would take it, the root answer and
TAM_STATUS showed one lost response fewer than the receiver had failed to take whole. For example,
with the reset 200 ps after the edge that presents word 4 of the first response, the receiver held
three words of it and took four of the other five answers whole after the reset, so two were lost
and the root counted one. Every other round passed.

With commit 4356b11 merged, which counts a response as sent at the edge that takes its last word,
the test closed with ``817 passed, 0 failed``, built once without and once with coverage. With the
changed environment ``tb_top_resets`` closed with ``469 passed, 0 failed`` and
``tb_top_egress_reset`` with ``377 passed, 0 failed``, on both RTL versions. Seeds 2 and 3 of
``tb_top_rsp_reset`` also closed with ``817 passed, 0 failed`` on the merged RTL. Other seeds and
``make test`` were not run.

Commits across flushes
~~~~~~~~~~~~~~~~~~~~~~

``tb_top_commit_reset``, ``tb_top_commit_open`` and ``tb_top_commit_bound`` check at full size that
results committed by a good END survive a later network reset or loss of domain, by the rule and
the time bound of the interface specification (Compare). They run one simulator, each with its own
phase. ``make commit-full`` runs them outside CI, because their full-size simulator beside that of
``tb_top_targets`` took the CPU time of ``.ci/run`` past what two cores give in the CI limit. Group 7 holds tiles 30, 31 and 41 and core 131 with 16 chains by 40 cells, and group 9
holds tile 50 and core 130 with 4 chains by 37 cells, both in compare mode at divider 1. The tiles
run at 200 MHz, core 131 at 600 MHz and core 130 at 300 MHz, each on its own clock. The 130 idle
endpoints run at 50 MHz with their edges together (``core_aligned`` of the environment's
configuration), because their edges at random phases took over 40 % of the wall time.

Each case configures both groups, clears their results and loads and launches one pattern. It then
loads a second pattern whose ``flip`` bits disagree with the captured response, which stays open
because no LAUNCH follows:

* complete: both groups load it in one good SHIFT packet, with failing bits at cycles 3, 17 and 39
  of group 7 and at two drawn cycles of group 9
* open: group 7 alone sends the first of its two packets, with failing bits at cycles 3 and 17 and
  at one more drawn among the 20 cycles of that packet, and nothing follows its END

The chains of each failing bit are drawn from ``+seed``. The testbench waits until each of the six
endpoints has fired every scan pulse that the model gives it, takes the time of its last pulse at
``scan_clk_o`` and flushes in one of four ways:

* ``net_rst_ni`` low for 10 network cycles, then SYNC and the group configuration again
* NET_SRST through TAM_CTRL, then the same
* the core clock of tile 41 stopped, a STATUS to it 600 network cycles later that must get the
  domain-down answer, then the clock started again and a STATUS to the six endpoints 200 network
  cycles later
* the same with the STATUS to tile 41 sent at once after the clock stops

A running core clock of 10 MHz or more shows life within the default heartbeat timeout of 256
network cycles, so the testbench takes every domain as up 512 network cycles after a reset or a
clock start. It then sends a STATUS to the six endpoints, or to tile 41 again after a clock stop,
because the first answer after the start may still carry the domain-down code. Before each flush
the testbench calls ``executed`` of the model for each of the six endpoints, with the commit bound
taken as passed when the time since its last pulse is at least 16 of its core periods and 16
network periods. Besides the scoreboard's comparison of every answer, the testbench checks that
the model knows every result and predicts the failing bits of the case, with its first failing
cycle, channel and pattern, one unchecked load for each group that loaded, and one abort at each
flushed endpoint of a loaded group.

``tb_top_commit_reset`` flushes complete loads and ``tb_top_commit_open`` open loads, each in the
four ways, 2000 network cycles after the last pulse of the endpoint that pulsed last, or of tile
41 for a clock stop. ``tb_top_commit_bound`` places the flush by a share of that endpoint's bound:
a network reset at shares drawn from 0 to 49 % and from 50 to 99 %, at the bound and at a share
drawn from 101 to 200 %, and a clock stop at a share drawn from 0 to 99 %, for both kinds of load,
and a clock stop at the bound of an open load. Below the bound either outcome passes, the results
with the commit or without it, but the answer must be one of the two. The run reports how many of
each it saw.

Run with ``scripts/run_test.sh``, seed 1 and ``CTM_COVERAGE=0`` on the RTL of commit 6b3e8ca, the
first version of the commit stage, and with a bound of 24 core cycles, the three tests closed with
``1210 passed, 0 failed``, ``1206 passed, 0 failed`` and ``1642 passed, 0 failed``, in 92 s, 94 s and
119 s of wall time after a build of 885 s at two jobs on a shared machine. Seed 2 of all three and
seeds 3 and 4 of ``tb_top_commit_bound`` closed with the same lines. Over seeds 1 to 4,
``tb_top_commit_bound`` saw 38 flushed commits kept and 21 dropped inside the bound. Every drop
came from a flush at most 75 ns after the last pulse that it was timed from, about half of a bound
of 147 ns. With the changed environment, ``tb_top_smoke``, ``tb_top_shift``, ``tb_top_bcast``,
``tb_top_resets``, ``tb_top_errors``, ``tb_top_held_reset`` and ``tb_top_hunt`` closed with their
lines of `What was run`_ on seed 1 without coverage. On the RTL of the release and with the bound of
16 core cycles that the interface specification now gives, seed 1 closed with the same three lines,
in 99 s, 111 s and 116 s after a build of 531 s at six jobs, and ``tb_top_commit_bound`` saw 9
commits kept and 4 dropped by flushes inside the bound.

The same testbench and environment, run on the RTL of release 1.2.1 (commit 0a00908), closed with
``1194 passed, 16 failed``, ``1194 passed, 12 failed`` and ``1612 passed, 30 failed``. Each failure
is a STATUS_RSP of an endpoint whose committed results a flush had met past the bound. It read fail
0, fail count 0, one abort and one unchecked load, where the model gave fail set with the failing
bits of the case, and ``tb_top_commit_bound`` saw every one of its 14 flushes inside the bound
drop the commit.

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
       traffic, no transfer in reset, a word taken at the first write edge after each reset ends,
       and test mode (both sides follow either reset pin without a clock edge, every row takes the
       write data at every edge) followed by functional traffic and resets
   * - ``tb_regfile``
     - unit
     - ``ctm_regfile`` against a row model in functional mode, in test mode (every row clocked at
       every edge) and in functional mode again, and ``ctm_reset_sync`` (assertion without a clock
       edge, release at the second edge, the pin itself in test mode)
   * - ``tb_framer``
     - unit
     - random streams with idle and SYNC words, header and CRC errors, flipped length bits, the SYNC
       hunt, cuts, backpressure, one word per cycle, counter saturation, each CRC from zlib
   * - ``tb_tp_port``
     - unit
     - full rate, tester clock pauses, the stop allowance, tester and network resets, TAM disable, a
       response cut by a tester reset, and a network reset at eight points of a response, each at
       its own phase of ``tp_clk_i`` (20 ps before and after an edge among them). Each tester word
       is checked against the words that the egress took, paired as they must be sent. The
       receiver takes a tester word at the rising edge of ``tp_clk_i``, as the tester does. A
       tester reset falls 200 ps after the edge that presents each word of a response of 8 words,
       and 100 ps before the edge that would take it, and likewise at the last word of a response
       of 7 words. The lost count must then grow by exactly the responses that the egress accepted
       and the receiver did not take whole. Only whole
       words of the cut stream may follow the reset, none after the first tester edge, and the next
       word must head a response offered from the first cycle after the reset. A tester word is
       presented in the first cycle after each reset too. The overflow count is held through tester
       resets, counts on after them, stays within its bounds across a tester reset in the middle of
       an overflow burst, and is cleared by a network reset.
   * - ``tb_tap``
     - unit
     - every instruction, the 32 transitions against a table, Test-Logic-Reset from every state,
       TRST, TDO timing and its rest value, the TAM_CTRL crossing, TRST pulses of 0.4 ns at four
       offsets from the network edge, and a TAM_STATUS read across a count step whose bits arrive
       skewed
   * - ``tb_tap_resets``
     - unit
     - the TAP's two crossings under one-sided resets: the network reset pin alone in the middle of
       TAM_CTRL writes and of TAM_STATUS reads, TRST alone in the middle of TAM_CTRL writes, each
       followed by a JTAG access in the first TCK cycle after the reset ends. The enable is low in
       every network cycle in reset and back within 8 network cycles, TAM_CTRL keeps or clears its
       value, and TAM_STATUS shows the network side's value.
   * - ``tb_apb_regs``
     - unit
     - the host register block against a cycle model written from the register rules, with stand-ins
       for the reader and writer: reset values, one wait state, unused and misaligned addresses,
       read-only registers, partial strobes, descriptor and ring value rules, the queue filled, a
       push refused when full, during a network reset and in the first cycle after it, a push
       meeting a pop, W1C meeting its event, a counter read meeting its event, the RING_FULL edge,
       ``irq_o``, NET_SRST, a network reset meeting a write, a pin reset in mid-transfer, a transfer
       in the first cycle after it, and 6,000 random transfers with random events and resets
   * - ``tb_axi_host``
     - unit
     - the AXI reader and writer against an AXI memory model that checks burst shape, the 4 KB rule,
       WLAST, handshake stability and eight outstanding on each side. Reader: random descriptors,
       latencies and stalls, full rate with the first beat 484 cycles after each request, SLVERR and
       DECERR mid-packet, network and interconnect resets with reads in flight. Writer: random
       responses read back as software would, a 64-byte ring held full, write errors that stop the
       ring and its restart, a write error with four later bursts outstanding, the early close of a
       lone response and of a paused one at the specified cycle, 4 KB and ring-end splits, a ring
       restart and each reset with bursts in flight followed by traffic in the first cycle after, an
       interconnect reset 0 to 5 edges before a response's last word and one in a pause inside a
       response, each with the exact responses lost, an interconnect reset at each edge from 3
       before to 4 after a publishing write response, with RING_WPTR checked against the old and the
       whole new value and every beat it covers checked as landed, and the ring rate at 500 cycles
       from AW to B with the egress streaming unload data back to back and with one idle cycle after
       each response, and an empty ring that never reads as full during or after a network reset on
       64- and 1024-byte rings. ``+write_rate`` with ``+write_latency=N`` runs only the ring rate.
   * - ``tb_axi_rate``, ``tb_axi_rate_burst``
     - unit
     - ``tb_axi_host`` with ``+rate`` or ``+rate_burst``: the reader's rate with 500 cycles from
       each request to its first beat, which must be one word per cycle and fails (see Known issues,
       Failing tests), or to its RLAST beat
   * - ``tb_sequencer``
     - unit
     - every packet type with the broadcast root and the egress, random masks, CFG holding later
       packets, CFG_DONE, ERROR and abort after each bad packet, SHIFT cut-through rate, root
       status, egress CRC against zlib, resets, and the CFG_DONE sequence over 300 writes. SIGN
       with each flag pair, held until its CRC word has been taken, with a failed CRC, cut after
       each word, at lengths 0 to 63 other than 3, and between LAUNCH and SHIFT packets at full
       rate and under backpressure. RLSHIFT packets as the run-length decoder hands them on, with
       the expected messages and ERROR responses from the testbench's own rules for type 14: good
       headers at G = 1, 2 and 8 with more, fewer and as many beats as words sent, which must leave
       as a SHIFT with G and a good END, lengths of 2G and below rejected and 1 + 2G accepted at
       every G (beside a SHIFT of length 2G, which is accepted), G of 0 and 9 to 15, and closing
       beats with a bad CRC, a cut (also before word 0), ``ERR_ENCODING`` and ``ERR_LENGTH``, each
       followed by a packet of another type. Every ERROR of an RLSHIFT must carry its header as
       sent. A header that fails the length rule is sent with no payload, as the decoder passes
       it, and also with its payload words. A long RLSHIFT must leave one word per cycle ahead of
       its CRC. Three runs of 300 packets, two in five of them RLSHIFTs, go at full rate and under
       backpressure, followed by resets with RLSHIFTs in flight
   * - ``tb_fabric``
     - unit
     - 8 x 17, 2 x 3 and 1 x 8, every word at every endpoint in order, mask substitution, endpoint
       backpressure, packet-atomic return merges, the acknowledgment chain, throughput
   * - ``tb_fabric_ep``
     - 2 x 4
     - fabric with real endpoints and scan chains: every stimulus bit at every selected chain in
       order, broadcast over eight patterns on clocks 0.5 % apart with no stall, mixed groups,
       lengths 1 to 3, slow cores, a core clock stop that leaves its command queue full, and a
       network reset while every endpoint is shifting. The pattern that the reset cuts spreads both
       groups over all its packets in equal shares, and the reset waits until every endpoint has
       pulsed eight times with none within a pulse of its pattern's end, failing if an endpoint
       finishes first or 100,000 network cycles pass
   * - ``tb_endpoint``
     - unit
     - random group layouts, CFG acknowledgments with the domain up, down and masked, each status
       answered once, heartbeat timeout, a write or a CLEAR taken just before a clock stop never lands
       (stopped in the command buffer and in the write stage), network reset, WRAP packets through a testbench wrapper (queue entries and WRAP_DATA chunks, empty and
       cut-short packets, WRAP between shift packets), WRAP to a down domain, core reset and clock
       stop in mid-packet (domain-down answer numbered after the chunks sent), WRAP in the first
       cycle after the core reset, one word per network cycle into a 16-chain group with compare,
       and unload pulse spacing for 16 chains at dividers 1 to 4 with the core clock at a third of
       the network clock and at a divider of 3 with equal clocks, failing on any late pulse. SIGN
       messages in every response mode, random and directed: the two queue entries in consecutive
       cycles and only with two entries free (a SIGN behind a full queue, which must wait while one
       entry is free), SIGNs to a down domain (answered once with the domain-down code, a missed
       check counted, a SIGN with both flags clear counted as dropped), SIGNs queued at a core reset
       and a clock stop (retired, counted and answered down), the missed check count against a CLEAR
       while down and while up, a STATUS with a CLEAR right behind it after a missed check, answered
       by the core side and, after a clock stop, with the domain-down code (the answer reports the
       missed check, the next STATUS reports none, and the phase fails unless the CLEAR reached the
       endpoint while the STATUS was outstanding), and signature intervals with the verdict and
       MISR value of the unit model (void after a shape write, an unchecked load, a failing packet of another group
       and an abort, pass, fail, not checked, unmasked mode and a SIGN between two packets of a
       pattern). As the last phase, four owned SIGNs (CHECK and REPORT, CHECK alone and REPORT
       alone) wait behind two slow loads at a divider of 64, and each must be held first by a full
       queue and then with one entry free. The phase fails unless the three SIGNs with REPORT are
       answered once each with the code of the unit model (void, pass and not checked), no missed
       check is counted and the next STATUS reports the failed check. Each SIGN phase starts with a
       CLEAR, and its status answers must report exactly the stalls that the testbench counts on
       the pins since then, the empty pulse slots between the pulses of each pattern, with every
       pulse on the grid of the divider. A SIGN phase sends a SIGN between the two packets of a
       20-cycle pattern of 16 chains in signature mode at dividers 1, 2, 4, 6 and 8, where both
       checks must pass and the slots that the SIGN holds the data back count as stalls. Then an
       UNLOAD of 5 cycles between the two packets must abort the pattern (one abort, no pattern
       open and chain-valid clear in the next status answer), the check of that pattern and of
       the next load must be void, the check after them must pass and no further stall may be
       counted. With the core clock at a third of the network clock, patterns of 16, 8 and 4 chains
       in compare mode, sent in three and five packets at dividers 1, 2 and 3, must leave no empty
       slot on the pins, and two patterns of 150 cycles whose second packet comes 600 network
       cycles after the first must count exactly their empty slots. Two phases keep the commit
       of a good END in the middle of a load pending, check that the next entry carries it, and
       drop it with a core reset and with a clock stop right after a second such END, so that the
       first entry after the return carries none. The command monitor compares every queue entry
       with its commit flag. It expects the END of a packet that ends the load, or leaves none
       open, as an entry of its own behind the load's last shift cycle, and no entry for a good END
       when no pattern start or shift cycle has been queued since the last commit and no commit is
       held. It takes a good END that the endpoint queues on its own only where a held END has
       arrived, the queue is empty and the core side has started every entry that it took, and the
       next entry must then carry no commit. Every held END must reach the core side within 16 core
       cycles and 16 network cycles of the later of its arrival at the endpoint and the last take,
       pulse or handshake edge of the entries ahead of it. The END phases check that a load ending inside its packet puts
       its END right behind its last shift entry and leaves no empty slot at dividers 1 and 2,
       and that the next pattern's first pulse comes as long after its last entry as the first
       pattern's did. Loads of 16 and 4 chains split over two packets at divider 1 must count
       exactly their empty slots with the second packet right behind the first (where there must
       be none), after the lone END of the first and at 17 gaps around the lone END's time, and
       both orders of the lone END and the second packet must occur. The committed results of a
       closed and of an open load (fail, count, first failing cycle, channel and pattern) must
       survive a network reset, a loss of domain, a clock stop with restart and a clock stop
       shorter than the timeout, each after the bound, with one abort counted for all but the
       last. A network reset and a core reset in every network cycle from 9 ahead of the lone END
       to 27 after it must leave the packet's results committed whole or dropped, never
       committed without a lone END, and no stale END behind them, with an access in the first
       network cycle after each reset. Half a load with its END held is followed by SHIFT packets
       for other groups, back to back for 3,000 network cycles, once of 4 to 9 words and once of 4
       words. Exactly one lone END must reach the core side within the bound while they stream,
       and the load's results must survive a network reset in the middle of the stream and a loss
       of domain after it. With no load open and an UNLOAD of 1,000 cycles stopped by its response
       path, the endpoint must take all 40 SHIFT packets of 34 words for another group within
       2,720 network cycles and queue none of their ENDs. A clock stop 8 network cycles after the
       second packet of an open load has left the lane, while its END is held, must keep the
       results that the first packet's lone END committed and drop those of the second. The first
       entry after the return must carry no commit, and the ENDs of a packet for another group and
       of an empty packet of the own group must take no entry
   * - ``tb_ep_core``
     - unit
     - chains of length 1 to 3, dividers 1, 2 and 5, stalls, the first-pulse hold (also across a
       150-cycle pause in the feed at a divider of 4), aborts and chain-valid, launch, common
       registers, status and unload answers, flush and core reset, each
       wrapper operation against a testbench wrapper at dividers 1 to 6 (WRCK spacing, controls and
       WSI still at WRCK edges, WRSTN timing, chunks of 0 to 11 words), late data words, a stopped
       response path, WRAP inside an open pattern without a stall, flush and core reset in
       mid-operation followed by an operation in the first cycle after, a WRAP right behind the last
       shift entry, its END and an unload at divider 1 with 16 chains, and the order of scan and
       WRCK pulses on the pins in each case. Signature compaction: the model's MISR against the
       worked example of the interface specification, loads in both signature modes with single
       and packed entries, passing, failing, unchecked and reported-only SIGNs, a SIGN in
       mid-pattern and one whose expected entry arrives late, the void flag set by an abort with and
       without a pattern open, a bad END with and without a pattern open, a signature load that
       starts with chain-valid clear, a flush that meets an executing SIGN or one still queued and
       a core reset, SIGN against CLEAR, the 8-bit counts saturating after 260 failing and 260 void
       checks, and six rounds of random loads in every mode with SIGNs between and inside patterns.
       The stream carries a good END as the commit flag of the next entry. Scenarios: a good END
       after every one, three or seven entries of patterns of 16, 8 and 4 chains at dividers 1, 2
       and 3, which must leave no empty slot, a STATUS or CFG in the middle of a queued pattern at
       dividers 1 and 2, with and without a commit on it, whose held slots must count, a good END
       ahead of a LAUNCH, STATUS, CLEAR, SIGN, WRAP, START and a second good END, each checked by
       the committed results and the chain-valid flag that follow, and a bad END right behind a
       pending commit, which keeps the results of the packet before it and counts one abort. The
       stall count of each status answer is checked against the pulses on the pins: every gap
       between two pulses of a pattern must be on the divider grid and counts exactly its empty
       slots. A pattern closed before its last cycle may count up to ``4 / divider`` more slots up
       to the command that closes it, and a status answer built inside a gap may count the slots
       of that gap so far. A response word that is offered and not taken must stay unchanged until
       it is taken. In the phases ``status_in_stall`` a pattern of 16 chains at dividers 1 and 3
       pulses its first 16 to 27 cycles and stalls because its later data is held back, and two
       STATUS queries are answered while it stalls, with ``rsp_ready_i`` held low for 5 to 60
       cycles at every word. A query executes no earlier than the edge that takes it from the queue
       and no later than the first offer of its header, so the stall count of each answer must lie
       between the empty slots that the pins show at those two edges, and the second answer must
       report more stalls than the first. With the ``ctm_ep_core`` of commit 8b37a29, which reads
       the count live, and Verilator's error limit raised so that the run goes on past
       ``response_held``, all six phases fail on seeds 1 to 3 and the 89 others pass. Word 2
       changes while it is held, and every count equals the slots at the take of word 2
   * - ``tb_ep_sign_stall``
     - unit
     - ``ctm_ep_core`` with a pattern of 20 shift cycles of 16 chains, every entry queued before its
       first pulse, at dividers 1, 2, 4, 6 and 8, alone, with a STATUS after its tenth cycle and
       with a SIGN there. Each case fails unless its 20 pulses fire on the divider grid and the
       stall count of the STATUS answers grows by exactly the empty slots between them, which
       must be none for the pattern alone and at least one with a command in its middle
   * - ``tb_ep_sign_reset``
     - unit
     - ``ctm_endpoint`` with a SIGN that has CHECK set, REPORT clear and a wrong expected signature,
       so that every executed check fails, and a status query behind it. Both are queued behind a
       stopped core clock, so every case has the same core timing once the clock restarts. A core
       reset asserts at each core cycle from the restart to ten cycles after the core side starts
       the query's answer, which covers the SIGN waiting in the queue, its take, verdict and completion
       words and the query behind. A second pass tears the word that the network side takes at the
       first edge after the reset into the completion's header, or into its last word once the
       header has been taken. A completion counts as a verdict only if its last word was taken
       whole more than one network cycle before the reset, and its code must then be fail. Each
       case fails unless that verdict and the missed checks of the status answers before and
       after the reset add up to exactly one, and unless the query behind confirms the failing
       signature or, answered as domain down, reports the missed count. The header is written at
       core cycle 10 and the query's answer at 13, and the sweep runs to cycle 23. With the
       ``ctm_ep_rsp`` of release 1.1 in a copy under ``build/``, which retires the SIGN as it takes
       the header, it closes with ``481 passed, 13 failed``: every torn header from cycle 0 to 11
       and the plain reset at cycle 11 leave the SIGN with neither a verdict nor a missed check
   * - ``tb_misr``
     - unit
     - ``ctm_ep_misr`` against the testbench's own model of the MISR step, from random initial
       state: the worked example of the interface specification (Signature compaction) in both
       signature modes, alone and with set bits on chains 3 to 15 and stalls, every chain count from
       1 to 16 in both modes with random masks (all ones when unmasked) and set bits at and above
       the count, takes, void sets meeting a take or a step, 4,000 random cycles, a reset in
       traffic followed by a step, a take and a take with void set in the first cycle after it, and
       two single-bit errors in every pair of chains a < b, at offsets b - a, 0, 1, 2, 3, 5, 8, 16
       and 31 in both orders, none of which may cancel
   * - ``tb_rl_decode``
     - unit
     - ``ctm_rl_decode`` against the expander class of the testbench, described below
   * - ``tb_wrapper``
     - 8/8/2 and 10/10/1 cells
     - two ``ctm_wrapper`` instances against the testbench's own wrapper model at each WRCK edge:
       every WIR code, WIR and WBR readback, capture, update, transfer, the precedence of ShiftWR,
       WS_SAFE and WS_CLAMP held through 600 shifts, WRSTN in mid-shift, the LIFO example of
       "Design of an IEEE 1500 wrapper for NoC resource nodes" (section 3.4) with a behavioral
       10-byte LIFO behind a clock pin cell, 100,000 random cycles with resets, and 240 rounds of
       WIR updates on and off the LIFO clock pin with the functional clock running at random
       periods of 4 to 20 ns or stopped high or low, under a pin monitor that fails on any high or
       low phase shorter than half a functional clock period. A test mode phase sets ``test_mode``
       while WRSTN is low and runs WIR codes, WBR loads with update and transfer, and clock stops
       and restarts. The LIFO clock pin must take every functional clock edge and no other, also
       while it holds a value and under WS_INTEST, and every other output must match the model.
       Test mode is cleared under WS_BYPASS after the switch back has completed, the pin switches
       again with the model's checks, and test mode is set and cleared once more with WRSTN low
   * - ``tb_top_smoke``
     - 2 x 3
     - IDCODE, Capture-IR, BYPASS on used and unused codes, TAM_CTRL read-back, enable through
       TAM_CTRL, SYNC, STATUS to the root and to each endpoint by ALL and by mask, broadcast and
       unicast CFG with CFG_DONE, ``common_o`` values, a WRAP packet of WIR shifts and its WRAP_DATA, wrapper
       outputs held low, TAM_STATUS
   * - ``tb_top_shift``
     - 2 x 4
     - broadcast shift into four tiles and unicast into cores, five groups in one packet, chains of
       length 1, 2 and 3, groups of lengths 7 and 8, compare off, capture with 1, 2 and 3 pulses,
       patterns over two and three packets, compare against kyupy with four capture faults, status
       of each endpoint (fail, fail count, first failing pattern, cycle and channel, unchecked
       loads), unload data of tiles and cores and one unload over two chunks, scan pulse and capture
       counts
   * - ``tb_top_sign_smoke``
     - 2 x 3
     - four tiles in signature mode and two cores in signature unmasked mode, a first SIGN that
       only opens the interval, checked and reported SIGNs over two patterns each, a SIGN in the
       middle of a pattern, one tile with a capture fault that fails alone, noise on the masked
       scan-out bits of the tiles, and STATUS of every endpoint with the signature counts, the void
       flag and the first failure marked as a signature
   * - ``tb_top_sign_bcast``
     - 2 x 3
     - the simulator of ``tb_top_resets`` on ``sign_bcast.tam``: the four tiles in broadcast in
       signature mode with a capture fault in tile 2 and the two cores in signature unmasked mode,
       checked intervals of one and two patterns, then the same with the two modes swapped after a
       CLEAR. Tile 2 alone must fail, with the first failure marked as a signature and the id of
       its first failing interval as the first failing pattern, and every other endpoint must show
       fail clear and no failing, void or missed check. Last, noise on the masked scan-out bits of
       all six endpoints in signature mode, where every check must pass. The fabric is the CI size
       of the other broadcast tests, four tiles in place of 128, because a second full-size
       simulator beside that of ``tb_top_targets`` does not fit the CI time
   * - ``tb_top_sign_void``
     - 2 x 3
     - the simulator of ``tb_top_resets`` on ``sign_void.tam``, the cases of design review row 55
       in signature mode: a CRC error in the last SHIFT packet ahead of a SIGN, a discarded packet
       with no pattern open, a tile clock stop, a core reset of one tile alone after a status query
       has confirmed its launch, and UNLOADs of a tile and a core inside an interval. Each gives the
       model's void verdict in SIGN_RSP and the void count, the interval after a skipped LAUNCH or an
       unchecked load is void too, and a clean interval follows that must pass. Then a CLEAR inside
       an interval in which the faulty tile 2 fails and tile 1 has unloaded: both keep their
       verdicts, and the failing and void counts of the earlier intervals are cleared
   * - ``tb_top_sign_missed``
     - 2 x 3
     - the simulator of ``tb_top_resets`` on ``sign_missed.tam`` (design review row 57): tile 2
       turns faulty in the last interval and its clock stops before the final SIGN and restarts
       before the final STATUS, which must show one missed check in word 4 and no fail. A core
       reset of tile 1 with a SIGN queued behind its stopped clock, ahead of the heartbeat timeout,
       and one with a SIGN queued behind 24 shift cycles at divider 16, 100 ns after the packets
       were sent. The scan pulse count of tile 1 must then lie between the count that the last
       answer confirmed and the model's, and the next interval is void and the one after it passes.
       SIGNs with REPORT, with CHECK, with both and with neither to a core held in reset and to a
       core whose clock has stopped, each answered once with code 3, with the missed checks counted
       and the SIGN with both flags clear counted as dropped. A CLEAR then clears the missed counts
       and a clean interval follows
   * - ``tb_top_sign_queue``
     - 2 x 3
     - the simulator of ``tb_top_resets`` on ``sign_queue.tam`` (design review row 56): the tiles at
       divider 32 with five patterns queued ahead of a SIGN, more than their command queues hold,
       a SIGN in the middle of a pattern behind full queues with core traffic behind it, and the
       same at divider 128, where the SIGN waits 2.5 us with one entry free. Each SIGN_RSP value
       and verdict is checked, and a SIGN right behind another gives the signature 0
   * - ``tb_top_sign_resets``
     - 2 x 3
     - the simulator of ``tb_top_resets`` on ``sign_resets.tam``: a SIGN as the first packet after
       each reset ends. After a tester reset between packets the check passes, and after TRST in
       the middle of a SHIFT packet it is void. After a core reset of a tile and a core, and after
       a core reset held and released, the model accepts a void verdict or the domain-down answer.
       The next check of that tile and core must be void and leave the first failure known,
       because their next load starts with chain-valid clear. A network reset with a SIGN queued behind shift data at divider 16 must leave that SIGN
       unanswered and uncounted and void the next check. After a network reset and after NET_SRST
       the group registers are 0, so the SIGN reaches no endpoint and nothing answers or counts
       it. Each is followed by a status query and a clean interval
   * - ``tb_top_sign_meet``
     - 2 x 3
     - the simulator of ``tb_top_resets`` on ``sign_modes.tam``, ``sign_flags.tam``,
       ``sign_fields.tam``, ``sign_commands.tam`` and ``unload_open.tam`` in that order, the SIGN
       cases of the interface specification (Where requests meet) that the tests above do not
       reach. A write that changes
       the tiles' response mode from signature to unmasked and from unmasked to compare while a SIGN
       still waits behind 24 shift cycles at divider 32, where that SIGN must pass and the next one
       be void. One SIGN packet that selects groups in signature mode, compare mode and mode off,
       first over an empty interval, where every check passes on 0, and then with a wrong expected
       signature, where every check fails and tile 2 keeps its earlier compare failure as the first
       failure. A compare failure after a failing check must not replace it. SIGNs to a group with
       no endpoint, to a tile that has left its group with MEMBER clear and to one moved to another
       group while a SIGN taken under the old group still waits in its queue. REPORT alone (code 4
       and the MISR value, or code 2 when void), CHECK alone, and neither flag after a discarded
       packet, which clears the void flag. An UNLOAD between the last load and the SIGN, and a WRAP
       packet, an UNLOAD of zero cycles and a TILE_CTL write inside an interval, none of which may
       void the check. A second LAUNCH, a LAUNCH of a pattern sent in part, SIGNs discarded for a
       CRC or a length error, a SIGN in the middle of a pattern ahead of a bad SHIFT packet and a
       SIGN with aux set. Groups 8 and 15, 16-bit signature ids, and SIGN answers queued while the
       tester clock pauses. Last, an UNLOAD of one tile and one core in the middle of a load, in
       compare mode with fewer cycles than the response left in the chains, in signature mode with
       more, and in signature unmasked mode with more cycles than the chain holds. The UNLOAD must
       abort the pattern, so a status query right after it shows one abort, no pattern open,
       chain-valid clear and the void flag set. The rest of the load and its LAUNCH are skipped,
       which the scan pulse and capture counts check. In compare mode a capture fault gives one
       failing bit in the first packet, and the fail count must stay at that bit. The check of the
       aborted pattern is void in all three modes, the next load counts as unchecked and its check
       is void in the signature modes, and the check after that passes. UNLOADs of zero cycles to
       two other endpoints inside the same pattern must abort nothing, and a tile with a capture
       fault in the signature unmasked interval must fail beside the two void checks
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
       TAM_STATUS. Then LAUNCHes with no pattern open: a second LAUNCH after a captured pattern
       (its chains unloaded after three pulses in all), an UNLOAD followed by a LAUNCH and a LAUNCH
       of a pattern sent only in part, each capturing and followed by an unchecked load, and
       LAUNCHes skipped after a discarded packet and after an EP_LENGTH write with no pattern open.
       Last come three pattern starts that must open no pattern: a SHIFT packet cut by a TAM
       disable after the descriptor of g0 and before its first frame word, the same cut by NET_SRST
       with chain-valid clear, and a complete SHIFT packet that lists g1 (compare on, chain-valid
       clear) with pattern start and N = 0 beside a pattern of g0. Each starts from a CLEAR, and
       its status query must show the abort and unchecked counts unchanged and no pattern open in
       g1, before a clean pattern follows
   * - ``tb_top_resets``
     - 2 x 3
     - tester clock paused mid-packet, tester reset, TRST and TAM disable during shift, network
       reset by pin and by NET_SRST during shift, core reset mid-pattern, a status query while a core
       reset is held, a tile clock stopped in mid-pattern while the others finish, regrouping
       between and during patterns, an access right after each reset ends, and NET_SRST while a
       pattern start waits behind the held first pulse of a pattern cut by a tester reset, after
       which a CLEAR must make the abort and unchecked counts exact again
   * - ``tb_top_egress_reset``
     - 2 x 3
     - the simulator of ``tb_top_resets`` on ``egress_reset.tam``: STATUS answers and UNLOAD_DATA
       chunks cut by a network reset at four points of a response and by NET_SRST, each followed by
       a status query and a fresh program, with each word received of a cut response checked
       against the model
   * - ``tb_top_rsp_reset``
     - 2 x 3
     - the simulator of ``tb_top_resets`` on ``rsp_reset.tam``: a tester reset under each word of
       the first, the third and the last STATUS answer of a stream, placed by the words that the
       receiver has taken, with the lost count of the root and of TAM_STATUS checked after each
   * - ``tb_top_held_reset``
     - 2 x 3
     - the simulator of ``tb_top_resets`` on ``held_reset.tam``: a status query to core 5 while its
       reset is held, answered domain-down with nothing counted as dropped, then a pattern after the
       release
   * - ``tb_top_unload_pause``
     - 2 x 3
     - the simulator of ``tb_top_resets`` on ``unload_pause.tam``: an unload of 32,000 cycles
       (2,000 words) from core 4 with 14 patterns, status queries and another unload queued behind
       it, ``tp_stop_o`` held while its command queue is full and no CFG is outstanding, then two CFG
       packets and more traffic behind it while the tester clock stops 12 times for 2 to 8 us, every
       other time inside a response. Then a CFG to the five other domains while tile 1 unloads
       12,000 cycles, whose CFG_DONE and the other answers must arrive while the unload streams and
       within the broadcast write target, and a broadcast behind that unload with 8 more stops.
       Each answer is checked whole and in order, TILE_CTL must change after the scan pulses queued
       ahead of it in each domain, and the root counters and TAM_STATUS show no lost response and
       no overflow
   * - ``tb_top_lifo``
     - 2 x 3, wrapped
     - ``tb_top_wrap`` with ``lifo.tam``, the LIFO example of "Design of an IEEE 1500 wrapper for
       NoC resource nodes" (section 3.4): WS_INTEST loaded and read back, 31h and then A8h pushed
       by update, transfer, update, then two pops with capture that return A8h and then 31h in
       WRAP_DATA, once with one packet per vector and once with the whole sequence in one line
       (``wir ep=131 WS_INTEST; wbr ep=131 load=v1; update; transfer; update; capture``). The
       program shifts no scan chain, so the chain lengths of ``tb_top_wrap`` do not change it
   * - ``tb_top_lifo_clock``
     - 2 x 3, wrapped
     - ``lifo.tam``, ``wrap.tam`` and ``lifo_clock.tam`` in turn with the LIFO's functional clock
       running at 7318 ps. Five periods fit within the 16 WRCK pulses that a switch may take with
       the core at 600 MHz, and half a period within the four core cycles between the UpdateWR
       pulses of update, transfer, update. ``lifo_clock.tam`` pushes and pops across switches to
       and from WS_BYPASS, holds WS_SAFE through a 300-bit shift, captures the running clock
       under WS_EXTEST and returns to it through a RESET operation
   * - ``tb_top_wrap``
     - 2 x 3, wrapped
     - every instruction read back through the WIR, an unlisted code read back as WS_BYPASS, WBY under WS_BYPASS and
       an unlisted code, EXTEST and INTEST capture with WBR read-back on both cores, WS_SAFE and
       WS_CLAMP held through shifts of 1500 bits and WS_SAFE through 600 bits on the pins, skipped
       operation codes, an empty WRAP packet, a WRAP packet beyond the last endpoint that gets no
       answer, WRAP
       packets between the SHIFT packets of a tile group and inside an open pattern of the wrapped
       cores' own group, WRAP to a stopped domain and to a domain in reset, a RESET operation,
       core reset and network reset in the middle of an 1800-bit shift, each followed by a WRAP in
       the first cycle after the reset ends
   * - ``tb_top_wrap_order``
     - 2 x 3, wrapped
     - ``tb_top_wrap`` with ``wrap_order.tam``: a WRAP right behind the last SHIFT packet of a
       pattern on the tiles at 200 MHz, with dividers 1 and 4, and on the wrapped cores in a pattern
       of both groups, each followed by its LAUNCH, with the order monitor checking the pins
   * - ``tb_top_wrap_trst``
     - 2 x 3, wrapped
     - the simulator of ``tb_top_wrap`` with ``wrap_trst.tam``: ten slow patterns at divider 48
       that fill the command queues, the fabric and the tester port, then a WRAP that loads the
       WIR followed by TRST between packets, and six more patterns, a WBR load with UPDATE and a
       tester reset. Each event is followed by SYNC and a read-back that must show the WRAP
       executed. Before a link event placed between packets (``event``) or after k words of a
       packet (``cut=``), the environment waits until ``ctm_tb_ingress_probe``, bound to
       ``ctm_tp_ingress``, shows that the framer has taken every word presented, because a cut
       drops the words that the tester port still holds and the model has already taken them in.
       With the wait removed the test fails, as seed 3 of ``tb_top_hunt_weighted`` did. The
       memory-fed build and the gate-level netlist have no ``ctm_tp_ingress``, so they keep the
       fixed waits
   * - ``tb_top_targets``
     - 8 x 17
     - the targets at full size. Payload efficiency and stalls over a mixed pattern set with 128
       tiles of 16 chains by 412 cells in broadcast and four cores of 4 chains at 100 MHz,
       broadcast write latency to all 136 domains and the serial time for the same writes
   * - ``tb_top_commit_reset``
     - 8 x 17
     - committed results kept across a network reset by pin and by NET_SRST and across a stopped
       core clock, with the query of the stopped domain sent late and at once, 2000 network cycles
       after the last scan pulse of complete loads of two groups, and the abort of the pattern left
       open (see `Commits across flushes`_). It and the next two run in ``make commit-full``, not
       in ``make test``
   * - ``tb_top_commit_open``
     - 8 x 17
     - the simulator of ``tb_top_commit_reset`` with ``+phases=2``: the same four flushes after a
       load of group 7 left open behind the END of its first packet
   * - ``tb_top_commit_bound``
     - 8 x 17
     - the simulator of ``tb_top_commit_reset`` with ``+phases=3``: flushes before, at and past
       the commit bound, where before it the answer must show the results with or without the
       commit
   * - ``tb_rl_figures``
     - none
     - the tester words of the run-length pattern sets with and without run-length coding,
       counted as the ATE compiler sends them, with the reference model expanding every RLSHIFT
       (see `Run-length figures`_)
   * - ``tb_top_rl_targets``
     - 4 x 2
     - the stall-target mix with run-length coding: four tiles of 16 chains by 412 cells in
       broadcast at 200 MHz and four cores of 4 chains at 100 MHz, on ``rl_targets.tam`` and
       ``rl_targets_full.tam``, with no stall allowed at any endpoint
   * - ``tb_mem_bcast``
     - 2 x 3, memory-fed
     - ``smoke.tam`` and ``bcast.tam`` through descriptors and the response ring, with random AXI
       latency up to 64 cycles and 20 % stalls on each channel
   * - ``tb_mem_shift``
     - 2 x 4, memory-fed
     - ``shift.tam`` as above
   * - ``tb_mem_errors``
     - 2 x 3, memory-fed
     - ``errors.tam`` and ``resets_mem.tam``: the descriptor queue running dry in mid-packet, ENABLE
       cleared, network reset by pin and by NET_SRST during shift, core reset, clock stop and
       regrouping, each followed by an access right after
   * - ``tb_mem_sign``
     - 2 x 3, memory-fed
     - the simulator of ``tb_mem_host`` on ``sign_mem.tam``: a signature-mode program with a faulty
       tile, noise on the masked bits of the tiles, a descriptor queue running dry in a SHIFT
       packet, a CRC error ahead of a SIGN, a SIGN to a core held in reset and a network reset,
       with every SIGN_RSP and STATUS_RSP taken from the response ring
   * - ``tb_mem_wrap``
     - 2 x 3, memory-fed, wrapped
     - ``lifo.tam`` and ``wrap.tam`` unchanged, with the wrapped cores and pin monitor of the
       pin-fed harness behind endpoints 4 and 5
   * - ``tb_mem_host``
     - 2 x 3, memory-fed
     - register rules (refused addresses, strobes, read-only registers and values, reserved bits,
       RW1C, interrupts enabled and not), SLVERR and DECERR in the middle of a packet with the next
       descriptor, a ring write answered with SLVERR that stops the ring (no publication, a later
       response held in the network, restart by RING_BASE), RING_FULL with a 64-byte ring and no
       response lost, four queued descriptors and a refused fifth, ENABLE cleared in mid-descriptor
       and set again with reads outstanding (no further word of that descriptor reaches the framer),
       and each of ``net_rst_ni``, NET_SRST, ``axi_rst_ni`` and one ``core_rst_ni`` alone with eight
       reads and a write in flight, each followed by an APB access in the first cycle after and a
       new descriptor, NET_SRST held until the abandoned descriptor's reads have returned with
       HOST_STATUS read throughout (``srst_drain``), and ``axi_rst_ni`` asserted in each of the
       eight cycles from four before to three after the one in which the egress offers a
       response's last word (``axi_reset_cut``, described below)
   * - ``tb_mem_ring_rate``
     - 2 x 3, memory-fed
     - ``tb_mem_host`` with ``ring_rate``: all endpoints unloading at once at 600 MHz into a 16 KB
       ring, the words per network cycle written to the ring at the shortest write latency and with
       the write response 500 cycles after AW
   * - ``tb_mem_rate``
     - 2 x 3, memory-fed
     - ``tb_mem_host`` with ``stream``: the framer's rate from one descriptor that starts off a
       256-byte boundary, with the first read beat 500 cycles after its request, which must be one
       word per cycle and fails (see Known issues, Failing tests), the same latency over two
       descriptors back to back, which is only reported, and the first beat 495 cycles after its
       request, which must reach 0.995 words per cycle
   * - ``tb_mem_rate_burst``
     - 2 x 3, memory-fed
     - ``tb_mem_host`` with ``stream_burst``: the framer's rate when each read burst takes 500
       cycles from the AR handshake to RLAST, beside the figure of ``tb_mem_rate``
   * - ``tb_top_wrap_behind``
     - 4 x 2, wrapped, 16 chains
     - a WRAP packet right behind the last SHIFT word of a pattern at divider 1, to each endpoint of
       the last hop (cores at 600, 400, 300 and 200 MHz), one or four WRAP packets back to back,
       patterns in one to three packets, the tiles in the group or not, and a WRAP right behind an
       UNLOAD of the same endpoint, with the order monitor and a check that each endpoint of the
       last hop had its WRCK runs ordered. Run it on several values of ``+seed``, which draws the
       clock phases
   * - ``tb_top_hunt``
     - 2 x 4, wrapped, chains of 4 x 21, 9 x 200 and 2 x 20
     - constrained random programs drawn from the seed of the run (``SEED``, or ``+seed``), with
       every core clock drawn from 100 to 600 MHz and groups drawn again at random with dividers 1
       to 4 and compare on or off. Each of 120 steps (``+steps``) sends patterns in one to three
       SHIFT packets, some with their last packets held back behind other traffic, LAUNCHes,
       common-register writes to all or some domains, WRAP packets of one to four operations,
       status queries, unloads, or a divider write inside an open pattern. Packets carry tester
       clock pauses and CRC, descriptor, length and type errors at random. Among the steps are
       clock stops with shift data or a WRAP still queued, core resets in the middle of a WRAP or
       held across traffic, and tester, TRST, TAM disable, network and NET_SRST resets in the middle
       of a SHIFT packet or between packets, each followed by an access right after. Quiet points
       compare scan pulse and capture counts, ``common_o``, the wrapper pins and TAM_STATUS with the
       model. Some groups run in signature or signature unmasked mode, and SIGN packets with
       random flags, ids and group masks fall between the steps and ahead of domain and link
       events. The odds of each choice are knobs, described below
   * - ``tb_top_hunt_weighted``
     - as ``tb_top_hunt``
     - ``tb_top_hunt`` with the knobs of its ``args``: 160 steps with more patterns, LAUNCHes,
       domain events and link resets, a tester clock pause in a fifth of the packets, CRC errors in
       12 % and other packet errors in 4 %, four in five common-register writes in broadcast,
       compare on in 95 % of the groups and 95 % of the WRAP packets to the wrapped cores
   * - ``tb_top_hunt_seed3``
     - as ``tb_top_hunt``
     - ``tb_top_hunt`` on the program of seed 3 (``+seed=3 +run_length=0``), which cuts a SHIFT
       packet by a tester reset after its descriptors and before the first word of its groups
   * - ``tb_top_hunt_weighted_seed190``
     - as ``tb_top_hunt``
     - ``tb_top_hunt_weighted`` on the program of seed 190, in which TRST cuts the link while a
       root STATUS that the framer has taken waits behind slow endpoints, so the root answer counts
       the cut
   * - ``tb_top_hunt_signature``
     - as ``tb_top_hunt``
     - ``tb_top_hunt`` on the program of seed 4 with heavy signature traffic: nine in ten groups
       with compare on put in a signature mode, a SIGN after three in five steps and ahead of four
       in five domain and link events, CRC errors in a tenth of the SIGN packets and noise on the
       masked bits in four in five programs
   * - ``tb_top_hunt_reset_cut``
     - as ``tb_top_hunt``
     - ``tb_top_hunt`` with ``+reset_sweep`` on the clocks of seed 1. The first 46 rounds load a
       pattern into every group but the 9 x 200 tiles at divider 4, send its LAUNCH and reset the
       network a fixed time after the LAUNCH line, moved by 2 ns from round to round. Then each
       9 x 200 tile gets 46 rounds of its own, with the same groups and that tile alone in a group,
       and the reset is placed from 30 ns before to 60 ns after the tile's last shift pulse in
       steps of 2 ns. At least one capture request must rise in the first core cycle after a reset
       and be cut off, at each 9 x 200 tile among others, which the clock controller model must
       accept
   * - ``tb_top_rlshift``
     - 2 x 3, chains of 4 x 320 and 2 x 321
     - ``rlshift.tam``, every SHIFT packet sent as an RLSHIFT: four groups in compare mode and mode
       off in one RLSHIFT per pattern (two tiles in broadcast, two single tiles at dividers 1 and 2
       and two cores at divider 3), with capture faults in a tile and a core, patterns over two and
       three RLSHIFT packets, RLSHIFT packets between CFG, STATUS, WRAP and LAUNCH packets with
       ``common_o`` changing after the scan pulses ahead of the write, then RLSHIFT only where it
       is shorter. The same groups follow in signature and signature unmasked mode with noise on
       the masked bits and SIGN packets between the RLSHIFT packets and in the middle of a pattern,
       each SIGN_RSP and STATUS_RSP checked against the model
   * - ``tb_top_rlshift_errors``
     - as ``tb_top_rlshift``
     - the simulator of ``tb_top_rlshift`` on ``rlshift_errors.tam``: a CRC error in RLSHIFT 2 of a
       three-packet pattern, every encoding fault of `Run-length coding`_ in the second RLSHIFT of
       a pattern with code 6, E below 2G, a payload below 1 + 2G and G of 10 with code 3, a header
       error (code 1), an unknown type (code 4), two faults at once (CRC with encoding, length
       with encoding, two encoding faults) and each bit of word 0 flipped under a failing CRC
       (code 2). Each ERROR is checked with its data word, the scan pulse counts show the words
       that reached the endpoints, and a clean pattern follows
   * - ``tb_top_rlshift_log``
     - as ``tb_top_rlshift``
     - the simulator of ``tb_top_rlshift`` on ``rlshift.tam`` with the RLSHIFT log, which the
       run-length checker then checks (`Packets from the ATE compiler`_)
   * - ``tb_top_rlshift_resets``
     - as ``tb_top_rlshift``
     - the simulator of ``tb_top_rlshift`` on ``rlshift_resets.tam``: the tester clock paused
       inside a LITERAL, after a REPEAT's control word and later in a two-group RLSHIFT, a tester
       reset inside a LITERAL, TRST after the last token (a REPEAT) and before the CRC word, TAM
       disable in the descriptors, TRST after the header and before word 0, a network reset while
       a REPEAT of 39 words waits for tiles that take one word every 160 ns, and a network reset
       and a tester reset each placed after 150 body words of a REPEAT of 239 words (see `Resets
       on the decoder output`_), each followed by an access at once and a clean interval.
       A word-0 fault under a failing CRC must give its ERROR within 3 us of the CRC word. Last,
       four RLSHIFT packets with a REPEAT of 199 words each go at full rate to a group that no
       endpoint holds, so the fabric never holds the stream: ``tp_stop_o`` must be high for 100 ns
       with words waiting and no more than the skid words presented, and the root and TAM_STATUS
       must show no overflow
   * - ``tb_top_rlshift_stop``
     - as ``tb_top_rlshift``
     - the simulator of ``tb_top_rlshift`` on ``rlshift_stop.tam``: RLSHIFT packets at full rate to
       the tiles in broadcast at divider 4 and the cores at divider 2, in compare mode with known
       masks, zero padding and a capture fault in one tile. The tiles' fill loads are a LITERAL of
       3 words and a REPEAT of 117, so the decoder holds its input during the REPEAT while the
       fabric holds its output. ``tp_stop_o`` must be high at every tester edge for 2 us with
       words waiting and no more than the skid words presented, twice, and every load, compare
       result, count and the root and TAM_STATUS counters are checked against the model
   * - ``tb_mem_rlshift``
     - as ``tb_top_rlshift``, memory-fed
     - ``rlshift.tam`` through descriptors and the response ring
   * - ``tb_mem_rlshift_errors``
     - as ``tb_top_rlshift``, memory-fed
     - the simulator of ``tb_mem_rlshift`` on ``rlshift_errors.tam`` and ``rlshift_resets_mem.tam``:
       the descriptor queue running dry inside a LITERAL and after a REPEAT's control word, ENABLE
       cleared after the last token, inside a LITERAL and after the header before word 0, NET_SRST in
       the descriptors, a network reset while a REPEAT of 39 words waits for the tiles, and a
       network reset placed after 150 body words of a REPEAT of 239 words
   * - ``tb_top_end_stall``
     - 2 x 2, chains of 16, 8 and 4 x 150 and 4 x 90
     - ``end_stall.tam``, which shows that the END of a SHIFT packet takes no pulse slot and that
       every empty pulse slot is counted. The tiles of 16, 8 and 4 chains by 150 cells each shift
       alone in their group at a 200 MHz core clock in compare mode, with a capture fault, at
       dividers 1, 2 and 3. Every pattern goes in two SHIFT packets. In three patterns at each
       setting the second packet is sent once the first has drained, after a further 300, 700 and
       1100 ns times the divider, and in three more it follows right behind the first. Then the
       tile of 16 chains shifts patterns over three packets with the words of the 4 x 90 tile riding
       along in the first two, the second packet ended where the last word of that tile is due, and
       then the same patterns with a gap after the first packet. At each ``check stalls ep=LIST``
       line of the program the testbench compares the stalls that each listed endpoint's last
       STATUS_RSP adds since the previous check with the empty pulse slots that its scan-port stall
       monitor counted meanwhile. ``none`` requires that no slot was empty (every packet queued)
       and ``some`` that the gaps left slots empty. Every pulse must fall on a slot of its divider
       and every pattern of the program must be seen at the scan ports. The compare results of each
       STATUS_RSP are checked against the model, and the program ends by requiring a predicted fail
       at every tile and the scan pulse and capture counts of the model
   * - ``tb_top_end_stall_rl``
     - as ``tb_top_end_stall``
     - the simulator of ``tb_top_end_stall`` with ``+rlshift=always``, so that every SHIFT packet
       of ``end_stall.tam`` is sent as an RLSHIFT
   * - ``tb_mem_end_stall``
     - 2 x 2, memory-fed, chains as ``tb_top_end_stall``
     - ``end_stall_mem.tam``, the same checks through descriptors and the response ring for the
       tile of 16 chains at divider 1 and the tile of 4 chains at dividers 1 and 2, each with the
       second packet sent after a gap and right behind the first. The feeder pushes descriptors of
       2 KB, or of every word waiting when fewer wait, so that a second packet sent right behind the
       first reaches the reader in the same descriptor
   * - ``tb_mem_end_stall_rl``
     - as ``tb_mem_end_stall``
     - the simulator of ``tb_mem_end_stall`` with ``+rlshift=always``
   * - ``tb_mem_commit_reset``
     - 2 x 2, memory-fed, tiles of 16 chains by 40 cells and of 4 chains by 30 cells
     - ``commit_reset_mem.tam``, with tiles 0 and 1 in a group of 16 chains at divider 1, tile 1
       on a 100 MHz clock, and tiles 2 and 3 in a group of 4 chains at divider 2, each tile with a
       capture fault. Every section sends a CLEAR, loads and launches a pattern, and then loads the
       next one with one failing bit in each tile under a good CRC and sends nothing more to the
       tiles. NET_SRST, the network reset pin or a stop of every core clock follows. A stop is
       answered domain-down by a STATUS before the clocks run again. The STATUS_RSP of every tile
       must then give the fail, count and first failure that the model predicts, one unchecked
       load and one abort. The second load is complete, complete and sent as an RLSHIFT, or left
       open after the first of its two SHIFT packets. The event comes 2000 network cycles after
       the last scan pulse, and in further sections as soon as the commit time bound has passed,
       which is taken as 23 core cycles and 16 network cycles after the last pulse, because the
       pulse comes one core cycle after its shift cycle. Each clock stops at its own tile's bound
       and a reset comes once every tile's bound has passed, so two reset sections of each kind
       load the second pattern into the group of 4 chains alone to put the bound on tiles 2 and
       3. The model leaves the abort count open after a loss of domain, and the testbench holds it
       to one, because the loss aborts the open pattern and the abort is counted. The interconnect
       reset leaves the network running, so it is not used. The testbench's own program runner
       reads the lines ``scan mark``, ``scan quiet``, ``scan bound`` and ``expect status`` for these
       steps and passes every other line to the environment. On the RTL of release 1.2.1 every
       final STATUS_RSP of a failing tile reads fail 0 and count 0.

A test folder holds either a module of its own name that sets the parameters of ``ctm_tb_top`` or
``ctm_tb_top_mem``, or a file ``build`` that names the folder whose simulator it runs, with its
program given in ``args``. ``tb_top_errors``, ``tb_top_egress_reset``, ``tb_top_held_reset``,
``tb_top_rsp_reset``, ``tb_top_unload_pause`` and the six ``tb_top_sign_*`` folders run the
simulator of ``tb_top_resets``, ``tb_top_rlshift_errors``, ``tb_top_rlshift_log``, ``tb_top_rlshift_resets`` and
``tb_top_rlshift_stop`` run that of ``tb_top_rlshift``, ``tb_mem_rlshift_errors`` runs that of ``tb_mem_rlshift``, ``tb_top_wrap_order`` and ``tb_top_lifo`` run that of
``tb_top_wrap``, ``tb_top_hunt_weighted``, ``tb_top_hunt_seed3``, ``tb_top_hunt_signature`` and
``tb_top_hunt_reset_cut`` run that of ``tb_top_hunt``, ``tb_top_commit_open`` and
``tb_top_commit_bound`` run that of ``tb_top_commit_reset``, ``tb_mem_errors``, ``tb_mem_sign``,
``tb_mem_rate``, ``tb_mem_rate_burst`` and ``tb_mem_ring_rate`` run that of ``tb_mem_host``, and
``tb_axi_rate`` and ``tb_axi_rate_burst`` run
that of ``tb_axi_host``. The ``args`` of a folder may give its own ``+seed``, which then draws the
program in place of ``SEED``.

``scripts/run_test.sh`` compiles the C++ that Verilator writes for code run only once, such as the
constructors and the coverage point tables, at ``-O0`` and the rest at ``-O1``. Built with coverage
at two build jobs and run on seed 1, ``tb_top_resets`` took 95 s of CPU time against 213 s with
``-O1`` throughout, ``tb_top_smoke`` 88 s against 221 s and ``tb_top_wrap`` 116 s against 276 s
(``make test-tb_top_resets``, ``make test-tb_top_smoke``, ``make test-tb_top_wrap``). The
full-size ``tb_top_targets``, built without coverage, took 2037 s against 2388 s, of which its run
took 570 s and 564 s (``make test-tb_top_targets``). The run logs of these four,
``tb_top_wrap_order``, ``tb_top_lifo``, ``tb_top_unload_pause`` and ``tb_endpoint``, and the
coverage data of all but ``tb_top_targets``, were the same from both builds. A unit testbench has little such code, and ``tb_endpoint`` and its mutant M020
took about the same time either way.

``tb_top_hunt`` draws its program from its seed with the odds below, each set by a plusarg. At each
step it first draws whether to launch some of the groups whose patterns are loaded, and otherwise
draws a step kind in proportion to the weights. The defaults draw the program of ``make test``, so
a seed gives the same program with or without them.

.. list-table::
   :header-rows: 1

   * - plusarg
     - default
     - meaning
   * - ``+steps=N``
     - 120
     - steps of the program
   * - ``+weight_pattern=W``
     - 26
     - a pattern in one to three SHIFT packets, sometimes with its last packets held back
   * - ``+weight_common=W``
     - 14
     - a common-register write to all or some domains
   * - ``+weight_wrap=W``
     - 16
     - a WRAP packet of one to four operations
   * - ``+weight_status=W``
     - 10
     - a status query
   * - ``+weight_unload=W``
     - 5
     - an unload of an endpoint with no pattern open
   * - ``+weight_check=W``
     - 8
     - a quiet point that compares the pins and counts with the model
   * - ``+weight_domain=W``
     - 9
     - a clock stop, a core reset, or the return of a domain taken away
   * - ``+weight_link=W``
     - 5
     - a tester, TRST, TAM disable, network or NET_SRST reset, in a SHIFT packet or between packets
   * - ``+weight_regroup=W``
     - 3
     - new groups once every loaded pattern is launched
   * - ``+weight_divider=W``
     - 4
     - a divider write to a member of a group with its pattern open
   * - ``+launch=P``
     - 35
     - percent of steps that launch some loaded groups, when there are any
   * - ``+pause=P``
     - 10
     - percent of SHIFT, CFG, WRAP and STATUS packets with a tester clock pause
   * - ``+crc=P``
     - 7
     - percent of the same packets with a CRC error
   * - ``+packet_error=P``
     - 2
     - percent of the same packets with a descriptor, length or type error
   * - ``+launch_pause=P``
     - 5
     - percent of LAUNCH packets with a tester clock pause
   * - ``+launch_crc=P``
     - 5
     - percent of LAUNCH packets with a CRC error, except those that launch every loaded group
       ahead of a reset, a regroup or the end, and those that a SIGN follows to open or reopen an
       interval
   * - ``+broadcast=P``
     - 50
     - percent of common-register writes sent to all domains in broadcast
   * - ``+compare=P``
     - 85
     - percent of groups with compare on
   * - ``+wrapped=P``
     - 90
     - percent of WRAP packets sent to the wrapped cores
   * - ``+signature=P``
     - 45
     - percent of groups drawn with compare on that are put in a signature mode instead
   * - ``+unmasked=P``
     - 35
     - percent of those groups in signature unmasked mode
   * - ``+sign=P``
     - 30
     - percent of steps followed by a SIGN to some groups, mostly those in a signature mode, and
       now and then to a group id that no endpoint holds
   * - ``+sign_check=P``
     - 80
     - percent of drawn SIGN packets with CHECK set
   * - ``+sign_report=P``
     - 60
     - percent of SIGN packets with REPORT set
   * - ``+sign_domain=P``
     - 40
     - percent of clock stops, core resets and link events with a SIGN to an affected group sent
       just ahead, so that it is queued or in flight when the event hits
   * - ``+sign_pause=P``
     - 5
     - percent of drawn SIGN packets with a tester clock pause
   * - ``+sign_crc=P``
     - 5
     - percent of drawn SIGN packets with a CRC error
   * - ``+sign_error=P``
     - 2
     - percent of drawn SIGN packets with a length or type error
   * - ``+noise=P``
     - 50
     - percent of programs that put noise on the masked scan-out bits of a random half of the
       endpoints
   * - ``+run_length=P``
     - 30
     - percent of shift lines (patterns, shift data ahead of a clock stop, SHIFT packets cut by a
       link event) whose packets are all sent as RLSHIFT packets, also where that makes them longer
   * - ``+sparse=P``
     - 50
     - percent of those lines sent on patterns 8 to 15, which have 5 % care bits, with known masks
       and zero padding, so that their RLSHIFT packets hold REPEATs
   * - ``+fill=P``
     - 100
     - percent of the sparse lines without an injection, pause or cut that send each group of
       9 x 200 chains on its own, in one packet and on patterns 16 to 23, which have no care bits.
       In signature mode, and in compare mode at the group's first load or after a launch of such a
       pattern, the load then holds a REPEAT of 100 words or more, unless data of another group
       rides along in the packet
   * - ``+rl_error=P``
     - 4
     - percent of those lines without another injection, pause or cut in which one of the packets
       that the line asks for (its ``packets``, or its ``hold`` where it holds some back), drawn at
       random, gets an encoding fault under a good CRC (reserved bit in word 0 or in a control
       word, operation 2 or 3, distance bits in a LITERAL, a REPEAT reaching past the body
       produced, a count one too large, or the last payload word removed)
   * - ``+reset_sweep``
     - off
     - the reset sweep of ``tb_top_hunt_reset_cut`` in place of the drawn program, with
       ``wait ns=N`` between the LAUNCH and ``event net_reset`` and N from ``+sweep_from=N`` to
       ``+sweep_to=N`` (180 to 270). The rounds of each tile with chains of 100 cells or more take
       as many steps, starting 30 ns before its last shift pulse

Every signature choice is drawn from a second generator, so the groups, patterns and events of a
seed are those of the compare-mode program, with some groups in a signature mode and SIGN packets
placed between them. With ``+signature=0 +sign=0 +sign_domain=0 +noise=0`` a seed draws the
program of the release without signature compaction. A SIGN can land in the middle of a pattern,
behind a SHIFT packet with a CRC error, while a domain is down, or before an unload, and the
reference model gives the verdict of each check, void included. At the end every opened signature
group gets a SIGN with CHECK and REPORT set before the last status query.

An abort, a reset, a lost domain, a group register write or an unload voids the interval in which
it falls. Because it also leaves the group's next load uncompacted, through a skipped LAUNCH or a
cleared chain-valid, it voids the interval after it as well unless that interval is opened again
after a LAUNCH. The program therefore looks at each signature group in every LAUNCH that it draws,
and follows the LAUNCH with a SIGN with CHECK clear to the group in two cases:

* the group has not had such a SIGN since it was drawn, which opens its first interval
* at an up member the model holds the void flag set or unknown, the MISR unknown, or an open load
  that is not compacted, which reopens the interval

Such a LAUNCH never carries a CRC error. A LAUNCH that the endpoints skip leaves the next load
uncompacted again, so the group is reopened once more after its following LAUNCH. A drawn SIGN with
CHECK set that falls between the event and that LAUNCH still closes a void interval, which is where
the void verdict is tested.

The run-length choices come from a third generator in the same way, so ``+run_length=0`` gives the
program of the same seed with plain SHIFT packets only. Each run lists its shift lines sent as
RLSHIFT packets, the sparse and fill ones, the long groups loaded with fill only, and the encoding
faults on the first or a later packet of their line among its actions. The model's cover point
``RLSHIFT REPEAT of 100 words or more`` shows the long REPEATs that reached the decoder.
``tb_top_hunt_seed3`` runs with ``+run_length=0``, so that its cut still falls in a plain SHIFT
packet.

The fill lines and the faults on later packets were run with ``scripts/run_test.sh``,
``CTM_COVERAGE=0`` and the seed of each folder on the decoder of commit 06aaeb0, and the default
configuration also on seeds 2 to 7 by running the simulator with ``+seed``. Each closed with no
failure, as the table gives. ``make hunt`` and coverage builds were not run.

.. list-table::
   :header-rows: 1

   * - run
     - closing line
     - REPEATs of 100 words or more
   * - ``tb_top_hunt``, seed 1
     - 1679 passed, 0 failed
     - 0
   * - ``tb_top_hunt``, seeds 2 to 7
     - 1559, 1811, 1783, 1691, 1639 and 1677 passed, 0 failed
     - 2, 1, 1, 1, 0 and 0
   * - ``tb_top_hunt_weighted``
     - 2656 passed, 0 failed
     - 2
   * - ``tb_top_hunt_signature``
     - 1973 passed, 0 failed (one fault on a later packet of its line)
     - 0
   * - ``tb_top_hunt_seed3``
     - 1812 passed, 0 failed
     - 0
   * - ``tb_top_hunt_reset_cut``
     - 774 passed, 0 failed (9 capture requests cut off)
     - 0

The reset sweep with rounds of its own for each 9 x 200 tile was run with
``scripts/run_test.sh tb_top_hunt_reset_cut`` on seed 1, first with ``CTM_COVERAGE=0`` and then
with coverage, and closed with ``2800 passed, 0 failed`` both times, against 774 checks without
those tiles and 1050 with the earlier 9 x 12 tiles. It cut off 15 capture requests: 9 at endpoint 1,
2 at endpoint 4 and 4 at endpoint 5. The run takes 100 s of wall time with coverage (84 s without),
where it took about 21 s. On the same coverage build ``tb_top_hunt``, ``tb_top_hunt_weighted``,
``tb_top_hunt_signature`` and ``tb_top_hunt_seed3`` closed with the lines of the table above.

Where the resets fell was measured once, without coverage, on a copy of the testbench that logged
scan enable, capture request, acknowledge and pulse count of every tile. That logging is not part of
the testbench. Each reset of a 9 x 200 tile round fell within 0.1 ns of its place. The table gives
the phase of the tile at each of its 46 resets. In the first 46 rounds only endpoint 1 was reset
inside its shift or handshake (16 and 26 times), and every other tile only after its capture
handshake had completed, as with the 9 x 12 tiles.

.. list-table::
   :header-rows: 1

   * - endpoint
     - in the shift
     - after the last pulse, before the request
     - in the capture handshake
     - after the handshake
   * - 4 (1.667 ns)
     - 16
     - 1
     - 11
     - 18
   * - 5 (3.333 ns)
     - 17
     - 2
     - 21
     - 6

``make hunt`` runs ``tb_top_hunt`` outside CI on seeds 1 to 200 in its default configuration and
in those of ``tb_top_hunt_weighted`` and ``tb_top_hunt_signature``, 600 runs in all, with any
``+seed`` of a folder's ``args`` left out. It builds the simulator once without coverage
in ``build/hunt`` and runs ``HUNT_JOBS`` at a time (4 by default). Each run writes its own log in
``build/hunt/logs``, named by configuration and seed, and is judged as ``make test`` judges a test,
by its exit status and its closing line. The target names every failing run and closes with
``N passed, N failed``. ``HUNT_FIRST`` and ``HUNT_LAST`` set another range of seeds, and a run that
takes more than ``HUNT_TIMEOUT`` seconds (1800 by default) fails.

A drawn program ends with a line ``signature checks: N passed, N failed, N void, N missed, N
undecided``, which counts the checks of its SIGNs by the outcome that the reference model predicts.
A SIGN with CHECK set counts once for each endpoint that it selects. ``make hunt`` shows these
counts beside each run's verdict and, before its closing line, prints their sums for each
configuration, so that you can see a configuration whose checks are nearly all void. The
scoreboard still checks every answer and count of the design against the model.

.. list-table::
   :header-rows: 1

   * - count
     - checks
   * - passed, failed, void
     - at an up endpoint, where the model allows exactly this outcome
   * - missed
     - at a domain that the model holds down when the SIGN arrives
   * - undecided
     - where the model allows more than one outcome: the SIGN reaches a domain that may still be
       coming up, its void flag or MISR is unknown to the model, or a flush or a loss of domain
       overtakes it before an answer confirms it. A SIGN confirmed in the same program line as
       such an event is counted here too.

``make hunt HUNT_JOBS=5`` on commit 0da06a5, the code of release 1.2, closed with
``600 passed, 0 failed`` in 3544 s of wall time, beside ``.ci/run`` and two full-size simulations,
with the check counts of Sign-off runs (Release 1.2). Its 9 x 200 tiles and fill lines make every
seed's program differ from those of release 1.1.1.

``make hunt HUNT_JOBS=3`` on the release commit f6e90d6 of release 1.1.1 closed with
``600 passed, 0 failed`` in 3800 s of wall time, beside the other sign-off runs and ``.ci/run``, with
the check counts of Sign-off runs (Release 1.1.1).

``make hunt`` on the release commit 121d441 of release 1.1 closed with ``600 passed, 0 failed`` in 3030 s of wall
time and 6675 s of CPU time, beside unit layouts and a full-size simulation. A default run took 13
to 57 s (median 27 s), a weighted one 10 to 52 s (median 17 s) and a signature one 5 to 14 s (median
8 s), and the first default run, which includes the build, took 231 s.

Before it, ``make hunt HUNT_JOBS=3`` on commit 8120ff2, whose RTL is that of 121d441 and whose
reference model is older, closed with ``598 passed, 2 failed`` in 3455 s of wall time and 6568 s of CPU time. It ran under
``nice -n 5`` beside a layout run and other simulations, with a load of about 14 on the 8 cores. A
default run took 5 to 33 s, a weighted one 11 to 48 s and a signature one 5 to 21 s (medians 13,
24 and 11 s), and the first default run, which includes the build of 86 s, took 97 s. In both
failing runs the design answered as the interface specification allows. Both failures were faults
of the reference model and are fixed in the model. Until an answer of the endpoint shows which
case happened, the model now accepts both missed check counts after a CLEAR sent before a stopped
clock has been found, and up to one more dropped command for each SIGN without CHECK or REPORT that
a core reset can overtake. Both seeds then passed in every configuration, and so did the whole run
on 121d441 above.

.. list-table::
   :header-rows: 1

   * - run
     - stimulus
     - expected by the model
     - seen
   * - default, seed 129
     - ``clock stop ep=2 busy``, then a CLEAR to every domain and later a SIGN with CHECK to the
       group of endpoint 2
     - missed check count 3 in the next domain-down STATUS_RSP of endpoint 2, because the model
       takes the domain as down at the stop and so keeps the two misses counted before the CLEAR
     - 1. The CLEAR was the fifth packet after the stop, so it can reach the endpoint before its
       heartbeat timeout of 256 network cycles has run out. The domain is then still up, and the
       endpoint clears its missed check count (Registers). All 14 failed checks are this difference
       of 2 in the later answers of endpoint 2.
   * - weighted, seed 167
     - a SIGN with CHECK and REPORT clear to the group of endpoint 3, then
       ``core_reset ep=3 hold after=24``
     - dropped count 0 in the domain-down STATUS_RSP of endpoint 3, because the model executes the
       SIGN at an up domain
     - 1. The core reset asserted 24 ns after the SIGN had left the tester, so the SIGN can reach
       the endpoint after it, and a SIGN with both flags clear that reaches a down domain counts one
       dropped command (Domain down). The second failed check is the same count in the next answer.

Before the slicer opened a pattern with its group's first word, seeds 3, 4, 6, 8, 9 and 10 of the
default configuration and 115 of seeds 11 to 200 failed on that fault alone (status word 3).

The reopening of intervals was measured with ``scripts/run_hunt.sh`` on seeds 1 to 10 of each
configuration (``HUNT_FIRST=1``, ``HUNT_LAST=10``, ``HUNT_JOBS=3``), once on commit d23a9f8, which
counts the checks but draws the program as before, and once on commit 8160324, which reopens the
intervals. Both runs closed with ``30 passed, 0 failed``. The counts are sums over the ten runs of
each configuration, and the void share is the void checks over all the checks counted.

.. list-table::
   :header-rows: 1

   * - configuration
     - draw
     - passed
     - failed
     - void
     - missed
     - undecided
     - void share
   * - default
     - first interval opened only
     - 291
     - 11
     - 439
     - 119
     - 41
     - 48.7 %
   * - default
     - reopened after spoiled intervals
     - 402
     - 7
     - 353
     - 109
     - 34
     - 39.0 %
   * - weighted
     - first interval opened only
     - 321
     - 7
     - 645
     - 104
     - 133
     - 53.3 %
   * - weighted
     - reopened after spoiled intervals
     - 564
     - 3
     - 594
     - 124
     - 146
     - 41.5 %
   * - signature
     - first interval opened only
     - 1164
     - 32
     - 889
     - 293
     - 70
     - 36.3 %
   * - signature
     - reopened after spoiled intervals
     - 1186
     - 14
     - 739
     - 253
     - 73
     - 32.6 %

The SIGN packets of the signature draws come from the second generator, so the reopening SIGNs
move every later signature draw and the totals differ between the two runs. Seed 1 of the default
configuration was also run on a build that printed the event behind each void check. None of its
void checks came from a load that started with chain-valid clear, the case that reopening
removes. Most came from a discarded packet with no pattern open, and the rest from flushes, cut
packets, bad ENDs, group register writes, aborts and core resets inside the interval that they
voided.

In the ``make test`` form (``scripts/run_test.sh`` with coverage, on seed 1 or the folder's own
seed), commit 8160324 closed ``tb_top_hunt`` with ``1666 passed, 0 failed``,
``tb_top_hunt_weighted`` with ``2611 passed, 0 failed``, ``tb_top_hunt_signature`` with ``1971
passed, 0 failed``, ``tb_top_hunt_seed3`` with ``1770 passed, 0 failed`` and
``tb_top_hunt_reset_cut`` with ``1050 passed, 0 failed``. The four drawn programs still hit every
signature cover point, the fewest being one SIGN_RSP answer with code 1 and two failed checks.

Each top-level testbench closes with its figures, if any, and one line ``N passed, N failed``. You
can run any of them on another program with ``+program=FILE``, where a name without a leading
slash is looked up in ``dv/tests/cases``. A comma-separated list of programs runs them in turn.

The memory-fed testbenches take a comma-separated list with ``+programs=LIST``, where a name ending
in ``.tam`` is a program and any other name is a directed test of ``tb_mem_host`` (``regs``,
``stream``, ``stream_burst``, ``ring_rate``, ``read_error``, ``write_error``, ``ring_full``,
``desc_full``, ``enable_cut``, ``enable_recut``, ``net_reset``, ``srst``, ``srst_drain``, ``axi_reset``,
``core_reset`` and ``axi_reset_cut``). For example:

.. code-block:: sh

   CTM_BUILD=build/mine TEST_ARGS=+programs=stream scripts/run_test.sh tb_mem_host

``stream`` prints the rate that the framer received, counted at the framer's input handshake while
the AXI read beats pass from a quarter to three quarters of a 24,000-word descriptor. The read beats
themselves are not counted, because the read buffer's fill differs at the two ends of the window.
The first beat of each burst comes a fixed number of cycles after its address handshake and the
beats back to back. It expects one word per cycle at 500 cycles (design review row 10) and at least
0.995 at 495 cycles, and also checks the figure against the specification's ``512 / (L + 17)``.
``+stream_latency=N`` sets the first of the two latencies to N + 1 cycles. ``net_reset`` and
``srst`` cover design review row 17.

``stream_burst`` runs the same descriptor with each burst returning its RLAST beat 500 cycles
after its address handshake and the beats back to back, and expects at least 0.995 words per
cycle.

``ring_rate`` runs all core clocks at 600 MHz, loads the chains and then unloads all endpoints at
once for 16,000 cycles each, which offers the egress more than one word per cycle. It counts the
words with strobes that the memory takes on W while a quarter to three quarters of the expected
words pass, first at the shortest write latency and then with BVALID 500 cycles after the AW
handshake (``+ring_latency=N`` sets N + 1). It prints both rates and expects the second to reach,
within 0.02 words per cycle, the lower of the first and the specification's ``512 / (L + 3)``.

``axi_reset_cut`` asserts ``axi_rst_ni`` against the last word of a response at the ring writer's
input. A monitor bound into ``ctm_host`` (``ctm_ring_input_monitor``) records each word that the
egress offers to the writer and the cycle in which it is taken. The program has two root queries,
which land first, an idle SHIFT and two STATUS packets to each endpoint, whose twelve answers back
up in the return path after the framer has taken the whole program. A run without a reset gives the
pace of the ninth answer. In each later run the reset is asserted 1 ps after the edge that starts
the chosen cycle, counted from that answer's header, and released 40 cycles later. A run in which
the answer lost its pace before the reset is repeated, up to three times.

RING_WPTR is read through APB at edge 2 of the reset and from the first cycle after the pin rises,
and must not change. The egress must offer a word in that first cycle and at the first edge at which
the writer may take one. The writer must take the words offered at edges 1 and 2 as it took the
earlier ones, take the rest of the answer in progress as each word is offered, and start no answer
from edge 3 to the sixth edge after the internal release. Each answer that the egress offered is
compared with the model and its CRC with zlib. The ring from offset 0 up to RING_WPTR must hold these
answers word for word and in their order, and the answers ahead of the first missing one must end at
the RING_WPTR read after the reset. Of the later answers, exactly those with a word taken at or
before edge 2 must be missing, which always includes the cut answer. A restart by RING_BASE then
follows, and STATUS and CFG packets must land whole from offset 0 through the ring reader. Every
reset comes after the framer has taken the whole program, so no descriptor is being read. DESC_DONE
must count the program once, DESC_ERROR must not move, and the root's link error count in every
later root answer must equal the model's, which counts no cut.

``core_reset`` resets the last endpoint's core domain in the first cycle in which at least two
reads are outstanding, the reads have passed 400 words into the idle SHIFT, and the AXI memory
model counts a write burst whose AW has been taken and whose B has not. It fails when that cycle does not come within 12,000 network cycles. To keep
the bursts of the status answers at the start of its descriptor open while the reads go on, the
memory model answers each write burst 1500 cycles after its AW. You can run it first, last or alone
with ``+programs``, for example ``+programs=core_reset``.

``srst_drain`` sets NET_SRST with read bursts outstanding and holds it until the memory model has
returned the last of them, reading HOST_STATUS throughout. Bit 4 must read 1 in every read that
returns while a burst is still open and in a read made 16 cycles after the last beat, with NET_SRST
still set. Once NET_SRST is cleared and bit 6 reads 0, bit 4 must read 0 sixteen cycles later.

The design of ``tb_top_targets`` is always built at full size. Its default run is the reduced one
that CI uses: the broadcast latency and ``targets_ci.tam``, which loads two tile patterns against
one core pattern cut to 412 shift cycles (the core compares are then unknown to the model, but
stalls and efficiency are measured). With ``+full`` it also times the serial writes and runs
``targets_full.tam``, three core patterns of 1980 cycles against thirty tile patterns, which
takes several minutes. ``+program=FILE`` replaces the mixed set. ``targets_tiles.tam`` (six tile
patterns alone) and ``targets_cores.tam`` (one core pattern of 1980 cycles on the four cores alone)
are kept for this, to tell the stalls of the tiles from those of the cores. No make target runs
them.

After the compare-mode set, the same testbench runs the set again with the 128 tiles in signature
mode and the four cores in compare mode, ``targets_sig_ci.tam`` by default and
``targets_sig_full.tam`` with ``+full``. ``+sign_program=FILE`` replaces it and ``+no_signature``
leaves it out. Each program starts with a CLEAR, so that its stall counts start from zero, and
sends a SIGN after every tile LAUNCH, the first with CHECK clear and the rest with CHECK set, the
last also with REPORT. The testbench restarts the window and the stall counts for it, and reports
its payload efficiency, its tester words against those of the compare-mode window and its largest
stall count, which must be zero. The efficiency has no target. The three targets of the interface
specification stay measured on the compare-mode set alone. In the CI run the core loads are cut to
412 cycles, as in ``targets_ci.tam``, and six tile patterns give five checked intervals, so the CI
figures show the lane at both rates but not over whole core patterns.

With ``+full`` the testbench then runs ``targets_rl_full.tam`` with run-length coding on, again
with the window and the stall counts started afresh, and reports its largest stall count, which
must be zero, and its tester words. ``+rl_program=FILE`` runs this pass on another program, also
without ``+full``. The default run leaves it out, because ``tb_top_rl_targets`` measures the same
mix at CI size. Patterns 8 to 15 of the testbench's generated inputs have 5 % care bits for this
pass, and patterns 0 to 7, which the targets use, are the same as before they were added.

Run-length decoder
~~~~~~~~~~~~~~~~~~

``tb_rl_decode`` drives ``ctm_rl_decode`` with framer beats and checks every output beat, in order,
against ``rl_expander``, a class of the testbench written from the interface specification (RLSHIFT).
The expander takes the input beats as they are queued and gives the expected output beats with
their role (header, descriptor, LITERAL word, REPEAT word or closing beat), the fault of their
packet and the input beat that each one needs. A LITERAL word and every other beat need
themselves, and a REPEAT word needs its control word. The input is held while it waits, the output
must hold a waiting beat, and ``in_ready_o`` and ``out_valid_o`` must be low in reset. The
scenarios are these:

.. list-table::
   :header-rows: 1

   * - scenario
     - stimulus and checks
   * - worked example
     - the example of the interface specification, which also checks the expander's own body
       A B A B A B A B A C C C C C
   * - distances and counts
     - REPEATs of distance 1, 2, 3, 31, 32 and 21 (the frame of three groups of 5, 7 and 9 words),
       each with counts of 1, the distance, the distance plus 7 and 300
   * - count of 65,536
     - a body of 65,533 words filled exactly, and REPEATs of count 65,536 that run past it under a
       good and a bad CRC
   * - other packets at full rate
     - packets of types 1 to 7, header check errors, cuts and bad CRCs, which must pass unchanged at
       one beat per cycle and at most one cycle after they are taken
   * - output rate
     - long REPEATs of every distance followed by LITERALs of one to three words and short
       REPEATs, with the input never starved. From the first REPEAT word to the last body word of
       each packet, a body word must leave in every cycle
   * - each fault alone, faults two at a time
     - each of the twelve faults of the table below under a good CRC, a bad CRC and a cut, and every
       ordered pair of them, checking the words that leave and the closing beat with its code
   * - word 0 flips under a bad CRC
     - each bit of word 0 flipped in turn in a packet of G = 2 and E = 10
   * - cut at every position
     - a packet of 10 payload words cut after its header, after each payload word and in place of
       its CRC
   * - network reset during a long REPEAT
     - a reset after 100 to 5,000 words of a REPEAT of 20,000, with and without input waiting,
       followed by new packets from the first cycle after the release
   * - token boundaries under backpressure
     - REPEATs of distance 1, 2, 3, 31 and 32 and counts 1 to 3 between LITERALs of one to three
       words, two RLSHIFTs and a CFG back to back, with the input never starved and the output
       stalled in six fixed patterns of period 2 to 7, so that a stall meets every phase of a token
       boundary while the input buffer is full
   * - distance at the fill limit
     - REPEATs of distance 1, 2, 3, 7, 8, 9, 16, 17, 31 and 32 that reach exactly the first body
       word, after a LITERAL and after a REPEAT, the same distances one word beyond it, and distance
       32 from a history that has long been full
   * - bodies of zero to two words
     - E - 2G of 0, 1 and 2 with G of 1 and 8: no token, a token past the end, a LITERAL of one
       and of two words, the CRC beat one body word early and REPEATs that end at or run past the
       last body word, each closed by a good CRC, a bad CRC and a cut
   * - closing beat around a REPEAT
     - a LITERAL of two words and a REPEAT of 1 to 10 words, closed by a good CRC at the last body
       word, one word early and one word late, a bad CRC or a cut, each followed at once by the
       next RLSHIFT header, first with the output always ready and then with backpressure
   * - reset at every cycle of a stream
     - a good RLSHIFT, a faulty one and a CFG, with the reset placed 0 to 69 cycles after the
       first beat, so that it falls in every mode of the decoder, and new packets from the first
       cycle after the release
   * - plain packet behind a REPEAT
     - CFG and STATUS packets taken while a REPEAT of 20 to 60 words runs, each of whose beats must
       leave by the cycle after it was taken or after the beat before it, whichever is later
   * - random streams
     - six streams of random RLSHIFTs, faulty RLSHIFTs and other packets with random input gaps and
       output backpressure

The faults are a group count outside 1 to 8, a payload shorter than 1 + 2G, E below 2G, a reserved
bit in word 0, operation 2 or 3, a reserved bit in a control word, a LITERAL with distance bits, a
distance beyond the body output so far, a token past E - 2G, a LITERAL past E - 2G, the CRC beat
before E - 2G words and a LITERAL cut short by the CRC beat.

The worked example, the two rate scenarios, the word 0 flips, the fill limit, the small bodies,
the first round of the closing beats and the plain packet behind a REPEAT run with the output always
ready, and there each RLSHIFT beat must leave no later than the cycle after the beat before it or the
sixth cycle after the input beat that it needs, whichever is later. Every beat of another packet
must leave by the cycle after it was taken or the cycle after the beat before it, whichever is
later (interface specification, Performance). So a flipped word 0 can never hold the close back
behind a fill. The output rate scenario prints the words of REPEAT runs and the
body words across tokens against their cycles, and fails when either falls below one word per
cycle. The run takes about 2 s of simulation after a 30 s build.

The closing beats and the plain packet behind a REPEAT first checked every beat of another packet
against one cycle after its take alone, as the specification then worded it, and failed
(``20 passed, 2 failed``): beats that the decoder took while a REPEAT ran waited in its input
buffer until the RLSHIFT had closed and left up to 59 cycles after their take, one per cycle and in
order. That wording contradicted the rule in the same row that the decoder accepts input whenever
its buffer has room, so the specification now counts the added cycle from the later of the take
and the departure of the beat ahead (design review row 74), and the check follows it.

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
     - 4
     - at least two synchronizer flops on the write pointer, one cycle in the check stage, and one
       cycle for the high half of the tester word, where the CRC of a broadcast CFG packet lies
   * - egress crossing
     - 4
     - at least two tester-clock synchronizer flops on the read side

The crossing figures are the least that a two-flop synchronized queue can take, so the derived
latency is an upper bound of the specified one, and a pass is not claimed too early. The tester
cycle for which the egress holds each word is not taken off, so the derived latency is at least 2
network cycles above the specified one. The target uses the slowest core clock as drawn, spread
included. The serial time runs from the start of the program to the last CFG_DONE at the ports and
has no target.

Payload efficiency counts all words that the driver presents in the measured window, SYNC and idle
words included, against the stimulus, expected and mask bits it carries. In the signature run the
32 bits of each expected signature count as expected bits, and the rest of a SIGN packet counts as
overhead.

Stalls are counted at the scan ports rather than read from the endpoint's own counter. A stall
monitor (``ctm_scan_stall_monitor``) is placed on every endpoint of both harnesses and sees only the
core clock, ``scan_en_o`` and ``scan_clk_o``. It judges each core cycle at the falling edge of the
core clock, so a pulse is taken with the rising edge that carries it. When the environment compiles
a ``shift`` line, it announces the pattern to the monitor of every endpoint of the group, with the
length and divider of the group layout. An ``unload`` line announces its cycle count and the
endpoint's divider. A monitor takes the next announced run at the first pulse after its last run
ended, and a run ends at its last pulse or when ``scan_en_o`` falls. Two consecutive pulses of a
pattern that are g core cycles apart count g / divider - 1 stalls, as in the interface
specification (Scan shifting), and a gap that is not a multiple of the divider counts as off its
slots. An unload is followed but not measured.

.. list-table:: Totals of the stall monitors in ``ctm_env_pkg``, per endpoint
   :header-rows: 1

   * - name
     - content
   * - ``scan_stalls``
     - stalls counted in announced patterns
   * - ``scan_patterns``
     - announced patterns that reached their last pulse
   * - ``scan_gap_errors``
     - gaps that are not a multiple of the divider
   * - ``scan_unplanned``
     - runs that no program line announced
   * - ``scan_gaps``
     - one entry per gap with stalls (endpoint, pattern, pulse, gap and divider), up to 4096, for
       every endpoint together

``scan_counts_clear`` clears the totals. A monitor tells runs apart only by their pulse counts and
``scan_en_o``, so after an abort that leaves ``scan_en_o`` high its announced runs can fall out of
step with the ports. Check the totals only in a test with no abort, reset or unload inside a
pattern. Such a test sets ``scan_gap_check``, which makes every gap off the slots an error, and
calls ``clear_port_stalls`` and ``check_port_stalls`` of the environment around each run, as
``tb_top_targets`` and ``tb_top_rl_targets`` do for every run.

``check_port_stalls`` prints the stall total of the run, the most at one endpoint, the patterns
that completed and the gaps with stalls, one line for each pattern, pulse, gap and divider with
the number of endpoints that showed it. It requires that every announced pattern was seen and
every run was announced, that no gap was off its slots, that no endpoint stalled, and that the last
STATUS_RSP of each endpoint reports exactly the stalls counted at its ports, saturated at 16 bits.
``clear_port_stalls`` forgets the status answers of the last run, so an endpoint that does not
answer fails the last check. The reference model also expects a stall field of zero in every
status answer of these runs.

Run-length figures
~~~~~~~~~~~~~~~~~~

The run-length pattern sets are the mixed sets of ``tb_top_targets`` on patterns 8 to 15, whose
stimulus has 5 % care bits, each a random value, and zero fill. The expected bits are kyupy's
responses. With ``masks known`` only the unknown responses are masked, which are those of each
group's first load, and with ``padding zero`` unused frame slots carry zero words. The tiles run in
compare mode (``targets_rl_ci.tam``), in signature mode (``targets_rl_sig_ci.tam``) or in signature
unmasked mode (``targets_rl_nomask_ci.tam``), and the four cores run in compare mode in all three.
The ``_full`` programs are the same sets at the length of ``targets_full.tam``.

``tb_rl_figures`` holds no design. It compiles each program twice in an environment of the
full-size layout whose driver presents nothing, once with plain SHIFT packets and once with the
compiler's ``rlshift on`` setting, which sends an RLSHIFT wherever it is shorter than the SHIFT
that it encodes. It counts the tester words of the measured window (every packet, idle and SYNC
word, as for payload efficiency) and reports both counts and their ratio. The reference model
reads every word, and each RLSHIFT must expand to the SHIFT packet that the compiler encoded. The
default run compiles the CI programs and ``+full`` the full-length ones, and ``+programs=LIST``
compiles others. ``make targets-full`` runs it with ``+full`` ahead of ``tb_top_targets``.

``tb_top_rl_targets`` runs the stall-target mix with run-length coding on a fabric of four
branches and two hops. Its four tiles sit in one broadcast group, so the lane carries the same
words at the same rate as with 128 tiles, and its four cores take the place of endpoints 128 to
131. It runs ``rl_targets.tam`` (the CI mix) and then ``rl_targets_full.tam`` (the full-length
mix), each from a CLEAR, and checks the stalls of each at the scan ports as ``tb_top_targets`` does
(see `Figures`_). The stall figure of the full-size fabric comes from ``make targets-full``.

MISR cancelling distance
------------------------

The MISR is linear over GF(2), so an error changes the signature by a term that does not depend on
the data around it. A single-bit error in chain k that enters at one step and is followed by n
more steps adds x^n v_k to the signature, where v_k = x^k + x^(31 - k) is its input word as a
polynomial, reduced modulo x^32 + x^22 + x^2 + x + 1. An error in chain a at step t and one in
chain b at step t + d therefore cancel exactly when x^d v_a = v_b. Because the polynomial is
primitive, d is the difference of the discrete logarithms of v_b and v_a modulo 2^32 - 1, and the
shortest cancelling distance of a pair is the smaller of the distances for its two orders.

``make misr-distance`` runs ``scripts/misr_distance.py``, which computes these distances from the
step equation of the interface specification alone, in about a second. It checks that the
polynomial is irreducible and that x has order 2^32 - 1, takes each logarithm by Pohlig-Hellman
with baby-step giant-step over the factors 3, 5, 17, 257 and 65537, and confirms every distance by
multiplying the two errors out. As a check of the method it finds d = b - a for every pair with
chain k at bit k only, the case of the design review of signature compaction. It also steps the
closest pair cycle by cycle. CI runs it beside ``make elab``.

Distances count compacted cycles, that is MISR steps, so stalled slots and other cycles that leave
the MISR unchanged do not count. The table gives every pair of chains a < b. A star marks a pair
whose error in chain b must come first.

.. table:: Shortest cancelling distance in millions of compacted cycles, rounded down

   ===== ======= ======= ======= ======= ======= ======= ======= ======= ======= ======= ======= ======= ======= ======= =======
   a, b        1       2       3       4       5       6       7       8       9      10      11      12      13      14      15
   ===== ======= ======= ======= ======= ======= ======= ======= ======= ======= ======= ======= ======= ======= ======= =======
   0     1781.4* 1044.5* 2063.2* 1853.9* 2036.3*  552.4* 1345.4*  408.7   624.4* 1532.1*   46.1   185.1  1342.1* 2102.5   118.2*
   1              736.8   281.8*   72.5*  254.8* 1229.0   436.0  2104.7* 1156.9   249.3  1827.6  1966.6   439.2   410.9* 1663.2
   2                     1018.6*  809.3*  991.7*  492.1   300.8* 1453.3   420.0   487.5* 1090.7  1229.7   297.5* 1147.8*  926.3
   3                              209.2    26.9  1510.8   717.8  1822.9* 1438.7   531.1  2109.4  2046.5*  721.1   129.1* 1945.0
   4                                      182.3* 1301.5   508.5  2032.2* 1229.4   321.8  1900.1  2039.1   511.8   338.4* 1735.7
   5                                             1483.8   690.8  1849.9* 1411.8   504.1  2082.4  2073.4*  694.1   156.0* 1918.0
   6                                                      792.9*  961.1    72.0*  979.6*  598.6   737.6   789.7* 1639.9*  434.2
   7                                                             1754.1   720.9   186.6* 1391.6  1530.6     3.2   846.9* 1227.2
   8                                                                     1033.2* 1940.8*  362.5*  223.5* 1750.8* 1693.8   526.9*
   9                                                                              907.6*  670.6   809.6   717.6* 1567.8*  506.2
   10                                                                                    1578.3  1717.3   189.9   660.2* 1413.9
   11                                                                                             138.9  1388.3* 2056.3   164.4*
   12                                                                                                    1527.3* 1917.3   303.4*
   13                                                                                                             850.2* 1223.9
   14                                                                                                                    2074.1
   ===== ======= ======= ======= ======= ======= ======= ======= ======= ======= ======= ======= ======= ======= ======= =======

.. list-table:: Closest pairs
   :header-rows: 1

   * - first error
     - second error
     - distance in compacted cycles
   * - chain 7
     - chain 13
     - 3,281,448
   * - chain 3
     - chain 5
     - 26,947,450
   * - chain 0
     - chain 11
     - 46,186,297
   * - chain 9
     - chain 6
     - 72,037,178
   * - chain 4
     - chain 1
     - 72,513,877

Two single-bit errors in different chains cancel only when they lie at least 3,281,448 compacted
cycles apart in one interval (chain 7 first, then chain 13), which is about 7,960 patterns of 412
cycles. Two errors in one chain cancel only 2^32 - 1 cycles apart. ``tb_misr`` injects two errors
at short offsets in every pair on the design and checks that none cancels.

Run-length checker
------------------

``dv/tools/ctm_rl_check.py`` is a second decoder of RLSHIFT packets in Python, written from the
interface specification (Packets, RLSHIFT and Where requests meet) without the RTL, the testbench
environment or its reference model. It computes the header check and the zlib CRC itself, expands
the tokens against the body produced so far, stops at the first fault with the words of the fault
table and gives the ERROR code in the order cut, CRC, length, encoding.

A packet file holds one RLSHIFT per line, as sent from the header to the CRC word, with ``cut`` in
place of the CRC word for a packet that a cut ends. The expected outcome follows an ``=`` on the
same line, and ``#`` starts a comment.

.. list-table::
   :header-rows: 1

   * - after ``=``
     - check
   * - the plain SHIFT packet, header to CRC word
     - the RLSHIFT is good, and its descriptors and body under a SHIFT header with length E, closed
       by a zlib CRC, equal the packet given, whose own header check and CRC must also pass
   * - ``error C``
     - the ERROR code is C
   * - ``error C : WORDS``
     - the ERROR code is C and the words that reach the endpoints ahead of the bad END are WORDS,
       header first. Nothing after the colon means that none reach them

``dv/tests/cases/rl_example.txt`` holds the worked example of the specification and 32 variants of
it: every fault of the fault table, a failing CRC word alone and with a fault, word 0 flipped under
the old CRC word, a header check error, cuts at nine places and an empty body. Their codes and
endpoint words were worked out by hand from the specification. With ``--random N --seed S`` the
checker also writes N random packets to a file and checks it like any other. Half are good:
packets built token by token with REPEATs of distance 1, 2, 3, 31 and 32 and counts of 1, the
distance and above, bodies of zero runs and repeated frames coded by a greedy encoder of its own, a
body of 65,533 words filled by one REPEAT, and empty bodies. The other half carry one fault each,
cycling through 17 kinds that include a count of 65,536. The generator takes the expected words
from the way it built each packet. After the checks the checker prints its cover points, and in
random mode it fails when one of them is not hit. ``--verbose`` prints the outcome of each packet
and the ERROR response that it predicts, with aux 0 and the packet error count running over the
file.

``make model`` runs the checker after the Murphi models, on the example file and 2000 random
packets with seed 1, and counts it as one entry of its closing line. ``make rl-check`` runs the same
check alone. ``MODEL_THREADS=2 make model`` closed with ``3 passed, 0 failed``, the checker taking
4 s and closing with ``2033 passed, 0 failed``. Seeds 2 to 5 with 3000 packets each also passed. To show that the checks see each rule, five one-line faults were
placed in turn in a copy of the checker: the history read one place too near, a LITERAL past the
body passing all its words, the CRC verdict ignored, the distance rule one word too lenient and E
compared with G rather than 2G. Each failed 1 to 12 lines of the example file and 29 to 1186 of
the random packets.

Where the specification leaves a choice, the checker sends no word to the endpoints for a packet
cut before word 0 whose header already fails the length rule, as the fault table gives for that
header.

Packets from the ATE compiler
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``+rl_log=FILE`` the ATE compiler writes every RLSHIFT that the environment sends to FILE, one
line each in the checker's format below a comment that names the packet. A relative FILE is placed
under ``build/test/`` (``$CTM_BUILD/test/`` when that is set). The words before the ``=`` are the
packet as it went to the tester port, after any injection, from the header to the CRC word or to
the last word sent before a cut. What follows the ``=`` is the compiler's claim, which the checker
then tests.

.. list-table::
   :header-rows: 1

   * - packet
     - logged as
   * - sent whole, no injection
     - the plain SHIFT packet that the compiler encoded
   * - sent whole with an injection, or cut short by TRST, a tester reset or a TAM disable
     - ``error C : WORDS``. C is the first code, in the order header, cut, CRC, type, length and
       encoding, that the injections of `Run-length coding`_ and the cut call for. A header error
       comes first because the framer never frames such a packet. WORDS are the words that the
       reference model's decoder passes to the endpoints, none when the header check fails or the
       header breaks the length rule
   * - its type changed by ``type`` or ``typecrc``, or cut short by a network reset or NET_SRST
     - a comment with the words sent, not checked, because the packet is no longer an RLSHIFT or
       the reset clears the decoder and sends no ERROR

A plain SHIFT packet sent under ``rlshift on`` is not logged. With ``+rl_check`` as well, the ATE
closes the log when the test ends, runs the checker on it through ``$system``, prints the
checker's output and keeps it in ``FILE.check``. The test counts one failed check when the checker
does not close with ``0 failed``, when it cannot run, or when no RLSHIFT was logged. The codes come
from the injection table, not from a decoder, so a good line tests the compiler's encoder and an
error line tests the reference model's decoder, each against the checker.

``tb_top_rlshift_log`` runs the simulator of ``tb_top_rlshift`` on ``rlshift.tam`` with
``+rl_log=tb_top_rlshift_log/rl_log.txt +rl_check``, so ``make test`` checks every RLSHIFT of that
program. It adds one run of about 5 s of CPU time and no build. To check the log of another test,
run it like this:

.. code-block:: sh

   TEST_ARGS="+rl_log=tb_top_hunt/rl_log.txt +rl_check" scripts/run_test.sh tb_top_hunt

The runs below were made with ``scripts/run_test.sh``, ``CTM_COVERAGE=0`` and the seed given, on
commit 19c5bac with the log added. The first column is the checker's closing line and the second
that of the test.

.. list-table::
   :header-rows: 1

   * - run
     - RLSHIFT packets checked
     - checker
     - test
   * - ``tb_top_rlshift``, seed 1
     - 23, all good
     - 23 passed, 0 failed
     - 334 passed, 0 failed
   * - ``tb_top_rlshift_log``, seed 1
     - 23, all good
     - 23 passed, 0 failed
     - 334 passed, 0 failed
   * - ``tb_top_rlshift_errors``, seed 1
     - 75 (22 good, codes 1, 2, 3 and 6), and the ``type`` packet left as a comment
     - 75 passed, 0 failed
     - 494 passed, 0 failed
   * - ``tb_top_rlshift_resets``, seed 1
     - 20 (15 good, 4 cuts with code 5, 1 with code 2)
     - 20 passed, 0 failed
     - 303 passed, 0 failed
   * - ``tb_top_hunt``, seeds 1 to 10
     - 162 (7 with code 2, 6 cuts with code 5, 3 with code 6), and 7 packets cut by a network
       reset or NET_SRST left as comments
     - 0 failed on every seed
     - 0 failed on every seed
   * - ``tb_top_hunt_weighted``, seeds 1 to 3
     - 73
     - 0 failed on every seed
     - 0 failed on seeds 1 and 2, ``2063 passed, 16 failed`` on seed 3
   * - ``tb_top_hunt_signature`` (seed 4 from its arguments)
     - 16
     - 16 passed, 0 failed
     - 1973 passed, 0 failed

No packet was judged differently by the checker and the log. Seed 3 of ``tb_top_hunt_weighted``
failed at that time, also without the log and with ``+run_length=0``, because its TRST fell while a
WRAP was still in the tester port. The environment now waits for the framer to take every presented
word before a link event, and the seed closes with ``2085 passed, 0 failed``. The memory-fed tests
were not run with the log.

Each disagreement between the log and the checker fails the test. To show that, a copy of the
checker that reads the history one place too near for distances above 1 failed 6 of the 23 lines
of ``rlshift.tam`` and the test closed with ``334 passed, 1 failed``. With ``CTM_ROOT`` pointing to
a folder without the program, nothing was logged and the test closed with ``51 passed, 2 failed``.
One word of a plain SHIFT packet, one code and one endpoint word changed by hand in copies of the
``rlshift_errors.tam`` log each failed exactly that line.

Cover points
------------

The environment counts these events as it runs and prints the count of each at the end of a test
(``cover NAME: N``). ``dv/coverage/cover_points.txt`` lists the events of the table below with the
testbenches that must hit them, and ``make coverage`` fails when an event is not hit in them.

.. list-table::
   :header-rows: 1

   * - cover point
     - testbench
   * - every response type, and every ERROR code
     - ``tb_top_smoke``, ``tb_top_errors``, ``tb_top_resets``, and ``tb_top_shift`` for UNLOAD_DATA
   * - CFG_DONE complete and incomplete
     - ``tb_top_bcast``
   * - ``tp_stop_o`` high while the driver uses its skid allowance
     - ``tb_top_smoke``, ``tb_top_bcast``, ``tb_top_errors``, ``tb_top_resets``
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
   * - capture with no pattern open, also on a captured pattern, and of a pattern not completely
       loaded, the unchecked load after each, and an abort with no pattern open
     - ``tb_top_errors``
   * - domain-down status answer, from a stopped clock and from a core reset
     - ``tb_top_bcast``, ``tb_top_resets``, and ``tb_top_held_reset`` for the core reset
   * - UNLOAD_DATA in more than one chunk
     - ``tb_top_shift``
   * - the tester clock stopped during an unload and inside a response, the stream stopped behind
       an unloading endpoint, and answers passing a streaming unload
     - ``tb_top_unload_pause``
   * - a write to a group register during an open pattern
     - ``tb_top_resets``
   * - every wrapper instruction, RESET, WRAP_DATA over several chunks, a shift over 1000 bits
     - ``tb_top_wrap``
   * - WRAP to a down domain and its domain-down answer
     - ``tb_top_wrap``
   * - a load in each response mode (off, compare, signature, signature unmasked)
     - the four ``tb_top_hunt`` folders with a drawn program
   * - each outcome of a check (pass, fail, void, missed)
     - the four ``tb_top_hunt`` folders with a drawn program, and ``tb_top_targets`` for pass
   * - a SIGN with REPORT answered in each code (0 to 4)
     - the four ``tb_top_hunt`` folders with a drawn program
   * - a SIGN with both flags clear
     - the four ``tb_top_hunt`` folders with a drawn program, ``tb_top_targets``
   * - each run-length operation, REPEAT distances 1, 2, 3 to 31 and 32, distances 1 and 2 back to
       back with their source word, the input held with four words buffered during a REPEAT, and
       each RLSHIFT fault closing a packet with a good CRC beat
     - ``tb_rl_decode``
   * - the void flag set by an abort with no pattern open, by a bad END, by a signature load that
       starts with chain-valid clear and by a flush
     - the four ``tb_top_hunt`` folders with a drawn program

The reference model counts the pass, fail and void outcomes and the SIGN with both flags clear.
``tb_top_hunt`` counts the other signature points itself from the model's state around each
program line: the response mode of each group whose pattern a SHIFT opened, the code of each
SIGN_RSP that the model predicts for a SIGN, a SIGN with CHECK set that selects a down domain
(missed), and each void flag that a line sets while it was clear and known. A SIGN_RSP code is
counted when it is predicted, and the scoreboard then checks the answer against it. A void flag is
put down to the first class in this order that fits the line: a flush (a network reset or NET_SRST,
also as a cut, or a clock stop), a core reset, a bad END (a SHIFT with an injected error), an
abort with or without a pattern open (any other packet with an injected error), a cut packet, a
signature load with chain-valid clear (a SHIFT) and a group register write. The classes outside
the table are counted too but not required.

Design assertions
-----------------

Every RTL module states its own invariants as concurrent assertions through the macros of
``rtl/pkg/ctm_assert.svh``, placed at the end of the module. Every testbench compiles them with
``--assert``. The macros expand to nothing when ``SYNTHESIS`` is defined, which ``make elab``, the
formal proofs and the layout flow all do, and the helper logic of a check sits under
``ifndef SYNTHESIS``, so the checks change no netlist. Verilator simulates two states, so a check
that a signal is known can never fail here. The RAM wrapper therefore checks its read data against
a model of its rows instead.

The table lists the assertions of the primitives, of the host's reset hand-over, of the network
core, of the two tops and of the dispatcher of the endpoint core side.

.. list-table::
   :header-rows: 1

   * - module
     - assertion
     - invariant
   * - ``ctm_sync``
     - ``output_from_input``
     - from the second edge after reset, the output is the value that the input held two edges
       earlier
   * - ``ctm_sync``
     - ``output_held_while_low``
     - the output does not change between a falling and the next rising edge of its clock
   * - ``ctm_clock_gate``
     - ``low_while_clock_low``
     - the gated clock is low at the end of every low phase of the clock
   * - ``ctm_clock_gate``
     - ``whole_high_phase``
     - at the end of every high phase the gated clock equals the enable that was latched when the
       clock rose, so a pulse passes whole or not at all
   * - ``ctm_clock_merge``
     - ``one_path_per_pulse``
     - a clock pulse that the clock path passes ends with the level path closed and the output high
   * - ``ctm_clock_merge``
     - ``low_between_pulses``
     - with the clock path open alone, the output is low at the end of every low phase of the clock
   * - ``ctm_ram_1r1w``
     - ``read_returns_written``
     - after a read of a row that has been written, the read data equals the data last written to
       that row before the read edge, and holds until the next read
   * - ``ctm_axi_alive``
     - ``net_down_in_reset``, ``axi_down_in_reset``
     - while a side's reset is asserted, its alive output and the other side's synchronized view of
       it are low
   * - ``ctm_axi_alive``
     - ``net_up_after_delay``, ``axi_up_after_delay``
     - a side is alive only when its reset was high DELAY edges earlier
   * - ``ctm_core``
     - ``no_input_in_reset``, ``no_output_in_reset``
     - no packet word is taken and no response word is offered while the network reset is asserted
   * - ``ctm_top_pin``
     - ``tester_idle_in_reset``
     - while the tester reset is asserted inside the block, ``tp_stop_o`` is high and
       ``tp_out_valid_o`` is low
   * - ``ctm_top_pin``
     - ``stop_in_network_reset``
     - ``tp_stop_o`` is high after every tester edge at which the network is in reset
   * - ``ctm_top_mem``
     - ``apb_idle_in_reset``
     - ``s_pready_o`` is low while the register reset is asserted, so no APB transfer completes
   * - ``ctm_top_mem``
     - ``axi_idle_in_reset``
     - ``m_arvalid_o``, ``m_awvalid_o``, ``m_wvalid_o``, ``m_rready_o`` and ``m_bready_o`` are low
       while the AXI reset is asserted inside the block
   * - ``ctm_top_mem``
     - ``push_refused_in_network_reset``
     - a DESC_PUSH that acts while the network is in reset, or in the first cycle after it, ends
       with ``s_pslverr_o`` high
   * - ``ctm_ep_core``
     - ``no_dispatch_after_sign_take``, ``no_dispatch_during_sign_answer``
     - no command is handed to a unit (shift control, CFG, STATUS, WRAP, SIGN or a dropped entry)
       in the two cycles after the take of a SIGN or while its completion is offered, so nothing
       is dispatched from the take until the completion has been written

The interface specification (Memory-fed build, Resets) lets every APB transfer other than
DESC_PUSH complete normally under NET_SRST, and lets the AXI channels finish their bursts through a
network reset, so ``ctm_top_mem`` checks only DESC_PUSH under the network reset and checks the AXI
channels under the AXI reset.

Each of these assertions was shown to fail on a copy of the repository with one line changed,
built under ``build/`` and run through the testbench in the table with seed 1 and
``+verilator+error+limit+100000``, so that the run went on past the first failure. The table gives
the line as it reads in the copy and the assertion of the module that fired. Other assertions that
fired on the same copy are listed too.

.. list-table::
   :header-rows: 1

   * - module
     - line changed in the copy
     - assertion that fired
     - testbench
   * - ``ctm_sync``
     - ``assign q_o = sync_q;`` made ``assign q_o = d_i;``
     - ``output_from_input``, ``output_held_while_low``
     - ``tb_async_fifo``
   * - ``ctm_clock_gate``
     - ``if (!clk_i) begin`` of the latch made ``if (clk_i) begin``, so the latch is open while the
       clock is high
     - ``whole_high_phase``, and ``row_holds`` of ``ctm_regfile``
     - ``tb_async_fifo``
   * - ``ctm_clock_gate``
     - ``assign clk_o = clk_i && enable_latched;`` made ``assign clk_o = clk_i || enable_latched;``
     - ``low_while_clock_low``, ``whole_high_phase``, and ``row_holds`` of ``ctm_regfile``
     - ``tb_regfile``
   * - ``ctm_clock_merge``
     - ``assign clk_o = (clk_i && clk_enable_i) || (level_i && level_enable_i);`` made
       ``assign clk_o = (clk_i && clk_enable_i) || level_i;``
     - ``low_between_pulses``, and ``test_mode_low_phase`` of ``ctm_wbr_cell2``
     - ``tb_wrapper``
   * - ``ctm_clock_merge``
     - in ``ctm_wbr_cell2``, ``.enable_i (gate_en_q),`` of the functional clock gate made
       ``.enable_i (1'b1),``, so the clock path stays open when the level path opens
     - ``one_path_per_pulse``, and ``one_path_on_wrck`` of ``ctm_wbr_cell2``
     - ``tb_wrapper``
   * - ``ctm_ram_1r1w``
     - ``read_data_o <= mem_q[read_addr_i];`` made ``read_data_o <= mem_q[write_addr_i];``
     - ``read_returns_written``
     - ``tb_axi_host``
   * - ``ctm_axi_alive``
     - ``if (!rst_ni) begin`` of the network side made ``if (1'b0) begin``
     - ``net_down_in_reset``, ``net_up_after_delay``
     - ``tb_axi_host``
   * - ``ctm_axi_alive``
     - ``if (!axi_rst_ni) begin`` of the AXI side made ``if (1'b0) begin``
     - ``axi_down_in_reset``, ``axi_up_after_delay``, and the reset checks of the reader and the
       writer
     - ``tb_axi_host``
   * - ``ctm_core``
     - in ``ctm_framer``, the reset value ``running_q <= 1'b0;`` made ``running_q <= 1'b1;``
     - ``no_input_in_reset``, and ``no_accept_in_reset`` of ``ctm_framer``
     - ``tb_top_smoke``
   * - ``ctm_core``
     - in ``ctm_egress``, the reset value ``out_valid_q <= 1'b0;`` made ``out_valid_q <= 1'b1;``
     - ``no_output_in_reset``
     - ``tb_top_smoke``
   * - ``ctm_top_pin``
     - in ``ctm_tp_ingress``, the reset value ``tp_stop_q <= 1'b1;`` made ``tp_stop_q <= 1'b0;``
     - ``tester_idle_in_reset``, ``stop_in_network_reset``
     - ``tb_top_smoke``
   * - ``ctm_top_mem``
     - in ``ctm_apb_regs``, the reset value ``pready_q <= 1'b0;`` made ``pready_q <= 1'b1;``
     - ``apb_idle_in_reset``, and ``ready_only_in_access`` of ``ctm_apb_regs`` after the reset
     - ``tb_mem_errors``
   * - ``ctm_top_mem``
     - in ``ctm_axi_writer``, ``assign m_bready_o = axi_alive;`` made ``assign m_bready_o = 1'b1;``
     - ``axi_idle_in_reset``, and the writer's own ``axi_idle_in_reset``
     - ``tb_mem_errors``
   * - ``ctm_top_mem``
     - in ``ctm_apb_regs``, ``net_ready_q &&`` taken out of the DESC_PUSH rule
     - ``push_refused_in_network_reset``, and the test's own check of the refusal
     - ``tb_mem_errors``
   * - ``ctm_ep_core``
     - ``wrap_busy || sign_busy;`` at the end of ``blocked`` made ``wrap_busy;``, so the dispatcher
       no longer waits for a running SIGN
     - ``no_dispatch_after_sign_take``, ``no_dispatch_during_sign_answer``, ``one_response_source``
       and ``sign_answer_alone``
     - ``tb_ep_core``, ``tb_ep_sign_stall``

On the ``ctm_ep_core`` copy, ``tb_ep_core`` fired each of the four assertions once and ended at
its watchdog in test ``wrap_waits`` with ``30 passed, 9 failed``. ``tb_ep_sign_stall`` fired
``no_dispatch_after_sign_take`` 5 times and ``no_dispatch_during_sign_answer`` 10 times and closed
with ``15 passed, 0 failed``, because its own checks count only pulses and stalls. Both tests pass
on the design.

The faults in reset values fire during the power-on reset, between the point at which the harness
turns the assertions on (Power-on) and the release of the resets inside the block.

RTL lint
--------

``make lint`` runs Verilator ``-Wall`` and slang on ``ctm_top_pin`` (``make lint-pin``), on
``ctm_top_mem`` (``make lint-mem``) and on ``ctm_wrapper`` with ``CLOCK_CELL2`` at 0 and at 1
(``make lint-wrapper``), with the assertions compiled in. The Verilator waivers and their reasons
are in ``rtl/lint_waivers.vlt`` and the slang waivers in the Makefile.

Verilator reports a reset that one flop takes as an asynchronous reset and another flop samples as
data (rule SYNCASYNCNET). Every assertion is disabled by its reset, which Verilator also counts as
such a use, so the ``-Wall`` passes waive the rule. Each part therefore runs Verilator once more
with ``SYNTHESIS`` defined, which compiles the assertions out, and with this rule alone enabled.
Those passes waive it only on the reset-domain crossings that Microarchitecture (Clock crossings)
lists, by file and by signal name:

.. list-table::
   :header-rows: 1

   * - signal
     - file
     - synchronous use
   * - ``wr_side_rst_n``, ``rd_side_rst_n``
     - ``ctm_async_fifo.sv``
     - the side resets of every FIFO are its up flags and gate its ready, valid, free and fill
       outputs, which the consumer registers of the crossing table take as data
   * - ``trst_hold_n``
     - ``ctm_tap.sv``
     - the stretched TRST enters the TAM_CTRL synchronizer as data

Any other reset used in this way fails the part.

Testbench lint
--------------

``make lint`` also runs Verilator ``-Wall`` on the testbenches (``make lint-tb``). Every top-level
testbench with code of its own is linted, and the others are instances of the same harnesses with
other parameters. ``tb_top_smoke`` stands for the pin-fed harness and ``tb_mem_host`` for the
memory-fed one, each with the environment packages. The wrapped cores that ``WRAPPERS`` adds are
linted through ``tb_top_wrap_behind``, ``tb_top_hunt`` and ``tb_mem_wrap``, with the LIFO's
functional clock tied low, and through ``tb_top_lifo_clock``, with that clock running. Each unit
testbench is linted on its own. A unit testbench is a folder whose file list reads no top-level
build.

``tb_top_targets`` is linted at full size, which takes Verilator about two minutes and 5 GB, so it
is a part of its own (``make lint-tb-targets``) that ``make -j`` runs beside the other parts.
``gate_smoke`` needs the synthesized netlist, so its lint reads the file list in
``dv/gate_smoke/lint``, where a stand-in with the netlist's flat ports takes the place of the
netlist. That lints the gate-level top, the ``ctm_top_pin`` shim around the netlist and the
environment at its size, but not the netlist or the cell models.

The RTL waivers apply to these runs too, so SYNCASYNCNET is waived in them as in the ``-Wall``
passes of the builds, and the testbench waivers are kept apart in
``dv/lint_waivers.vlt``, each rule with its reason and limited to the files that need it. The lint of
the shipped builds does not read the testbench waivers.

Coverage
--------

The testbenches are built with Verilator's line and user coverage (``--coverage-line`` and
``--coverage-user``), so each test of ``make test`` leaves a ``coverage.dat`` in its output folder.
``make coverage`` merges the data of the last ``make test`` and checks it against the target of
90 % of the RTL's lines and 90 % of its branches. Branches are the arms of each ``if``, ``case``
and conditional operator as Verilator counts them. Only ``rtl/`` is measured.

The instance and parameter names are removed from the data before the merge, so a line or branch
counts as covered when any instance of its module takes it. Without this step each endpoint point
would count once per endpoint.

``make coverage`` fails when a test has no data, or when its data is older than a file in ``rtl/``
or ``dv/``. A testbench whose folder holds a ``no_coverage`` file is built without coverage and
left out of the check, and the file gives the reason. Only ``tb_top_targets`` has one, because its
full-size harness takes over half an hour to compile with coverage, and the smaller top-level tests
run all RTL lines that it runs. You must run ``make test`` again after any change, as in this example.

.. code-block:: sh

   make test
   make coverage

The results are placed in ``build/coverage``:

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``summary.txt``
     - lines and branches of each RTL file, worst first, and the totals
   * - ``rtl.info``
     - the merged lcov data of ``rtl/``, which ``genhtml`` can render
   * - ``properties.txt``
     - the count of each ``CTM_COVER`` property of the RTL over all tests
   * - ``cover_points.txt``
     - the count of each cover point of the test plan and of each listed cover property
   * - ``unlisted.txt``
     - the cover properties of a listed module that have no line in ``cover_points.txt``

A cover property of the RTL is judged as a cover point of the test plan when
``dv/coverage/cover_points.txt`` lists it as ``property MODULE.NAME`` with its testbenches. Its
count is read from the ``coverage.dat`` of each listed testbench, so a hit in another test does not
count. Once a module has one such line, every ``CTM_COVER`` property in its source file must have
one. ``make coverage`` fails with the name of each listed property that none of its testbenches
hits and of each property of a listed module that has no line. The properties of
``ctm_rl_decode`` are listed:

.. list-table::
   :header-rows: 1

   * - property
     - event
     - testbenches
   * - ``repeat_streams``
     - a REPEAT word leaves while an input beat enters the buffer
     - ``tb_rl_decode``, ``tb_top_rlshift``
   * - ``buffer_full_in_repeat``
     - a REPEAT word leaves while the input buffer is full (four beats)
     - ``tb_rl_decode``, ``tb_top_rlshift``
   * - ``two_beats_taken``
     - two beats leave the input buffer in one cycle
     - ``tb_rl_decode``, ``tb_top_rlshift``
   * - ``encoding_close``
     - a packet closes with the encoding code
     - ``tb_rl_decode``, ``tb_top_rlshift_errors``

The check was run on the data of ``make test TESTS="tb_rl_decode tb_top_rlshift"`` and of
``scripts/run_test.sh tb_top_rlshift_errors``, seed 1. ``make coverage TESTS="tb_rl_decode
tb_top_rlshift"`` then counted ``buffer_full_in_repeat`` 226,167 times (225,902 in ``tb_rl_decode``
and 265 in ``tb_top_rlshift``) and found every property of the decoder hit. It closed with
``28 passed, 74 failed``, because 73 cover points of other testbenches have no log in that data
and the two tests reach 87.5 % of the branches. On a copy of the same data in which the count of
``buffer_full_in_repeat`` was set to zero (``CTM_BUILD`` naming the copy), the property was
reported as never hit and the run closed with ``27 passed, 75 failed``. With the line of
``two_beats_taken`` removed from ``cover_points.txt`` for one run, that property was reported as not
listed. A ``make coverage`` on the data of a whole ``make test`` was not run.

Exclusions are listed in the Verilator control file ``dv/coverage/exclusions.vlt``, each with its
reason. It also turns coverage off for the testbench and the generated tile netlists. Lines are
not excluded only because no test reaches them, and no RTL line is excluded. Because the
control file is read at build time, a change to it takes effect at the next ``make test``.

The counters add about 15 % to the generated C++ of a top-level testbench (20.5 MB against
17.8 MB for ``tb_top_bcast``), and each simulation takes one or two seconds of CPU time either way.
Since the build dominates ``make test``, the tests are always built with coverage. Set
``CTM_COVERAGE=0`` to build them without counters. ``make mutants`` does this, because its results
do not depend on coverage. In CI the mutants are built with coverage (``MUTANT_COVERAGE=1``), so
that they reuse the compiled files of the tests from the compiler cache.

``make coverage`` needs ``lcov`` (Debian package ``lcov``) besides Verilator.

``make coverage`` passed in the ``.ci/run`` of What was run (commit 84bbdb8, whose code is that of
the release commit 121d441) on the data of that run's ``make test``, with seed 1 and
``tb_top_targets`` left out as stated above:

.. list-table::
   :header-rows: 1

   * - measure
     - target
     - reached
   * - lines of ``rtl/``
     - 90 %
     - 99.4 % (3281 of 3300)
   * - branches of ``rtl/``
     - 90 %
     - 98.8 % (1260 of 1275)
   * - cover points of the test plan
     - every one
     - 73 of 73

Memory macro models
-------------------

``dv/models`` holds a simulation model of the ASAP7 platform macro ``fakeregfile_128x64``, written
from the pins of its Liberty and LEF views. It has one write port with a bit mask on ``wclk`` and
one read port on ``rclk`` whose data appears on the edge after the read. An edge without ``ren_in``
and a read of the word written on the same edge give unknown data, so a user that relies on
either fails in simulation. The 218 ps clock-to-output time is checked by static timing in
``make pnr``, not by the model.

Two testbenches define ``CTM_RAM_MACROS`` in their ``files.f``, which puts four models in place of
the reader's flop array.

.. list-table::
   :header-rows: 1

   * - testbench
     - what it runs
   * - ``tb_axi_host_macro``
     - all tests of ``tb_axi_host`` (the module is instantiated unchanged)
   * - ``tb_mem_host_macro``
     - the ``shift.tam`` program of ``tb_mem_shift`` through the memory-fed build

With seed 1, ``tb_axi_host_macro`` closed with ``20 passed, 0 failed`` and ``tb_mem_host_macro``
with ``436 passed, 0 failed``, the count of ``tb_mem_shift`` on the flop array. No make target
runs the reader's rate on the macros. By hand, ``TEST_ARGS=+rate scripts/run_test.sh tb_axi_host_macro``
measured 0.9906 words per cycle at 500 cycles of read latency, the figure of ``tb_axi_rate``, so the
macros keep the reader's rate.

Gate-level checks
-----------------

``make gate`` checks the synthesized netlist and runs outside CI. It synthesizes ``ctm_top_pin``
with two branches of three hops, the size of ``tb_top_smoke``, through the flow's own synthesis
step (``CTM_UNIT=gate`` in ``syn/config.mk``). The netlist is therefore the one that layout would
start from, with each clock gate mapped to ``ICGx1_ASAP7_75t_R``. Two checks then run on it, and
the target fails if synthesis, a build or a check fails.

``gate_smoke`` runs ``tb_top_smoke`` in Verilator with the netlist in place of the RTL, from random
initial state with assertions on. On the platform's Verilog cell models Verilator did not finish at
this size (it was stopped after 34 minutes at 5 GB), so the preparation step has Yosys replace
each cell by its Liberty function and flatten the netlist. Only the clock gate, which has no Liberty function, keeps its Verilog
model. A shell module named ``ctm_top_pin`` gives the netlist the parameters that the harness sets, and stops
at elaboration on any other size.

``gate_reset`` is a plain Verilog testbench that runs in Icarus on the netlist with the platform's
Verilog cell models, so each flop starts at X. It holds all resets for 8 TCK cycles with all
clocks running, releases them together and, 16 TCK cycles later, checks that each bit of each
output port is 0 or 1. It prints each port as it checks it.

Both folders lie outside the ``dv/tb_*`` list, so ``make test`` leaves them out. You can run
``gate_smoke`` alone with ``scripts/run_test.sh gate_smoke`` once ``CTM_GATE_NETLIST`` names a
netlist. Without one, its preparation step fails.

On commit 8120ff2 the netlist has 175,531 cells, among them 10,137 flops with asynchronous
reset, 27,335 flops without reset and 304 clock gates, most of them on the storage rows of
``ctm_regfile``. In release 1.0 (commit f63cd35) it had 160,651 cells. ``make gate`` ran both checks
on it with seed 1, on a shared machine beside a layout and full-size simulations, and closed with
``2 passed, 0 failed`` in 15 min 19 s, with at most 2.2 GB in one process. No
output port was left unknown after reset. ``gate_smoke`` closes with the count of ``tb_top_smoke``
on the RTL. ``make gate`` on the release commit 121d441, whose test builds compile Verilator's
slow-path C++ at ``-O0``, synthesized a netlist of the same 175,531 cells and closed with
``2 passed, 0 failed`` (``gate_smoke`` ``230 passed, 0 failed``, the reset check
``19 passed, 0 failed``) in 34 min 57 s beside unit layouts and ``make hunt``. The run on 8120ff2
took these times per step.

.. list-table::
   :header-rows: 1

   * - step
     - closing line
     - wall time
   * - synthesis (``1_2_yosys.v``)
     -
     - 6 min
   * - ``gate_smoke``, conversion, build and run
     - 230 passed, 0 failed
     - 8 min
   * - ``gate_reset``, build and run
     - 19 passed, 0 failed
     - 1 min

Sign-off runs
-------------

``make pnr``, ``make synth``, ``make timing`` and ``make targets-full`` run outside CI, like
``make gate`` (Gate-level checks). The README's Results table gives their summary, and the figures of
each unit, clock and seed are given here.

Release 1.2.2
~~~~~~~~~~~~~

The sign-off runs of release 1.2.2 were made on this machine's 8 cores beside unit simulations and
proofs, and beside each other, so their times are longer than on a quiet machine. The code of the
release is that of commit 05697cc.

The first round ran on commits 0df1573 and 74d47e6. Their ``rtl/`` and ``syn/`` files are those of
the release but for the stall count of a status answer in ``ctm_ep_core``. The ``dv/env/`` of
74d47e6 lacks the additions of the three full-size commit tests (the ``flip`` option of a SHIFT
line, ``core_aligned`` clocks, the hold time of a network reset event and the model's
``timed_commits``), which only those tests enable. Its ``make hunt`` found the fault of design
review row 91, so every run of the round was repeated on the mended RTL (below).

.. list-table::
   :header-rows: 1

   * - run
     - result
     - wall time and peak memory
   * - ``make pnr-endpoint PNR_CORES_endpoint=4``, commit 0df1573
     - ``1 passed, 0 failed``. 24,416 cells, 8,147.0 um2 of core at 47.7 %, every net routed, no
       router DRC. Setup +56.9 ps (core clocks) and +418.2 ps (network clock) at the slow corner,
       +281.0 ps and +939.0 ps at the fast corner. Hold +57.9 ps and +31.1 ps at the slow corner,
       +24.5 ps and +16.9 ps at the fast corner. 364 crossings, worst +797.0 ps at the slow
       corner. The shortest clock-to-port delay of a network output is 20.1 ps against the 11 ps
       that the constraints assume. It ran beside unit simulations, proofs and the three runs
       below.
     - 57 min (56.2 min in the flow's steps), 9.2 GB
   * - ``make synth SYNTH_JOBS=2``, commit 0df1573
     - every clock meets setup at both corners, hold between flops +30.8 ps. Flat parts: endpoint
       24,828 cells, fabric 192,152, root 28,150, 3,596,910 cells at full size. Worst setup slack
       +469.7 ps (network clock in the root, slow corner), +255.2 ps for the core clocks
       (endpoint). The core path starts at the hard flush synchronizer of ``ctm_ep_core`` and
       drives 139 loads through one unbuffered inverter, which the layout buffers. Crossings with a
       maximum delay: 358 in the endpoint (worst +981.1 ps) and 198 in the root (worst
       +1,326.0 ps), 48,886 at full size
     - 11 min, 1.3 GB
   * - ``make timing``, commit 0df1573
     - 235,230 cells. Setup +427.6 ps (network clock), +250.7 ps (core clocks), +2,380.3 ps
       (tester clock) and +5,910.9 ps (TCK) at the slow corner. Hold between flops +30.8 ps at the
       fast corner. 3,062 crossing endpoints with a maximum delay, worst +942.3 ps
     - run after ``make synth`` in the same work tree
   * - ``make gate``, commit 0df1573
     - ``2 passed, 0 failed`` on a netlist of 183,481 cells (``gate_smoke`` ``238 passed, 0
       failed``, the reset check ``19 passed, 0 failed``)
     - 14 min, 2.4 GB
   * - ``SEED=1 make targets-full``, and seeds 2 and 3 beside it on the simulator of
       ``tb_top_targets`` that seed 1 built, with ``tb_rl_figures`` built and run for each, commit
       74d47e6
     - ``tb_rl_figures`` ``26 passed, 0 failed`` and ``tb_top_targets`` ``3249 passed, 0
       failed`` on each seed. Payload efficiency 97.51 %, broadcast write at most 76.0 network
       cycles, serial writes 8597.1, 8583.1 and 8571.1 network cycles on seeds 1, 2 and 3. The
       scan-port monitors saw 0 empty pulse slots over the 3,852 patterns of each of the compare,
       signature and run-length passes, and every endpoint reported 0 stalls. The other figures
       equal those of release 1.2.1
     - 64 min for seed 1 with its build, 51 min for seeds 2 and 3, 6.0 GB for the build
   * - ``make hunt HUNT_JOBS=3``, commit 74d47e6
     - ``599 passed, 1 failed``. Seed 131 of the signature configuration closed with ``2246
       passed, 1 failed``, the failure being assertion ``response_held`` of ``ctm_ep_core`` at
       endpoint 2: word 2 of a status answer changed from a stall count of 2612 to 2613 while the
       response queue held it back (design review row 91). Every other run passed
     - 3415 s

.. list-table:: Sign-off runs of release 1.2.2 on the mended RTL
   :header-rows: 1

   * - run
     - result
     - wall time and peak memory
   * - ``make pnr-endpoint PNR_CORES_endpoint=4``, commit f1d9f66
     - ``1 passed, 0 failed``. 24,451 cells, 8,156.8 um2 of core at 47.8 %, every net routed, no
       router DRC. Setup +93.4 ps (core clocks) and +376.9 ps (network clock) at the slow corner,
       +300.4 ps and +900.8 ps at the fast corner. Hold +41.8 ps and +29.5 ps at the slow corner,
       +25.0 ps and +15.2 ps at the fast corner. 364 crossings, worst +789.9 ps at the slow
       corner. The shortest clock-to-port delay of a network output is 21.9 ps against the 11 ps
       that the constraints assume. It ran beside the other runs of this table
     - 63 min (61.0 min in the flow's steps), 9.0 GB
   * - ``make synth SYNTH_JOBS=2``, commit f1d9f66
     - every clock meets setup at both corners, hold between flops +30.8 ps. Flat parts: endpoint
       25,002 cells, fabric 192,152, root 28,150, 3,620,574 cells at full size. Worst setup slack
       +469.7 ps (network clock in the root, slow corner), +487.2 ps for the core clocks
       (endpoint). Crossings with a maximum delay: 358 in the endpoint (worst +1,006.2 ps) and 198
       in the root (worst +1,326.0 ps), 48,886 at full size
     - run with ``make timing`` and ``make gate`` after it in one work tree
   * - ``make timing``, commit f1d9f66
     - 235,319 cells. Setup +455.5 ps (network clock), +242.7 ps (core clocks), +2,420.0 ps
       (tester clock) and +5,910.9 ps (TCK) at the slow corner. Hold between flops +30.8 ps at the
       fast corner. 3,062 crossing endpoints with a maximum delay, worst +941.4 ps
     -
   * - ``make gate``, commit f1d9f66
     - ``2 passed, 0 failed`` on a netlist of 183,078 cells (``gate_smoke`` ``238 passed, 0
       failed``, the reset check ``19 passed, 0 failed``)
     - 16 min, 2.4 GB
   * - ``SEED=1 make targets-full``, and seeds 2 and 3 beside it on the simulator of
       ``tb_top_targets`` that seed 1 built, with ``tb_rl_figures`` built and run for each, commit
       f1d9f66
     - ``tb_rl_figures`` ``26 passed, 0 failed`` and ``tb_top_targets`` ``3249 passed, 0
       failed`` on each seed. Payload efficiency 97.51 %, broadcast write at most 76.0 network
       cycles, serial writes 8597.1, 8583.1 and 8571.1 network cycles on seeds 1, 2 and 3. The
       scan-port monitors saw 0 empty pulse slots over the 3,852 patterns of each of the compare,
       signature and run-length passes, and every endpoint reported 0 stalls. The other figures
       equal those of release 1.2.1
     - 116 min for seed 1 with its build, 101 and 100 min for seeds 2 and 3, beside ``make hunt``
       and ``.ci/run``, 6.0 GB for the build
   * - ``make hunt HUNT_JOBS=3``, commit f1d9f66
     - ``600 passed, 0 failed``, seed 131 of the signature configuration included. Signature
       checks over the 200 runs of each configuration, as passed, failed, void, missed and
       undecided: default 8,781, 122, 8,175, 1,637 and 855, weighted 10,247, 153, 12,797, 2,628
       and 2,775, signature 27,531, 294, 17,133, 4,453 and 1,562, the same as in release 1.2.1.
       Every verdict matched the model
     - 8817 s, beside the layout, ``make targets-full`` and a first ``.ci/run``
   * - ``make commit-full`` at priority 15 with two build jobs, commit 05697cc
     - ``3 passed, 0 failed``: ``tb_top_commit_reset`` ``1210 passed, 0 failed``,
       ``tb_top_commit_open`` ``1206 passed, 0 failed`` and ``tb_top_commit_bound`` ``1642 passed,
       0 failed``, with 9 commits kept and 4 dropped by flushes inside the bound
     - 2502 s with the build, beside ``.ci/run``, 5.9 GB

The core clocks' setup slack before layout moves between runs of Yosys on nearly the same RTL,
from +255.2 ps on 0df1573 to +487.2 ps on f1d9f66 in ``make synth``. On 0df1573 the worst path
starts at the hard flush synchronizer of ``ctm_ep_core``, whose output drives 139 loads through one
unbuffered INVx1 (656 ps). On f1d9f66 that net goes through a BUFx2 (350 ps) and its path has
+617.1 ps, and the worst core path (+487.2 ps) ends at the output port ``wrck_o``. The layout
buffers such nets, and its figures are the ones above.

Release 1.2.1
~~~~~~~~~~~~~

The sign-off runs of release 1.2.1 were made side by side on this machine's 8 cores, after the two
layouts, so their times are longer than on a quiet machine. The code of the release is that of
commit 774207d. Commit c6dff3e has the ``rtl/``, ``dv/env/`` and ``syn/`` files and the build and
test scripts of 774207d, and differs from it only in documents, unit testbenches, proofs, mutant
rows and their proof script, and the testbench lint list and waivers. The two layouts
ran on earlier commits whose ``rtl/`` files of the laid-out unit, and ``syn/``, are those of
774207d.

.. list-table::
   :header-rows: 1

   * - run
     - result
     - wall time and peak memory
   * - ``make pnr-tp_egress``, commit 4356b11
     - ``1 passed, 0 failed``. 2,681 cells, 969.1 um2 of core at 50.1 %, every net routed, no
       router DRC. Setup +848.0 ps (network clock) and +2,051.2 ps (tester clock) at the slow
       corner, +1,101.1 ps and +2,372.1 ps at the fast corner. Hold +18.7 ps and +60.2 ps at the
       slow corner, +17.3 ps and +26.3 ps at the fast corner. 77 crossings, worst +1,332.4 ps at
       the slow corner. The shortest clock-to-port delay of a network output is 20.2 ps against the
       11 ps that the constraints assume. It ran alone among the layouts, beside small simulations.
     - 8 min (7.3 min in the flow's steps), 1.8 GB
   * - ``make pnr-endpoint PNR_CORES_endpoint=4``, commit c08b495
     - ``1 passed, 0 failed``. 24,490 cells, 8,186.1 um2 of core at 47.9 %, every net routed, no
       router DRC. Setup +42.3 ps (core clocks) and +320.0 ps (network clock) at the slow corner,
       +278.0 ps and +922.7 ps at the fast corner. Hold +53.1 ps and +44.9 ps at the slow corner,
       +27.1 ps and +23.2 ps at the fast corner. 363 crossings, worst +780.0 ps at the slow
       corner. The shortest clock-to-port delay of a network output is 20.9 ps against the 11 ps
       that the constraints assume. It ran alone among the layouts, beside unit simulations.
     - 34 min (32.6 min in the flow's steps), 8.8 GB
   * - ``make synth SYNTH_JOBS=2``, commit c6dff3e
     - every clock meets setup at both corners, hold between flops +30.8 ps. Flat parts: endpoint
       25,074 cells, fabric 192,152, root 28,150 (the run-length decoder 7,228 of them with the
       hierarchy kept), 3,630,366 cells at full size. Worst setup slack +469.7 ps (network clock
       in the root, slow corner), +432.4 ps for the core clocks (endpoint). Crossings with a
       maximum delay: 357 in the endpoint (worst +951.1 ps) and 198 in the root (worst
       +1,326.0 ps), 48,750 at full size
     - 5 min, 1.3 GB
   * - ``make timing``, commit c6dff3e
     - 234,188 cells. Setup +415.7 ps (network clock), +252.1 ps (core clocks), +2,420.0 ps
       (tester clock) and +5,910.9 ps (TCK) at the slow corner. Hold between flops +30.8 ps at the
       fast corner. 3,054 crossing endpoints with a maximum delay, worst +892.6 ps. A first run in
       the same work tree stopped when Yosys ended with signal 11 in its memory pass, while
       ``make gate`` synthesized in the same flow folder. This run was made alone in a new work
       tree of the same commit
     - 9 min, 1.3 GB
   * - ``make gate``, commit c6dff3e
     - ``2 passed, 0 failed`` on a netlist of 182,440 cells (``gate_smoke`` ``238 passed, 0
       failed``, the reset check ``19 passed, 0 failed``)
     - 7 min, 2.4 GB
   * - ``SEED=1 make targets-full``, and seeds 2 and 3 beside it on the simulators that seed 1
       built, commit c6dff3e
     - ``tb_rl_figures`` ``26 passed, 0 failed`` and ``tb_top_targets`` ``3249 passed, 0
       failed`` on each seed. Payload efficiency 97.51 %, broadcast write at most 76.0 network
       cycles, serial writes 8597.1, 8583.1 and 8571.1 network cycles on seeds 1, 2 and 3. The
       scan-port monitors saw 0 empty pulse slots over the 3,852 patterns of each of the compare,
       signature and run-length passes, and every endpoint reported 0 stalls. Signature mode
       96.41 % with 22,092 tester words, and the mixed set with run-length coding in 20,574 tester
       words. Tester words without and with run-length coding 28,152 and 20,574 in compare mode
       (ratio 1.37), 22,092 and 12,366 in signature mode (1.79), 16,026 and 10,264 in signature
       mode unmasked (1.56)
     - 58 min each with the build of 482 s, 5.7 GB for the build
   * - ``make hunt HUNT_JOBS=3``, commit c6dff3e
     - ``600 passed, 0 failed``. Signature checks over the 200 runs of each configuration, as
       passed, failed, void, missed and undecided: default 8,781, 122, 8,175, 1,637 and 855,
       weighted 10,247, 153, 12,797, 2,628 and 2,775, signature 27,531, 294, 17,133, 4,453 and
       1,562. Every verdict matched the model
     - 2350 s

Release 1.2
~~~~~~~~~~~

The sign-off runs of release 1.2 were made side by side on this machine's 8 cores, so their times
are longer than on a quiet machine. The code of the release is that of commit 0da06a5. Each run
names its commit. Where that is an earlier one, the files that the run reads are those of 0da06a5,
except as stated.

.. list-table::
   :header-rows: 1

   * - run
     - result
     - wall time and peak memory
   * - ``make pnr-endpoint PNR_CORES_endpoint=4``, commit b37f1f8, whose ``rtl/``, ``syn/`` and
       ``scripts/pnr_summary.sh`` are those of 0da06a5 (its Makefile differs only in the new
       ``rl-check`` target)
     - ``1 passed, 0 failed``. 23,961 cells, 8,045.0 um2 of core at 47.7 %, every net routed, no
       router DRC. Setup +130.6 ps (core clocks) and +449.2 ps (network clock) at the slow corner,
       +318.2 ps and +867.6 ps at the fast corner. Hold +38.3 ps and +23.2 ps at the slow corner,
       +23.7 ps and +11.6 ps at the fast corner. 361 crossings, worst +769.8 ps at the slow
       corner. The shortest clock-to-port delay of a network output is 20.7 ps against the 11 ps
       that the constraints assume. The figures are those of release 1.1.1, whose endpoint RTL this
       is. It ran first, alone among the layouts, beside small simulations.
     - 47 min 36 s (46.4 min in the flow's steps), 9.1 GB
   * - ``make pnr-rl_decode pnr-sequencer -j2 PNR_CORES=3``, commit cbd45c0
     - ``2 passed, 0 failed``. The decoder: 7,069 cells, 2,322.7 um2 of core at 46.6 %, setup
       +204.3 ps and +624.2 ps, hold +41.7 ps and +23.5 ps (slow and fast corner), shortest
       clock-to-port delay 41.9 ps. The sequencer: 9,295 cells, 4,611.1 um2 at 36.7 %, setup
       +450.0 ps and +876.4 ps, hold +25.8 ps and +11.6 ps, shortest clock-to-port delay 17.2 ps.
       Every net routed, no router DRC. They ran beside synthesis and a full-size simulation.
     - 24 min 31 s for both (12.6 and 23.6 min in the flow's steps), 4.6 GB
   * - ``make synth SYNTH_JOBS=2``, commit cbd45c0, whose ``scripts/synth_cells.sh`` lacked the
       decoder's row, which was taken by running the script of 0da06a5 on the same reports
     - every clock meets setup at both corners, hold between flops +30.8 ps. Flat parts: endpoint
       24,783 cells, fabric 192,152, root 28,457 (the run-length decoder 7,230 of them with the
       hierarchy kept), 3,591,097 cells at full size. Worst setup slack +446.5 ps (network clock
       in the root, slow corner), +487.2 ps for the core clocks (endpoint). Crossings with a
       maximum delay: 355 in the endpoint (worst +1,021.9 ps) and 198 in the root (worst
       +1,325.8 ps), 48,478 at full size
     - 10 min 36 s, 1.3 GB
   * - ``make timing``, commit cbd45c0
     - 232,936 cells. Setup +452.3 ps (network clock), +245.4 ps (core clocks), +2,385.5 ps
       (tester clock) and +5,910.9 ps (TCK) at the slow corner. Hold between flops +30.8 ps at the
       fast corner. 3,038 crossing endpoints with a maximum delay, worst +875.8 ps
     - 12 min 59 s, 1.3 GB
   * - ``make gate``, commit cbd45c0
     - ``2 passed, 0 failed`` on a netlist of 180,813 cells (``gate_smoke`` ``238 passed, 0
       failed``, the reset check ``19 passed, 0 failed``)
     - 14 min 35 s, 2.4 GB
   * - ``SEED=1 make targets-full``, commit cbd45c0, whose ``rtl/`` is that of 0da06a5. The
       reference model and environment changed after it only for cuts, network resets, owed root
       answers and link events, which the programs of ``tb_top_targets`` and ``tb_rl_figures`` do
       not contain
     - ``tb_rl_figures`` ``26 passed, 0 failed``: tester words without and with run-length coding
       28,152 and 20,574 in compare mode (ratio 1.37), 22,092 and 12,366 in signature mode (1.79),
       16,026 and 10,264 in signature mode unmasked (1.56). ``tb_top_targets`` ``3240 passed, 0
       failed``: payload efficiency 97.51 %, 0 shift stalls, broadcast write at most 76.0 network
       cycles, serial writes 8597.1 network cycles, in signature mode 96.41 % with 22,092 tester
       words and 0 stalls, and the mixed set with run-length coding in 20,574 tester words with 0
       shift stalls
     - 93 min 23 s with the build, 5.7 GB
   * - seeds 2 and 3 on the simulators that seed 1 built, with the arguments that
       ``scripts/run_test.sh`` gives them
     - the same closing lines and figures on each seed, but the serial writes, 8583.1 (seed 2) and
       8571.1 (seed 3) network cycles
     - 106 min and 97 min, 0.1 GB each
   * - ``make hunt HUNT_JOBS=5``, commit 0da06a5
     - ``600 passed, 0 failed``. Signature checks over the 200 runs of each configuration, as
       passed, failed, void, missed and undecided: default 8,781, 122, 8,175, 1,637 and 855,
       weighted 10,247, 153, 12,797, 2,628 and 2,775, signature 27,531, 294, 17,133, 4,453 and
       1,562. Every verdict matched the model. A first run with ``HUNT_JOBS=3`` on commit 37d1077
       closed with ``598 passed, 2 failed`` (weighted seeds 167 and 190, design review rows 77 and
       78) in 83 min 34 s and 9,664 s of CPU time
     - 59 min 4 s, 9,293 s of CPU time, at most 0.6 GB in one process
   * - ``.ci/run``, commit 0da06a5, from a clean clone with an empty HOME
     - every check passes (What was run)
     - 1980 s, 13,821 s of CPU time, 5.7 GB

Release 1.1.1
~~~~~~~~~~~~~

The sign-off runs of release 1.1.1 were made on commit f6e90d6, side by side on this machine's 8
cores, so their times are longer than on a quiet machine.

.. list-table::
   :header-rows: 1

   * - run
     - result
     - wall time and peak memory
   * - ``make pnr-endpoint PNR_CORES_endpoint=4``
     - ``1 passed, 0 failed``. 23,961 cells, 8,045.0 um2 of core at 47.7 %, every net routed, no
       router DRC. Setup +130.6 ps (core clocks) and +449.2 ps (network clock) at the slow corner,
       +318.2 ps and +867.6 ps at the fast corner. Hold +38.3 ps and +23.2 ps at the slow corner,
       +23.7 ps and +11.6 ps at the fast corner. 361 crossings, worst +769.8 ps at the slow
       corner. The shortest clock-to-port delay of a network output is 20.7 ps against the 11 ps
       that the constraints assume.
     - 45 min 37 s (44.4 min in the flow's steps), 9.3 GB
   * - ``make synth-time-endpoint synth-run-endpoint-parts``
     - 24,783 cells flat. Setup +487.2 ps (core clocks) and +750.4 ps (network clock) at the slow
       corner, +494.1 ps and +1,144.9 ps at the fast corner. Between flops the worst hold slack is
       +30.8 ps at the fast corner. 355 crossings, worst +1,021.9 ps
     - 1 min 37 s, 0.3 GB
   * - ``make gate``
     - ``2 passed, 0 failed`` on a netlist of 176,187 cells (``gate_smoke`` ``230 passed, 0
       failed``, the reset check ``19 passed, 0 failed``)
     - 10 min 45 s, 2.3 GB
   * - ``SEED=1 make targets-full``
     - ``2930 passed, 0 failed``. Payload efficiency 97.51 %, 0 shift stalls, broadcast write at
       most 76.0 network cycles, serial writes 8597.1 network cycles, and in signature mode 96.41 %
       with 22,092 tester words and 0 stalls, the figures of release 1.1 on seed 1
     - 45 min 28 s with the build, 5.7 GB
   * - ``make hunt HUNT_JOBS=3``
     - ``600 passed, 0 failed``. Signature checks over the 200 runs of each configuration, as
       passed, failed, void, missed and undecided: default 8,886, 117, 8,096, 1,635 and 852,
       weighted 10,346, 153, 12,821, 2,630 and 2,743, signature 27,792, 309, 17,073, 4,469 and
       1,552. Every verdict matched the model, so each failed check is one that the model expects.
     - 63 min 19 s, 6,653 s of CPU time, at most 0.6 GB in one process

Before the release, ``make pnr-endpoint`` was also run on commit 794bd73, whose endpoint RTL is that
of release 1.1, at the start of the work. It gave the cells and slacks of the release 1.1 table
below in 41.3 minutes of the flow's steps, which showed that the flow on this machine still gives
the release 1.1 layout.

Layout
~~~~~~

``make pnr`` runs each unit alone (see the README, Using the repository) and
``scripts/pnr_summary.sh`` judges it. Slacks are in picoseconds after routing, with extracted
parasitics and propagated clocks, and the run time is the sum of the flow's steps.

The units of release 1.1 were laid out on commit 4bc0d75, whose RTL, constraints, Makefile and
summary script are those of the release commit 121d441. The endpoint ran first, alone among the
layouts, with ``make pnr-endpoint`` on four cores, beside synthesis and full-size simulations at
low priority. The sequencer, the fabric root, both hops, the tester port ingress and egress, the
framer, the egress, the broadcast root and the TAP then ran four at a time on two cores each, beside
``make hunt`` and a full-size simulation, so their times are longer than on a quiet machine. The
summary script judged these eleven units together (``11 passed, 0 failed``). The host was laid out
last, alone on the machine, with ``make pnr-host PNR_CORES=4`` on commit 84bbdb8, whose code is that
of 121d441, and the summary script judged it alone (``1 passed, 0 failed``).

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - core area (um2)
     - utilization
     - setup WC
     - setup BC
     - hold WC
     - hold BC
     - router DRC
     - minutes
     - peak GB
     - result
   * - endpoint
     - 23,902
     - 8,040.2
     - 47.7 %
     - +67.4
     - +286.2
     - +34.6
     - +16.0
     - 0
     - 74.5
     - 8.6
     - pass
   * - sequencer
     - 9,275
     - 4,611.1
     - 36.6 %
     - +477.2
     - +884.8
     - +25.9
     - +13.5
     - 0
     - 43.0
     - 4.3
     - pass
   * - fabric root
     - 919
     - 274.8
     - 53.6 %
     - +944.6
     - +1,144.1
     - +12.6
     - +12.5
     - 0
     - 5.6
     - 1.2
     - pass
   * - hop
     - 1,785
     - 519.3
     - 54.4 %
     - +562.8
     - +782.4
     - +12.0
     - +10.7
     - 0
     - 9.9
     - 1.6
     - pass
   * - last hop
     - 1,650
     - 483.0
     - 53.5 %
     - +635.8
     - +816.3
     - +13.4
     - +11.5
     - 0
     - 8.2
     - 1.5
     - pass
   * - tester port ingress
     - 4,786
     - 1,629.3
     - 50.7 %
     - +722.6
     - +859.2
     - +23.5
     - +29.1
     - 0
     - 34.9
     - 2.2
     - pass
   * - framer
     - 1,815
     - 583.9
     - 51.4 %
     - +568.1
     - +967.8
     - +34.4
     - +21.3
     - 0
     - 6.8
     - 1.6
     - pass
   * - tester port egress
     - 2,697
     - 970.8
     - 50.0 %
     - +794.9
     - +1,076.9
     - +25.8
     - +19.7
     - 0
     - 18.6
     - 2.2
     - pass
   * - egress
     - 932
     - 282.0
     - 50.8 %
     - +370.6
     - +774.1
     - +30.5
     - +21.1
     - 0
     - 3.8
     - 1.2
     - pass
   * - broadcast root
     - 324
     - 95.0
     - 58.8 %
     - +988.2
     - +1,163.9
     - +14.2
     - +13.8
     - 0
     - 2.4
     - 1.1
     - pass
   * - TAP
     - 750
     - 273.9
     - 52.3 %
     - +1,101.4
     - +1,222.4
     - +17.8
     - +18.2
     - 0
     - 3.7
     - 1.2
     - pass
   * - host
     - 25,473
     - 11,339.7
     - 49.4 %
     - +388.1
     - +855.9
     - +18.0
     - +2.6
     - 0
     - 59.4
     - 10.7
     - pass

The host's cells, area, slacks and router result equal those of its release 1.0 layout, whose RTL,
config and SDC it shares. That layout took 126.7 minutes beside small simulations.

The endpoint's smallest setup slack is that of a core clock at the slow corner, +67.4 ps from a
port, and its worst path between flops has +483.3 ps on the core clock and +385.0 ps on the
network clock. Every crossing is constrained (381 in the endpoint, worst +699.2 ps at the slow
corner), and the shortest clock-to-port delay of a network output is 20.1 ps against the 11 ps that
the constraints assume at the neighbours' inputs.

Release 1.0 (commit f63cd35) passed ``make pnr`` with every unit, its endpoint at 21,677 cells with
+66.0 ps of setup slack. The endpoint was also laid out on commit 08f5a37, with the slicer that opens
a pattern at its group's first word, and passed with +40.5 ps. On commit 7b7753b, before each
outstanding query kept its own missed check count, it had 23,598 cells and passed with +80.4 ps.
The sequencer with SIGN passed on commit e97e79f.

Full-size synthesis
~~~~~~~~~~~~~~~~~~~

The figures of this section were measured by ``make synth SYNTH_JOBS=2`` on commit 8120ff2, whose
``rtl/``, ``syn/`` and Makefile are those of the release commit 121d441. The six Yosys runs took from 44 s (the endpoint with its hierarchy kept) to
8 min 7 s (the fabric with its hierarchy kept) and used at most 0.84 GB each (the flat fabric), on
a machine that was running a layout, Verilator builds and simulations at the same time. The whole
target took 11 min 16 s, and none of its processes used more than 1.2 GB.

The endpoint part gives the cell count and the slacks that ``make synth-time-endpoint`` gave on
commit 92a3b4a, whose endpoint RTL is that of 8120ff2. With signature compaction the flat endpoint
has 24,581 cells against 22,178 in release 1.0 (commit f63cd35), and the full-size block 3,556,296
against 3,229,873.

``make synth`` gives the worst slack per clock over the three parts below, in picoseconds and over
every path, ports included, and the worst slack between flops. No path fails setup at either
corner. Between flops the worst hold slack is +67 ps at the slow corner and +31 ps at the fast
corner, so every negative hold figure in the table is on a port. Before layout the clocks are ideal
and no buffers are inserted, so a flop next to a port cannot meet the port's hold window.

.. list-table::
   :header-rows: 1

   * - clock
     - setup, slow corner
     - setup, fast corner
     - hold, slow corner
     - hold, fast corner
     - setup between flops, slow and fast corner
   * - network, 600 MHz
     - +440
     - +885
     - -8
     - -44
     - +440, +1092
   * - core, 600 MHz
     - +487
     - +494
     - -71
     - -77
     - +560, +1128
   * - tester, 300 MHz
     - +2347
     - +2563
     - -3
     - -45
     - +2347, +2865
   * - TCK, 50 MHz
     - +5911
     - +5960
     - +67
     - +31
     - +9727, +9873

The worst network path runs between two flops of the framer, in the root, and has 20 ps less
than in release 1.0 (+460 ps). The worst core clock path runs in the endpoint from
``core_clk_i`` to the output ``wrck_o``.

The crossings carry 51,198 constrained endpoints at full size (375 in each endpoint and 198 in the
root, none in the fabric). Their worst slack is +992.5 ps at the slow corner and +1343.8 ps at the
fast corner, both in the endpoint. No path between two clocks is timed as a synchronous path, and no
path fails within a clock domain, so no unit needed a further pipeline stage.

The parts and their units have these cell counts. The unit rows come from the runs that keep the
hierarchy. The full-size figure in the README's Results table is 136 flat endpoints plus the flat fabric
and root.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
   * - endpoint
     - 24,361
   * - endpoint slicer
     - 4,866
   * - endpoint network side
     - 1,731
   * - endpoint response
     - 2,698
   * - endpoint command queue (32 entries of 52 bits)
     - 4,528
   * - endpoint response queue
     - 582
   * - endpoint core side, with shift, compare, MISR, cfg and wrapper control
     - 9,901
   * - endpoint shift control
     - 1,305
   * - endpoint response compare
     - 1,420
   * - endpoint common registers (cfg)
     - 288
   * - endpoint wrapper control
     - 2,239
   * - fabric
     - 216,672
   * - hop
     - 1,555
   * - last hop of a branch
     - 1,456
   * - fabric root
     - 5,982
   * - root, without the endpoints and the fabric
     - 21,730
   * - TAP
     - 739
   * - tester port ingress
     - 4,149
   * - framer
     - 1,644
   * - sequencer
     - 10,770
   * - broadcast root
     - 1,064
   * - egress
     - 846
   * - tester port egress
     - 2,504
   * - endpoint, flat
     - 24,581
   * - fabric, flat
     - 192,152
   * - root, flat
     - 21,128

Layout-configuration timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make timing`` synthesizes the layout configuration (``ctm_top_pin`` with one branch of eight
hops) as one flat netlist with ``make synth-layout`` and times it at both corners with the same
script as ``make synth``. Because it is one netlist, it also times the paths between the endpoints,
the fabric and the root that ``make synth`` cuts. It was run on commit 8120ff2, whose ``rtl/``,
``syn/`` and Makefile are those of 121d441, and took 12 min 0 s,
7 min 45 s of it in Yosys, with at most 1.2 GB in one process, on the same shared machine as
``make synth``.

The netlist has 225,601 cells against 206,614 in release 1.0. Slacks are in picoseconds, over every
path and between flops, as in the table of Full-size synthesis. No path fails setup at either corner,
and every negative hold figure is on a port.

.. list-table::
   :header-rows: 1

   * - clock
     - setup, slow corner
     - setup, fast corner
     - hold, slow corner
     - hold, fast corner
     - setup between flops, slow and fast corner
   * - network, 600 MHz
     - +417
     - +1075
     - +67
     - +31
     - +417, +1075
   * - core, 600 MHz
     - +302
     - +482
     - -47
     - -65
     - +302, +1038
   * - tester, 300 MHz
     - +2350
     - +2563
     - -3
     - -45
     - +2350, +2870
   * - TCK, 50 MHz
     - +5911
     - +5960
     - +67
     - +31
     - +9727, +9873

The worst network path is the framer path that is also the worst at full size. The worst core clock
path runs from the synchronizer of the domain flush to a flop of the response compare in endpoint
0, and has 21 ps less than in release 1.0 (+323 ps). The crossings carry 3,198 constrained endpoints,
none is timed as a synchronous path, and their worst slack is +903.6 ps at the slow corner and
+1304.5 ps at the fast corner.

Full-size targets
~~~~~~~~~~~~~~~~~

``make targets-full`` runs ``tb_rl_figures`` and then ``tb_top_targets``, each with ``+full``, on
the seed in ``SEED``. Its runs for release 1.2 are given in Sign-off runs (Release 1.2), and the
figures below are those of release 1.1, which the release 1.2 runs repeat. For release
1.1 it was run on commit 8120ff2 with seeds 1, 2 and 3. Its RTL is that of 121d441. The reference
model changed after it only for clock stops, core resets and UNLOADs inside an open pattern, which
the programs of ``tb_top_targets`` do not send. Seed 1 ran as ``SEED=1 make targets-full``,
which also built the simulator in 1158 s. Seeds 2 and 3 ran that simulator with the arguments that
``scripts/run_test.sh`` gives it. Each seed ran under ``nice -n 5`` and ``/usr/bin/time -v``, at
most two at a time, on a machine shared with a layout run and other full-size simulations, so the
wall times are longer than on a quiet machine. The peak memory of seed 1 is that of the build, and
the simulator itself needs about 90 MB.

On each seed the broadcast write to 136 domains took at most 76.0 network cycles (88.0 at the
ports) against the target of 76.1, with the crossings of the table under Figures taken off. Every
endpoint ended both runs with no stall.

.. list-table::
   :header-rows: 1

   * - seed
     - closing line
     - payload efficiency
     - shift stalls
     - serial writes (network cycles)
     - wall time
     - peak memory
   * - 1
     - 2930 passed, 0 failed
     - 97.51 %
     - 0
     - 8597.1
     - 60 min 12 s, with the build
     - 5.4 GB
   * - 2
     - 2930 passed, 0 failed
     - 97.51 %
     - 0
     - 8583.1
     - 42 min 30 s
     - 90 MB
   * - 3
     - 2930 passed, 0 failed
     - 97.51 %
     - 0
     - 8571.1
     - 40 min 27 s
     - 90 MB

The compare-mode window carries 27,450 words of payload in 28,152 tester words on every seed. The
signature run of ``targets_sig_full.tam`` follows in the same simulation, with the 128 tiles in
signature mode and the four cores in compare mode. Each tile checks 29 signatures. The reference
model expected all 3712 checks to pass, and the closing STATUS_RSP of every tile, with its failing,
void and missed check counts, agreed with it on every seed.

.. list-table::
   :header-rows: 1

   * - seed
     - payload efficiency
     - shift stalls
     - tester words against compare mode
   * - 1
     - 96.41 %
     - 0
     - 22,092 against 28,152 (78.5 %)
   * - 2
     - 96.41 %
     - 0
     - 22,092 against 28,152 (78.5 %)
   * - 3
     - 96.41 %
     - 0
     - 22,092 against 28,152 (78.5 %)

On commit f63cd35, the release 1.0 design, which had no signature run, the three seeds closed with
``2363 passed, 0 failed`` and gave the same compare-mode figures.

The run-length pass that ``make targets-full`` adds to ``tb_top_targets`` (``targets_rl_full.tam``
on the full-size fabric) has not been run yet, so no full-size stall figure with run-length coding
is given. The full-length word counts of ``tb_rl_figures`` with ``+full`` are given under
`Run-length results`_.

Formal
------

SymbiYosys proves ordering, exactly-once delivery, queue limits, bounded waits, the merge of
acknowledgments, the gating of shift pulses, the held outputs of the core wrapper and the ownership
of SIGNs in the units
listed below, at small sizes. Each unit has a harness in ``dv/formal/<unit>`` that instantiates the
unit with free inputs and holds the properties, and a ``.sby`` file with one task per proof.
``make formal`` runs the tasks four at a time (``FORMAL_JOBS``) and then builds each harness in Verilator with a short
random testbench (``tb_fv_<unit>.sv``), so that each proved property also runs as concurrent SVA on
wider data and larger sizes. The testbenches but the wrapper's share their round scoring and
closing line through ``dv/formal/fv_rounds.svh``. The target fails when a task fails, cannot start,
reaches its limit of 1800 s (``FORMAL_TIME_LIMIT``) or leaves no result in its log, when a unit has
no task or no testbench, and when a testbench does not build or does not close with ``0 failed``.
``scripts/run_formal.sh`` also takes unit names, for example
``scripts/run_formal.sh fab_root ep_shift``, to run those units alone.

Yosys takes only a clocked assertion of one expression, so each property is written as
``assert property (@(posedge clk) disable iff (!rst_n) expr)``, with any history held in harness
registers, and Verilator compiles the same statement. The RTL is read with ``SYNTHESIS`` defined,
which removes its own ``CTM_ASSERT`` checks from the proofs.

Order and exactly-once delivery are proved by following one word that the solver picks. The harness
records the word and its index among the words sent since the last reset, and asserts that the
read or take with that index returns it. Counts of words in and out must not show a read of an
empty queue or a word past the queue's depth. Because the solver can pick any word, this holds for
every word. The async FIFO's two clocks and both resets are free inputs under the multiclock model,
so each side can run, stall or reset at any solver step. The hop's storage rows are clocked
through ``ctm_clock_gate``, so its proofs use the multiclock model too.

The fabric root's fork is proved the same way on all branches at once. The harness records the
chosen word as each branch must receive it, with the branch's own mask in place of the data of a mask
word, and asserts that each branch receives it with its index exactly one cycle after the root
accepted it. Each branch returns credits at will, so any one branch can hold up the fork, and no
branch may ever hold more than DEPTH words.

The acknowledgment chain is checked against a reference that the harness builds from the endpoints'
answers, each delayed by one cycle per hop between its endpoint and the head of the branch. The head
must show the nearest endpoint's tag, done exactly when every endpoint of the branch is done with
that tag, a missed count equal to the number of endpoints that missed, and the id of the nearest
missed endpoint. The proof runs on ``ctm_fabric`` with the forward and return paths idle, so it
includes the neutral value that ends each chain.

The shift control proof places ``ctm_ep_shift`` behind a command queue in the harness, whose level
is registered as the core side does, so the first-pulse hold works on a real level. A reference
follows the pattern or unload in progress from the commands taken and the pulses issued. A pulse is
taken at the enable of the scan clock gate, so a pulse cut off by a flush does not count. Each pulse
must follow a cycle in which the queue head was shift data of a live pattern or an unload was
running, must carry the lane of that entry that the reference expects (zeros for an unload), and
must come with scan enable high. A data entry of a live pattern leaves the queue only with the pulse
of its last lane or of the pattern's last cycle. The first pulse of a pattern waits until the queue
holds the pattern's entries or the hold level (QUEUE_DEPTH - 1 entries, or QUEUE_DEPTH / 2 for a
packed group), unless the hold has timed out. An UNLOAD of one or more cycles taken while the reference holds a pattern open
must void the signature, count an abort and discard the pending results, and the reference then
closes the pattern as aborted. One taken with no pattern open does none of these. A cover property
reaches such an UNLOAD after the first pulse of a pattern.

The harness queue holds the commit mark of each entry. When a marked entry that is not shift data
reaches the head, the harness offers a good END in its place, as the core side does, and clears the
mark once the END is taken. A free hold input keeps the head back at will, as a CFG, STATUS, SIGN
or WRAP ahead of the data would. Every good END, whether queued, offered ahead of a marked command
or carried by a data entry, must come out as exactly one commit event, in queue order. The one
that a data entry carries must come at the first pulse of that entry, in the same event as its
sample, or as the entry is taken when it fires no pulse. The harness follows each pattern's
complete state from these commits, and the chain-valid flag after a LAUNCH must be set exactly
when the pattern was fully shifted before its last good END. After the first pulse of a live
pattern the harness times the pulse slots from the last pulse or stall. Every slot must have
either a pulse or a stall (a flush cycle excepted, since it aborts the pattern), and no pulse or
stall may fall between slots, so the pattern moves at exactly one pulse or stall every divider
cycles. Further properties tie the reference pattern and lane to those of the shift control,
which lets abc pdr close the proof. The commit of shift data taken outside a pattern, after a
pattern that ended inside a packed entry, is not checked. The shift control finds the first use
of an entry by its lane, which is not 0 there, so it does not commit. The slicer never sends such
data, because it packs only whole entries and a pattern's data ends with its last cycle.

The SIGN ownership proof places ``ctm_ep_rsp`` alone, with its queries, core answers, domain state
and response backpressure as free inputs. The harness numbers each query by its slot in a ring of
eight, which is also the query's tag and signature id, and follows the answers that the core side
owes. These are the queries taken while the domain was up and not lost since, answered in the order
they were taken. A core word must be the next word of such an answer or of a chunk of unload data,
except in the last cycle before the domain is lost, where it can be any word because a core reset
can tear it. A word of any form in that cycle can be torn, the completion that a SIGN waits for
included. The harness counts the owned SIGNs taken, the SIGN_RSP responses that leave, the
completions of SIGNs without REPORT whose last word was taken with the domain up and which still
find it up two cycles later, and the missed checks that the unit counts.
The SIGNs taken must equal those answered, dropped on completion or missed without REPORT, plus those
still in the unit's query queue or on its output. The SIGNs taken with REPORT must equal those
answered plus those still held. Every ending must belong to the oldest query that the harness holds.
A SIGN_RSP has three words and the SIGN's own id, and with CHECK set it has the domain-down code
exactly when the SIGN counted a missed check. A domain-down answer carries 0. A dropped completion
must belong to a SIGN taken while the domain was up and not lost since, and a missed check to a SIGN
with CHECK whose domain has been lost since it was taken. The missed check count rises by one for
each missed check, stops at ``16'hFFFF`` and restarts from the checks of the same cycle after a
CLEAR. For each query the harness also counts the missed checks that a status answer must report,
starting from the count after the query is taken and adding only the checks missed ahead of it, so
a later CLEAR leaves it alone. Word 4 of every STATUS_RSP must carry that count. Further assertions
tie each entry of the unit's query queue, its assembly state and the response on its output to the
harness. With them the properties are inductive, and smtbmc closes the proof by k-induction at
depth 6. The ``ctm_ep_rsp`` of release 1.1 pops a SIGN without REPORT as it takes the header of its
completion. Run in a copy under ``build/``, with the harness's references to the silent send flag
tied low because that unit has none, the proof fails in the base case at step 4 on
``sign_accounting``, ``nothing_lost_or_made`` and ``slot_matches``: the query leaves two cycles
before the harness may count the completion, and a loss in those cycles would leave the SIGN with
neither ending.

The commit marker proof places ``ctm_ep_commit`` alone at the endpoint's queue depth of 32, with
the slicer's entries and ends-only flag, the queue's free count, both up flags and the core side's
idle flag as free inputs. The harness keeps its own flag of uncommitted data, which a
``CMD_START``, ``CMD_SHIFT`` or ``CMD_PACK`` sets as it passes and a commit clears as it leaves. A
good END that finds neither this flag nor a held commit is dropped. Of the other good ENDs, those
with the load-open bit set are held, and the harness counts them. The count clears when a commit
leaves, as the flag of an entry, as a queued good END or as a lone END, and the count and the flag
clear whenever the endpoint or the queue is down. Every other entry of the slicer must leave in its
own cycle, unchanged but for its flag, and an END keeps only its good bit. A dropped END must not
leave. The flag must be set exactly when the count is not zero and the entry is not a good END, so
a held commit leaves with the first entry behind it and never with one passed ahead of it. A queued
good END commits by itself and carries no flag, and neither does a ``CMD_SEXPECT`` or a
``CMD_WDATA``. Any entry that leaves in a cycle in which nothing passes is a lone END, which must be
a ``CMD_END`` with argument 1 and no flag. It may leave only with a commit held, both up flags high,
only ENDs in the slicer, the queue empty and the core side idle. It may leave beside a held END,
whose commit it then also carries, because every entry ahead of that END has left the queue.
Because the count clears with each commit, a second flag or lone END needs a new held END, so each
held END commits exactly once, together with any held behind it before the commit leaves.

The harness also counts the calm cycles in a row. A cycle is calm when a commit is held, both up
flags are high, the queue is empty, the core side is idle, the slicer has only ENDs on the way and
no entry passes, so a held or dropped END does not end the run. The commit must leave at the latest
in the fourth calm cycle, and a lone END may leave in no other cycle. Cover properties reach the
lone END in that cycle, also after a held or dropped END in the wait and beside a held END, so the
bound is tight.

The proof was run once on each of 17 one-line faults of the present ``ctm_ep_commit`` in a copy.
Nine are the faults of the earlier stage on the lines where their statements now stand, and each
failed: a flag on a queued good END (``entry_passed`` and ``queued_good_end_plain``), a held good
END whose load has ended, a lone END that leaves the mark in place and a mark kept while only the
queue is down (``entry_passed`` and ``flag_only_when_held``), an END that keeps its load-open bit,
a passed entry without its flag and a lone END beside a passed entry (``entry_passed``), a lone END
into a down queue (``lone_end_when_held``), and a lone END that does not wait for the core side's
idle flag (``held_end_not_queued``, ``lone_end_after_wait`` and ``lone_end_into_empty_queue``).
Seven faults of the new rules also failed: a drop of every good END with no commit held
(``uncommitted_q`` ignored), a drop of bad ENDs as well as good ones, ``uncommitted_q`` cleared by
every passed entry, and ``uncommitted_q`` set by a commit (``entry_passed``, the last also
``flag_only_when_held``), a wait that every slicer entry restarts, as before the change
(``commit_within_bound`` and ``lone_end_after_wait``), a wait that ignores the ends-only flag
(``held_end_not_queued``, ``lone_end_after_wait`` and ``lone_end_into_empty_queue``) and a lone
END one cycle early (``held_end_not_queued`` and ``lone_end_after_wait``). The property testbench
also fails on the restarted wait, with 84 property failures over its four rounds. One fault
passed: the drop of a good END without ``!commit_pending_q`` in ``skip_end``. That term is
redundant, because the stage holds an END only while ``uncommitted_q`` is set or a commit is
already held, and ``uncommitted_q`` clears only with a commit that leaves, which also clears the
held one. A held commit therefore always comes with ``uncommitted_q`` set.

The run-length decoder proof places ``ctm_rl_decode`` at HISTORY 4 and COUNT_W 3 with free input
beats and output ready. The harness assumes the beats that the framer sends: a header or a header
check error between packets, then exactly the header length of data beats and a CRC beat, or a cut
beat at any point, each held while it waits. It expands each beat that the decoder takes into the
pieces of output that it owes (a beat, or a run of REPEAT words with its distance and count), and
the decoder's output must give them in order. A REPEAT word must equal the body word that the
decoder output the given distance earlier, and the closing beat must carry the code that the
harness derives. The harness also counts the body words of each RLSHIFT, follows the open packet
and checks that a waiting output beat holds. A beat outside an RLSHIFT may pass in the cycle in
which it arrives, so a piece can be given in the cycle that it is made. The bounded proof is run to
10 cycles, because smtbmc spent more than eight minutes on cycle 11 and did not finish cycle 12.
The Verilator testbench runs the harness at the proof size and at the full size (HISTORY 32 and
COUNT_W 16), for three rounds of 20,000 cycles: clean streams, streams with faults and stalls, and
the same with resets.

The wrapper proof places one ``ctm_wrapper`` with one input cell, one output cell and two two-bit
cells, one of them on a clock pin, with test mode tied low. The harness follows the WIR as the
interface specification decodes it (Core wrapper) and counts the WRCK pulses with SelectWIR and UpdateWR low after
a move off WS_BYPASS. Once it has counted STOP_PULSES of them, the clock pin is checked like the
other pins. The functional clock is a free input, so it can run at any rate or stop at either
level.

.. list-table::
   :header-rows: 1

   * - property
     - unit
     - size
     - engine
     - depth or result
   * - the word written with a chosen index is read with that index, once and in order, no read
       when empty, no write accepted when full, ``wr_free_o`` and ``rd_fill_o`` never above the
       true free and filled space, no transfer while either reset pin is low or the side is not up
     - ``ctm_async_fifo``
     - DEPTH 4, WIDTH 2
     - abc pdr
     - proved unbounded
   * - one input per output beat with its word unchanged, no beat without an input, no other input
       while a packet is open, a waiting input passed over by at most INPUTS - 1 packets
     - ``ctm_fab_merge``
     - INPUTS 2 and 3
     - abc pdr
     - proved unbounded
   * - completion only for the issued write and once, only after every branch reported done, with
       the sum of the branch missed counts and the lowest first missed id, within 3 cycles of the
       last branch report
     - ``ctm_bcast_root``
     - 3 branches, fields of 3 bits
     - abc pdr
     - proved unbounded
   * - the same
     - ``ctm_bcast_root``
     - 8 branches, fields of 3 bits
     - abc bmc3
     - bounded, 12 cycles
   * - every word reaches the endpoint and the next hop once and in order, credits to the sender
       never above DEPTH, never more than DEPTH words sent to the next hop, nothing forwarded by the
       last hop
     - ``ctm_fab_hop``
     - DEPTH 2, at the end of a branch
     - abc pdr
     - proved unbounded
   * - the same
     - ``ctm_fab_hop``
     - DEPTH 4, inside and at the end of a branch
     - abc bmc3
     - bounded, 20 solver steps (at least 10 clock cycles)
   * - every branch receives every accepted word once, in order and one cycle after its acceptance,
       a mask word with the branch's own mask, and no branch holds more than DEPTH words
     - ``ctm_fab_root``
     - 3 and 8 branches of 2 hops at DEPTH 2, 3 branches of 3 hops at DEPTH 4
     - abc pdr
     - proved unbounded
   * - the chain head shows the nearest endpoint's tag, done exactly when every endpoint of the
       branch is done with that tag, the number of missed endpoints and the nearest missed id
     - ``ctm_fabric``
     - 1 branch of 3 hops, 2 branches of 4 hops
     - abc pdr
     - proved unbounded
   * - every scan pulse follows shift data of a live pattern at the queue head or a running unload,
       carries the expected lane of that entry and comes with scan enable high, no data entry of a
       live pattern leaves before its last lane, the first pulse waits for the hold level or the
       hold time-out, every good END commits once and in queue order (that of a data entry with
       the sample of its first pulse), chain-valid after a LAUNCH only after the good END of a fully
       shifted pattern, and exactly one pulse or stall at every slot after the first pulse
     - ``ctm_ep_shift``
     - CHANS 2 and QUEUE_DEPTH 4 with patterns of up to 6 cycles, CHANS 4 and QUEUE_DEPTH 8 with
       patterns of up to 10 cycles, unloads of up to 3 cycles and dividers up to 2
     - abc pdr
     - proved unbounded
   * - the safe values under WS_SAFE and the update values under WS_CLAMP, every pin held at a WRCK
       edge that updates neither the WIR nor the WBR while the instruction is not WS_BYPASS, the
       clock pin in each case only once it has left its functional clock, and no update flop moved
       at an edge with ShiftWR high
     - ``ctm_wrapper``
     - one input, one output and two two-bit cells, one on a clock pin, STOP_PULSES 4 and 16
     - abc pdr
     - proved unbounded
   * - every output beat of the decoder is the next beat of the harness expansion of the beats taken,
       at most E - 2G body words per RLSHIFT, exactly one closing beat per packet, a good CRC beat
       of an RLSHIFT only with no fault and exactly E - 2G body words, a waiting output beat held,
       no port open in reset
     - ``ctm_rl_decode``
     - HISTORY 4, COUNT_W 3, BUFFER_DEPTH 4, a harness queue of 8 pieces
     - smtbmc yices
     - bounded, 10 cycles
   * - every slicer entry but a held or dropped good END leaves in its own cycle, unchanged but for
       its flag and an END's load-open bit, a good END dropped exactly when no pattern start or
       shift data has passed since the last commit and no commit is held, the flag exactly on the
       first entry behind held ENDs and never on a queued good END, a ``CMD_SEXPECT`` or a
       ``CMD_WDATA``, held commits dropped while either up flag is low, a lone END only for a held
       commit into an empty queue with only ENDs in the slicer, no entry passed and the core side
       idle, and the commit out exactly in the fourth calm cycle in a row, which held and dropped
       ENDs do not interrupt
     - ``ctm_ep_commit``
     - QUEUE_DEPTH 32
     - abc pdr
     - proved unbounded
   * - every owned SIGN ends as one SIGN_RSP, one dropped completion or one missed check, or is still
       held by the unit, a SIGN with REPORT gets exactly one SIGN_RSP with its own id, the
       domain-down code comes exactly with a missed check, each ending belongs to the oldest query,
       and the missed check count rises by one per missed check
     - ``ctm_ep_rsp``
     - its own queue of 4 queries, slot numbers as tags and ids
     - smtbmc yices
     - proved unbounded, k-induction of depth 6

Each ``.sby`` file also has a cover task, which shows that the marked word reaches each observer,
that the queues fill, that the bounds of the waiting properties are reached, that the wrapper
shifts and transfers with its clock pin settled, and that an owned SIGN is answered by the core,
answered with the domain-down code, dropped on completion and missed without an answer, that
the header of a completion without REPORT is taken in the cycle before a loss and its SIGN then
ends missed, and that a held commit leaves on a SHIFT, a SIGN and a bad END, merged into a good END,
for two held ENDs at once and as a lone END, also beside a held END and after ENDs in its wait, and
is dropped, and that a good END is dropped and one that closes a load is queued, so none of the
proofs holds vacuously.

``make formal`` passed all 27 tasks and the nine testbenches (``36 passed, 0 failed``) in the
``.ci/run`` of What was run, beside the other CI jobs on 8 cores. Earlier runs beside the CI
jobs took from 766 s to 1339 s, and one with ``FORMAL_JOBS=3`` at a load of about 25 took 862 s.
The async FIFO proof is the longest, at 607 s, followed by the root fork at 8 branches at 221 s and
the shift control at QUEUE_DEPTH 8 at 134 s.
The proofs were also run once on a one-line fault in each unit, and each of them failed: a merge
that never locks to its owner, a lane match without ``done`` in the broadcast root, a free count one
too high and a flush on the write reset alone in the async FIFO, and in the hop a word released
before its endpoint takes it and a buffer that ignores the word passed straight through. The same
was done for the later proofs, which failed on a root that forks when any one branch has a credit,
a root that gives every branch the mask of branch 0, a chain end whose neutral value counts one
missed endpoint, and a shift control that also fires a pulse at every stall. The SIGN ownership proof
failed on a missed check counted for a SIGN without CHECK, a completion dropped with REPORT set, a
domain-down SIGN_RSP left out, a SIGN_RSP that leaves its query in the queue and a status answer
that takes word 4 from the live missed check count.
``scripts/run_formal.sh ep_sign`` passed (``3 passed, 0 failed``), with the proof in 141 s and the
cover task in 1 s. With the retire rule of Microarchitecture (Command queue) and torn words of
every form it passed again (``3 passed, 0 failed``), with the proof in 255 s and the cover task in
2 s on a loaded machine. On seed 1 the testbench took 6 and then 9 completion headers of SIGNs
without REPORT in the cycle before a loss, in its rounds with losses and with torn words.

After the commit mark and the stall rule were added to the shift control, ``make formal`` passed
all 29 tasks and the ten testbenches (``39 passed, 0 failed``) in 219 s on a shared machine, with
the shift control proofs at 14 s and 39 s. Its testbench marks entries as the slicer does, ends
packets inside patterns and adds a round with the head held back. On seed 1 its wide instance fired
23,632 pulses and counted 5,626 stalls over the four rounds, and 2,677 of its commits came with a
sample. The proof was also run once on each of seven one-line faults of ``ctm_ep_shift``, and each
failed: a marked data entry that commits at every lane or only as it leaves the queue
(``commit_in_order``), a marked entry that never commits (``commit_in_order`` and
``launch_after_commit``), a complete flag that only a queued END updates
(``launch_after_commit``), a stall counted only where no command is offered, as in release 1.2
(``slot_used``), a stall counted at a slot with a pulse (``stall_at_empty_slot``) and a slot timer
that a stall does not restart (``pulse_at_slot``).

With the first version of the commit marker stage, which waited for three heartbeat edges,
``make formal`` passed all 33 tasks and the eleven testbenches (``44 passed, 0 failed``) in about 11
minutes with ``FORMAL_JOBS=2`` at a load of about 13. With the dropped good END and the ends-only
wait, ``scripts/run_formal.sh ep_commit`` closed with ``3 passed, 0 failed``, the proof in 1 s and
the cover task in 2 s. On seed 1 the testbench saw 1,833 held good ENDs over the four rounds, 2,869
dropped good ENDs, 1,117 commit flags, 373 lone ENDs (32 of them after a held or dropped END in the
wait, 12 beside a held END), 140 commits that took two or more held ENDs at once and 23 held commits
dropped at a loss. The longest run of calm cycles ahead of a commit was 3, so every held commit left
by the fourth.

In the first version of the stage's change (commit 6b3e8ca), ``ctm_ep_core`` and ``ctm_ep_sign``
differed from those of commit 0a00908 only in how five take conditions are written and in an
unused-signal sink. Each was checked with eqy against the file of 0a00908, with the package and the
other endpoint files of the change in both designs and the sat strategy at depth 5, as for the
mutant proofs. Both were proved equivalent, ``ctm_ep_core`` in 2,668 partitions in 209 s and
``ctm_ep_sign`` in 360 partitions in 19 s. ``ctm_ep_core`` has since gained the idle flag of its
command buffer (``idle_q`` and ``idle_o``), which is new logic and was not part of that check.

The proofs rest on these assumptions about the inputs. Each harness starts in reset. The broadcast
root sees one write at a time, at most 17 missed endpoints per branch, and a branch that has reported
the write done keeps that value until the next write. The hop's sender spends a credit only when it
has one, and the next hop returns a credit only for a word that it holds. A branch of the root
returns a credit only for a word that it holds. Each endpoint answers the acknowledgment chain with
a missed count of 0 or 1, and with its own id when it missed. The shift control gets only the
commands that the dispatcher passes it (shift data, START, END, ABORT, LAUNCH and UNLOAD), in any
order, each with or without the commit mark, with the pattern and unload sizes of the table. The
queue can be flushed and its head held back in any cycle.
The response assembly gets STATUS and SIGN queries only, every SIGN with CHECK or REPORT set, and
core words as described above, with none while its domain is down. A lost domain stays down for at
least two cycles. The commit marker stage gets a ``CMD_SEXPECT`` only in the cycle after a
``CMD_SIGN``, and a ``CMD_WDATA`` only when the slicer's last entry was a ``CMD_WRAP`` or
``CMD_WDATA``, as the slicer sends them. Other inputs are free.

Some sizes are reduced so that the proofs end in minutes. The broadcast root's tag, missed count
and endpoint id fields are masked to 3 bits in the proof. The hop proof compares bit 0 of each word
only, because every bit has its own identical path through the hop, and Yosys then drops the other
storage bits. The root fork proof compares the tag bits and data bits 0 to HOPS, which hold the
mask field and the first bit above it. The Verilator runs use 8-bit data in the async FIFO and whole
words elsewhere, with DEPTH 4 and 16 for the async FIFO, 3 and 8 inputs for the merge, 3 and 8
branches for the broadcast root, and DEPTH 4 for the hop. They run the root fork at 8 branches of
17 hops and at the proof size, the acknowledgment chain on 2 branches of 17 hops and 1 branch of 3,
and the shift control at 16 chains with QUEUE_DEPTH 16 and patterns of up to 40 cycles, and at the
proof size. The SIGN ownership testbench runs the proof harness for three rounds of 20,000 cycles,
with the domain up, with losses, and with torn words, stalls on both sides and resets. After each
round it keeps the domain up and fails unless every query has ended within 400 cycles. Its torn
words take any type, tag and framing, and one in four is the owed word itself, whole, such as the
completion of a SIGN without REPORT. The unit's assertions on the headers that it takes allow a
header that breaks their rules only when the domain is seen down two cycles later. The commit
marker testbench runs the proof harness for four rounds of 20,000 cycles, on a busy queue, with the
slicer pausing behind held ENDs, with losses and resets, and with the ENDs of other groups' packets
arriving between packets and while the round drains. It sends the entries of random packets in the
order that the slicer keeps, with a stray commit bit that the stage must overwrite, raises the
ends-only flag in most cycles in which only ENDs wait to be sent, and models the queue's free count
from the entries that it takes. After each round it keeps both
up flags high and fails unless no commit is held within 400 cycles.

A clock is a free input under the multiclock model, so one clock cycle takes at least two solver
steps. The hop inside a branch is proved only to the stated depth, because abc pdr did not close it
within 15 minutes at DEPTH 2 or 4, and k-induction fails on the relation between the harness counts
and the hop's pointers. The broadcast root at 8 branches is bounded for the same reason, and its
unbounded proof at 3 branches covers the padding of unused lanes. The hop's return path with its
credits is not proved. Note that the async FIFO accepts a write while its read
side is still leaving reset (``rd_up_o`` low), which the specification allows because both reset
pins are high by then.

Surviving mutants
-----------------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy and runs its catching test.
A mutant that survives is listed in ``dv/mutants/survivors.tsv`` as waived, open or proved. For a
proved row the script then runs ``scripts/prove_mutants.sh``, which writes the mutant as a second
module beside the original and runs the SymbiYosys miter ``dv/mutants/proofs/<id>.sby`` on the two.
Both copies get the same inputs and start in reset. You can run one proof alone, for example
``scripts/prove_mutants.sh M027``.

.. list-table::
   :header-rows: 1

   * - row
     - miter
     - engine
     - compared
   * - M014
     - ``ctm_tp_egress`` with both clocks free (``multiclock on``)
     - k-induction of depth 3 with a written invariant
     - every output and every FIFO write
   * - M027, M028
     - ``ctm_ep_slicer``
     - k-induction of depth 3 with a written invariant
     - every output, and ``queue_cmd_o`` while ``queue_valid_o`` is high
   * - M045
     - ``ctm_axi_writer`` with the clock free (``multiclock on``)
     - k-induction of depth 3 with a written invariant
     - every output
   * - M074
     - ``ctm_ep_sign``
     - k-induction of depth 3 with a written invariant
     - every output, and ``rsp_o`` while ``rsp_valid_o`` is high
   * - M090
     - ``ctm_sequencer``
     - k-induction of depth 3 with a written invariant
     - every output
   * - M110
     - ``ctm_ep_core`` flattened with its units, as an eqy equivalence check
     - eqy with the ``sat`` strategy, depth 5
     - every matched signal, the flops included
   * - M117
     - ``ctm_ep_slicer`` and ``ctm_ep_commit`` wired as in ``ctm_endpoint``, as an eqy equivalence
       check
     - eqy with the ``sat`` strategy, depth 5
     - every matched signal but the slicer's queue entry, the flops included

The M014 miter lets the flops, storage rows and clock gate latches without a reset power up free and
apart in the two copies. Its invariant states that every flop with a reset is equal in both, that
the pairing register differs only while no low half is held, and that the holding register differs
only while it holds nothing. The FIFO rows need not match outside the stored range, so the invariant
also bounds the pointers of the original's FIFO. Each synchronized copy of a pointer lags the
pointer itself and leads the other side's pointer, at most the FIFO depth is stored, both sides
enter reset together, and a side in reset is seen as empty by the other. The rows between the read
and write pointers are equal in both copies, and each latch is equal while the network clock is low.
On a shared machine the proof took 6 to 9 s. The slicer proofs assume that the flops without a reset
power up the same in both copies, and that a request carries only LAUNCH, CFG, STATUS, UNLOAD, WRAP,
WDATA, ABORT or SIGN, which is all the network side sends. Without the second assumption a SHIFT request
differs in its chain mask. Their invariant states that the copies differ only in the mutated
register and the pipeline flops that copy it, and only while no shift can read them. It also keeps
the read position inside the accumulator, because an unreachable position would read undefined bits.
Each miter was also run once on a fault that changes behavior (the M014 load enable inverted, the
chain count not loaded at a pattern start), and both runs failed. The M014 miter was also run on a
copy that inverts the presented tester word, and a bounded run found the outputs apart at step 18.

The M045 miter assumes the same power-up contents in both copies for the flops and buffer rows
without a reset. Its invariant names every other flop of the writer, its buffer rows, the flops of
``ctm_axi_alive`` and those of the outstanding-count synchronizer, and lets the tail-end flags
differ only while the network side is not yet up and no burst is open, because the flush that holds
until then clears the flag. On a shared machine it took 350 s. With the reset value of the
open-burst flag changed instead, the same miter fails in its base case.

The M074 miter holds ``ctm_ep_sign`` with its MISR, and every input is free. It assumes the same
power-up contents in both copies for the flops without a reset. Its invariant names every other
flop and lets the data flag of the SIGN completion differ only while no completion is active,
because each completion clears the flag as it starts. The completion word is compared only while
it is valid, because ``ctm_ep_core`` forwards it only then. The proof takes under a second. The M090 miter assumes the same power-up contents of the
packet buffer in both copies. Its invariant keeps every flop equal and states that a LAUNCH or SIGN
never reaches the mask step, which is the only step that loads the branch mask. Each miter was also
run once on a fault that changes behavior, and both runs failed in the induction step: the M074
miter with the completion's own clear of the flag set to 1 (``ctm_ep_sign.sv`` line 150), and the M090 miter with the
endpoint selection of UNLOAD inverted (line 235), which took 1236 s.

The table holds 88 rows, 63 of them in control logic. Their tests kill 80 rows, six survive and
are proved equivalent (M014, M027, M028, M045, M074 and M090), two survive and are waived (M003 and
M010), and none is open. ``MUTANT_JOBS=2 BUILD_JOBS=2 make mutants-ci`` on the design before the
last phase of ``tb_endpoint`` was added closed with ``87 passed, 0 failed`` and M083 listed as a known issue. It took 1175 s on a shared
machine, and its six proofs took between 5 s (M014) and 285 s (M045). The last phase of
``tb_endpoint`` was then added, and ``scripts/run_mutants.sh`` with a table holding only row M083
(``MUTANT_TABLE``) closed with ``1 passed, 0 failed``, M083 killed. The other 18 rows that name
``tb_endpoint`` were run again in the same way and closed with ``18 passed, 0 failed``: 16 killed,
and M027 and M028 proved equivalent. The 64 rows drawn before
signature compaction had closed with ``64 passed, 0 failed`` in the CI run of What was run. The six
fabric rows M063 to M068 had first been run alone with
``make mutants-ci MUTANT_UNITS="fabric top" MUTANT_JOBS=2``, which closed with
``6 passed, 0 failed``.

The fabric rows were drawn with ``scripts/draw_mutants.sh -n 6`` over every file of ``rtl/fabric``
and ``rtl/top``, naming ``tb_fabric`` for the fabric files and a top-level test for each top-level
file. No data line in these folders is changed by any operator of the script, so the script filled
the data half with control lines and all six rows are in control logic. Every row is killed by
``tb_fabric`` as shown below.

.. list-table::
   :header-rows: 1

   * - row
     - line
     - fault
     - caught by
   * - M063
     - ``ctm_fab_buffer.sv`` 44
     - the write pointer moves when no word is stored and stays when one is
     - assertion ``ep_word_stable`` of the hop
   * - M064
     - ``ctm_fab_hop.sv`` 189
     - a hop returns a credit to the farther hop whenever that buffer has a head or the merge grants
       it, not only when a word leaves
     - assertion ``return_needs_room`` of the credit counter
   * - M065
     - ``ctm_fab_credit.sv`` 25
     - the count drops by one when a credit is spent and another returns in the same cycle
     - the forward and return throughput checks
   * - M066
     - ``ctm_fab_merge.sv`` 54
     - the merge moves its lock and round-robin pointer whenever its output is ready, with or
       without a beat
     - assertion ``fire_is_granted`` of the merge
   * - M067
     - ``ctm_fab_hop.sv`` 118
     - a hop returns a credit in the first cycle after reset
     - assertion ``return_needs_room`` of the root's credit counter
   * - M068
     - ``ctm_fab_credit.sv`` 32
     - credits are offered while the fabric is in reset
     - the check that every port is closed in reset

The signature compaction rows M069 to M092 were drawn on the lines that changed since commit
ded38d4, three rows per file, with the script's default seed. Each file is drawn on its own so that
every changed file gets its share:

.. code-block:: sh

   for pair in rtl/endpoint/ctm_ep_misr.sv=tb_misr rtl/endpoint/ctm_ep_core.sv=tb_ep_core \
       rtl/endpoint/ctm_ep_compare.sv=tb_ep_core rtl/endpoint/ctm_ep_shift.sv=tb_ep_core \
       rtl/endpoint/ctm_ep_net.sv=tb_endpoint rtl/endpoint/ctm_ep_slicer.sv=tb_endpoint \
       rtl/endpoint/ctm_ep_rsp.sv=tb_endpoint rtl/endpoint/ctm_endpoint.sv=tb_endpoint \
       rtl/seq/ctm_sequencer.sv=tb_sequencer; do
     scripts/draw_mutants.sh -r ded38d4 -n 3 "$pair"
   done

The changed lines of ``ctm_endpoint.sv`` only connect ports, so no operator applies and that file
has no row. Few of the changed lines carry data, so the script filled the data half of most files
with control lines, and 22 of the 24 rows are in control logic. The rows end as shown below.

.. list-table::
   :header-rows: 1

   * - row
     - line
     - fault
     - result
   * - M069
     - ``ctm_ep_misr.sv`` 59
     - a take sets the void flag instead of clearing it
     - killed by the model comparison of ``tb_misr`` (57 checks fail)
   * - M070
     - ``ctm_ep_misr.sv`` 33
     - each chain enters the OR of its scan-out bit with its mask and chain-count terms, not the
       AND
     - killed by the worked example and the model comparison of ``tb_misr`` (58 checks fail)
   * - M071
     - ``ctm_ep_misr.sv`` 57
     - a void event clears the void flag
     - killed by assertion ``void_set_wins`` of the MISR
   * - M072
     - ``ctm_ep_core.sv`` 436
     - the MISR takes one chain for every load with chains, and none for a count of zero
     - killed by the SIGN answers of ``tb_ep_core`` (13 checks fail)
   * - M073
     - ``ctm_ep_core.sv`` 456
     - the MISR steps on every sample, including those of compare loads
     - killed by the SIGN answers and status words of ``tb_ep_core`` (14 of 64 tests fail). Before
       the split of ``ctm_ep_core`` it was killed by assertion ``misr_moves_on_sample_or_sign``,
       which now sits in ``ctm_ep_sign`` and sees only the step that it is given
   * - M074
     - ``ctm_ep_sign.sv`` 144
     - the data flag of the SIGN completion leaves reset set
     - survives, proved equivalent by ``M074.sby``
   * - M075
     - ``ctm_ep_compare.sv`` 233
     - a failing signature check leaves the sticky fail flag clear
     - killed by assertion ``committed_count_matches_fail`` of the compare
   * - M076
     - ``ctm_ep_compare.sv`` 232
     - every cycle without a failing signature check sets the fail flag and the first failure
     - killed by assertion ``committed_count_matches_fail`` of the compare
   * - M077
     - ``ctm_ep_compare.sv`` 255
     - the signature counts move in every cycle without a check and never at a check
     - killed by the status words of ``tb_ep_core``
   * - M078
     - ``ctm_ep_shift.sv`` 283
     - every pattern start voids the signature
     - killed by the status words of ``tb_ep_core`` (16 checks fail)
   * - M079
     - ``ctm_ep_shift.sv`` 465
     - a signature load without chain-valid is still compacted
     - killed by the signature word of a void SIGN answer in ``tb_ep_core``
   * - M080
     - ``ctm_ep_shift.sv`` 279
     - a load with response mode off counts as unchecked when chain-valid is clear
     - killed by the status words of ``tb_ep_core`` (42 checks fail)
   * - M081
     - ``ctm_ep_net.sv`` 314
     - SIGNs without CHECK or REPORT are owned and those with either are not
     - killed by assertion ``sign_query_owned`` of ``ctm_ep_rsp``
   * - M082
     - ``ctm_ep_net.sv`` 376
     - every SIGN is taken, whatever its group mask
     - killed by the command checks of ``tb_endpoint`` (1159 checks fail)
   * - M083
     - ``ctm_ep_net.sv`` 317
     - an owned SIGN enters the outstanding list in a cycle in which the slicer does not take it
     - killed by assertion ``query_with_command`` of ``ctm_ep_net`` in ``tb_endpoint``
   * - M084
     - ``ctm_ep_slicer.sv`` 268
     - the slicer issues a pattern start or a shift only when both are due
     - killed by the command checks of ``tb_endpoint`` (737 checks fail)
   * - M085
     - ``ctm_ep_slicer.sv`` 211
     - a signature-mode pattern takes one bit per cycle more than two per chain
     - killed by the command checks of ``tb_endpoint`` (2518 checks fail)
   * - M086
     - ``ctm_ep_slicer.sv`` 210
     - the off and unmasked signature modes take two bits per chain and the masked signature mode
       one
     - killed by the command checks of ``tb_endpoint`` (3613 checks fail)
   * - M087
     - ``ctm_ep_rsp.sv`` 424
     - a missed check is not counted
     - killed by the response checks of ``tb_endpoint`` (7 checks fail)
   * - M088
     - ``ctm_ep_rsp.sv`` 314
     - the assembly of a SIGN answer is dropped while the domain is up and finished only while it
       is down
     - killed by assertion ``sign_answer_owned`` of ``ctm_ep_rsp``
   * - M089
     - ``ctm_ep_rsp.sv`` 404
     - the SIGN answer is written from every core word taken outside a status answer, and in every
       cycle of its assembly
     - killed by assertion ``sign_answer_is_final`` of ``ctm_ep_rsp``
   * - M090
     - ``ctm_sequencer.sv`` 237
     - LAUNCH and SIGN packets select every endpoint
     - survives, proved equivalent by ``M090.sby``
   * - M091
     - ``ctm_sequencer.sv`` 429
     - a SIGN is given three body words
     - killed by assertion ``sign_two_body_words`` of the sequencer
   * - M092
     - ``ctm_sequencer.sv`` 464
     - the SIGN message carries a buffered word in place of its signature id word
     - killed by the SIGN message checks of ``tb_sequencer`` (297 checks fail)

Before the survivors were entered, ``MUTANT_JOBS=2 BUILD_JOBS=2 scripts/run_mutants.sh`` with the
nine changed files as arguments ran these 24 rows and the 23 earlier rows on the same files. It
closed with ``44 passed, 3 failed``, the three being M074, M083 and M090. Every earlier row still
found its text, most of them at a new line number, and ended as it had before.

The 24 rows add 712 s of build and test time to a run whose compiler cache does not yet hold their
objects, which is six minutes at two rows at a time, and 163 s once it does. The M074 proof adds
53 to 73 s and the M090 proof 213 to 259 s. Both start ahead of the other rows, as the earlier
proofs do, and M045 remains the longest of them.

The rows M093 to M102 were drawn on the endpoint lines that changed for release 1.1.1, since the
Verible formatting of commit ab6d4e3, two rows per file. The new files ``ctm_ep_unload.sv`` and
``ctm_ep_sign.sv`` count as changed in every line:

.. code-block:: sh

   for pair in rtl/endpoint/ctm_ep_core.sv=tb_ep_core rtl/endpoint/ctm_ep_shift.sv=tb_ep_core \
       rtl/endpoint/ctm_ep_sign.sv=tb_ep_core rtl/endpoint/ctm_ep_unload.sv=tb_endpoint \
       rtl/endpoint/ctm_ep_rsp.sv=tb_endpoint; do
     scripts/draw_mutants.sh -r ab6d4e3 -n 2 "$pair"
   done

No changed line of these files carries data that an operator changes, so all ten rows are in
control logic. ``MUTANT_TABLE`` with these ten rows and ``MUTANT_JOBS=3 scripts/run_mutants.sh``
closed with ``10 passed, 0 failed``, every row killed by its test.

The run-length decoder rows were drawn with ``scripts/draw_mutants.sh -n 6
rtl/ingress/ctm_rl_decode.sv=tb_rl_decode`` and the script's default seed, three in control logic
and three in data, as M093 to M098 on a branch of their own. They became M103 to M107 when that
branch joined the endpoint rows of release 1.1.1, and the sixth row left the table, because its
text has not been in the decoder since the version that stops a token at the last body word.
``MUTANT_JOBS=2 scripts/run_mutants.sh rtl/ingress/ctm_rl_decode.sv`` closed with
``6 passed, 0 failed`` on the first version of the decoder, whose ``in_ready_o`` was still high in
reset, so every row was also run with that one check left out of a copy of the testbench and was
killed. The five remaining rows were run again on the decoder that selects its closing beat by
constant indices and closed with ``5 passed, 0 failed``, each killed by the worked example.

M103 was drawn on line 287 of the first decoder version, where a LITERAL word waits for the output.
Its text stands on several lines of the present decoder, and the line nearest to 287 is the wait of
a REPEAT word, so the row found that line instead. The row now names line 310, where the wait of
a LITERAL word stands. With a table holding only M103 (``MUTANT_TABLE``),
``MUTANT_JOBS=1 scripts/run_mutants.sh`` closed with ``1 passed, 0 failed``, M103 killed.

.. list-table::
   :header-rows: 1

   * - row
     - fault
     - result
   * - M103
     - a LITERAL word is taken from the buffer and counted against its token while the output
       waits, and left in the buffer when the output takes it
     - killed by the worked example and by assertion ``body_within_length``
   * - M104
     - every control word is taken as faulty
     - killed by the worked example, which closes with the encoding code
   * - M105
     - the descriptor count is one word too large
     - killed by the worked example, where the first token leaves as a descriptor
   * - M106
     - REPEAT words leave with ``good`` clear
     - killed by the worked example
   * - M107
     - the buffer level adds the words popped instead of subtracting them
     - killed by the worked example and by assertion ``buffer_no_overflow``

Row M108 was drawn over the lines of ``ctm_sequencer.sv`` that changed for type 14 and the lines of
the decoder instance in ``ctm_core.sv``, which are those changed since the parent of commit 013de62:

.. code-block:: sh

   scripts/draw_mutants.sh -r 013de62^ -n 4 rtl/seq/ctm_sequencer.sv=tb_top_rlshift \
       rtl/top/ctm_core.sv=tb_top_rlshift

Only one of these lines takes a fault, so the draw added one row in control logic rather than four.
The changed lines of ``ctm_core.sv`` only declare and connect the decoder. In the sequencer no
operator applies to the line that selects the length rule of type 14, and the rule itself
(``rlshift_ok``) spans two lines, which the script does not read as one statement. The row names
``tb_top_rlshift``, because ``tb_sequencer`` sends no type 14. With a table holding only M108,
``MUTANT_JOBS=1 scripts/run_mutants.sh`` closed with ``1 passed, 0 failed``.

.. list-table::
   :header-rows: 1

   * - row
     - line
     - fault
     - result
   * - M108
     - ``ctm_sequencer.sv`` 308
     - every control packet with a good length streams as a SHIFT, and a SHIFT is collected as a
       control packet
     - killed by the response checks of ``tb_top_rlshift`` (12 responses missing) and its watchdog

When the good END became a commit mark on the next queue entry, the lines of ``ctm_ep_shift.sv``,
``ctm_ep_core.sv``, ``ctm_ep_compare.sv``, ``ctm_ep_slicer.sv`` and ``ctm_ep_sign.sv`` moved. Every
row on these files still found its text on the statement it was drawn on, and each row now names
the line where that statement stands. Rows M109 to M112 were drawn on the lines that the change
altered, one row per changed file, with the script's default seed:

.. code-block:: sh

   for pair in rtl/endpoint/ctm_ep_shift.sv=tb_ep_core rtl/endpoint/ctm_ep_core.sv=tb_ep_core \
       rtl/endpoint/ctm_ep_compare.sv=tb_ep_core rtl/endpoint/ctm_ep_slicer.sv=tb_endpoint; do
     scripts/draw_mutants.sh -r 516a961 -n 1 "$pair"
   done

All four rows are in control logic. The new stall condition spans two lines, which the script does
not read as one statement, so it has no row. M110 survives its test and is proved equivalent with
eqy (``M110.eqy``), because the valid that its take keeps already holds every condition under which
the shift control accepts an UNLOAD. Its check keeps the dispatch signals of the shift control out
of the matched points, so that the partition of the take reaches the flops that both the valid and
the ready decode. On a copy that also drops ``!commit_first`` from the take, the same check fails
on that partition. ``scripts/prove_mutants.sh`` runs an ``.eqy`` file in place of a miter when a row
has one.

.. list-table::
   :header-rows: 1

   * - row
     - line
     - fault
     - result
   * - M109
     - ``ctm_ep_shift.sv`` 273
     - a good END commits only when it is both a queued END and carried by a data entry, so it
       never commits
     - killed by assertion ``commit_with_own_sample`` of the shift control in ``tb_ep_core``
   * - M110
     - ``ctm_ep_core.sv`` 320
     - the take of an UNLOAD leaves out the ready of the shift control
     - survives, proved equivalent by ``M110.eqy``
   * - M111
     - ``ctm_ep_compare.sv`` 211
     - the shift cycle count of the pending results moves at a commit without a sample and not at
       a sample
     - killed by the status words of ``tb_ep_core`` (60 of 89 tests fail)
   * - M112
     - ``ctm_ep_slicer.sv`` 659
     - the slicer marks the next entry with a commit when the endpoint or the queue goes down or
       an entry is dropped
     - killed by assertion ``commit_lost_when_down`` of the slicer in ``tb_endpoint``

``MUTANT_JOBS=2 BUILD_JOBS=2 scripts/run_mutants.sh`` on the seven endpoint files that the change
touched (the five above, ``ctm_ep_unload.sv`` and ``ctm_ep_wrap.sv``) closed with
``44 passed, 0 failed`` in 402 s on a shared machine, with the compiler cache already holding most
objects: 39 rows killed, M027, M028, M074 and M110 proved equivalent (M110 in 96 s, the others in
5 s or less) and M010 waived. Every miter of ``dv/mutants/proofs`` was also run alone with
``scripts/prove_mutants.sh`` on the changed package and passed, the slicer miter with the split
command register and the commit flag of the slicer among its equal flops. M045 took 129 s and
M090 307 s.

Row M112 has since left the table, because its line is gone. The commit mark moved out of the
slicer into ``ctm_ep_commit`` when an END that closes the load became a queue entry of its own
again. Rows M113 to M117 were then drawn with the script's default seed, four on the new module and
two asked for on the slicer lines changed since commit 0a00908:

.. code-block:: sh

   scripts/draw_mutants.sh -n 4 rtl/endpoint/ctm_ep_commit.sv=tb_endpoint
   scripts/draw_mutants.sh -r 0a00908 -n 2 rtl/endpoint/ctm_ep_slicer.sv=tb_endpoint

The slicer draw added one row, because the only changed slicer line that an operator faults is the
constant commit bit of the slicer's queue entry. The other changed lines build the END argument
from plain fields. ``ctm_ep_commit.sv`` has one data line that takes a fault, so its fourth row is
in control logic.

.. list-table::
   :header-rows: 1

   * - row
     - line
     - fault
     - result
   * - M113
     - ``ctm_ep_commit.sv`` 80
     - the quiet count of a held END runs while the slicer still has entries in flight
     - survived, open, until the row left the table
   * - M114
     - ``ctm_ep_commit.sv`` 88
     - the quiet count is cleared while the queue is quiet and runs while it is not
     - killed by assertion ``quiet_count_only_quiet`` of ``ctm_ep_commit``
   * - M115
     - ``ctm_ep_commit.sv`` 103
     - a lone END carries the load-open bit in place of the good bit
     - killed by assertion ``queued_end_plain`` of ``ctm_ep_commit``
   * - M116
     - ``ctm_ep_commit.sv`` 68
     - the held commit mark is dropped only when both the endpoint and the queue are down
     - survived, open, until the row left the table
   * - M117
     - ``ctm_ep_slicer.sv`` 649
     - the slicer sets the commit bit of every queue entry
     - survives, proved equivalent by ``M117.eqy``

With a table holding only these five rows (``MUTANT_TABLE``),
``MUTANT_JOBS=2 BUILD_JOBS=2 scripts/run_mutants.sh`` first closed with ``2 passed, 3 failed``,
and with the survivors entered it closed with ``3 passed, 0 failed`` and two survivors listed as
known issues. ``tb_endpoint`` ran with the model that queues the END closing a load, and the run
ended alike after the testbench's phases for the END rule were added.

M117 survives because ``ctm_ep_commit`` replaces the commit bit of every entry that it queues and
reads the bit nowhere else. Its eqy check reads the slicer and the commit stage with a small
wrapper written inline in ``M117.eqy``, which connects them as ``ctm_endpoint`` does and leaves
every other input free. The mutant copy takes ``ctm_ep_slicer_mutant`` through a SystemVerilog
configuration, so both copies keep the same net names. The nets of the slicer's queue entry are
kept out of the matched points, because they differ in the commit bit. The check proved the row
in 71 to 78 s on a shared machine. On a copy that inverts the argument of the slicer's queue entry
instead, the same check failed on 52 partitions. When the commit stage began to take the slicer's
ends-only flag and the core side's idle flag, the wrapper gained the ends-only net between the two
units and a free ``core_idle_i`` input, and nothing else changed. ``scripts/prove_mutants.sh M117``
then closed with ``1 passed, 0 failed`` in 62 s. A copy whose ends-only flag ignores the second
entry of a SIGN pair (``!pair_q`` left out) failed the same check on the partition of the commit
stage's ``ends_only_i``.

When the commit mark left the slicer, the slicer miter had to drop ``commit_pending_q`` from its
equal flops. ``scripts/prove_mutants.sh M027 M028`` then closed with ``2 passed, 0 failed`` (9 s
and 8 s), and the same miter failed in its base case on a copy whose END argument always marks
the load open. ``scripts/prove_mutants.sh M110`` closed with ``1 passed, 0 failed`` in 154 s with
``M110.eqy`` unchanged.

Rows M113, M114 and M116 have since left the table, because their lines are gone. The commit stage
was rewritten to drop a good END with nothing to commit and to wait on the slicer's ends-only flag.
M115 now names line 128, where its statement stands. Rows M118 to M121 were then drawn with the
script's default seed, four on the commit stage and one asked for on the slicer lines changed since
commit 8fe7eda:

.. code-block:: sh

   scripts/draw_mutants.sh -n 4 rtl/endpoint/ctm_ep_commit.sv=tb_endpoint
   scripts/draw_mutants.sh -r 8fe7eda -n 1 rtl/endpoint/ctm_ep_slicer.sv=tb_endpoint

The slicer draw added no row. Its only changed statement, the ends-only flag, spans three lines,
which the script does not read as one statement. The commit stage has no data line that an
operator faults, so all four rows are in control logic. ``tb_endpoint`` closed with
``38711 passed, 0 failed`` on the design with the model that drops a good END with nothing to
commit. With a table holding only the four new rows (``MUTANT_TABLE``),
``MUTANT_JOBS=2 BUILD_JOBS=2 scripts/run_mutants.sh`` then closed with ``4 passed, 0 failed``.

.. list-table::
   :header-rows: 1

   * - row
     - line
     - fault
     - result
   * - M118
     - ``ctm_ep_commit.sv`` 100
     - the flag of uncommitted data is cleared in every cycle without a commit and kept through a
       commit
     - killed by the command checks of ``tb_endpoint`` (1528 checks fail) and its watchdog
   * - M119
     - ``ctm_ep_commit.sv`` 98
     - every passed entry sets the flag of uncommitted data, not only a pattern start or shift data
     - killed by the command checks of ``tb_endpoint`` (2135 checks fail)
   * - M120
     - ``ctm_ep_commit.sv`` 97
     - the flag of uncommitted data is set while the endpoint or the queue is down
     - killed by assertion ``mark_dropped_when_down`` of ``ctm_ep_commit``
   * - M121
     - ``ctm_ep_commit.sv`` 132
     - an entry is queued only when a passed entry and a lone END meet, so never
     - killed by the register and lane checks of ``tb_endpoint`` and its watchdog

The assertion that kills M120 sits in the mutated stage itself. A copy of M120 whose assertion
no longer checks the flag of uncommitted data also failed ``tb_endpoint``, with
``40046 passed, 142 failed``. It queues a good END after the domain comes back up, which the model
drops, and 139 command checks fail.

What was run
------------

``.ci/run`` passed from a clean clone with an empty HOME in 1857 s on commit 05697cc, the code of
release 1.2.2, on the 8 cores of this machine beside ``make commit-full`` at priority 15. Its
processes used 13,047 s of user and 965 s of system CPU time, 14,012 s in all, against the 14,400 s
of CPU time that two cores give in the CI limit of 7,200 s. Its ``make test`` built and ran every
testbench but the three full-size commit tests with seed 1 and random initial state, and every one
passed but the two listed in Known issues (Failing tests), which do not fail the run. ``make formal``
closed with ``42 passed, 0 failed``, ``make mutants-ci`` with ``113 passed, 0 failed`` (103
killed, 8 proved equivalent, 2 waived), ``make misr-distance`` with ``242 passed, 0 failed`` and
``make coverage`` with ``173 passed, 0 failed`` (99.4 % of 3,637 lines, 98.6 % of 1,448 branches,
99 of 99 cover points and 4 of 4 cover properties of ``ctm_rl_decode``). ``tb_top_targets`` took
1816 s of it, with its build.

Before it, ``.ci/run`` on commit 827062a, which ran the three full-size commit tests in
``make test``, passed in 2317 s alone on the machine with 18,187 s of CPU time, past the 14,400 s
of two cores, so those tests were moved to ``make commit-full``. A first run on the same commit,
beside ``make hunt`` and ``make targets-full`` at a load of about 30, failed on a time-out of the
``ep_sign`` proof at its limit of 1800 s (Known issues, formal time limit), with every other check
passing.

Before them, ``.ci/run`` passed from a clean clone with an empty HOME in 1182 s on commit 774207d, the code of
release 1.2.1, alone on the 8 cores of this machine. Its processes used 7,744 s of user and 397 s of
system CPU time, 8,141 s in all, against the 14,400 s of CPU time that two cores give in the CI limit
of 7,200 s. Its ``make test`` built and ran every testbench with seed 1 and random initial state,
and every one passed but the two listed in Known issues (Failing tests), which do not fail the run.
``make formal`` closed with ``39 passed, 0 failed``, ``make mutants-ci`` with ``108 passed, 0
failed`` (99 killed, 7 proved equivalent, 2 waived), ``make misr-distance`` with ``242 passed, 0
failed`` and ``make coverage`` with ``172 passed, 0 failed`` (99.4 % of 3,593 lines, 98.6 % of
1,434 branches, 99 of 99 cover points and 4 of 4 cover properties of ``ctm_rl_decode``). The
closing lines of the tests below are those of this run. ``tb_top_targets`` took 1174 s of it, with
its build.

Before it, ``.ci/run`` passed in 1980 s on commit 0da06a5, the code of release 1.2, beside
``make hunt`` and seeds 2 and 3 of ``make targets-full`` at a load of about 30, with 13,821 s of
CPU time. The contention of that run accounts for much of the difference in CPU time.

An earlier ``.ci/run`` on commit 37d1077, before the two model fixes that the first ``make hunt``
of the sign-off called for (design review rows 77 and 78), passed in 1917 s with 12,776 s of CPU
time, beside ``make hunt`` and ``make targets-full``.

Before it, ``.ci/run`` passed from a clean clone with an empty HOME in 1547 s, on the release commit f6e90d6
of release 1.1.1, beside the last half of ``make hunt``. Its processes used 8,812 s of user and
667 s of system CPU time on the 8 cores of this machine, 9,479 s in all, against the 14,400 s of
CPU time that two cores give in the CI limit of 7,200 s. Its ``make test`` built and ran every
testbench with seed 1 and random initial state, and every one passed but the two listed in Known
issues (Failing tests), which do not fail the run. ``make formal`` closed with
``36 passed, 0 failed``, ``make mutants-ci`` with ``98 passed, 0 failed``, ``make misr-distance``
with ``242 passed, 0 failed`` and ``make coverage`` with ``130 passed, 0 failed`` (99.4 % of 3,305
lines, 98.6 % of 1,275 branches, 73 of 73 cover points).

Before it, ``.ci/run`` of release 1.1 passed in 1360 s with 8,332 s of CPU time on commit 84bbdb8,
whose code is that of 121d441.

Before it, ``.ci/run`` passed in 1742 s with 13,453 s of CPU time on commit 066b29a, whose RTL is
that of 121d441. That commit lacked ``tb_ep_sign_stall``, the later programs of
``tb_top_sign_meet`` and the later fixes of the reference model. It compiled the slow-path C++ of
the test builds at ``-O1`` and built a separate simulator for ``tb_top_lifo``.

.. list-table::
   :header-rows: 1

   * - testbench
     - closing line
   * - ``tb_apb_regs``
     - 49 passed, 0 failed
   * - ``tb_async_fifo``
     - 152 passed, 0 failed
   * - ``tb_axi_host``
     - 21 passed, 0 failed
   * - ``tb_axi_host_macro``
     - 21 passed, 0 failed
   * - ``tb_axi_rate``
     - 0 passed, 2 failed
   * - ``tb_axi_rate_burst``
     - 1 passed, 0 failed
   * - ``tb_endpoint``
     - 25854 passed, 0 failed
   * - ``tb_ep_core``
     - 89 passed, 0 failed
   * - ``tb_ep_sign_reset``
     - 494 passed, 0 failed
   * - ``tb_ep_sign_stall``
     - 15 passed, 0 failed
   * - ``tb_fabric``
     - 120 passed, 0 failed
   * - ``tb_fabric_ep``
     - 8 passed, 0 failed
   * - ``tb_framer``
     - 18 passed, 0 failed
   * - ``tb_mem_bcast``
     - 789 passed, 0 failed
   * - ``tb_mem_end_stall``
     - 971 passed, 0 failed
   * - ``tb_mem_end_stall_rl``
     - 975 passed, 0 failed
   * - ``tb_mem_errors``
     - 2539 passed, 0 failed
   * - ``tb_mem_host``
     - 2977 passed, 0 failed
   * - ``tb_mem_host_macro``
     - 432 passed, 0 failed
   * - ``tb_mem_rate``
     - 2207 passed, 1 failed
   * - ``tb_mem_rate_burst``
     - 1002 passed, 0 failed
   * - ``tb_mem_ring_rate``
     - 9850 passed, 0 failed
   * - ``tb_mem_rlshift``
     - 1784 passed, 0 failed
   * - ``tb_mem_rlshift_errors``
     - 3684 passed, 0 failed
   * - ``tb_mem_shift``
     - 432 passed, 0 failed
   * - ``tb_mem_sign``
     - 771 passed, 0 failed
   * - ``tb_mem_wrap``
     - 1792 passed, 0 failed
   * - ``tb_misr``
     - 70 passed, 0 failed
   * - ``tb_regfile``
     - 9 passed, 0 failed
   * - ``tb_rl_decode``
     - 22 passed, 0 failed
   * - ``tb_rl_figures``
     - 26 passed, 0 failed
   * - ``tb_sequencer``
     - 283305 passed, 0 failed
   * - ``tb_tap``
     - 53 passed, 0 failed
   * - ``tb_tap_resets``
     - 12 passed, 0 failed
   * - ``tb_top_bcast``
     - 305 passed, 0 failed
   * - ``tb_top_egress_reset``
     - 377 passed, 0 failed
   * - ``tb_top_end_stall``
     - 414 passed, 0 failed
   * - ``tb_top_end_stall_rl``
     - 414 passed, 0 failed
   * - ``tb_top_errors``
     - 727 passed, 0 failed
   * - ``tb_top_held_reset``
     - 130 passed, 0 failed
   * - ``tb_top_hunt``
     - 1679 passed, 0 failed
   * - ``tb_top_hunt_reset_cut``
     - 2800 passed, 0 failed
   * - ``tb_top_hunt_seed3``
     - 1812 passed, 0 failed
   * - ``tb_top_hunt_signature``
     - 1973 passed, 0 failed
   * - ``tb_top_hunt_weighted``
     - 2656 passed, 0 failed
   * - ``tb_top_hunt_weighted_seed190``
     - 2747 passed, 0 failed
   * - ``tb_top_lifo``
     - 143 passed, 0 failed
   * - ``tb_top_lifo_clock``
     - 823 passed, 0 failed
   * - ``tb_top_resets``
     - 469 passed, 0 failed
   * - ``tb_top_rl_targets``
     - 188 passed, 0 failed
   * - ``tb_top_rlshift``
     - 334 passed, 0 failed
   * - ``tb_top_rlshift_errors``
     - 494 passed, 0 failed
   * - ``tb_top_rlshift_log``
     - 334 passed, 0 failed
   * - ``tb_top_rlshift_resets``
     - 444 passed, 0 failed
   * - ``tb_top_rlshift_stop``
     - 151 passed, 0 failed
   * - ``tb_top_rsp_reset``
     - 817 passed, 0 failed
   * - ``tb_top_shift``
     - 241 passed, 0 failed
   * - ``tb_top_sign_bcast``
     - 383 passed, 0 failed
   * - ``tb_top_sign_meet``
     - 2761 passed, 0 failed
   * - ``tb_top_sign_missed``
     - 509 passed, 0 failed
   * - ``tb_top_sign_queue``
     - 306 passed, 0 failed
   * - ``tb_top_sign_resets``
     - 613 passed, 0 failed
   * - ``tb_top_sign_smoke``
     - 167 passed, 0 failed
   * - ``tb_top_sign_void``
     - 574 passed, 0 failed
   * - ``tb_top_smoke``
     - 238 passed, 0 failed
   * - ``tb_top_targets``
     - 2118 passed, 0 failed
   * - ``tb_top_unload_pause``
     - 1738 passed, 0 failed
   * - ``tb_top_wrap``
     - 579 passed, 0 failed
   * - ``tb_top_wrap_behind``
     - 517 passed, 0 failed
   * - ``tb_top_wrap_order``
     - 253 passed, 0 failed
   * - ``tb_top_wrap_trst``
     - 198 passed, 0 failed
   * - ``tb_tp_port``
     - 76 passed, 0 failed
   * - ``tb_wrapper``
     - 142 passed, 0 failed

``tb_mem_ring_rate`` measured 1.000 words per network cycle into the ring with the write response
500 cycles after AW, against 0.999 at the shortest write latency, so the egress and not the writer
sets the rate. ``tb_mem_rate_burst`` measured 1.000 words per network cycle into the framer with
each read burst returning its last beat 500 cycles after AR, beside the 0.990 of ``tb_mem_rate``
with the first beat 500 cycles after AR. The default ``tb_top_targets`` run measured a payload
efficiency of 97.27 % (5562 of 5718 words), no empty pulse slot at the scan ports of any endpoint
and no stall reported, and at most 76.0
network cycles (88.0 at the ports) for the broadcast write to 136 domains, against 94 %, 0 and 76.1
cycles. Its signature run, with the tiles in signature mode and the cores in compare mode,
measured a payload efficiency of 95.61 % with the expected signatures counted as expected bits,
4530 tester words against the 5718 of the compare-mode run (79.2 %) and no empty pulse slot at
the scan ports of any endpoint. ``tb_top_wrap_behind`` also passed with ``+seed=1`` to ``+seed=12``.

Before it joined ``.ci/run``, ``tb_top_unload_pause`` was built alone without coverage and closed
with ``1737 passed, 0 failed`` with seeds 1 to 4, each given as ``SEED``, which draw the random
initial state, the clock phases and the pauses. ``tb_top_resets``, ``tb_top_egress_reset``,
``tb_top_held_reset`` and ``tb_top_errors`` were run again on the same simulator and closed with
their lines of the table above. The CFG sent while tile 1 unloads completed within 49 to 55 network
cycles (60 to 66 at the ports) against the broadcast write target of about 76 cycles.

The runs with ``+full`` are given in Sign-off runs (Full-size targets).

Run-length results
~~~~~~~~~~~~~~~~~~

The run-length tests were run on the design with the run-length decoder, with ``CTM_COVERAGE=0``
unless stated and seed 1. ``tb_rl_figures`` closed with ``26 passed, 0 failed`` in its default run
and with ``+full``, which took 197 s. The tester words of the measured window are:

.. list-table::
   :header-rows: 1

   * - set (tiles' mode)
     - plain, CI
     - run-length, CI
     - ratio
     - plain, full
     - run-length, full
     - ratio
   * - compare
     - 5,718
     - 4,198
     - 1.36
     - 28,152
     - 20,574
     - 1.37
   * - signature
     - 4,530
     - 2,520
     - 1.80
     - 22,092
     - 12,366
     - 1.79
   * - signature unmasked
     - 3,294
     - 2,036
     - 1.62
     - 16,026
     - 10,264
     - 1.56

The plain counts equal those of the targets' own sets, because the packet layout does not depend
on the data. ``tb_top_rl_targets`` closed with ``182 passed, 0 failed`` with coverage, with no stall
at any endpoint after ``rl_targets.tam`` (4,198 tester words, 7 RLSHIFT packets) or after
``rl_targets_full.tam`` (20,574 tester words). The driver presented 3756 skid words after
``tp_stop_o`` rose over both mixes, so the decoder held the full-rate tester during its REPEATs.
With coverage and four build jobs it took 70 s of wall time (55 s of build) and 156 s of CPU time,
and ``tb_rl_figures``, which has no coverage build, 52 s and 78 s. That is what the two tests add
to a CI run. ``tb_top_targets`` gains only eight generated patterns in its preparation, and its
default run is otherwise unchanged.

``tb_top_hunt`` with the run-length draws ran seeds 1 to 6 in each of the default, weighted and
signature configurations on one simulator, as ``make hunt`` runs them, and all 18 runs passed. They
sent 343 RLSHIFT packets, 22 of them cut short by a link event, and six with an encoding fault
(three LITERALs past the body, two REPEAT distances beyond the body produced, one reserved bit).
In their ``make test`` configurations ``tb_top_hunt`` closed with ``1668 passed, 0 failed``,
``tb_top_hunt_weighted`` with ``2615 passed, 0 failed``, ``tb_top_hunt_signature`` with
``1971 passed, 0 failed``, ``tb_top_hunt_seed3`` with ``1770 passed, 0 failed`` and
``tb_top_hunt_reset_cut`` with ``1050 passed, 0 failed``. After the later environment and decoder
commits (decoder 8388651) were merged, all seven tests closed with the same lines, and seeds 7 to 9
of each hunt configuration passed as well. ``tb_top_targets`` was neither built nor run. Its
run-length pass was checked only by slang against the full-size testbench, and
``make lint-tb-targets`` was not run.

Before that run, the tests of the network reset wait in ``tb_fabric_ep``, the ``core_reset`` wait in
``tb_mem_host`` and the pattern start cases of ``errors.tam`` were run alone on the design with the
slicer that opens a pattern at the group's first word. ``tb_fabric_ep`` closed with
``8 passed, 0 failed`` on each of ``SEED`` 1 to 5. ``tb_mem_host`` closed with
``3000 passed, 0 failed`` on seed 1 and ``2971 passed, 0 failed`` on seed 2 in the default order,
with ``423 passed, 0 failed`` for ``+programs=core_reset`` and with ``3007 passed, 0 failed`` for the
default list with ``core_reset`` moved to its end. Each of these counts held one check that a
separate write channel monitor was bound. Once ``core_reset`` took the open bursts from the memory
model's own count instead, seed 1 closed with ``2999 passed, 0 failed`` in the default order,
``422 passed, 0 failed`` alone and ``3006 passed, 0 failed`` last. ``tb_top_errors`` closed with
``726 passed, 0 failed`` and ``tb_mem_errors`` with ``2530 passed, 0 failed``. On the release
slicer the same two closed with ``706 passed, 20 failed`` and ``2497 passed, 33 failed``, every
failure in the abort and unchecked counts or the open flag of a status answer.

``tb_misr`` was also run
alone on ``ctm_ep_misr`` with ``SEED`` 1, 2 and 3 and closed with ``70 passed, 0 failed`` each time.
``make misr-distance`` closed with ``242 passed, 0 failed`` in 1.2 s.
The signature additions to the environment were run with ``CTM_COVERAGE=0`` and seed 1, first on
the design of release 1.0 and then on the design with the signature RTL of the endpoint core side,
the endpoint network side and the sequencer merged. On both, ``tb_top_smoke`` closed with
``230 passed, 0 failed``, ``tb_top_errors`` with ``727 passed, 0 failed``, ``tb_top_bcast`` with
``305 passed, 0 failed`` and ``tb_mem_shift`` with ``437 passed, 0 failed``, each one check more
than before for the MISR's worked example. On the merged design, with the void flag checked in
every status answer, ``tb_top_resets`` closed with ``419 passed, 0 failed``, ``tb_top_shift`` with
``241 passed, 0 failed``, ``tb_top_hunt`` with ``1490 passed, 0 failed``, ``tb_top_held_reset`` with
``130 passed, 0 failed``, ``tb_top_egress_reset`` with ``377 passed, 0 failed``, ``tb_top_wrap`` with
``579 passed, 0 failed``, ``tb_top_unload_pause`` with ``1738 passed, 0 failed``, ``tb_mem_errors``
with ``2531 passed, 0 failed`` and ``tb_mem_bcast`` with ``778 passed, 0 failed``, and
``tb_top_sign_smoke`` closed with ``167 passed, 0 failed`` on seeds 1 to 4. On the release design
``tb_top_sign_smoke`` failed, because that design discards every SIGN packet.

The noise path of the tile models was run with ``shift.tam`` and ``noise on ep=all`` added after its
capture faults, in ``tb_top_shift`` on the release design. With the noise on masked bits the run
passed, and with a copy of the model that put the noise on chain 0 whatever the mask, 28 checks
failed. The same copy of the model failed 16 checks of ``tb_top_sign_smoke`` on the merged design,
every one a SIGN_RSP of a tile.

The signature compaction tests were run alone with ``scripts/run_test.sh`` and coverage on, on
the RTL of commit 26c34bf, which holds the sequencer, both endpoint sides and the reference model of
signature compaction. With seed 1 they closed as below, each simulation within 9 s of wall time.
Seeds 2 and 3 passed too, with the same lines but for ``tb_mem_sign``, whose noise draws change its
count (``774 passed, 0 failed`` and ``769 passed, 0 failed``). ``tb_top_sign_resets`` gained its
network reset with a SIGN queued after those runs and was run again on seeds 1 to 4, closing
with the line below on each. The simulators of ``tb_top_resets`` and ``tb_mem_host`` took 205 s
and 232 s to build with ``BUILD_JOBS=2``. All six closed with the same lines on seed 1 again on
commit 690f019, whose RTL is that of 26c34bf and whose model checks the void flag in every status
answer.

.. list-table::
   :header-rows: 1

   * - testbench
     - closing line
   * - ``tb_mem_sign``
     - 773 passed, 0 failed
   * - ``tb_top_sign_bcast``
     - 383 passed, 0 failed
   * - ``tb_top_sign_missed``
     - 399 passed, 0 failed
   * - ``tb_top_sign_queue``
     - 306 passed, 0 failed
   * - ``tb_top_sign_resets``
     - 594 passed, 0 failed
   * - ``tb_top_sign_void``
     - 571 passed, 0 failed

The model was then changed in two ways. After a core reset behind shift data or a launch that no
answer has confirmed, it checks the scan pulse and capture counts against a range, and a signature
load that starts with chain-valid clear makes its void flag known. ``sign_missed.tam`` gained a core
reset of tile 1 with 24 shift cycles at divider 16 queued ahead of a SIGN, and ``sign_resets.tam``
lost the CLEAR ahead of its clean interval. On commit 4b8ec04, whose RTL is that of f63ccd1, the runs
below were made with ``CTM_COVERAGE=0`` and ``BUILD_JOBS=2``. In each run of ``tb_top_sign_missed``
tile 1 fired one of its 24 queued cycles before the reset (241 scan pulses against the model's 264).
The model of f63ccd1 failed the new case of ``sign_missed.tam`` on these pulse counts
(``506 passed, 3 failed`` on seed 1), and the model of 2e96f66 failed the new ``sign_resets.tam``
in six ``check failing`` lines at tile 1 and core 4, where it left the first failure open
(``607 passed, 6 failed`` on seed 1). ``tb_top_wrap``, ``tb_top_sign_bcast``,
``tb_top_sign_queue`` and ``tb_mem_errors`` were run later, on the same model with one comment
reworded.

.. list-table::
   :header-rows: 1

   * - testbench
     - seeds
     - closing line on each seed
   * - ``tb_top_sign_missed``
     - 1, 2 and 3
     - 509 passed, 0 failed
   * - ``tb_top_sign_resets``
     - 1, 2 and 3
     - 613 passed, 0 failed
   * - ``tb_top_sign_void``
     - 1, 2 and 3
     - 574 passed, 0 failed
   * - ``tb_top_sign_smoke``
     - 1, 2 and 3
     - 167 passed, 0 failed
   * - ``tb_top_resets``
     - 1
     - 419 passed, 0 failed
   * - ``tb_top_errors``
     - 1
     - 727 passed, 0 failed
   * - ``tb_top_wrap``
     - 1
     - 579 passed, 0 failed
   * - ``tb_top_sign_bcast``
     - 1
     - 383 passed, 0 failed
   * - ``tb_top_sign_queue``
     - 1
     - 306 passed, 0 failed
   * - ``tb_mem_errors``
     - 1
     - 2531 passed, 0 failed
   * - ``tb_mem_sign``
     - 1
     - 773 passed, 0 failed

The signature draws of ``tb_top_hunt`` were run on the design with signature compaction in the
sequencer and the endpoint, on commit fdd631c. Each folder was built with coverage and run with
seed 1, as ``make test`` runs it.

.. list-table::
   :header-rows: 1

   * - testbench
     - closing line
   * - ``tb_top_hunt``
     - 1752 passed, 0 failed
   * - ``tb_top_hunt_reset_cut``
     - 1050 passed, 0 failed
   * - ``tb_top_hunt_seed3``
     - 1790 passed, 0 failed
   * - ``tb_top_hunt_signature``
     - 2039 passed, 0 failed
   * - ``tb_top_hunt_weighted``
     - 2603 passed, 0 failed

The four drawn programs hit every signature cover point of Cover points, the fewest being 5
SIGN_RSP answers with code 1 and 6 failed checks. ``scripts/run_hunt.sh`` with ``HUNT_FIRST=1``,
``HUNT_LAST=20`` and ``HUNT_JOBS=2`` closed with ``58 passed, 2 failed``, and with
``HUNT_FIRST=21`` and ``HUNT_LAST=100`` with ``234 passed, 6 failed``. Seeds 19, 24, 65 and 92 fail
in the default configuration and seeds 19, 24 and 65 in the signature configuration, each on the
missed check count of a STATUS answer with a CLEAR right behind it. Seed 93 fails in the weighted
configuration on the abort and unchecked counts of endpoint 4, which Known issues (Weaknesses)
describes. Since ``ctm_ep_rsp`` counts the missed checks of each outstanding query, seeds 19, 24, 65
and 92 pass in all three configurations (``scripts/run_hunt.sh`` with ``HUNT_FIRST`` and
``HUNT_LAST`` set to the seed and ``HUNT_JOBS=1``, each closing with ``3 passed, 0 failed``).
With ``+signature=0 +sign=0 +sign_domain=0 +noise=0`` seed 1 sent the same 283 program lines as
``tb_top_hunt`` before signature compaction.
``tb_top_targets`` with its signature run passed ``make lint-tb-targets`` before it was first
built. Its CI-sized figures are those of the ``.ci/run`` above, and ``make targets-full`` measured
them at full size on commit 8120ff2 (Sign-off runs, Full-size targets).

``tb_top_sign_meet`` was run alone with ``scripts/run_test.sh``, ``BUILD_JOBS=2`` and coverage on,
on the RTL of commit 8120ff2, which is the RTL of the ``.ci/run`` above. It closed with
``2088 passed, 0 failed`` on seeds 1, 2 and 3, so the design agreed with the model in every case
of its four programs and no fault was found. On the same simulator, with the ``aux`` injection
added to the environment, ``tb_top_sign_smoke`` closed with ``167 passed, 0 failed``,
``tb_top_sign_void`` with ``574 passed, 0 failed`` and ``tb_top_errors`` with
``727 passed, 0 failed`` on seed 1. The environment with that change passed Verilator ``-Wall``
on ``tb_top_smoke`` as ``make lint-tb-small`` runs it. The mode change cases depend on timing,
because no port shows that the SIGN is still queued when the write lands. The CFG packets leave
the tester right behind the SIGN, while the 24 shift cycles ahead of it take 3.84 us with the
5 ns core clock of the harness.

The reference model now aborts an open pattern at an UNLOAD of one or more cycles, as the
interface specification (Unload) gives it, and ``unload_open.tam`` checks that outcome in the three
response modes. ``tb_ep_core`` checks the exact stall count around a SIGN in mid-pattern, and
``tb_endpoint`` checks the stall count in its SIGN phases. These three tests were run alone with
``scripts/run_test.sh`` and ``CTM_COVERAGE=0``, one build at a time. On the RTL of commit 20de1a2,
which has neither endpoint fix, they fail in the two known ways, and nowhere else.

.. list-table::
   :header-rows: 1

   * - testbench
     - RTL of 20de1a2, seed 1
     - with the fixes of 4584265 and e9f12cc, seeds 1, 2 and 3
   * - ``tb_ep_core``
     - ``61 passed, 3 failed``: one stall too many per SIGN in mid-pattern in three rounds of
       ``random_signs``
     - ``64 passed, 0 failed`` on each seed
   * - ``tb_endpoint``
     - ``20330 passed, 9 failed``: one stall after the SIGN between two packets at dividers 1,
       2, 4 and 6 and in ``signature intervals``, and the UNLOAD inside an open pattern neither
       aborts it nor voids its checks
     - ``20339 passed``, ``17955 passed`` and ``16878 passed``, each with 0 failed
   * - ``tb_top_sign_meet``
     - ``2665 passed, 96 failed``: every failure is at an endpoint that unloads inside an open
       pattern, whose pattern stays open, whose rest of the load is compared or compacted and
       whose LAUNCH captures
     - ``2761 passed, 0 failed`` on each seed

With both fixes, the other tests that use the reference model were run on seed 1 in the same way:
``tb_top_sign_smoke`` closed with ``167 passed, 0 failed``, ``tb_top_sign_void`` with
``574 passed, 0 failed``, ``tb_top_sign_queue`` with ``306 passed, 0 failed``,
``tb_top_sign_resets`` with ``613 passed, 0 failed``, ``tb_top_unload_pause`` with
``1738 passed, 0 failed``, ``tb_top_shift`` with ``241 passed, 0 failed``, ``tb_top_smoke`` with
``230 passed, 0 failed`` and ``tb_mem_sign`` with ``773 passed, 0 failed``. None of them sends an
UNLOAD inside an open pattern, so the model change does not reach them. Neither ``make test``
nor ``.ci/run`` nor a hunt was run with these changes, and no test was run with coverage on.

The egress now counts a response delivered at the edge that takes its last word. ``tb_tp_port``
was run alone with ``scripts/run_test.sh`` and ``CTM_COVERAGE=0``. With the egress of commit
516a961 and the new testbench it closed with ``71 passed, 5 failed`` on seed 1. The new phase
failed at the last word of a response of 8 words and of 7 words, both 200 ps after the presenting
edge and 100 ps before the taking edge, each time with the lost count one response short, and the
tester reset phase failed in the same way (lost count 20 against 21). With the egress of commit
4356b11 it closed with ``76 passed, 0 failed`` on seeds 1, 2 and 3. The testbench of 516a961,
whose receiver took each word in the middle of the tester cycle, closed with ``54 passed,
1 failed`` on that egress on each of the three seeds, because it took words that its tester reset
withdrew before the taking edge. ``tb_top_resets`` closed with ``469 passed, 0 failed`` and
``tb_top_egress_reset`` with ``377 passed, 0 failed``, both on seed 1 with ``CTM_COVERAGE=0``.
``scripts/prove_mutants.sh M014`` failed in the induction step until the miter named
``tp_out_last_q``, and then proved the row in 3 s. ``scripts/run_mutants.sh
rtl/egress/ctm_tp_egress.sv`` closed with ``4 passed, 0 failed`` (M017, M053 and M061 killed by
``tb_tp_port``, M014 proved). A copy of the egress that steps the count at the presenting edge
again fired ``delivered_only_when_taken`` in the full rate phase of ``tb_tp_port``.

With the reset-use passes added, ``make lint`` passed whole in the ``.ci/run`` of release 1.2.1.
It was first run before the endpoint drove the commit bit of ``cmd_t``, so its ``-Wall`` passes of
the two builds stopped on that bit, and the reset-use passes and slang of ``ctm_top_pin`` and
``ctm_top_mem`` were then run by hand as the Makefile gives them, and passed. A copy of the RTL with three
one-line faults then showed that the rule fails where it should: ``ctm_wby`` resetting its bypass
flop synchronously failed ``make lint-wrapper`` on ``wrstn_i``, the delivered count of
``ctm_tp_egress`` gated by ``tp_rst_ni`` failed the reset-use pass of ``ctm_top_pin`` on
``tp_rst_n``, and the read data register of ``ctm_axi_reader`` loaded only while ``axi_rst_ni``
is high failed that of ``ctm_top_mem`` on ``axi_rst_n``. These copies were never committed.
