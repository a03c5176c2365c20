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
reports ``wr_up_o`` and ``rd_up_o``.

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
     - ``wrap_op_t``
   * - ``CMD_WDATA``
     - bits 31:0 are wrapper shift data
   * - ``CMD_ABORT``
     - none

The core side answers through an 8-entry ``ctm_async_fifo`` of ``rsp_t``. Each answer begins with a
``core_rsp_hdr_t`` word and ends with ``last``. A status answer carries status words 0 to 3, and the
network side adds the down and missed flags to word 0 and appends word 4. Unload and wrapper data
come in chunks of at most five words, and the network side numbers the chunks.
