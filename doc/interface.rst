Interface specification
=======================

Cretonne-TAM carries scan test data from a tester to up to 136 embedded cores, each on its own
clock, and returns status and unload data to the tester. The tester drives a 64-bit port at up to
300 MHz. Packets cross into the 600 MHz network clock, where the framer checks them, the sequencer
parses them and the fabric delivers them over eight branches of 17 endpoints. Each endpoint crosses
into its core's clock, pulses the core's scan chains, compares the scan-out stream with expected
values, writes the core's common registers and runs the capture handshake with the core's clock
controller. Responses travel back over the fabric and leave through the tester output port.

This document specifies what you see at the ports of the pin-fed build, ``ctm_top_pin``. Every
number that a testbench needs is given here once. Parts of the block that are not built yet are
listed at the end.

Ports
-----

Endpoint e is placed on branch ``e mod NUM_BRANCHES`` at hop ``e div NUM_BRANCHES``. With the
default sizes, ids 0 to 127 are the tiles (hops 0 to 15) and ids 128 to 135 are the heterogeneous
cores (hop 16). Per-endpoint ports are packed arrays indexed by endpoint id.

.. list-table:: Parameters
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``NUM_BRANCHES``
     - 8
     - branches of the fabric
   * - ``HOPS``
     - 17
     - endpoints per branch
   * - ``IDCODE``
     - ``32'h1C7A_0001``
     - value of the JTAG IDCODE register
   * - ``NUM_EP``
     - ``NUM_BRANCHES * HOPS``
     - number of endpoints (derived)

.. list-table:: Ports of ctm_top_pin
   :header-rows: 1

   * - port
     - width
     - direction
     - clock
     - function
   * - ``test_mode_i``
     - 1
     - in
     - static
     - scan test of the block itself: resets come straight from the pins and clock gates are
       open. Tie low in normal use.
   * - ``tck_i``, ``trst_ni``, ``tms_i``, ``tdi_i``
     - 1 each
     - in
     - TCK
     - IEEE 1149.1 test access port
   * - ``tdo_o``, ``tdo_en_o``
     - 1 each
     - out
     - TCK falling
     - test data out and its enable (high in Shift-IR and Shift-DR). TDO is low while its enable
       is low.
   * - ``tp_clk_i``, ``tp_rst_ni``
     - 1 each
     - in
     -
     - tester port clock (300 MHz) and reset
   * - ``tp_valid_i``, ``tp_data_i``
     - 1, 64
     - in
     - tp_clk
     - tester words, low 32 bits first on the packet stream
   * - ``tp_stop_o``
     - 1
     - out
     - tp_clk
     - flow control toward the tester
   * - ``tp_out_valid_o``, ``tp_out_data_o``
     - 1, 64
     - out
     - tp_clk
     - response words to the tester, low 32 bits first
   * - ``net_clk_i``, ``net_rst_ni``
     - 1 each
     - in
     -
     - network clock (600 MHz) and reset
   * - ``core_clk_i``, ``core_rst_ni``
     - NUM_EP each
     - in
     -
     - each endpoint's core clock (up to 600 MHz) and reset
   * - ``scan_en_o``
     - NUM_EP
     - out
     - core
     - scan enable
   * - ``scan_clk_o``
     - NUM_EP
     - out
     - core
     - gated core clock that shifts the scan chains
   * - ``scan_in_o``, ``scan_out_i``
     - NUM_EP x 16 each
     - out, in
     - core
     - scan-in and scan-out of chains 0 to 15
   * - ``cc_req_o``, ``cc_pulses_o``, ``cc_ack_i``
     - NUM_EP, NUM_EP x 2, NUM_EP
     - out, out, in
     - core
     - capture handshake with the core's clock controller
   * - ``common_o``
     - NUM_EP x 4 x 16
     - out
     - core
     - the four common registers of each core domain (index 0 is TILE_CTL)
   * - ``wrck_o``, ``wrstn_o``, ``select_wir_o``, ``shift_wr_o``, ``capture_wr_o``,
       ``update_wr_o``, ``transfer_dr_o``, ``wsi_o``
     - NUM_EP each
     - out
     - core
     - IEEE 1500 wrapper serial control
   * - ``wso_i``
     - NUM_EP
     - in
     - core
     - wrapper serial output

Every input of the tester port is sampled on the rising edge of ``tp_clk_i``, and every output of
the tester port and of the endpoint ports changes only after a rising edge of its clock.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - domain
     - clock
     - frequency
     - reset
   * - TCK
     - ``tck_i``
     - 50 MHz
     - ``trst_ni``
   * - tester
     - ``tp_clk_i``
     - 300 MHz
     - ``tp_rst_ni``
   * - network
     - ``net_clk_i``
     - 600 MHz
     - ``net_rst_ni``, and NET_SRST of TAM_CTRL
   * - core e
     - ``core_clk_i[e]``
     - up to 600 MHz, asynchronous to every other clock
     - ``core_rst_ni[e]``

Every reset is active low, is asserted asynchronously and is released inside the block two clock
edges after the pin rises. A queue between two domains is flushed when either side resets, and it
accepts nothing until both sides are out of reset. No port accepts a transfer while the logic behind
it is in reset. The table gives the effect of each reset asserted alone.

.. list-table::
   :header-rows: 1

   * - reset
     - effect
   * - ``trst_ni``
     - The TAP goes to Test-Logic-Reset, IR holds IDCODE and TAM_CTRL returns to zero, which
       disables the network and raises ``tp_stop_o``. A packet that the framer has partly received
       is aborted. Words already past the framer complete.
   * - ``tp_rst_ni``
     - ``tp_stop_o`` and ``tp_out_valid_o`` are held in their idle states (stop high, valid low). A
       packet that is partly received is aborted and a link error is counted. A response that was
       partly sent, or still waiting in the output queue, is dropped and counted as lost, and the
       first output word after the reset is the start of a whole response.
   * - ``net_rst_ni`` or NET_SRST
     - All network state resets, ``tp_stop_o`` is high and every counter of the root returns to
       zero. Each core side stops within two core cycles, executing only the shift cycles and
       commands that it had already taken from its queue, drops its queue and the uncommitted results of its open
       pattern, aborts the pattern and keeps its committed results and common registers. Every
       domain counts as down until its heartbeat has been seen after the reset.
   * - ``core_rst_ni[e]``
     - Endpoint e's core side resets, including its results and common registers, and the domain
       is down as described in `Domain down`_.

After any reset the framer hunts for a SYNC sequence, so every program must begin with one.

JTAG access
-----------

The TAP follows IEEE 1149.1 with all 16 states and a 4-bit instruction register. Capture-IR loads
``0001``. TDO changes on the falling edge of TCK. Test-Logic-Reset selects IDCODE.

.. list-table:: Instructions
   :header-rows: 1

   * - code
     - instruction
     - data register
   * - ``4'h1``
     - IDCODE
     - 32 bits, the ``IDCODE`` parameter
   * - ``4'h8``
     - TAM_CTRL
     - 8 bits, read and write
   * - ``4'h9``
     - TAM_STATUS
     - 32 bits, read only
   * - ``4'hF`` and every other code
     - BYPASS
     - 1 bit, captures 0

The block has no boundary register, so EXTEST, SAMPLE and PRELOAD are not provided and their codes
select BYPASS.

.. list-table:: TAM_CTRL (reset value 0)
   :header-rows: 1

   * - bits
     - name
     - function
   * - 0
     - ENABLE
     - 1 lets the tester port feed the network. Clearing it cuts the link as described in
       `Framing`_ and raises ``tp_stop_o``.
   * - 1
     - NET_SRST
     - 1 holds the network in reset, with the effect of ``net_rst_ni``
   * - 7:2
     - reserved
     - read back as written, no effect

TAM_CTRL is captured with its current value in Capture-DR and takes the shifted value in Update-DR.
The network sees a new ENABLE value at most 8 network cycles plus 2 TCK cycles after Update-DR.

.. list-table:: TAM_STATUS (captured in Capture-DR)
   :header-rows: 1

   * - bits
     - content
   * - 0
     - framer synchronized
   * - 1
     - a configuration write is outstanding
   * - 7:2
     - zero
   * - 15:8
     - packet error count, low byte
   * - 23:16
     - link error count, low byte
   * - 31:24
     - lost response count, low byte

TAM_STATUS is a quasi-static summary. A field that changes during Capture-DR can read as its old or
new value.

Tester port
-----------

Input
~~~~~

The tester presents a 64-bit word with ``tp_valid_i`` high on a rising edge of ``tp_clk_i``. The low
32 bits enter the packet stream first. The tester may pause its clock at any point, also in the
middle of a packet.

``tp_stop_o`` asks the tester to stop. After any rising edge of ``tp_clk_i`` at which ``tp_stop_o``
is high, the tester may present at most 4 more valid words until it sees ``tp_stop_o`` low again. Words presented beyond
that allowance can be dropped, and each dropped word is counted as an overflow. While ENABLE is
clear the port drops every word without counting it and ``tp_stop_o`` is high. After any reset the
tester must wait until it has seen ``tp_stop_o`` low before it sends, because a word presented
earlier can be dropped.

The port accepts one word per ``tp_clk_i`` cycle at 300 MHz and the network consumes one 32-bit word
per network cycle, so a full-rate tester is never stopped by the ingress alone. ``tp_stop_o`` rises
only when the fabric or a configuration write holds the stream.

Output
~~~~~~

The block sends one 64-bit response word with ``tp_out_valid_o`` high on a rising edge of
``tp_clk_i``, low 32 bits first. Every response starts on a 64-bit boundary. A response with an odd
number of words is followed by one all-zero idle word. A paused tester clock holds the responses in
the block without losing one. The tester must accept every word that is presented.

Packets
-------

Format
~~~~~~

A packet is a header word, ``length`` payload words and a CRC word. Responses use the same form.

.. list-table:: Header word
   :header-rows: 1

   * - bits
     - field
   * - 31:28
     - type
   * - 27:20
     - check
   * - 19:16
     - aux
   * - 15:0
     - length, the number of payload words

The check is a CRC-8 with polynomial ``x^8 + x^2 + x + 1`` and initial value zero over the 24 bits
``{type, aux, length}``, taken from the most significant bit down. For example the header of a CFG
packet with aux 0 and length 2 is ``32'h1AC0_0002`` (check ``8'hAC``), which a testbench can use to
cross-check its own implementation.

The CRC word equals zlib's ``crc32`` of the header word and the payload words, each serialized as
four bytes, least significant byte first.

.. list-table:: Packet types
   :header-rows: 1

   * - type
     - name
     - direction
   * - 0
     - idle word (never a header)
     - both
   * - 1
     - CFG
     - in
   * - 2
     - SHIFT
     - in
   * - 3
     - LAUNCH
     - in
   * - 4
     - UNLOAD
     - in
   * - 5
     - STATUS
     - in
   * - 6
     - WRAP
     - in
   * - 8
     - CFG_DONE
     - out
   * - 9
     - STATUS_RSP
     - out
   * - 10
     - UNLOAD_DATA
     - out
   * - 11
     - WRAP_DATA
     - out
   * - 12
     - ERROR
     - out
   * - 15
     - SYNC word (never a header)
     - in

Framing
~~~~~~~

The SYNC sequence is the three words ``32'hF5A5_C33C``, ``32'hFA5A_3CC3`` and ``32'hF0F0_9669`` in
that order.

While the framer is synchronized, it is at a packet boundary after each CRC word. There it drops
idle words and SYNC words and takes any other word as a header. A header whose check passes is
trusted, and the framer takes exactly ``length`` payload words and the CRC word that follow. A header
whose check fails is a header error: it produces an ERROR response and the framer starts to hunt.
A word whose check passes but whose type is 0 or 15 is also a header error. A
CRC mismatch does not lose synchronization, because the length was checked.

While hunting, the framer discards every word until it has received the complete SYNC sequence in
three consecutive words, and is then synchronized at a boundary. It hunts after every reset, after a
header error and after every cut of the link. The link is cut when the tester side resets, when TRST
is asserted and when ENABLE is cleared. A cut in the middle of a packet aborts that packet with an
ERROR response and counts a link error. A cut between packets counts a link error only.

You must place the SYNC sequence at the start of every program and after every event that makes
the framer hunt. Between packets at least one idle word is recommended so that a program can also
be read by eye, and the block never requires one. Payload words may take any value.

Packet handling
~~~~~~~~~~~~~~~

Every packet other than SHIFT has at most 63 payload words and is executed only after its CRC word
has checked. A packet whose CRC fails, whose length does not fit its type, or whose type is not
one of the six input types is discarded. Each discarded packet, each header error and each cut
packet increments the packet error count, produces one ERROR response and aborts the open pattern of
every endpoint (see `Aborts and chain-valid`_). When a packet has several faults, the ERROR code is
the first that applies in this order: cut, CRC, type, length. A cut caused by a network reset is not
counted, because the counters reset with it. A SHIFT packet streams to the endpoints before its
CRC word arrives. A SHIFT packet whose CRC fails is not executed halfway back: the endpoints discard
its compare results and abort their open patterns.

The block executes packets in arrival order. A CFG packet holds every later packet until the write
has completed and CFG_DONE has been sent.

Input packets
-------------

Endpoint masks
~~~~~~~~~~~~~~

A mask is five words. Bit j of mask word k selects endpoint ``32k + j``. Bits for ids of
``NUM_EP`` and above are ignored.

CFG
~~~

.. list-table:: CFG payload (length 2 with ALL set, 7 with ALL clear)
   :header-rows: 1

   * - word
     - bits
     - content
   * - 0
     - 31
     - ALL: write every endpoint
   * - 0
     - 7:0
     - register address
   * - 1
     - 15:0
     - value (bits 31:16 are ignored)
   * - 2 to 6
     -
     - endpoint mask, present only when ALL is clear

The write reaches every endpoint in the mask. The registers are listed in `Registers`_.

SHIFT
~~~~~

Aux holds the number of groups G in the packet, 1 to 8. The payload starts with two descriptor words
per group, in the order that sets the frame layout, and continues with frame words. The length must
be at least 2G.

.. list-table:: Descriptor words of group k
   :header-rows: 1

   * - word
     - bits
     - field
   * - 2k
     - 31:16
     - N, the number of words that the group has in this packet
   * - 2k
     - 15:8
     - W, the group's words per frame, 1 to 255
   * - 2k
     - 7
     - pattern start: the group's first word in this packet starts a new pattern
   * - 2k
     - 6
     - pattern end: the group's last word in this packet ends its pattern
   * - 2k
     - 3:0
     - group id
   * - 2k + 1
     - 15:0
     - pattern id, which the group's compare results report

See `Shift layout`_ for the frame words.

LAUNCH
~~~~~~

.. list-table:: LAUNCH payload (length 1)
   :header-rows: 1

   * - bits
     - field
   * - 17:16
     - capture pulses, 1 to 3
   * - 15:0
     - group mask: bit g selects group id g

UNLOAD
~~~~~~

.. list-table:: UNLOAD payload (length 1)
   :header-rows: 1

   * - bits
     - field
   * - 23:16
     - endpoint id
   * - 15:0
     - cycles to shift out

STATUS
~~~~~~

.. list-table:: STATUS payload (length 1 with ALL set, 6 with ALL clear)
   :header-rows: 1

   * - word
     - bits
     - content
   * - 0
     - 31
     - ALL: query every endpoint
   * - 0
     - 30
     - ROOT: the root answers too
   * - 0
     - 7:0
     - query tag
   * - 1 to 5
     -
     - endpoint mask, present only when ALL is clear

Every selected endpoint answers with exactly one STATUS_RSP, and the root answers with one more when
ROOT is set.

WRAP
~~~~

Word 0 holds the endpoint id in bits 7:0. The length is 1 to 63. The wrapper operations that follow
are not built yet (see `Not built yet`_). A WRAP packet is checked and framed like any other control
packet and has no further effect.

Registers
---------

CFG writes reach two kinds of registers. Common registers sit in each core domain and are written in
order with the endpoint's other commands. Endpoint registers sit on the network side and take effect
at once. Addresses not listed are ignored and complete at once.

.. list-table:: Registers
   :header-rows: 1

   * - address
     - name
     - kind
     - reset
     - content
   * - ``8'h00``
     - TILE_CTL
     - common
     - 0
     - 16 bits, on ``common_o[e][0]``
   * - ``8'h01`` to ``8'h03``
     - COMMON1 to COMMON3
     - common
     - 0
     - 16 bits, on ``common_o[e][1]`` to ``common_o[e][3]``
   * - ``8'h04``
     - CLEAR
     - common
     -
     - any write clears the committed results and the counts of status words 0 to 3
   * - ``8'h10``
     - EP_GROUP
     - endpoint
     - 0
     - bit 4 MEMBER, bits 3:0 group id
   * - ``8'h11``
     - EP_SHAPE
     - endpoint
     - 0
     - bits 15:8 divider (1 to 255), bit 5 compare, bits 4:0 chains (1 to 16)
   * - ``8'h12``
     - EP_LENGTH
     - endpoint
     - 0
     - pattern length in shift cycles (1 to 65535)
   * - ``8'h13``
     - EP_TIMEOUT
     - endpoint
     - 256
     - heartbeat timeout in network cycles

A common register changes after every command queued ahead of the write has executed, so a write
that follows a SHIFT and a LAUNCH lands after the capture. A write to EP_GROUP, EP_SHAPE or
EP_LENGTH while the endpoint has a pattern open aborts that pattern. A divider or chain count of 0
behaves as 1, and a chain count above 16 behaves as 16.

Shift layout
------------

The frame words follow the descriptors. With F the sum of the W values of the listed groups, payload
word i (counted from the first word after the descriptors) belongs to the group whose slot range
holds ``i mod F``. Group k owns slots ``[o_k, o_k + W_k)``, where ``o_k`` is the sum of the W values
of the groups listed ahead of it. Once group k has received its N words in this packet, its further
slots carry padding, whose value is ignored. The packet may end in the middle of a frame. An endpoint
takes part in a group when its EP_GROUP has MEMBER set and the same group id.

Within its words a group's bits are packed from bit 0 upward, in shift order. Each shift cycle takes
the stimulus bits of chains 0 to ``chains - 1``, then the expected bits of the same chains, then the
mask bits, when compare is on, so a cycle needs ``3 x chains`` bits with compare and ``chains``
bits without. Cycles straddle word boundaries and packet boundaries.

A pattern is ``EP_LENGTH`` shift cycles. It starts on a word boundary, in a packet whose descriptor
has pattern start set, and the bits after its last cycle up to the end of its last word are padding.
A pattern can span several packets, and the next packet of the group continues where the last one
stopped. At most one pattern of a group is in one packet, because a launch separates patterns.

Endpoint operation
------------------

Scan shifting
~~~~~~~~~~~~~

While a pattern is open, ``scan_en_o`` is high. Each shift cycle drives ``scan_in_o`` from a flop on
a rising edge of the core clock, and one core cycle later ``scan_clk_o`` carries one pulse. The
endpoint samples ``scan_out_i`` on the core clock edge that carries the pulse, so for a chain whose
scan-in enters flop 0 and whose scan-out is the last flop, the first sample of a load is the last
flop's captured value. Consecutive pulses are at least ``divider`` core cycles apart. The endpoint
fires a pulse only for a shift cycle whose data it has received. A pulse slot of an open pattern at
which the data has not arrived is a stall: no pulse fires and the stall is counted.

The endpoint holds the first pulse of each pattern until its queue holds the rest of the pattern or
is nearly full (31 of its 32 entries), until a command other than shift data is at the head of its
queue, or until its queue has not grown for 64 core cycles. This keeps a faster tile from draining
its queue ahead of slower tiles on the same broadcast lane. Stalls are counted only after the first
pulse of a pattern.

Compare
~~~~~~~

With compare on, each shift cycle checks the sampled scan-out bit of every chain below ``chains``
against its expected bit where its mask bit is 1. A mismatch is a failing bit. Results accumulate as
pending for the current packet. The END of a SHIFT packet whose CRC checks commits the pending
results of every endpoint.

.. list-table:: Committed results
   :header-rows: 1

   * - result
     - rule
   * - fail
     - sticky, set by any committed failing bit
   * - fail count
     - failing bits, 16 bits, saturating
   * - first failing pattern
     - pattern id of the load in which the first committed failing bit was seen (the response
       compared in a load belongs to the pattern captured before it)
   * - first failing cycle
     - shift cycle of that bit within its pattern, counted from 0
   * - first failing channel
     - lowest failing chain in that cycle
   * - stalls
     - stall count, 16 bits, saturating
   * - aborts
     - aborted patterns, 16 bits, saturating
   * - unchecked
     - loads whose compares were suppressed, 16 bits, saturating

Aborts and chain-valid
~~~~~~~~~~~~~~~~~~~~~~

A SHIFT packet whose CRC fails, and every other discarded packet or framing error, aborts the open
pattern of every endpoint, whether or not its group was in the packet. A pattern is also aborted by a
write to its endpoint's group registers, by a network reset and when its domain goes down. An aborted
pattern's pending results are discarded, its further data and its launch are skipped until the next
pattern start of its group, and the abort is counted. A write to a group register when no pattern is
open counts no abort.

A pattern is open from its pattern start until its launch or its abort, so a pattern that has been
completely loaded but not launched is still open. Each endpoint keeps a chain-valid flag. It is
cleared by every abort (also when no pattern is open), every reset, loss of domain, unload and write
to EP_GROUP, EP_SHAPE or EP_LENGTH, and set only by the launch of a pattern that was completely
loaded and whose packets all checked. A load with compare on that starts while the flag is clear
has its compares suppressed and counts as unchecked when it starts, because the chains do not hold a
captured response. A load with compare off never counts as unchecked.

Launch and capture
~~~~~~~~~~~~~~~~~~

A LAUNCH selects groups. Each endpoint in a selected group, once every earlier command has executed,
lowers ``scan_en_o``, drives ``cc_pulses_o`` with the pulse count and raises ``cc_req_o`` one core
cycle later. The clock controller fires the capture pulses and then raises ``cc_ack_i``. The endpoint
lowers ``cc_req_o``, and the controller lowers ``cc_ack_i``. ``cc_pulses_o`` is stable while
``cc_req_o`` is high. No scan pulse fires during a launch. ``scan_en_o`` rises again at the next
pattern start.

Unload
~~~~~~

An UNLOAD makes one endpoint shift its chains for the given number of cycles with stimulus 0, at its
divider, with ``scan_en_o`` high, and return the sampled scan-out bits. Each cycle contributes the
bits of chains 0 to ``chains - 1``, packed from bit 0 upward across words, and the last word is padded
with zeros. The data returns in UNLOAD_DATA responses of at most five data words each. Unload
shifting waits while the response path is full, so no bit is lost.

Broadcast configuration
-----------------------

A CFG write to a common register is pushed into the command queue of every selected endpoint whose
domain is up. The core side writes the register when the write reaches the head of its queue. The
write is complete when every selected endpoint has executed it, and incomplete when any selected
endpoint missed it because its domain was down at the time or went down before the write was
acknowledged. A write that a core executed just before its clock stopped is still reported missed,
because the network cannot tell. A write that was missed never lands later. Endpoints outside the
mask are not touched, and endpoint registers complete at once.

Either way the root sends one CFG_DONE and then releases the stream. A write to an endpoint
register takes effect on the network side even while the endpoint's domain is down, and it is never
missed. The missed flag of an endpoint's status tells whether the last CFG packet, whatever its
register and whether or not it selected the endpoint, was missed at that endpoint. With the targeted queues empty,
a write to all 136 domains completes within 64 network cycles plus 4 cycles of the slowest running
core clock, measured from the CFG word's CRC to CFG_DONE leaving the egress. Behind queued shift
data it completes when the slowest queue has drained to it.

Domain down
-----------

A core domain is down while its reset is asserted, when its core side has not shown life for
``EP_TIMEOUT`` network cycles (its clock has stopped or runs below the rate the timeout covers; the
default covers core clocks down to 10 MHz), and after a network reset until it has shown life. While
its domain is down an endpoint drops the commands addressed to it and counts them in the dropped
count, aborts its open pattern, reports broadcast writes as missed and answers status queries with
the domain-down code. Queries that were outstanding when the domain went down are answered with the
domain-down code, so every query gets exactly one answer. Shift data addressed to a down endpoint
never stalls the other endpoints. The domain comes back up when its reset has been released and its
clock runs again, and the endpoint then waits for its group's next pattern start.

Responses
---------

Every response has a header, a source word, data words and a CRC, and is at most 8 words long. The
header's length counts the source word and the data words.

.. list-table:: Source word
   :header-rows: 1

   * - bits
     - field
   * - 31:16
     - sequence: the query tag, the chunk number or the error count, by type
   * - 15:8
     - code, by type
   * - 7:0
     - source: the endpoint id, or ``8'hFF`` for the root

.. list-table:: Responses
   :header-rows: 1

   * - response
     - sequence
     - code
     - data words
   * - CFG_DONE
     - write tag, 1 for the first CFG packet after reset and incremented for every further one
     - 0 complete, 1 incomplete
     - one: bits 23:16 register address, bits 15:8 first missed endpoint id (``8'hFF`` for none),
       bits 7:0 number of missed endpoints
   * - ERROR
     - packet error count after this error
     - 1 header check, 2 CRC, 3 length, 4 type, 5 cut
     - one: the header word of the failed packet (for a header error, bits 31:8 of the bad word and
       the code in bits 7:0)
   * - STATUS_RSP from an endpoint
     - query tag
     - 0 normal, 1 domain down
     - five, below
   * - STATUS_RSP from the root
     - query tag
     - 0
     - five, below
   * - UNLOAD_DATA
     - chunk number, from 0 for each unload
     - 1 on the last chunk, else 0
     - one to five unload data words

.. list-table:: Endpoint status words
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 31:16
     - fail count
   * - 0
     - 4
     - a pattern is open
   * - 0
     - 3
     - chain-valid
   * - 0
     - 2
     - the last broadcast write was missed here
   * - 0
     - 1
     - domain down
   * - 0
     - 0
     - fail
   * - 1
     - 31:16
     - first failing cycle
   * - 1
     - 15:0
     - first failing pattern
   * - 2
     - 31:16
     - stalls
   * - 2
     - 3:0
     - first failing channel
   * - 3
     - 31:16
     - unchecked loads
   * - 3
     - 15:0
     - aborts
   * - 4
     - 15:0
     - dropped commands while down

A domain-down answer has zeros in every field that the core side holds.

.. list-table:: Root status words
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 31:16
     - link errors
   * - 0
     - 15:0
     - packet errors
   * - 1
     - 31:16
     - header errors
   * - 1
     - 15:0
     - lost responses
   * - 2
     - 31:16
     - overflow words
   * - 2
     - 7:0
     - tag of the last CFG write
   * - 3
     - 16
     - the last CFG write completed
   * - 3
     - 15:8
     - first missed endpoint id of the last CFG write
   * - 3
     - 7:0
     - missed count of the last CFG write
   * - 4
     - 31:0
     - words accepted by the framer since reset, idle and SYNC words included (wraps)

The counts in words 0 to 2 saturate at their maximum. Word 4 lets you measure the payload
efficiency of a program in the field.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - a CFG write to a common register behind queued shift data or a launch
     - lands after them, in queue order
   * - two CFG packets
     - the second starts after CFG_DONE of the first
   * - any packet after a CFG packet
     - held until CFG_DONE of the CFG has been sent
   * - a write to EP_GROUP, EP_SHAPE or EP_LENGTH during an open pattern
     - takes effect at once and aborts the pattern
   * - a CLEAR behind a SHIFT whose END commits results
     - in queue order: the commit happens first and is then cleared
   * - two STATUS queries to one endpoint
     - answered in order, each exactly once
   * - responses of different endpoints
     - the order between endpoints is free; each endpoint's responses leave in the order of its
       commands
   * - root responses (CFG_DONE, ERROR, root STATUS_RSP)
     - leave in packet order among themselves; their order against endpoint responses is free
   * - a query to a domain that goes down before it answers
     - answered once, with the domain-down code
   * - a CFG write to a domain that goes down before it acknowledges
     - reported missed, and the write never lands afterwards
   * - a LAUNCH for a group whose pattern is aborted
     - skipped by that group's endpoints
   * - an UNLOAD while the tester output is paused
     - unload shifting waits, and once the endpoint's queue is full the stream stops too, so you
       must send nothing further to that endpoint until its unload data has been read
   * - a tester reset during a response
     - that response is lost and counted, and output restarts with a whole response

Performance
-----------

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - ingress bandwidth
     - one 64-bit word per 300 MHz tester cycle, one 32-bit word per 600 MHz network cycle
   * - shift rate
     - one pulse per ``divider`` core cycles, up to 200 MHz for a full-size fabric
   * - payload efficiency target
     - at least 94 % of all words accepted by the framer, idle and SYNC words included, are
       stimulus, expected or mask bits, over a mixed pattern set with 128 tiles in broadcast and
       four cores shifting
   * - stall target
     - zero stalls with 128 tiles shifting 16 chains at 200 MHz (clocks within 0.5 % of nominal,
       random phase) and four cores shifting 4 chains at 100 MHz, with the tester at full rate
   * - broadcast write target
     - 64 network cycles plus 4 cycles of the slowest running core domain

Not built yet
-------------

The 1500 wrapper controller is not built. ``wrstn_o`` is held low, so a wrapper stays in reset and
its core in functional mode, and every other wrapper output is low. WRAP packets are checked and have
no further effect, and no WRAP_DATA response is sent. The memory-fed build is not built. When it is,
a network reset will keep the AXI transaction state on the interconnect's reset, complete open write
bursts with their strobes low and drain outstanding read data before it takes a new descriptor.
