Interface specification
=======================

Cretonne-TAM carries scan test data from a tester to up to 136 embedded cores, each on its own
clock, and returns status and unload data to the tester. The tester drives a 64-bit port at up to
300 MHz. Packets cross into the 600 MHz network clock, where the framer checks them, the run-length
decoder expands compressed shift packets, the sequencer parses them and the fabric delivers them
over eight branches of 17 endpoints. Each endpoint crosses into its core's clock, pulses the core's
scan chains, compares the scan-out stream with expected values or compacts it into a signature,
writes the core's common registers, drives the IEEE 1500 wrapper placed around the core and runs the
capture handshake with the core's clock controller. Responses travel back over the fabric and leave
through the tester output port.

This document specifies what you see at the ports of the pin-fed build, ``ctm_top_pin``, and of
the memory-fed build, ``ctm_top_mem``, which differs only in how packets arrive and responses leave
(see `Memory-fed build`_). Every number that a testbench needs is given here once.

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
edges after the pin rises. With ``test_mode_i`` high, every reset inside the block follows its pin
at once in both directions. A queue between two domains is flushed when either side resets, and it
accepts nothing until both sides are out of reset. No port accepts a transfer while the logic behind
it is in reset. The table gives the effect of each reset asserted alone.

.. list-table::
   :header-rows: 1

   * - reset
     - effect
   * - ``trst_ni``
     - The TAP goes to Test-Logic-Reset, IR holds IDCODE and TAM_CTRL returns to zero, which
       disables the network and raises ``tp_stop_o``. The network sees ENABLE low within 5 network
       cycles of TRST falling, however short the TRST pulse. A packet that the framer has partly received
       is aborted. Words already past the framer complete. Words that the tester port has accepted
       and the framer has not yet taken are dropped with the cut and never answered, so a packet
       counts as sent only once the framer has taken its CRC word.
   * - ``tp_rst_ni``
     - ``tp_stop_o`` and ``tp_out_valid_o`` are held in their idle states (stop high, valid low). A
       packet that is partly received is aborted and a link error is counted. A response that was
       partly sent, or still waiting in the output queue, is dropped and counted as lost, and the
       first output word after the reset is the start of a whole response. A response counts as
       sent only once the rising edge of ``tp_clk_i`` that takes its last word has passed with
       ``tp_rst_ni`` high, so a reset that lowers ``tp_out_valid_o`` under the last word counts
       it as lost. No root counter is cleared, so the overflow count keeps its value.
   * - ``net_rst_ni`` or NET_SRST
     - All network state resets, ``tp_stop_o`` is high and every counter of the root returns to
       zero. Each core side stops within two core cycles, executing only the shift cycles and
       commands that it had already taken from its queue, drops its queue and the uncommitted results of its open
       pattern, aborts the pattern and keeps its committed results and common registers. Every
       domain counts as down until its heartbeat has been seen after the reset. The TAP and
       TAM_CTRL keep their state, TAM_STATUS reads the reset values of its sources, and after
       ``net_rst_ni`` rises the network takes ENABLE from TAM_CTRL again within 8 network cycles.
       The output queue is emptied, and a response that the tester port is sending is cut off
       after whole words, as described in `Output`_. Words of a SHIFT packet that the framer has
       taken and that no core side has taken from its queue are dropped with the network state, so
       a pattern start of a packet cut by a network reset may or may not count an unchecked load
       and an abort.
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

TAM_CTRL is captured with its current value in Capture-DR and takes the shifted value at the
rising edge of ``tck_i`` that leaves Update-DR.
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

TAM_STATUS is a quasi-static summary. Capture-DR takes all 32 bits from one value that the network
held at most 10 TCK cycles earlier while TCK runs, so a field that changes reads as its old or its
new value and never as a mix of the two. In the first 9 TCK cycles after TCK resumes from a stop,
TAM_STATUS can still show a value from before the stop.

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
per network cycle, so a full-rate tester is never stopped by the ingress alone. Outside resets and
with ENABLE set, ``tp_stop_o`` rises only when the fabric, a configuration write or the run-length
decoder holds the stream. The decoder
holds its input while a REPEAT runs and its input buffer is full (see `RLSHIFT`_), so a full-rate
tester sees ``tp_stop_o`` during long REPEATs even with the fabric idle.

Output
~~~~~~

The block sends one 64-bit response word with ``tp_out_valid_o`` high on a rising edge of
``tp_clk_i``, low 32 bits first. Every response starts on a 64-bit boundary. A response with an odd
number of words is followed by one all-zero idle word. ``tp_out_data_o`` is zero while
``tp_out_valid_o`` is low. A paused tester clock holds the responses in the block without losing
one. The tester must accept every word that is presented.

While responses are waiting, the port sends one word at every ``tp_clk_i`` edge. A word that finds
the output queue empty is presented at the fourth rising edge of ``tp_clk_i`` after the network
clock edge that completes its 64-bit entry (the edge that accepts its high half, or the last word
of a response), or at the fifth when the write pointer's synchronizer needs one more edge. In a
zero-delay simulation it is always the fourth. Two of these edges cross the queue's write pointer
into the tester clock, one reads the entry into a holding register and one presents it. The
holding register keeps every word back for one tester cycle, so that a word that a network reset
could have torn while it was read is never presented.

A network reset (``net_rst_ni`` low, or NET_SRST set) empties the output queue at once. It asserts
when ``net_rst_ni`` falls, or for NET_SRST at the rising edge of ``tck_i`` at which TAM_CTRL takes
the value with NET_SRST set. Of a response that was being sent at that moment you receive zero or
more further 64-bit words, each whole and exactly as it would have been sent without the reset, and
then no further word of it. Responses still waiting in the block are dropped.

``tp_out_valid_o`` is low after the second rising edge of ``tp_clk_i`` that follows the assertion.
When the reset asserts more than a setup time before the first of these edges, as it always does in
a zero-delay simulation, ``tp_out_valid_o`` is already low after the first edge. Otherwise that first
edge can present one more whole word. ``tp_out_valid_o`` then stays low until the block presents the
header word of a whole response that the network sent after the reset, in the low half of the first
word with ``tp_out_valid_o`` high. The tester drives the reset, so it must discard the part of a
response that it holds when it asserts the reset and start parsing again at that header. A response
cut by a network reset is not counted as lost, because the lost response count restarts from zero
with the rest of the network.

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
   * - 7
     - SIGN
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
   * - 13
     - SIGN_RSP
     - out
   * - 14
     - RLSHIFT
     - in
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

Every packet other than SHIFT and RLSHIFT has at most 63 payload words and is executed only after
its CRC word has checked. A packet whose CRC fails, whose length does not fit its type, or whose
type is not one of the eight input types is discarded, and so is an RLSHIFT whose encoding is bad.
Each discarded packet, each header error and each cut packet increments the packet error count,
produces one ERROR response and aborts the open pattern of every endpoint (see `Aborts and
chain-valid`_). When a packet has several faults, the ERROR code is the first that applies in this
order: cut, CRC, type, length, encoding. A cut caused by a network reset is not counted, because the
counters reset with it. A SHIFT packet streams to the endpoints before its CRC word arrives. A SHIFT
packet whose CRC fails is not executed halfway back: the endpoints discard its compare results and
abort their open patterns. An RLSHIFT packet is expanded into the SHIFT packet that it encodes and
then handled as that SHIFT, except that its header has a length rule of its own and every ERROR
names the RLSHIFT header (see `RLSHIFT`_).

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
ROOT is set. An endpoint's answer gives its results and counts as they stand when its core side
executes the STATUS in queue order. A stall that is counted while the answer waits to be sent
appears in the next answer.

WRAP
~~~~

A WRAP packet carries a list of wrapper operations for one endpoint. Word 0 holds the endpoint id in
bits 7:0, and the operations follow from word 1. The length is 1 to 63. Each operation is one word,
and WIR and WDR are followed by ``ceil(N / 32)`` data words that hold the N bits to shift in, bit 0
first, packed from bit 0 upward.

.. list-table:: Operation word
   :header-rows: 1

   * - bits
     - field
   * - 31:28
     - operation, below
   * - 16
     - WIR select for UPDATE and CAPTURE: 1 acts on the WIR, 0 on the data register that the
       instruction selects
   * - 15:0
     - N, the number of bits for WIR and WDR (0 shifts nothing and takes no data words)

.. list-table:: Operations
   :header-rows: 1

   * - code
     - operation
     - effect on the wrapper
   * - 0
     - RESET
     - ``wrstn_o`` low for at least 2 core cycles, no WRCK pulse
   * - 1
     - WIR
     - N WRCK pulses with ``select_wir_o`` and ``shift_wr_o`` high
   * - 2
     - WDR
     - N WRCK pulses with ``shift_wr_o`` high and ``select_wir_o`` low
   * - 3
     - UPDATE
     - one WRCK pulse with ``update_wr_o`` high and ``select_wir_o`` equal to the WIR select bit
   * - 4
     - CAPTURE
     - one WRCK pulse with ``capture_wr_o`` high and ``select_wir_o`` equal to the WIR select bit
   * - 5
     - TRANSFER
     - one WRCK pulse with ``transfer_dr_o`` high and ``select_wir_o`` low

Codes 6 to 15 are skipped. They take no data words and change no output. When the data words of the
last operation run past the end of the packet, the missing bits are shifted in as zeros. Every WRAP
packet is answered with WRAP_DATA responses (see `Responses`_), and exactly one of them is marked
final. A WRAP packet for an endpoint id of ``NUM_EP`` or above reaches no endpoint and is not
answered.

SIGN
~~~~

A SIGN closes the signature interval of the selected groups and opens the next one (see
`Signature compaction`_). It selects groups like a LAUNCH: an endpoint takes it when its EP_GROUP
has MEMBER set and the mask bit of its group id is set. The header's aux field is ignored.

.. list-table:: SIGN payload (length 3)
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 31
     - CHECK: compare the signature with the expected signature
   * - 0
     - 30
     - REPORT: answer with a SIGN_RSP
   * - 0
     - 15:0
     - group mask: bit g selects group id g
   * - 1
     - 15:0
     - signature id, which SIGN_RSP and the first failure report
   * - 2
     - 31:0
     - expected signature

Every endpoint that takes a SIGN with REPORT set answers with exactly one SIGN_RSP. A SIGN with
both flags clear only opens a new interval.

RLSHIFT
~~~~~~~

An RLSHIFT packet carries a SHIFT packet whose frame words are coded as run-length tokens, so that
long runs of equal words, such as zero fill or the mask bits of signature mode, take few words on
the tester port. The run-length decoder, placed between the framer and the sequencer, expands it. An
RLSHIFT delivers to the endpoints exactly the SHIFT packet that it encodes: the same descriptors,
the same frame words in the same order and the same verdict. The endpoints cannot tell the two
apart, and the lane carries every expanded word.

The header has type 14. Aux holds the number of groups G of the encoded SHIFT, 1 to 8, and the
length is the number of payload words as sent, at least 1 + 2G. The framer frames the packet and
checks its CRC word over the header and the payload as sent, as for every packet. The frame words
of the encoded SHIFT are called the body below, and there are B = E - 2G of them.

.. list-table:: RLSHIFT payload
   :header-rows: 1

   * - word
     - bits
     - content
   * - 0
     - 31:16
     - reserved, must be 0
   * - 0
     - 15:0
     - E, the payload length of the encoded SHIFT packet, at least 2G
   * - 1 to 2G
     -
     - the descriptor words of the encoded SHIFT packet, unchanged
   * - 2G + 1 to the last
     -
     - tokens, which expand to the B body words

A token is a control word, followed in a LITERAL by its literal words.

.. list-table:: Control word
   :header-rows: 1

   * - bits
     - field
   * - 31:30
     - operation: 0 LITERAL, 1 REPEAT. Codes 2 and 3 are invalid.
   * - 29:21
     - reserved, must be 0
   * - 20:16
     - distance less one, for a REPEAT (distance 1 to 32). Must be 0 in a LITERAL.
   * - 15:0
     - count less one (count 1 to 65,536)

.. list-table:: Operations
   :header-rows: 1

   * - operation
     - body words produced
     - words after the control word
   * - LITERAL
     - the count words that follow the control word, as they are
     - count
   * - REPEAT
     - count words, each equal to the body word that lies distance places before it in the body
     - none

A literal word may take any value, also that of a control word or of an idle word. With distance 1 a
REPEAT is a run of one word. The count may exceed the distance, so a REPEAT of distance F repeats
the last F words, for example the last frame of the interleaved groups, as often as the count
requires. A distance counts body words only. The descriptors are not part of the body, and the body
starts empty at every RLSHIFT, so no packet refers to another and a REPEAT can reach back at most as
far as the body words that the tokens ahead of it have produced.

The decoder passes the header word on unchanged, drops word 0 and passes the descriptor words. It
then passes the body words as it expands them, and finally the CRC word, unchanged. The sequencer
handles type 14 as it handles a SHIFT: it sends the encoded SHIFT to the endpoints, takes the end
of the packet from the CRC word or from a cut rather than from the length, and replaces the CRC word
with the END. An RLSHIFT is good when its tokens expand to exactly B body words, the last token
ends with the last payload word and the CRC word checks. Its END then commits the results as the
END of the encoded SHIFT would. With E = 2G the body is empty and a good RLSHIFT has no token.
Because E is at most 65,535, a body holds at most 65,533 words, so a count of 65,534 or more always
runs past B. A SHIFT whose RLSHIFT would need a length above 65,535 words must be sent plain.

Example
^^^^^^^

The RLSHIFT below encodes one group (G = 1) with E = 16, so B = 14. It uses both operations, a
REPEAT of distance 2 whose count exceeds its distance, and a run of one word. Its header check is
``8'h93`` and its CRC word is zlib's ``crc32`` of the 11 words above it.

.. list-table:: RLSHIFT as sent
   :header-rows: 1

   * - word
     - value
     - content
   * - header
     - ``32'hE931_000A``
     - type 14, check ``8'h93``, G = 1, length 10
   * - 0
     - ``32'h0000_0010``
     - E = 16
   * - 1
     - ``32'h000E_02C3``
     - descriptor: N = 14, W = 2, pattern start, pattern end, group 3
   * - 2
     - ``32'h0000_0007``
     - descriptor: pattern id 7
   * - 3
     - ``32'h0000_0001``
     - LITERAL, count 2
   * - 4
     - ``32'h1111_1111``
     - literal word A
   * - 5
     - ``32'h2222_2222``
     - literal word B
   * - 6
     - ``32'h4001_0006``
     - REPEAT, distance 2, count 7
   * - 7
     - ``32'h0000_0000``
     - LITERAL, count 1
   * - 8
     - ``32'hC0C0_C0C0``
     - literal word C
   * - 9
     - ``32'h4000_0003``
     - REPEAT, distance 1, count 4
   * - CRC
     - ``32'hD9B4_D269``
     -

The tokens expand to the body A B A B A B A B A C C C C C. The decoder outputs the header
``32'hE931_000A``, the two descriptor words, the 14 body words and the CRC word ``32'hD9B4_D269``,
and the endpoints receive exactly what they receive from the SHIFT packet below, whose header check
is ``8'h58``.

.. list-table:: Encoded SHIFT packet
   :header-rows: 1

   * - word
     - value
     - produced by RLSHIFT word
   * - header
     - ``32'h2581_0010``
     - (type 2, G = 1, length 16)
   * - 0
     - ``32'h000E_02C3``
     - 1
   * - 1
     - ``32'h0000_0007``
     - 2
   * - 2
     - ``32'h1111_1111``
     - 4
   * - 3
     - ``32'h2222_2222``
     - 5
   * - 4 to 10
     - ``32'h1111_1111``, ``32'h2222_2222``, ``32'h1111_1111``, ``32'h2222_2222``,
       ``32'h1111_1111``, ``32'h2222_2222``, ``32'h1111_1111``
     - 6
   * - 11
     - ``32'hC0C0_C0C0``
     - 8
   * - 12 to 15
     - ``32'hC0C0_C0C0`` four times
     - 9
   * - CRC
     - ``32'h140D_3F3C``
     -

Faults
^^^^^^

An RLSHIFT has a length error when G is outside 1 to 8, when its length is below 1 + 2G or when E
is below 2G. Without a length error it has an encoding error in each of these cases:

* bits 31:16 of word 0 are not all 0
* a control word has operation 2 or 3, a reserved bit set, or a LITERAL with distance bits set
* a REPEAT's distance exceeds the number of body words produced ahead of it
* a token's count exceeds the number of body words still missing, which includes every token that
  follows the B-th body word
* the CRC word arrives before B body words have been produced, for example in the middle of a
  LITERAL

At the first fault the decoder stops its output. No word of the packet leaves it after the words
that the table gives, and the decoder discards the rest of the payload up to the CRC word or the
cut. The words that reach the endpoints are those that the table gives, also when the CRC word
fails, and a cut ends them where it falls (see `Where requests meet`_). The ERROR code is the first
of cut, CRC, length and encoding that applies (see `Packet handling`_, where type 14 never fails
the type check), so a failing CRC word gives
code 2 and a cut gives code 5 whatever the tokens hold.

.. list-table:: Faults of an RLSHIFT
   :header-rows: 1

   * - fault
     - code with a good CRC
     - words that reach the endpoints
   * - G outside 1 to 8, or a length below 1 + 2G
     - 3
     - none, because the packet is discarded at its header
   * - E below 2G
     - 3
     - none after the header: the SHIFT starts and is closed at once
   * - bits 31:16 of word 0 set
     - 6
     - none after the header, as for E below 2G
   * - a control word with operation 2 or 3, a reserved bit set, LITERAL distance bits set, or a
       REPEAT distance beyond the body produced so far
     - 6
     - the descriptors and the body words of the tokens ahead of it. No word of the faulty token
       leaves, whatever its count.
   * - a count beyond the body words still missing, with no fault in the control word
     - 6
     - the descriptors, the body words of the tokens ahead of it and the faulty token's words up
       to the B-th body word. Of a LITERAL only the words that arrive ahead of the CRC word leave.
   * - the CRC word before B body words
     - 6
     - the descriptors and every body word that the words ahead of the CRC word produce, the
       literal words of a LITERAL that the CRC word cuts short included

A faulty RLSHIFT is discarded. It produces one ERROR response, whose data word is the RLSHIFT header
as sent, counts one packet error, and makes every endpoint discard the packet's compare results and
abort its open pattern, as a SHIFT whose CRC fails does. So the lane never carries more body words
than the B that word 0 announces, at most 65,533, also when a link error corrupts E.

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
     - any write clears the committed results and the counts of status words 0 to 3. An
       endpoint whose domain is up when the CLEAR reaches it also clears its missed check count.
       The MISR and the void flag keep their values.
   * - ``8'h10``
     - EP_GROUP
     - endpoint
     - 0
     - bit 4 MEMBER, bits 3:0 group id
   * - ``8'h11``
     - EP_SHAPE
     - endpoint
     - 0
     - bits 15:8 divider (1 to 255), bits 6:5 response mode (0 off, 1 compare, 2 signature,
       3 signature unmasked), bits 4:0 chains (1 to 16)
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
the stimulus bits of chains 0 to ``chains - 1`` first, followed by the bits that the response mode
of EP_SHAPE adds for the same chains. Cycles straddle word boundaries and packet boundaries.

.. list-table:: Bits of one shift cycle
   :header-rows: 1

   * - response mode
     - bits in order
     - bits per cycle
   * - off
     - stimulus
     - ``chains``
   * - compare
     - stimulus, expected, mask
     - ``3 x chains``
   * - signature
     - stimulus, mask
     - ``2 x chains``
   * - signature unmasked
     - stimulus
     - ``chains``

A pattern is ``EP_LENGTH`` shift cycles. It starts on a word boundary, in a packet whose descriptor
has pattern start set, and the bits after its last cycle up to the end of its last word are padding.
A pattern can span several packets, and the next packet of the group continues where the last one
stopped. At most one pattern of a group is in one packet, because a launch separates patterns.

The forward lane advances for all endpoints at once, so it moves at the pace of whichever group's
command queue is full. To shift without stalls, you must give every group a share of each packet
that matches its consumption. Set each group's N to the words that it shifts over the packet's
period, which is the shift time of the widest group's words in the packet plus, in the packet that
ends that group's pattern, its launch gap, and carry the rounding remainder to the next packet. Set
W in the same proportion. A group whose pattern ends within the packet has fewer words than its
share. End that packet where the group's last word is due and continue the other groups in the next
packet, because the group's words would otherwise be spread over the whole packet and arrive slower
than it shifts. Start the next pattern of the group with no remainder carried over, since it does
not shift between its patterns.

Endpoint operation
------------------

Scan shifting
~~~~~~~~~~~~~

While a pattern is open, ``scan_en_o`` is high. Each shift cycle drives ``scan_in_o`` from a flop on
a rising edge of the core clock, and one core cycle later ``scan_clk_o`` carries one pulse. The
endpoint samples ``scan_out_i`` on the core clock edge that carries the pulse, so for a chain whose
scan-in enters flop 0 and whose scan-out is the last flop, the first sample of a load is the last
flop's captured value. After the first pulse of a pattern its pulse slots follow every ``divider``
core cycles. The endpoint fires a pulse only for a shift cycle whose data it has received. From the
first pulse of a pattern until its last shift cycle has been pulsed, or until the launch or abort
that closes a pattern not fully shifted, every pulse slot at which no pulse fires is a stall and is
counted (the slot in which the closing command executes included), whether the data has not arrived or a command ahead of it in the queue (a CFG, STATUS,
SIGN or WRAP) holds it back. Two consecutive pulses of one pattern that are g core cycles apart
therefore have ``g / divider - 1`` stalls between them. The END of a SHIFT packet takes no pulse
slot while the pattern's next data is queued behind it, so a pattern that continues in the next
packet shifts on without a gap when that packet's data has arrived. An END queued on its own in
the middle of a load (see `Compare`_) takes one core cycle. It is queued only once the core side
has started every entry ahead of it, so at divider 1 it can lengthen a gap that has already begun by
one stall, and it can never come between two entries that are both queued.

The endpoint's command queue has 32 entries. An entry holds one shift cycle of a group of nine chains
or more, two cycles of a group of five to eight chains and four cycles of a group of up to four
chains, so the queue holds 32, 64 or 128 shift cycles. The endpoint holds the first pulse of each
pattern until its queue holds the rest of the pattern (``ceil(EP_LENGTH / c)`` entries, with c the
cycles per entry) or the hold level, until a command other than shift data is at the head of its
queue, or until its queue has not grown for 64 pulse slots (64 times the divider in core cycles).
This limit ends the hold when a command behind the data waits on the pattern, such as a CFG that
holds the stream. The hold level is 31 entries for one cycle per entry and 16 entries otherwise. The
hold keeps a faster tile from draining its queue ahead of slower tiles on the same broadcast lane. A
narrow group holds for half the queue only, so that the data delivered ahead of another group's
launch gap finds room and its full queue does not pace the lane. Stalls are counted only after the
first pulse of a pattern.

Compare
~~~~~~~

In compare mode, each shift cycle checks the sampled scan-out bit of every chain below ``chains``
against its expected bit where its mask bit is 1. A mismatch is a failing bit. Results accumulate as
pending for the current packet. The END of a SHIFT packet whose CRC checks commits the pending
results of every endpoint.

Each endpoint executes the END in queue order, after the shift cycles and commands that it queued
ahead of the END. Where the endpoint's load ends in the packet, or the packet leaves no load of the
endpoint open, the END is queued as a command of its own behind the load's last shift cycle. Where
the load continues in a later packet, the END is carried by the next entry that the endpoint queues,
and the core side commits just before it executes that entry. When no entry follows, the END is
queued on its own once the core side has started every shift cycle and command queued ahead of it.
An endpoint that has queued no pattern start and no shift cycle since its last commit, or since its
domain was last down, has nothing to commit, and its END takes no queue entry. A bad END does not
count as a commit here. The commit reaches the core side within 16 core cycles and 16 network cycles
after the later of two times: the endpoint has executed the last shift cycle or command queued ahead
of the END, and the END has reached the endpoint. The END has reached the endpoint once the endpoint
has answered a later packet. This holds while nothing else is queued for the endpoint. A network
reset, a loss of domain or a core clock that stops after that time keeps the committed results. One
that comes earlier may drop the END with the queue, and the pending results are then discarded with
the aborted pattern.

.. list-table:: Committed results
   :header-rows: 1

   * - result
     - rule
   * - fail
     - sticky, set by any committed failing bit and by every failing signature check
   * - fail count
     - failing bits, 16 bits, saturating
   * - first failing pattern
     - pattern id of the load in which the first committed failing bit was seen (the response
       compared in a load belongs to the pattern captured before it), or the signature id of the
       SIGN when the first failure is a failing signature check
   * - first failure is a signature
     - set when the first failure is a failing signature check
   * - first failing cycle
     - shift cycle of that bit within its pattern, counted from 0, and 0 for a signature check
   * - first failing channel
     - lowest failing chain in that cycle, and 0 for a signature check
   * - failing signatures
     - signature checks that failed, 8 bits, saturating
   * - void signatures
     - signature checks that were void, 8 bits, saturating
   * - stalls
     - stall count, 16 bits, saturating
   * - aborts
     - aborted patterns, 16 bits, saturating
   * - unchecked
     - loads in compare or signature mode that started with chain-valid clear, 16 bits, saturating

Aborts and chain-valid
~~~~~~~~~~~~~~~~~~~~~~

A SHIFT packet whose CRC fails, and every other discarded packet or framing error, aborts the open
pattern of every endpoint, whether or not its group was in the packet. A pattern is also aborted by a
write to its endpoint's group registers, by an UNLOAD of one or more cycles that reaches the
endpoint while the pattern is open, by a network reset and when its domain goes down. An aborted
pattern's pending results are discarded and the abort is counted. Every such event and every reset
also makes the endpoint skip its group's further data and every LAUNCH until the group's next
pattern start, whether or not a pattern was open. Only the abort of an open pattern is counted, so a
discarded packet or a write to a group register when no pattern is open counts no abort.

A pattern is open from its pattern start until its launch or its abort, so a pattern that has been
completely loaded but not launched is still open. Each endpoint keeps a chain-valid flag. It is
cleared by every abort (also when no pattern is open), every reset, loss of domain, unload of one
or more cycles, write to EP_GROUP, EP_SHAPE or EP_LENGTH and launch with no pattern open or of a
pattern not completely loaded. It is set only by the launch of a pattern that was completely loaded
and whose packets all checked. A load in compare mode or in a signature mode that starts while the
flag is clear counts as unchecked when it starts, because the chains do not hold a captured
response. In compare mode its compares are suppressed. In a signature mode it is not compacted and
it sets the void flag (see `Signature compaction`_). A load in mode off never counts as unchecked.

Signature compaction
~~~~~~~~~~~~~~~~~~~~

In the two signature modes the endpoint compacts its scan-out into a 32-bit multiple-input
signature register (MISR) instead of comparing it bit by bit. Identical cores in one group then
share one expected signature, and their loads carry no expected bits. A SIGN ends a signature
interval: it takes the MISR value, checks it against the expected signature when CHECK is set and
clears the MISR for the next interval. A load follows the response mode that EP_SHAPE holds at its
pattern start.

A load is compacted when it is in a signature mode and starts with chain-valid set. The MISR steps
once for every scan pulse that fires in a compacted load, with the scan-out samples taken on the
edge that carries the pulse (see `Scan shifting`_). With M the register before the step and I the
input word, a step is:

#. Shift M left by one bit. Bit 31 leaves the register and bit 0 becomes 0.
#. If the bit that left was 1, XOR ``32'h0040_0007`` into M.
#. XOR I into M.

The constant holds the coefficients below ``x^32`` of the primitive polynomial
``x^32 + x^22 + x^2 + x + 1`` (exponents 32, 22, 2, 1 and 0). Chain k enters I at bits k and
``31 - k``, so bit j of I is the entered bit of chain j for j from 0 to 15 and of chain ``31 - j``
for j from 16 to 31. The two positions keep errors in two chains from cancelling at short
distances. In signature mode a chain's bit enters only where its mask bit of the same shift cycle is
1, and elsewhere it enters as 0. In signature unmasked mode every chain below ``chains`` enters.
Chains at and above ``chains`` enter as 0 in both modes, whatever ``scan_out_i`` carries.

The MISR keeps its value at every other time: in stalled slots and while the first pulse of a
pattern is held, during loads in mode off, in compare mode or not compacted, and during launches,
unloads, wrapper operations, register writes and status queries. A SIGN and a core reset clear it to
zero. A flush leaves it as it stands after the shift cycles that the core side executed before it
stopped.

The table steps three chains in signature mode from zero, as after a SIGN. Scan-out and mask are
written for chains 2, 1 and 0.

.. list-table:: MISR example, three chains, signature mode
   :header-rows: 1

   * - shift cycle
     - scan-out
     - mask
     - bit that leaves
     - I
     - M after the step
   * - 0
     - 011
     - 111
     - 0
     - ``32'hC000_0003``
     - ``32'hC000_0003``
   * - 1
     - 111
     - 101
     - 1
     - ``32'hA000_0005``
     - ``32'h2040_0004``
   * - 2
     - 100
     - 111
     - 0
     - ``32'h2000_0004``
     - ``32'h6080_000C``
   * - 3
     - 110
     - 011
     - 0
     - ``32'h4000_0002``
     - ``32'h8100_001A``

In cycle 1 the mask keeps chain 1 out and the bit that leaves brings in the polynomial, and in cycle
3 the mask keeps chain 2 out. In signature unmasked mode the same scan-out gives the inputs
``32'hC000_0003``, ``32'hE000_0007``, ``32'h2000_0004`` and ``32'h6000_0006`` and ends at
``32'hA140_0011`` after ``32'hC000_0003``, ``32'h6040_0006`` and ``32'hE080_0008``.

A void flag beside the MISR marks an interval whose signature cannot be trusted, because an event
since the SIGN that opened it could have dropped, corrupted or left out a compacted cycle. Its reset
value is 1. It is set in every response mode by:

* a core reset, and the flush of the core side by a network reset or a loss of domain
* every event that aborts patterns (see `Aborts and chain-valid`_), whether or not a pattern is
  open: a SHIFT packet whose CRC fails, every other discarded packet, header error or cut packet,
  and a write to the endpoint's EP_GROUP, EP_SHAPE or EP_LENGTH
* a load in a signature mode that starts with chain-valid clear, which is not compacted

The events other than resets and flushes travel in the command stream and act in command order
against a SIGN, which clears the flag. One that arrives ahead of a SIGN voids the interval that the
SIGN closes, and one that arrives behind it voids the next interval.

A SIGN executes at each endpoint that takes it in command order, after every shift cycle ahead of
it has stepped the MISR and before the first cycle behind it, also in the middle of a pattern.
Unlike a LAUNCH, it is not skipped after an abort. It takes the MISR value and the void flag,
clears both and so opens the next interval. An interval without a compacted cycle has the signature
0. With CHECK set the check ends in exactly one of these outcomes:

.. list-table:: Outcomes of a check
   :header-rows: 1

   * - outcome
     - when
     - counted in
   * - pass
     - the void flag is clear and the MISR equals the expected signature
     - nothing
   * - fail
     - the void flag is clear and the MISR differs
     - fail, failing signatures and, when it is the first failure, the first failure fields (see
       `Compare`_)
   * - void
     - the void flag is set
     - void signatures. Fail is not set.
   * - missed
     - the SIGN is dropped at a down domain or retired by a loss of domain (see `Domain down`_)
     - missed checks, on the network side

A SIGN with CHECK clear counts nothing and ignores its expected signature. With REPORT set the
endpoint answers with a SIGN_RSP that carries the signature id, the outcome and the MISR value that
the SIGN took (see `Responses`_). After a flush the MISR depends on how many shift cycles the core
side executed before it stopped, so do not compare the MISR value of a void answer.

An interval's signature covers the scan-out of the loads between its two SIGNs, and the scan-out of
a load is the response that the LAUNCH before it captured. The first load of a program starts with
chain-valid clear, so open the first interval with a SIGN that has CHECK clear, placed after the
first LAUNCH. An abort, a reset or a lost domain inside an interval, and an unload sent inside an open pattern,
or between patterns and followed by a load in the interval, then make its check void rather than a
false pass or fail. To diagnose a failing core, run its patterns again in compare mode.

A core passes a signature test only when its STATUS_RSP after the last SIGN has code 0, fail clear
and the failing signature, void signature and missed check counts all zero. A SIGN that is lost
before it reaches the endpoints, in a discarded packet or while the framer hunts, is counted at no
endpoint. The ERROR response and the root's packet error count show the loss, so repeat a run that
has any packet error.

Launch and capture
~~~~~~~~~~~~~~~~~~

A LAUNCH selects groups. Each endpoint in a selected group, once every earlier command has executed,
lowers ``scan_en_o``, drives ``cc_pulses_o`` with the pulse count and raises ``cc_req_o`` one core
cycle later. The clock controller fires the capture pulses and then raises ``cc_ack_i``. The endpoint
lowers ``cc_req_o``, and the controller lowers ``cc_ack_i``. ``cc_pulses_o`` is stable while
``cc_req_o`` is high. No scan pulse fires during a launch. ``scan_en_o`` rises again at the next
pattern start.

A LAUNCH runs its capture unless the endpoint skips it after an abort, a reset or a loss of domain
(see `Aborts and chain-valid`_). It also runs when no pattern is open, for example a second LAUNCH
after the one that closed the pattern or a LAUNCH after an UNLOAD, and for a pattern that is not
completely loaded, which it closes. Such a launch counts neither an abort nor an unchecked load, but
it clears chain-valid, so the next load in compare or signature mode counts as unchecked. Its
capture pulses and handshake are those of any launch.

Unload
~~~~~~

An UNLOAD makes one endpoint shift its chains for the given number of cycles with stimulus 0, at its
divider, with ``scan_en_o`` high, and return the sampled scan-out bits. Each cycle contributes the
bits of chains 0 to ``chains - 1``, packed from bit 0 upward across words, and the last word is padded
with zeros. The data returns in UNLOAD_DATA chunks. Every chunk except the last holds five data
words, and the last holds the remaining one to five. Unload shifting waits while the response path
is full, so no bit is lost. An UNLOAD of zero cycles shifts nothing, leaves chain-valid as it is and
returns no UNLOAD_DATA.

An UNLOAD of one or more cycles that reaches an endpoint while a pattern is open first aborts that
pattern, as a discarded packet does (see `Aborts and chain-valid`_). The abort is counted, the
pattern's pending results are discarded, chain-valid is cleared, the void flag is set, and the
group's further data and its LAUNCH are skipped until the group's next pattern start. The unload
then runs. The data that the ATE program sent for the rest of the aborted pattern is not shifted,
so send an UNLOAD between a LAUNCH and the next pattern start of its endpoint's group. An UNLOAD
of zero cycles never aborts a pattern.

While the return path takes a word in every network cycle, the unload pulses on every slot of its
divider, one pulse every ``divider`` core cycles, as long as a chunk takes at least 15 network
cycles to fill. A chunk holds 160 bits, so with c chains at divider d it fills in ``160 x d / c``
core cycles. The endpoint needs 13 network cycles per chunk (the chunk's header and five data words
from the core domain, then the seven words of the response, which it sends whole), and the rest
covers the clock crossings. With 16 chains at a 200 MHz core clock and a 600 MHz network clock, a
chunk takes 30 network cycles at divider 1, so every divider pulses on every slot. With the core
clock as fast as the network clock, 16 chains need a divider of 2 or more (20 network cycles per
chunk), and at divider 1 some slots pass without a pulse.

Wrapper operations
~~~~~~~~~~~~~~~~~~

The operations of a WRAP packet enter the endpoint's command queue in the packet's position among
its other commands, so they execute in order with shift data, launches, CFG writes, status queries
and unloads sent to that endpoint. The first WRCK pulse of a WRAP packet comes on a later core
clock edge than the last scan pulse of every shift cycle and unload ahead of it in the queue. From
the first operation of a WRAP packet until its final chunk has been sent, scan pulses pause. The
pulse slots that pass meanwhile inside an open pattern are stalls (see `Scan shifting`_).

``wrck_o`` is the core clock gated to single pulses. Consecutive WRCK pulses are at least
``max(divider, 2)`` core cycles apart, with the divider of EP_SHAPE. ``select_wir_o``,
``shift_wr_o``, ``capture_wr_o``, ``update_wr_o``, ``transfer_dr_o`` and ``wsi_o`` change only on a
rising edge of the core clock at which WRCK does not rise, so each is stable for at least one core
cycle before every rising edge of WRCK and until the core edge after it. Every one of them is low
outside its operation. For bit i of a WIR or WDR operation, ``wsi_o`` carries bit i of the data
before the (i+1)-th pulse, and the endpoint samples ``wso_i`` on the core edge that carries that
pulse, so the returned bit i is the value that the pulse shifts out of the wrapper.

``wrstn_o`` is low after a core reset, after a network reset or domain flush and after a RESET
operation. It rises at the start of the next operation other than RESET, at least 2 core cycles before
that operation's first WRCK pulse, and stays high until the next reset, flush or RESET.

The bits that WIR and WDR operations shift out are returned in WRAP_DATA responses. Each operation's
bits start a new word and are packed from bit 0 upward, with the last word padded with zeros. The
words of all operations of one packet are sent in order in chunks numbered from 0. Every chunk
except the final one holds five data words. The final chunk is sent once the packet's last
operation has completed, holds the remaining zero to four words, and has bit 0 of its code set.

A WRAP packet addressed to an endpoint whose domain is down is answered once with a domain-down
WRAP_DATA (code 3, no data words). When the domain goes down while a WRAP packet is outstanding, the
network side sends the domain-down answer as its final chunk, numbered after the chunks already
sent, so every WRAP packet gets exactly one final chunk. A flush or core reset in the middle of an
operation ends it at once, with no partial WRCK pulse, every wrapper control output low and
``wrstn_o`` low. WRCK is the gated core clock, so when the core clock stops high in the middle of a
WRCK pulse, WRCK stays high with it until the clock falls. A network reset loses the outstanding
WRAP answers with the rest of the network state.

While the domain is down, every word of a WRAP packet after the endpoint id counts as one dropped
command. When the domain comes back up in the middle of a WRAP packet whose domain-down answer has
been sent, the rest of that packet is dropped without being counted.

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
register and whether or not it selected the endpoint, was missed at that endpoint. With the targeted queues empty
and no commit held (see `Compare`_), a write to all 136 domains completes within 64 network cycles
plus 4 cycles of the slowest running core clock, measured from the CFG word's CRC to CFG_DONE
leaving the egress. Behind queued shift data it completes when the slowest queue has drained to it.
At an endpoint that holds the commit of an END inside a load, the write carries the commit or
follows the lone END, and its core side takes it only once that commit has reached the compare
unit, which adds up to about 8 network cycles.

Domain down
-----------

A core domain is down while its reset is asserted, when its core side has not shown life for
``EP_TIMEOUT`` network cycles (its clock has stopped or runs below the rate the timeout covers; the
default covers core clocks down to 10 MHz), and after a network reset until it has shown life. While
its domain is down an endpoint drops the commands addressed to it and counts them in the dropped
count. Shift data counts one for each payload word in the group's slots. Commands that are queued
or on their way to the endpoint when its domain goes down are dropped and may or may not be
counted. The endpoint also aborts its open pattern, reports broadcast writes as missed and answers status queries with
the domain-down code. A status query is answered, so it is never counted as dropped. Queries that
were outstanding when the domain went down are answered with the domain-down code, so every query
gets exactly one answer. Shift data addressed to a down endpoint
never stalls the other endpoints. The domain comes back up when its reset has been released and its
clock runs again, and the endpoint then waits for its group's next pattern start.

The network side owns every SIGN with CHECK or REPORT set as it owns a status query, from the moment
the endpoint takes it until the core side has executed it. Such a SIGN that arrives while the domain
is down is dropped, and one that is still outstanding when the domain goes down is retired. Either
way it counts one missed check when CHECK is set and is answered once with the domain-down code when
REPORT is set. A SIGN that the core side executed just before its clock stopped can still be retired
and counted, because the network side cannot tell. These SIGNs are never counted as dropped, and a
SIGN with both flags clear that arrives while the domain is down counts one dropped command. The
missed check count is 16 bits wide and saturates. It keeps its value through a loss of domain and a
core reset, a network reset clears it with the rest of the network state, and a CLEAR clears it as
given in `Registers`_.

Responses
---------

Every response has a header, a source word, data words and a CRC, and is at most 8 words long. The
header's aux field is 0, and its length counts the source word and the data words.

.. list-table:: Source word
   :header-rows: 1

   * - bits
     - field
   * - 31:16
     - sequence: the query tag, the chunk number, the error count or the signature id, by type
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
     - write tag, 1 for the first CFG packet after reset and incremented for every further one,
       16 bits wide, so write 65536 reports 0
     - 0 complete, 1 incomplete
     - one: bits 23:16 register address, bits 15:8 first missed endpoint id (``8'hFF`` for none),
       bits 7:0 number of missed endpoints
   * - ERROR
     - packet error count after this error
     - 1 header check, 2 CRC, 3 length, 4 type, 5 cut, 6 encoding (RLSHIFT only)
     - one: the header word of the failed packet as sent, so type 14 for an RLSHIFT (for a header
       error, bits 31:8 of the bad word and the code in bits 7:0)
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
   * - WRAP_DATA
     - chunk number, from 0 for each WRAP packet
     - bit 0 set on the final chunk, bit 1 set when the domain is down
     - zero to five wrapper data words
   * - SIGN_RSP
     - signature id of the SIGN
     - 0 pass, 1 fail, 2 void, 3 domain down, 4 not checked. A SIGN with CHECK clear is
       answered with 2 when its interval is void and with 4 otherwise.
     - one: the MISR value that the SIGN took, 0 in a domain-down answer

.. list-table:: Endpoint status words
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 31:16
     - fail count
   * - 0
     - 15:8
     - void signatures
   * - 0
     - 6
     - void flag
   * - 0
     - 5
     - the first failure is a signature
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
     - first failing pattern, or the signature id when word 0 bit 5 is set
   * - 2
     - 31:16
     - stalls
   * - 2
     - 15:8
     - failing signatures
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
     - 31:16
     - missed checks
   * - 4
     - 15:0
     - dropped commands while down

A domain-down answer carries bits 1 and 2 of word 0 and word 4, and zeros in every other field.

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
     - the last CFG write completed. Before the first CFG packet after a network reset, the tag
       is 0, bit 16 is 1, the first missed endpoint id is 8'hFF and the missed count is 0.
   * - 3
     - 15:8
     - first missed endpoint id of the last CFG write
   * - 3
     - 7:0
     - missed count of the last CFG write
   * - 4
     - 31:0
     - words accepted by the framer since reset, idle and SYNC words included (wraps). An
       RLSHIFT counts its words as sent, not as expanded.

The counts in words 0 to 2 saturate at their maximum. Word 4 lets you measure the payload
efficiency of a program in the field.

Bits that the tables do not list read 0.

The root reads its counts when it builds the answer, after every packet ahead of the STATUS has
executed. This can be well after the framer took the STATUS packet's CRC word, for example while the
fabric holds the stream. The packet error count includes exactly the packets ahead of the STATUS.
The link error, header error, lost response and overflow counts and word 4 can also include events
that reach the block after that CRC word and before the answer is built, such as a cut by TRST or a
tester reset.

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
   * - a LAUNCH for a group whose pattern is aborted, or that has had no pattern start since an
       abort, a reset or a loss of domain
     - skipped by that group's endpoints
   * - any other LAUNCH for a group with no pattern open or with a pattern not completely loaded
     - captures, closes a pattern not completely loaded, clears chain-valid and counts nothing
   * - an UNLOAD of one or more cycles while a pattern is open
     - aborts the pattern first: the abort is counted, its pending results are discarded,
       chain-valid clears and the void flag is set. The unload then runs, and the group's further
       data and LAUNCH are skipped until its next pattern start (see Unload under Endpoint
       operation)
   * - an UNLOAD while the tester output is paused
     - unload shifting waits, and once the endpoint's queue is full the stream stops too until the
       tester reads again. Nothing is lost. To keep the stream moving for the other endpoints, send
       nothing further to that endpoint until its unload data has been read
   * - a tester reset during a response
     - that response is lost and counted, and output restarts with a whole response
   * - a network reset while an endpoint still holds shift data or a LAUNCH in its queue
     - the queued commands are dropped, and the open pattern is aborted, counted and not captured.
       An abort or a pattern start that is still queued, for example behind the held first pulse
       of a pattern that was cut, is dropped with the queue and counts nothing.
       An answer from that endpoint to a command sent after the LAUNCH tells you that the launch
       has executed. A capture handshake under way when the reset reaches the core side is cut off,
       and its pulses may or may not have fired.
   * - a network reset during a response
     - the tester receives whole words of it up to the cut and none after it, and output restarts
       with a whole response (see `Output`_)
   * - a pattern start while the group's last pattern is still open (loaded or not, but not
       launched)
     - the new pattern replaces the open one, which is neither captured nor counted as an abort.
       The chains hold stimulus rather than a captured response, so the new load is taken as one
       that starts with chain-valid clear: it counts as unchecked in compare and signature modes,
       is neither compared nor compacted, and in a signature mode it voids the interval in which
       it starts.
   * - a SIGN behind queued shift data
     - executes after them, in command order, also in the middle of a pattern
   * - a SIGN and a CLEAR
     - in command order: what a SIGN ahead of the CLEAR counts is cleared, and what a SIGN behind
       it counts is kept. The CLEAR changes neither the signature nor the verdict of the interval
       around it. A SIGN sent ahead of the CLEAR and retired by a loss of domain after the CLEAR has
       reached the endpoint counts its missed check after the clear.
   * - a STATUS and a CLEAR behind it
     - word 4 reports the missed checks counted before the CLEAR, also when the CLEAR reaches the
       endpoint before the answer is built and when the answer has the domain-down code. A SIGN
       ahead of the STATUS that is retired after the CLEAR has reached the endpoint adds its missed
       check to the answer. A STATUS sent after the CLEAR reports only the checks missed since.
   * - a SIGN and an UNLOAD
     - the unload's shift cycles leave the MISR and the void flag as they are. An unload of one or
       more cycles sent between a LAUNCH and the group's next pattern start clears chain-valid, so
       the next load in a signature mode is not compacted and voids the interval in which it
       starts. An UNLOAD while a pattern is open aborts it and sets the void flag (row above).
   * - a SIGN and a write to EP_GROUP, EP_SHAPE or EP_LENGTH
     - the write sets the void flag in command order, whether or not a pattern is open, so the
       first SIGN sent after it has a void verdict and one sent before it does not. A SIGN selects
       the endpoint by the EP_GROUP value that the endpoint holds when the SIGN reaches it.
   * - the first SIGN behind a SHIFT packet whose CRC fails
     - the packet's shift cycles have stepped the MISR, and its END sets the void flag ahead of the
       SIGN, so the check is void at every endpoint that takes the SIGN, also in groups that were
       not in the packet. The aborted pattern's LAUNCH is skipped, so the group's next load starts
       with chain-valid clear and voids the following interval too.
   * - the first SIGN behind any other abort (a discarded packet, a header error or a cut packet)
     - the SIGN executes, because it is not skipped after an abort, and its check is void whether
       or not a pattern was open. A SIGN packet that is itself discarded reaches no endpoint, and
       the abort of its discard sets the void flag of every endpoint.
   * - a network reset with a SIGN queued or outstanding
     - a SIGN that the core side has already taken from its queue executes, and the later ones are
       dropped. None of them is answered or counted as missed, because the answers and the missed
       check count are network state. The flush sets the void flag, and the core side keeps its
       MISR as it stands and its committed counts. A SIGN that arrives before the domain has shown
       life after the reset is dropped at a down domain.
   * - a core reset with a SIGN queued or outstanding
     - the core side resets its MISR, its void flag and its results, and the network side retires
       the SIGN as for a domain that goes down
   * - a SIGN to a domain that is down, or that goes down before the SIGN has executed
     - counts one missed check when CHECK is set and is answered once, with the domain-down code,
       when REPORT is set
   * - a flush (network reset or loss of domain) that meets a SIGN at the core side
     - the flush wins: the void flag is 1 after it, whether the SIGN executed just before it or
       was dropped
   * - a STATUS behind a SIGN
     - reports the counts and the first failure that the SIGN's check set
   * - an RLSHIFT among CFG, LAUNCH, UNLOAD, STATUS, WRAP and SIGN packets
     - executed in arrival order as the SHIFT packet that it encodes. It waits for CFG_DONE of a CFG
       ahead of it, and its shift cycles enter each endpoint's queue behind the commands of the
       packets ahead of it and ahead of those behind it. A packet behind it reaches the sequencer
       only after the decoder has output the RLSHIFT's last word. A faulty RLSHIFT acts on a
       LAUNCH, a SIGN and chain-valid as a SHIFT packet whose CRC fails.
   * - an RLSHIFT behind a SHIFT or another RLSHIFT
     - its body starts empty, so a REPEAT cannot reach into an earlier packet. A pattern can still
       span the packets, since the descriptors continue the group's data as in any SHIFT.
   * - a cut (tester reset, TRST, ENABLE cleared) after an RLSHIFT header that passes the length
       rule and before its word 0
     - the endpoints receive the start of a SHIFT with no payload word, closed by a bad END. One
       ERROR with code 5 names the RLSHIFT header as sent, and a packet error and a link error are
       counted.
   * - a cut in the descriptor words of an RLSHIFT
     - the descriptor words ahead of the cut reach the endpoints, then the bad END and the ERROR as
       above
   * - a cut inside a LITERAL
     - the descriptors, the body words of the tokens ahead of it and the literal words that arrived
       ahead of the cut reach the endpoints, then the bad END and the ERROR as above
   * - a cut while a REPEAT runs
     - the REPEAT runs to its count, or to the B-th body word, because its control word arrived
       ahead of the cut, as words already past the framer complete. The bad END and the ERROR as
       above follow.
   * - a cut after the last token and before the CRC word
     - all B body words reach the endpoints, and the packet is still discarded with a bad END and
       an ERROR with code 5
   * - a cut after an encoding error of the same RLSHIFT
     - the words given for the fault (see `RLSHIFT`_), then the bad END. The ERROR has code 5.
   * - a network reset while a long REPEAT runs
     - the decoder is cleared and the expansion stops at once. The endpoints act as for a network
       reset during a SHIFT, no ERROR response is sent and nothing is counted. The framer hunts, so
       the rest of the RLSHIFT is discarded and you must send the SYNC sequence and the packet
       again.
   * - a full endpoint queue while a REPEAT runs
     - the lane stops and the REPEAT waits at the word that the lane could not take, then resumes
       there, with no word lost or repeated. The decoder's input buffer fills and ``tp_stop_o``
       rises, as for a SHIFT.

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
   * - signature-mode demand, reported
     - 128 tiles shifting 16 chains at 200 MHz need 6.4 Gb/s and four cores shifting 4 chains at
       100 MHz need 3.2 Gb/s, with two bits per chain and shift cycle (stimulus and mask), half of
       the 19.2 Gb/s of the packet bus. The three targets above are measured in compare mode. The
       payload efficiency, stalls and broadcast write time of the same mix in signature mode are
       reported beside them, with the expected signatures counted as expected bits.
   * - memory-fed read target
     - one word per network cycle into the framer with 500 network cycles of read latency, with
       eight outstanding read bursts of 256 bytes
   * - run-length decoder
     - While the sequencer takes every word, each word that the decoder outputs of an RLSHIFT leaves
       it no later than the later of two cycles: the cycle after the word before it left, and the
       sixth network cycle after the decoder accepted the last input word that it needs. A word of a
       REPEAT needs its token's control word, and every other word (header, descriptor, literal and
       CRC word) needs only itself. So a REPEAT gives one word per network cycle, literal words
       leave as fast as they arrive, and no cycle is lost between tokens when the next control word
       was accepted six cycles ahead. The decoder accepts a word whenever its input buffer of at
       least four words has room, and the buffer fills while a REPEAT runs. A beat of every other
       packet leaves no later than the later of the cycle after the decoder accepted it and the
       cycle after the beat ahead of it left, so it gains at most one network cycle over a stream
       of plain SHIFT packets. Beats accepted while an RLSHIFT ahead of them expands wait until it
       has closed.
   * - RLSHIFT on the lane
     - at least E + 2 network cycles, as for the SHIFT packet that it encodes, because the lane
       carries its header, every expanded word and its END. At a compression ratio r the tester port needs 1/r of the lane rate.
       The targets above are measured with plain SHIFT packets.

Memory-fed build
----------------

The memory-fed build, ``ctm_top_mem``, runs the same network as the pin-fed build from system
memory. Software writes descriptors through an APB4 register block. For each descriptor an AXI4
manager reads a stream of packet words from memory and feeds it to the framer, and a second AXI4
path writes every response into a ring buffer in memory. An interrupt tells software that a
descriptor has completed, that a response has landed or that something went wrong. The run-length
decoder sits behind the framer as in the pin-fed build, and while it holds its input the
backpressure reaches the reader through the framer, as that of the fabric does. The TAP and the
tester port are not present, and the registers CTRL and STATUS take the place of TAM_CTRL and
TAM_STATUS. Packets, responses, endpoints and wrappers behave exactly as in the rest of this
document.

Ports
~~~~~

The parameters ``NUM_BRANCHES``, ``HOPS`` and ``NUM_EP`` are those of ``ctm_top_pin``. APB4 and
AXI4 are synchronous to ``net_clk_i``.

.. list-table:: Ports of ctm_top_mem
   :header-rows: 1

   * - port
     - width
     - direction
     - function
   * - ``test_mode_i``
     - 1
     - in
     - scan test of the block itself, as in ``ctm_top_pin``. Tie low in normal use.
   * - ``net_clk_i``, ``net_rst_ni``
     - 1 each
     - in
     - network clock (600 MHz) and reset, also the APB clock and reset
   * - ``axi_rst_ni``
     - 1
     - in
     - reset of the AXI channel state, from the interconnect
   * - ``s_psel_i``, ``s_penable_i``, ``s_pwrite_i``
     - 1 each
     - in
     - APB4 subordinate control
   * - ``s_paddr_i``
     - 12
     - in
     - byte address within the register block
   * - ``s_pwdata_i``, ``s_pstrb_i``, ``s_pprot_i``
     - 32, 4, 3
     - in
     - write data, write strobes and protection (``s_pprot_i`` is ignored)
   * - ``s_pready_o``, ``s_prdata_o``, ``s_pslverr_o``
     - 1, 32, 1
     - out
     - APB4 response
   * - ``m_arvalid_o``, ``m_arready_i``, ``m_araddr_o``, ``m_arlen_o``, ``m_arsize_o``,
       ``m_arburst_o``, ``m_arid_o``
     - 1, 1, 32, 8, 3, 2, 4
     - out, in, out, out, out, out, out
     - AXI4 read address channel
   * - ``m_rvalid_i``, ``m_rready_o``, ``m_rdata_i``, ``m_rresp_i``, ``m_rlast_i``, ``m_rid_i``
     - 1, 1, 128, 2, 1, 4
     - in, out, in, in, in, in
     - AXI4 read data channel
   * - ``m_awvalid_o``, ``m_awready_i``, ``m_awaddr_o``, ``m_awlen_o``, ``m_awsize_o``,
       ``m_awburst_o``, ``m_awid_o``
     - 1, 1, 32, 8, 3, 2, 4
     - out, in, out, out, out, out, out
     - AXI4 write address channel
   * - ``m_wvalid_o``, ``m_wready_i``, ``m_wdata_o``, ``m_wstrb_o``, ``m_wlast_o``
     - 1, 1, 128, 16, 1
     - out, in, out, out, out
     - AXI4 write data channel
   * - ``m_bvalid_i``, ``m_bready_o``, ``m_bresp_i``, ``m_bid_i``
     - 1, 1, 2, 4
     - in, out, in, in
     - AXI4 write response channel
   * - ``irq_o``
     - 1
     - out
     - interrupt, high while any bit is set in both IRQ_STATUS and IRQ_ENABLE
   * - ``core_clk_i``, ``core_rst_ni``
     - NUM_EP each
     - in
     - each endpoint's core clock and reset
   * - ``scan_en_o`` to ``wso_i``
     -
     -
     - the endpoint ports of ``ctm_top_pin``, with the same names, widths and timing

Resets
~~~~~~

Every reset is active low, is asserted asynchronously and is released inside the block two
``net_clk_i`` edges after the pin rises. The network reset is ``net_rst_ni`` or NET_SRST of CTRL.
The register block is reset by ``net_rst_ni`` alone, so you can still reach every register while
NET_SRST holds the network in reset.

.. list-table::
   :header-rows: 1

   * - reset
     - effect
   * - ``net_rst_ni``
     - Every register returns to its reset value, ``irq_o`` is low and ``s_pready_o`` is low, so no
       APB transfer completes until two edges after the pin rises. The network and the host's
       network side reset as for NET_SRST below. The AXI channel state is not reset.
   * - NET_SRST
     - The network resets with the effect that the pin-fed build gives ``net_rst_ni``. The
       descriptor queue is emptied, a descriptor that is being read is abandoned and counted
       neither in DESC_DONE nor in DESC_ERROR, and RING_WPTR and RING_RPTR return to 0. AXI
       requests in flight complete as given in `AXI transfers`_. The other registers keep their
       values, APB transfers complete as usual, DESC_PUSH is refused, STATUS reads 0 and bit 6 of
       HOST_STATUS is 1.
   * - ``axi_rst_ni``
     - The AXI channel state of the reader and the writer resets. While it is in reset,
       ``m_arvalid_o``, ``m_awvalid_o``, ``m_wvalid_o``, ``m_rready_o`` and ``m_bready_o`` are
       low. The effect on a descriptor being read and a response being written is given in
       `AXI transfers`_.
   * - ``core_rst_ni[e]``
     - as in the pin-fed build

APB access
~~~~~~~~~~

Every transfer has exactly one wait state: ``s_pready_o`` is low in the first access cycle and high
in the second, so a transfer takes three cycles including the setup cycle. The register block acts
on a transfer at the end of its first access cycle. A write takes effect at that edge, and a read
returns the value that the register holds in that cycle. ``s_prdata_o`` and ``s_pslverr_o`` are
valid in the cycle in which ``s_pready_o`` is high, and ``s_prdata_o`` is 0 in every other cycle and
for every write.

A transfer is refused with ``s_pslverr_o`` high in these cases, and a refused write has no effect
on any register other than DESC_REFUSED:

* an address that the register table does not list, including any address whose bits 1:0 are not
  zero (a read returns 0)
* a write whose ``s_pstrb_i`` is not ``4'hF``
* a write to a read-only register
* a write whose value breaks the rule that the register table gives for it
* a write to DESC_PUSH that the descriptor queue cannot take (see `Descriptors`_)

Reserved bits read 0 and ignore what is written. A read of DESC_PUSH returns 0 without error.

Host registers
~~~~~~~~~~~~~~

.. list-table:: Register map
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - content and write rule
   * - ``0x00``
     - CTRL
     - RW
     - 0
     - bit 0 ENABLE, bit 1 NET_SRST
   * - ``0x04``
     - STATUS
     - RO
     - 0
     - network summary with the fields of TAM_STATUS
   * - ``0x08``
     - HOST_STATUS
     - RO
     -
     - bits 2:0 descriptors in the queue (0 to 4), bit 4 reader busy, bit 5 ring full, bit 6
       network in reset
   * - ``0x10``
     - DESC_ADDR
     - RW
     - 0
     - byte address of the next descriptor. Bits 3:0 must be zero.
   * - ``0x14``
     - DESC_LENGTH
     - RW
     - 0
     - bits 23:0 length in bytes, bit 31 IRQ. The length must be a non-zero multiple of 16.
   * - ``0x18``
     - DESC_PUSH
     - WO
     -
     - any write pushes DESC_ADDR and DESC_LENGTH into the queue
   * - ``0x20``
     - DESC_DONE
     - RO
     - 0
     - descriptors completed without error
   * - ``0x24``
     - DESC_ERROR
     - RO
     - 0
     - descriptors aborted by a read error
   * - ``0x28``
     - DESC_REFUSED
     - RO
     - 0
     - writes to DESC_PUSH that were refused
   * - ``0x2C``
     - WRITE_ERROR
     - RO
     - 0
     - ring writes that returned SLVERR or DECERR
   * - ``0x30``
     - IRQ_ENABLE
     - RW
     - 0
     - bits 4:0, one per interrupt source
   * - ``0x34``
     - IRQ_STATUS
     - RW1C
     - 0
     - bits 4:0, one per interrupt source. Writing 1 clears a bit.
   * - ``0x40``
     - RING_BASE
     - RW
     - 0
     - byte address of the ring. Bits 3:0 must be zero.
   * - ``0x44``
     - RING_SIZE
     - RW
     - 64
     - ring size in bytes. It must be a multiple of 16 and at least 64.
   * - ``0x48``
     - RING_WPTR
     - RO
     - 0
     - byte offset in the ring up to which responses have landed (the end of the last published
       response)
   * - ``0x4C``
     - RING_RPTR
     - RW
     - 0
     - byte offset up to which software has read the ring. It must be a multiple of 16 and less
       than RING_SIZE.

The four counters are 32 bits wide, wrap and are reset by ``net_rst_ni`` only. STATUS is the
network's summary word, updated every cycle. Its lost response count is always 0 in this build,
because the writer holds responses back rather than dropping them. The full 16-bit root counters
are read with a STATUS packet that has ROOT set.

CTRL has the effect of TAM_CTRL in the pin-fed build. Setting ENABLE lets descriptors run, and
clearing it cuts the link as described in `Framing`_. NET_SRST holds the network in reset while it
is 1. The network counts as in reset, and HOST_STATUS bit 6 reads 1, while its reset is asserted
and in the first cycle after the release. After you clear NET_SRST, read HOST_STATUS until bit 6 is
0 before you push a descriptor, because a push that acts earlier is refused.

HOST_STATUS bit 4 is 1 in every cycle in which the reader holds a descriptor or has a read burst
outstanding (see `Reads`_), and from the fourth cycle of a network reset until the reset ends,
because the reader takes no descriptor while the network is in reset. A network reset abandons the
descriptor but not its bursts, so the bit can stay 1 after the reset, until the last outstanding
burst has returned its last beat. Bit 4 reads 0 from the sixteenth cycle after the later of that
handshake and the first cycle in which bit 6 reads 0, when no descriptor has been taken since.
Wait for bit 4 to read 0 before you reuse the memory of an abandoned descriptor.

Descriptors
~~~~~~~~~~~

A descriptor names LENGTH bytes of memory from byte address ADDR. The reader delivers them to the
framer as 32-bit words in increasing address order, each word taken little-endian from four bytes,
so the low 32 bits of a 128-bit beat come first. The words of consecutive descriptors form one
stream, so a packet may span two descriptors. ADDR plus LENGTH must not exceed ``2**32``.

To queue a descriptor, write DESC_ADDR and DESC_LENGTH and then write DESC_PUSH. The queue keeps
the values that were pushed, so you can write the next descriptor's values at once. The queue holds
four descriptors, and the reader holds one more while it reads it. A push is refused, counted in
DESC_REFUSED and answered with ``s_pslverr_o`` high when, in the cycle in which it acts, the queue
holds four descriptors (even if one leaves in that cycle), the network is in reset, or the length
field of DESC_LENGTH is zero (possible only before the first accepted write to DESC_LENGTH).

Descriptors run one at a time in push order. The head of the queue passes to the reader while
ENABLE is set and the network is out of reset, once the reader has finished the previous descriptor
and every read of it has returned. A push made while ENABLE is clear waits in the queue.

A descriptor completes when its last word has been accepted by the framer. DESC_DONE then counts
it, and the DONE interrupt is raised if its IRQ bit was set. When a read returns SLVERR or DECERR,
the descriptor is aborted: no further word of it reaches the framer, the link is cut, so the framer
drops a partial packet and hunts, DESC_ERROR counts it and the READ_ERROR interrupt is raised
whatever its IRQ bit. The next descriptor runs normally once the aborted one's outstanding reads
have returned.

While ENABLE is clear, the words that the reader delivers are dropped. A descriptor that is being
read when ENABLE is cleared is read to its end, its remaining words are dropped, and it is counted
in DESC_DONE as usual. Its words stay dropped when you set ENABLE again before it ends, so no word
of it reaches the framer after the cut, and the next descriptor starts once it has completed.

The framer hunts after every network reset, cut and read error, so the first descriptor after one of
these must begin with the SYNC sequence. Beginning every descriptor with it is the simplest way to
meet this rule.

Response ring
~~~~~~~~~~~~~

Every response leaves the egress as its header, its data words and its CRC word, and the writer
stores it in the ring from ``RING_BASE + RING_WPTR``. Each response starts at a 16-byte boundary.
Its words fill each 16-byte beat from the lowest address upward, and the last beat of a response is
written with strobes on its own words only, so the bytes after the CRC word are not written. A
response of header length L takes ``ceil((L + 2) / 4)`` beats. A beat at offset RING_SIZE - 16 is
followed by the beat at offset 0, so a response can wrap around the end of the ring.

RING_WPTR moves only after write responses have returned, as given in `AXI transfers`_, so every
byte between RING_RPTR and RING_WPTR has landed. The ring is empty when RING_WPTR equals RING_RPTR.
The writer gives each beat its ring offset when it starts to collect it, ahead of RING_WPTR. The
ring is full when the offset after the next beat's offset equals RING_RPTR, so one beat always
stays empty and the ring holds at most RING_SIZE - 16 bytes. HOST_STATUS bit 5 shows this state.
A network reset leaves the ring empty, so bit 5 reads 0 while the network is in reset and after it,
and the reset raises no RING_FULL event.
While the ring is full the writer waits, the responses back up into the network, and no response is
lost. Read the responses between RING_RPTR and RING_WPTR and then write RING_RPTR past them to free
the space.

A write to RING_BASE or RING_SIZE that is accepted returns RING_WPTR and RING_RPTR to 0. Write them
only while no response can arrive, for example with ENABLE clear and after the last expected
response has landed.

Interrupts
~~~~~~~~~~

An event sets its bit in IRQ_STATUS at the edge that ends the cycle in which it occurs, whether or
not its bit in IRQ_ENABLE is set. A bit stays set until software writes 1 to it. ``irq_o`` is driven
by a flop and is high in exactly the cycles in which some bit is set in both IRQ_STATUS and
IRQ_ENABLE.

.. list-table:: Interrupt sources
   :header-rows: 1

   * - bit
     - name
     - event
   * - 0
     - DONE
     - a descriptor whose IRQ bit is set has completed
   * - 1
     - READ_ERROR
     - a descriptor was aborted by a read error
   * - 2
     - WRITE_ERROR
     - a ring write returned SLVERR or DECERR
   * - 3
     - RING_FULL
     - the ring has become full (not full in the previous cycle, full in this one)
   * - 4
     - RESPONSE
     - RING_WPTR has moved, so one or more responses have landed in the ring

AXI transfers
~~~~~~~~~~~~~

The reader and the writer are AXI4 managers with one ID each, and both IDs are 0. Every request is
an INCR burst of 16-byte beats (``m_arsize_o`` and ``m_awsize_o`` are 4). The address, write data
and ready outputs are driven from flops, and a request is held unchanged until its handshake.

Reads
^^^^^

The reader splits a descriptor into bursts of at most 16 beats (256 bytes), each ending at or before
the next 256-byte boundary. The first burst is shorter when ADDR is not a multiple of 256, and the
last is shorter when fewer beats remain, so no burst crosses a 4 KB boundary. At most eight bursts
are outstanding, counted from the rise of ``m_arvalid_o`` to the handshake of the burst's last beat.
``m_arvalid_o`` is low for at least one cycle between two requests.

Read data goes into a buffer of 256 beats (4 KB). A burst is requested only when the buffer has
room for 16 beats beside the data that it holds and the data of every burst in flight. The space is
reserved when the burst is requested, so ``m_rready_o`` never has to fall and stays high from the
fourth edge after ``axi_rst_ni`` is released. A 128-to-32 gearbox sends the buffered beats to the
framer, low word first, one word per cycle while the framer takes it.

Once its first word has arrived, the framer receives one word in every cycle as long as the first
beat of each burst arrives at most 495 cycles after its address handshake and the 16 beats follow
back to back. A burst then returns within the 512 cycles that the framer needs to consume eight
bursts. With a latency of L cycles above that, the rate is ``512 / (L + 17)`` words per cycle.

A beat with ``m_rresp_i`` SLVERR or DECERR aborts the descriptor. That beat, every later beat of the
descriptor and every word still in the buffer or the gearbox are discarded, so the words that the
framer received are the descriptor's data up to some point before the failing beat. In the third
cycle after the handshake of the failing beat the reader cuts the link and reports the error, with
no word offered in that cycle. Bursts already requested are still completed with ``m_rready_o`` high
and their data discarded, and the next descriptor is taken only after the last of them has returned
its last beat. EXOKAY is treated as OKAY, and ``m_rid_i`` must be 0.

Writes
^^^^^^

The writer collects the words of each response into beats. A response starts a new beat, its words
fill the beat from bits 31:0 upward, and its last beat carries k words with ``m_wstrb_o`` set for
bytes 0 to 4k - 1 (k from 1 to 4). Every other beat has all 16 strobes set. The only beats with
no strobe set are those that complete a burst after a ring restart or a network reset, as the
reset table below gives.

Consecutive beats are gathered into one INCR burst of 1 to 16 beats at consecutive ring offsets,
written at ``RING_BASE`` plus the offset of its first beat. A burst may hold several responses and
the parts of two. It is closed, and waits to be written, when one of these holds:

* it has 16 beats
* its last beat is at offset RING_SIZE - 16, or its last beat's address ends in ``0xFF0``, so no
  burst crosses the end of the ring or a 4 KB boundary
* the ring has no room for another beat (see `Response ring`_)
* the last word of a response was taken in the previous cycle and the egress offers no word in this
  cycle
* the egress has offered no word for 16 consecutive cycles

A burst is closed at the end of the cycle in which its condition holds. The last two conditions
close a burst only in a cycle in which fewer than four bursts were outstanding two cycles earlier,
and every burst closed before it has had ``m_awvalid_o`` rise in the third cycle before or
earlier. Under load the burst keeps gathering instead, and it is closed by them once the count has
fallen, so gaps between responses do not fill the eight slots with short bursts. In the last two
cases the beat of a response that is still being collected stays behind and starts the next burst.
So the last response of a program is written without waiting for further responses. For example,
with no burst outstanding, a lone response whose last word is handshaked in cycle n is closed in
cycle n + 1, and a response that pauses after its word in cycle n is closed in cycle n + 16 with its
whole beats.

Every beat of a burst is held in the writer's 32-beat buffer before the burst's address is offered.
When no other closed burst waits, both channels are idle and fewer than eight bursts are
outstanding, ``m_awvalid_o`` rises in the second cycle after the burst is closed. ``m_wvalid_o``
rises in the cycle after ``m_awvalid_o``, the beats follow in order with ``m_wlast_o`` on the last,
and the next burst's address is offered only after the address and the last beat of the previous
burst have both been handshaked. At most eight bursts are outstanding, counted from the rise of
``m_awvalid_o`` until their write response has been taken. ``m_bready_o`` stays high from the
fourth edge after ``axi_rst_ni`` is released.

With a streaming egress the bursts are 16 beats long, and each holds an outstanding slot for its
latency L (from the address handshake to the write response) plus 3 cycles. Eight bursts carry 512
words, so the writer takes one word per cycle while L is at most 509 cycles, and about
``512 / (L + 3)`` words per cycle above that. Gaps in the egress stream lower the rate only by the
cycles that they take.

Write responses return in order. A write response of OKAY moves RING_WPTR, in the fifth cycle after
its handshake, to the end of the last response whose last beat is in that burst, and the RESPONSE
event occurs in that cycle. A burst that holds no response end leaves RING_WPTR where it is. So
RING_WPTR moves in whole responses and in ring order, and every byte before it has landed.

A write response of SLVERR or DECERR is counted in WRITE_ERROR and raises the WRITE_ERROR interrupt
in the fifth cycle after its handshake. It also stops the ring. RING_WPTR stays at the end of the
last response that landed before the failed burst, and no response of that burst or of any later one
is published. From the fifth cycle after the failing handshake the writer offers no further burst
and takes no further word, so later responses wait in the network. Bursts that were already
outstanding complete as usual, and each that fails is counted too. Responses that the writer had
taken but not published are lost. To restart the ring, read the responses up to RING_WPTR and then
write RING_BASE or RING_SIZE, which returns both pointers to 0. A network reset also restarts it,
and an interconnect reset does not.

The writer takes a word from the egress only while the ring has room for the beat that the word
belongs to, the buffer and a queue of four closed bursts have room, the ring is not stopped and the
writer is not flushing. A beat leaves the buffer count, and a burst the queue count, in the third
cycle after the beat or the burst's address is first offered. A full ring holds every later word in
the egress, so no response is lost.

The writer flushes while the network side is in reset or has not yet seen the AXI side up, and in
the cycle after a write to RING_BASE or RING_SIZE takes effect. During a flush it accepts the
remaining words of a response whose first word it had taken, up to and including the last, and drops
them. Every other word is refused and waits in the egress. A stopped ring refuses even these words,
so the rest of a response stays in the egress until the ring restarts and then is dropped. The input
is a network-side port, and its ready comes from flops on ``net_clk_i``, so the writer and the
egress always agree on which words were taken, whenever ``axi_rst_ni`` asserts.

Resets
^^^^^^

The reader and writer take no descriptor and no word at the first four edges after either reset is
released, and the writer takes no word at the first six edges after ``axi_rst_ni`` is released
inside the block. The AXI channel registers, the outstanding counts and the buffer pointers that
follow them are reset by ``axi_rst_ni`` only.

.. list-table::
   :header-rows: 1

   * - reset alone
     - reader
     - writer
   * - network (``net_rst_ni`` or NET_SRST)
     - A request on AR completes unchanged. The data of every outstanding burst is taken and
       discarded, and no descriptor is taken until the last burst has returned. The framer is reset
       with the network, so no cut is sent.
     - A burst whose address was offered before the reset is completed with all its beats, as AXI
       requires. Its address is held until the handshake, and its beats follow with their data or,
       from the third cycle after the reset asserts, with ``m_wstrb_o`` zero. The writer learns of
       the reset through a two-flop synchronizer, so a reset that asserts just after a clock edge
       reaches the W channel at the third edge. Closed bursts not yet
       offered, the buffer and the beat being collected are discarded. The write responses of
       earlier bursts are taken and publish nothing, RING_WPTR returns to 0, a stopped ring restarts,
       and the next response is written from offset 0. Responses that had not been published are
       lost.
   * - ``axi_rst_ni``
     - The descriptor being read is aborted as for a read error, with a cut and an error report, and
       DESC_ERROR counts it. The next descriptor is read normally. With no descriptor being read,
       which includes a descriptor whose last word the framer has accepted, the reset cuts nothing.
       The framer keeps its packet boundary, the root counts no link error and no descriptor
       counter moves.
     - Number the rising edges of ``net_clk_i`` from the assertion, the first edge after it being
       edge 1 (a reset that asserts at an edge can take that edge as edge 1). The writer sees the
       reset through a two-flop synchronizer, so words offered at edges 1 and 2 are taken by the
       usual rules. At edge 3 it discards the closed bursts not yet offered, the buffer and the beat
       being collected, those words included, and bursts in flight are lost with the interconnect.
       From edge 3 on it accepts and drops the remaining words of the response in progress, up to
       and including its last word, and then refuses words until both sides are up. Edge 0 is the
       last edge before the assertion. A write response handshaked at edge -2 or earlier moves
       RING_WPTR as usual, at edge 2 at the latest. One handshaked at edge -1 or 0 publishes
       nothing, stops nothing and is not counted, because the reset may have torn what it carried.
       RING_WPTR does not move from edge 3 on, keeps its value through the reset, and writing
       resumes there. So a response is lost when RING_WPTR does not cover it after edge 2 and one of
       its words is taken at or before edge 2. Every response whose first word is offered later is
       written whole, and the first of them is taken at the seventh edge after the release at the
       earliest. For example, a reset that asserts in the cycle whose closing edge takes a
       response's last word loses that response and also the next one if its first word is taken at
       the following edge. A reset that asserts one cycle earlier loses only the first. A stopped
       ring stays stopped and takes no word.

Where AXI transfers meet
^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - a read error on a beat of a descriptor's last burst
     - the descriptor is aborted and is not counted in DESC_DONE
   * - a read error while the framer stalls with a word offered
     - the word is withdrawn without a handshake and the cut follows in the next cycle
   * - a second error beat in the bursts that are drained after an abort
     - discarded, with no second error report
   * - RING_BASE or RING_SIZE written with bursts in flight
     - the bursts complete at their old addresses and publish nothing. The beats of an offered
       burst that have not yet been offered follow with ``m_wstrb_o`` zero. Closed bursts not yet
       offered and the buffer are discarded, a stopped ring restarts, writing restarts at offset 0
       with the next whole response, and the rest of a response that was partly taken is dropped.
   * - a write error on a burst with later bursts outstanding
     - the later bursts complete and publish nothing, RING_WPTR stays at the last response that
       landed before the failed burst, and each later burst that fails is counted as well
   * - a burst being collected when the ring becomes full
     - the burst is closed at once and written, so that RING_WPTR can reach the responses in it
   * - two writes to the same ring beat outstanding, the later after a ring restart
     - the interconnect keeps their order because they share an ID, so the later write lands last

Where host requests meet
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - a write of 1 to an IRQ_STATUS bit in the cycle in which its event occurs again
     - the event wins and the bit stays set
   * - a push while the queue holds four descriptors and the reader takes one in the same cycle
     - refused and counted
   * - a push while the network is in reset
     - refused and counted
   * - a push while ENABLE is clear
     - accepted, and the descriptor waits
   * - a write to RING_RPTR in a cycle in which a network reset is asserted
     - the reset wins and RING_RPTR is 0
   * - a counter read in the cycle in which its event occurs
     - returns the old value
   * - NET_SRST set while a descriptor is being read
     - the descriptor is abandoned, uncounted, and the queue is emptied
   * - ENABLE cleared while a descriptor is being read
     - the link is cut, the descriptor's remaining words are dropped and it completes
   * - ENABLE cleared and set again while a descriptor is being read
     - the link is cut once, the rest of the descriptor is dropped as if ENABLE had stayed clear,
       it completes, and the next descriptor starts after it
   * - a read error in a descriptor that is followed by queued descriptors
     - the next descriptor starts after the aborted one's reads have returned, and the framer
       hunts for its SYNC sequence
   * - a write to DESC_ADDR or DESC_LENGTH after a push
     - does not change the descriptor that was pushed
   * - responses while the ring is full
     - wait in the network and are written once RING_RPTR moves, in egress order

Core wrapper
------------

``ctm_wrapper`` is placed by the integrator around each core and connects to the endpoint's wrapper
ports. It has a 4-bit wrapper instruction register (WIR), a one-bit bypass register (WBY) and a
wrapper boundary register (WBR). Every wrapper flop is clocked on the rising edge of WRCK and reset
asynchronously by ``wrstn_i`` low, which loads WS_BYPASS into both stages of the WIR and zero into
every other flop.

.. list-table:: ctm_wrapper parameters
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - NUM_IN
     - 8
     - one-bit input cells, on core inputs (at least 1)
   * - NUM_OUT
     - 8
     - one-bit output cells, on core outputs (at least 1)
   * - NUM_CELL2
     - 1
     - two-bit cells, on core clock and mode inputs (at least 1)
   * - SAFE_IN
     - 0
     - NUM_IN bits, the value of each input cell under WS_SAFE
   * - SAFE_OUT
     - 0
     - NUM_OUT bits, the value of each output cell under WS_SAFE
   * - SAFE_CELL2
     - 0
     - NUM_CELL2 bits, the value of each two-bit cell under WS_SAFE
   * - CLOCK_CELL2
     - 0
     - NUM_CELL2 bits, set for each two-bit cell that drives a core clock pin (see `Clock pins`_)
   * - STOP_PULSES
     - 16
     - WRCK pulses after which a clock pin treats its functional clock as stopped (at least 4)

.. list-table:: ctm_wrapper ports
   :header-rows: 1

   * - port
     - width
     - direction
     - function
   * - ``wrck_i``, ``wrstn_i``, ``select_wir_i``, ``shift_wr_i``, ``capture_wr_i``, ``update_wr_i``,
       ``transfer_dr_i``, ``wsi_i``
     - 1 each
     - in
     - from the endpoint's wrapper outputs
   * - ``test_mode_i``
     - 1
     - in
     - scan test: every clock pin passes its functional clock (see `Clock pins`_). Drive it from
       the signal that drives the block's ``test_mode_i``, and tie it low in normal use.
   * - ``wso_o``
     - 1
     - out
     - to the endpoint's ``wso_i``
   * - ``func_in_i``, ``core_in_o``
     - NUM_IN
     - in, out
     - functional inputs from the chip, and the core inputs they drive
   * - ``core_out_i``, ``func_out_o``
     - NUM_OUT
     - in, out
     - core outputs, and the functional outputs they drive
   * - ``func_cell2_i``, ``core_cell2_o``
     - NUM_CELL2
     - in, out
     - functional clock or mode inputs, and the core inputs they drive

.. list-table:: Wrapper instructions
   :header-rows: 1

   * - code
     - instruction
     - data register
     - cell outputs (``core_in_o``, ``core_cell2_o``, ``func_out_o``)
     - cells capture
   * - ``4'h0`` and every unlisted code
     - WS_BYPASS
     - WBY
     - functional value
     - no
   * - ``4'h1``
     - WS_EXTEST
     - WBR
     - update value
     - yes
   * - ``4'h2``
     - WS_INTEST
     - WBR
     - update value
     - yes
   * - ``4'h3``
     - WS_SAFE
     - WBY
     - safe value
     - no
   * - ``4'h4``
     - WS_CLAMP
     - WBY
     - update value
     - no

The WIR has a shift stage and an update stage. With ``select_wir_i`` high, ShiftWR shifts the WIR
shift stage, CaptureWR loads it with the instruction held in the update stage, and UpdateWR decodes
it into the update stage, where every unlisted code becomes WS_BYPASS. TransferDR has no effect
while ``select_wir_i`` is high. With ``select_wir_i`` low, ShiftWR, CaptureWR, UpdateWR and
TransferDR act on the data register of the current instruction only. The WBY captures 0. ``wso_o``
is bit 0 of the selected register's shift path. ShiftWR takes precedence, so CaptureWR, UpdateWR and
TransferDR have no effect at an edge where it is high, and CaptureWR takes precedence over
TransferDR.

The WBR shift path holds ``NUM_IN + NUM_OUT + 2 x NUM_CELL2`` flops. Flop i for i below NUM_IN is
input cell i, the next NUM_OUT flops are the output cells, and two-bit cell k has its primary flop
at ``NUM_IN + NUM_OUT + 2k`` and its preparatory flop at the next position. Data enters at the
highest flop and leaves from flop 0, as in the WIR, so after a shift of exactly the path's length
flop i holds bit i of the data and bit i of the returned data is the old content of flop i.

A one-bit cell has a shift flop, a capture path into it and an update flop, so its output holds
while the register shifts. CaptureWR loads the shift flop with the cell's input (``func_in_i`` for
an input cell, ``core_out_i`` for an output cell). UpdateWR copies the shift flop to the update flop.
A two-bit cell captures its input into the primary flop and keeps its preparatory flop, UpdateWR
copies the primary flop to the update flop, and TransferDR swaps the primary and preparatory flops.
One load of a two-bit cell therefore gives two successive update values on its pin: the primary
value at the first UpdateWR, and the preparatory value after TransferDR and the second UpdateWR.
Further TransferDR and UpdateWR pairs alternate between the two values. CaptureWR, UpdateWR
and TransferDR act on the WBR only under WS_EXTEST and WS_INTEST, so the values that WS_CLAMP holds
are the ones updated before it was loaded. No cell output changes while ShiftWR is high, except a
clock pin that is still completing a switch as described below.

Clock pins
~~~~~~~~~~

A two-bit cell whose CLOCK_CELL2 bit is set drives a core clock pin. It shifts, captures, transfers
and updates exactly like the other two-bit cells, but it switches between the functional clock
(``func_cell2_i``) and its held value without a glitch. The held value is the update value, or the
safe value under WS_SAFE. The functional clock passes through a clock gate whose enable is held
while the clock is high, and the held value reaches the pin only while that gate is closed.

When a WIR update moves the pin off the functional clock (from WS_BYPASS to any other
instruction), the gate closes while the functional clock is low, after a full high phase. The held
value reaches the pin at the next rising edge of the functional clock, where the clock would have
risen. When a WIR update returns the pin to WS_BYPASS, the held value leaves the pin at once, and
the gate opens after at least two further rising edges of the functional clock, so the first
functional pulse follows a low phase of at least one period. Either switch completes within five
functional clock periods. While it is in progress the pin is low, follows the functional clock or
already shows the new source. A switch between two instructions other than WS_BYPASS changes the
held value directly, as on any other cell.

A capture samples the functional clock input into the primary flop. While that clock runs, the
captured bit is unknown, so capture a clock pin only with its clock stopped, or ignore that bit.

The functional clock can be stopped, and the cell then completes the move off it without a clock
edge. It counts WRCK pulses from the WIR update, leaving out every pulse with SelectWIR high and
every UpdateWR pulse while the WBR is the selected data register (WS_INTEST and WS_EXTEST), because
those can move the held value. Under WS_SAFE and WS_CLAMP an UpdateWR pulse is counted. At the
STOP_PULSES-th counted pulse it blocks the functional path and drives the held value, whatever level
the clock stopped at. A load of at least STOP_PULSES bits through the WBR or the WBY after the WIR
update is therefore enough for the held value to reach the pin. For a clock that is still running
this comes after the gate has closed and changes nothing. On a return to WS_BYPASS with the clock
stopped, the pin is low or at the clock's level, and the first four rising edges of a restarted
clock may not reach it.

.. list-table:: Clock pin timing
   :header-rows: 1

   * - event
     - pin
   * - WIR update off WS_BYPASS, clock running
     - held value from a rising edge of the functional clock, at most five periods later
   * - WIR update off WS_BYPASS, clock stopped
     - held value from the STOP_PULSES-th counted WRCK pulse
   * - WIR update to WS_BYPASS
     - held value removed at once, functional clock from the fifth rising edge at the latest
   * - WRSTN asserted
     - held value removed at once, functional clock from its next low phase
   * - ``test_mode_i`` high
     - functional clock from its next low phase, whatever the instruction

The switch is free of glitches, and no high or low phase on the pin is shorter than half a
functional clock period, when you keep to these rules:

- A running functional clock completes five periods within STOP_PULSES WRCK pulses. A slower
  clock is treated as stopped, and the cell can then cut its high phase short.
- After a WIR update that moves the pin, do not update the WIR again, and do not pulse UpdateWR
  into the WBR, within five functional clock periods. When the clock may be stopped, wait for
  STOP_PULSES WRCK pulses before the first UpdateWR.
- Pulses that you generate through the held value last as long as you keep the value, so space
  the UpdateWR pulses at least half a functional clock period apart.

WRSTN is asynchronous and falls outside these rules. It clears the held value and opens the clock
gate at once, so the phase in which it falls can be short. A held value of 1 ends when WRSTN falls,
and when the functional clock is low at that moment its next rising edge reaches the pin less than
half a period later. A core whose pin is off WS_BYPASS is under test at that time, so its state after
a network reset is not defined anyway.

With ``test_mode_i`` high, in scan test, the pin equals the functional clock input
(``core_cell2_o[k]`` equals ``func_cell2_i[k]``) whatever the instruction, the held value, the state
of a switch and ``wrstn_i``. The clock gate is held open and the held value is kept off the pin. The path
holds no flop, only the clock gate and the merging gate, so the pin follows the clock with no more
than their delay (none in RTL simulation). When ``test_mode_i`` rises while the functional clock is
high and the gate is closed, the pin stays low until the clock falls and follows it from then on.

Test mode changes nothing else in the wrapper. The WIR, the WBY and the WBR shift, capture, transfer
and update as usual. The outputs of every other cell, two-bit cells without CLOCK_CELL2 among them,
follow the table of wrapper instructions. The clock pin's switch and its count of WRCK pulses keep
running underneath, so the pin takes the state that they have reached as soon as ``test_mode_i``
falls.

``test_mode_i`` is static. You must change it only while ``wrstn_i`` is low, or under WS_BYPASS once
the switch back to the functional clock has completed (five functional clock periods after the WIR
update). The pin then carries the functional clock on both sides of the change, so the change makes
no glitch. A change at any other time can cut a phase on the pin short.
