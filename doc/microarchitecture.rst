Microarchitecture
=================

This document describes the network-internal formats and the ports between units. What is seen at
the ports of the block is specified in the interface specification, and the package ``ctm_pkg``
holds every type named here.

Resets and clocks
-----------------

Each domain has one ``ctm_reset_sync`` in ``ctm_top_pin`` or ``ctm_core``, and every unit receives
the synchronized reset of each domain that it contains. The network reset is the AND of
``net_rst_ni`` and the inverted network soft reset of TAM_CTRL. Every queue between two domains is a
``ctm_async_fifo``, which holds both of its sides in reset while either side's reset is asserted and
reports ``wr_up_o`` and ``rd_up_o``. The storage of the FIFO, like that of the fabric hop buffers and
the framer's beat queue, is a ``ctm_regfile`` whose rows are each clocked through their own
``ctm_clock_gate`` and written without a per-bit enable mux.

Framer stream
-------------

The framer hands the sequencer one ``frm_t`` beat per accepted word with valid and ready.

.. list-table::
   :header-rows: 1

   * - kind
     - data
     - good
   * - ``FRM_HDR``
     - header word, whose check has passed
     - 1
   * - ``FRM_DATA``
     - payload word
     - 1
   * - ``FRM_CRC``
     - received CRC word
     - 1 when the CRC matches
   * - ``FRM_ERR``
     - ``err_code_e`` in bits 7:0, and the header word's top 24 bits in bits 31:8 for a check error
     - 0

``FRM_ERR`` with ``ERR_CUT`` ends a packet that was cut short, in place of its CRC beat. A header
that fails its check gives ``FRM_ERR`` with ``ERR_HDR_CHECK`` and no header beat.

Forward lane messages
---------------------

The forward lane carries ``fwd_t`` beats: a 32-bit word, ``sop`` on the first word of a message,
``eop`` on the last, and ``mask`` on the word that the fabric root replaces with each branch's own
17-bit mask (bit h selects hop h). The first word of every message is a ``msg_hdr_t``.

.. list-table::
   :header-rows: 1

   * - message
     - header tag
     - header arg
     - words after the header
   * - ``MSG_CFG``
     - write tag
     - register address in bits 7:0
     - mask word, value word
   * - ``MSG_SHIFT``
     - 0
     - group count G
     - 2G descriptor words, payload words, END word (``msg_end_t``)
   * - ``MSG_LAUNCH``
     - pulse count in bits 1:0
     - group bit mask
     - none
   * - ``MSG_UNLOAD``
     - 0
     - cycle count
     - mask word
   * - ``MSG_STATUS``
     - query tag
     - 0
     - mask word
   * - ``MSG_WRAP``
     - 0
     - number of operation and data words
     - mask word, operation and data words
   * - ``MSG_ABORT``
     - 0
     - 0
     - none

An END word with ``good`` clear, and every ``MSG_ABORT``, aborts the open pattern of every endpoint
and clears its chain-valid flag. The sequencer sends ``MSG_ABORT`` after every packet that it
discards and after every framing error.

Return path
-----------

Every response travels as ``rsp_t`` beats from its header word to its last data word, with ``last``
set on the last. The egress appends the CRC word. A response is at most seven words on the return
path.

Acknowledgment chain
--------------------

Each endpoint drives an ``ack_t``. For the last configuration message it has seen, ``tag`` is that
message's tag, and ``done`` is set once the endpoint has completed the write, at once if it is not
in the mask or the register is an endpoint register. ``missed`` is 1 and ``first_valid`` is set with
``first_missed`` equal to the endpoint's id when the write completed as missed. Each hop registers
``ack_merge(own, behind)``. The hop at the end of a branch uses a neutral ``behind``: its own
endpoint's tag, ``done`` set, ``missed`` zero and ``first_valid`` clear. The network side's edge detector on the acknowledge toggle follows its synchronizer in every cycle,
also while the domain is down, and an edge that arrives while the domain is down is dropped. A domain
comes back up no earlier than three network cycles after the acknowledge toggle last changed, which
the two heartbeat edges required after a flush already guarantee. The broadcast model in
``model/bcast.m`` depends on these rules. The broadcast root registers the eight branch values, requires every tag to equal the
issued tag with ``done`` set, sums the missed counts and takes the lowest first missed id.

Command queue
-------------

The network side of an endpoint pushes ``cmd_t`` entries into a 32-entry ``ctm_async_fifo``.

.. list-table::
   :header-rows: 1

   * - command
     - argument
   * - ``CMD_SHIFT``
     - ``cmd_shift_t``: stimulus, expected and mask bits of one shift cycle
   * - ``CMD_PACK``
     - ``cmd_shift_t`` holding four shift cycles of a group of up to four chains, or two of a group
       of five to eight chains, one cycle per lane
   * - ``CMD_START``
     - ``cmd_start_t``: pattern length in shift cycles, pattern id, divider, compare mode and chain
       count
   * - ``CMD_END``
     - bit 0 is the verdict of the packet (1 is good)
   * - ``CMD_LAUNCH``
     - bits 1:0 are the capture pulse count
   * - ``CMD_CFG``
     - ``cmd_cfg_t``: tag, core register address and value
   * - ``CMD_STATUS``
     - bits 7:0 are the query tag
   * - ``CMD_UNLOAD``
     - ``cmd_unload_t``: cycle count, chain count and divider
   * - ``CMD_WRAP``
     - ``cmd_wrap_t``: final flag, divider, raw operation code, WIR select and bit count
   * - ``CMD_WDATA``
     - ``cmd_wdata_t``: final flag and 32 bits of wrapper shift data
   * - ``CMD_ABORT``
     - none

A group of up to eight chains packs its shift cycles so that the queue holds more of them. Each of
the three 16-bit fields of ``cmd_shift_t`` is split into lanes of 4 bits (up to four chains) or 8
bits (five to eight chains), and lane l holds shift cycle l of the entry, chain 0 in the lane's bit
0. A group of nine chains or more has one lane of 16 bits and always uses ``CMD_SHIFT``. The slicer
starts a ``CMD_PACK`` entry only once all of its cycles are in its accumulator, so an entry never
waits for a later word. It sends a cycle alone as ``CMD_SHIFT`` in the last cycles of a pattern,
when fewer than one entry's cycles remain, and ahead of an END or any other command, so that the
cycles of a packet always enter the queue ahead of its END. The shift control takes one lane per
pulse and pops the entry after its last lane, so it still fires one pulse per core cycle at a
divider of 1.

.. list-table:: Shift cycles held by the 32-entry command queue
   :header-rows: 1

   * - chains
     - cycles per entry
     - cycles held
   * - 1 to 4
     - 4
     - 128
   * - 5 to 8
     - 2
     - 64
   * - 9 to 16
     - 1
     - 32

The slicer's accumulator is 80 bits, a ring of five 16-bit lanes. It holds the widest entry (48
bits) and one incoming word. Each word is written into the next two lanes, and an entry is read as a
window of four lanes from the lane that holds its first bit. The window is read on the cycle that
the entry issues, and a word that arrives on that cycle may take the space the entry frees. The
slicer therefore takes one word of its group per network cycle at every group width, as long as its
command queue has room.

The core side answers through a 4-entry ``ctm_async_fifo`` of ``rsp_t``. Each answer begins with a
``core_rsp_hdr_t`` word and ends with ``last``. A status answer carries status words 0 to 3, and the
network side adds the down and missed flags to word 0 and appends word 4. Unload and wrapper data
come in chunks of at most five words, and the network side numbers the chunks.

``ctm_ep_rsp`` copies every answer into its assembly buffer before it offers the response. The
queue's read side is reset with its write side when the core domain goes down, and a response that
had only partly left would block the merges of the return path. The buffer holds the five data
words. The header and source words are rebuilt as they leave, from the stored packet type, sequence
number and code, with the length taken from the index of the last word. The queue only has to cover
the pointer round trip while the core side writes a chunk. Four entries keep up with an unload of 16
chains at one pulse per three core cycles when the core clock is as fast as the network clock.

Wrapper controller
------------------

``ctm_ep_net`` turns a ``MSG_WRAP`` for its own hop into queue entries. Each operation word becomes
a ``CMD_WRAP`` and is followed by ``ceil(N / 32)`` ``CMD_WDATA`` entries for WIR and WDR. The entry
made from the message's last word has its final flag set, and a packet without operations becomes
one ``CMD_WRAP`` with code ``4'hF`` and the final flag. The divider is taken from EP_SHAPE as the
entry is made.

The network side owns each WRAP packet from its mask word. ``ctm_ep_rsp`` keeps WRAP packets and
status queries in one four-entry list in command order, each entry marked bound when the domain was
up at the push, and clears every bound flag while the domain is down. A bound WRAP entry is retired
by the core's final chunk. An unbound one is answered locally with code 3, numbered with the count
of chunks of that packet already assembled, which survives the domain going down. A final chunk
without data words arrives as a lone header word with ``last`` set. Words of a packet whose domain
went down are dropped on the network side, so a domain that returns in mid-packet never executes its
tail.

``ctm_ep_wrap`` runs in the core domain. The dispatcher hands it the queue head when that is a
``CMD_WRAP`` or ``CMD_WDATA`` and no launch, unload, status answer or register write is active, and
it blocks every other command from the first operation of a packet until the packet's final chunk
has been sent. Its operation state machine has these states:

.. list-table::
   :header-rows: 1

   * - state
     - action
   * - ``OP_IDLE``
     - takes a ``CMD_WRAP``. RESET lowers WRSTN. Any other valid operation raises WRSTN, goes to
       ``OP_WAKE`` if WRSTN was low and to ``OP_DRIVE`` otherwise. Skipped codes and zero-length
       shifts end at once.
   * - ``OP_HOLD``
     - keeps WRSTN low for a second cycle after RESET
   * - ``OP_WAKE``
     - one cycle, so that WRSTN leads the first pulse by at least 2 core cycles
   * - ``OP_DRIVE``
     - once the spacing counter allows, the data word is present (or the packet has ended) and the
       word buffer has room, sets the controls and WSI and enables the gate
   * - ``OP_PULSE``
     - the gated edge, at which WSO is sampled into the current word. The last pulse ends the
       operation.
   * - ``OP_CLOSE``
     - the packet's last operation has ended, and the final chunk is being sent

A spacing counter counts core cycles from each pulse. A pulse is enabled only when the counter has
reached ``max(divider, 2) - 1``, so pulses are at least ``max(divider, 2)`` cycles apart. The
control and WSI flops change only at edges where the gate enable is low, and they are cleared in
every state but ``OP_DRIVE`` and ``OP_PULSE``. A data word is taken from the queue at each 32-bit
boundary, and zeros are used once the packet's final entry has been taken. Returned bits are
collected into a word that starts empty for each operation and enters an 8-word buffer when full or
at the operation's last bit. A chunk of five words leaves as soon as five words wait, and the final
chunk with the remaining zero to four words leaves in ``OP_CLOSE``.

The synchronized flush clears the controller at the next core edge, and the gate enable is masked by
the flush, so no pulse follows. The controller's asynchronous reset is the core reset combined with
the clear of a lost domain, so WRSTN and every control fall with the core clock stopped.
