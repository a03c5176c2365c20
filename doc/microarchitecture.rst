Microarchitecture
=================

The units of the block pass their traffic as typed beats: ``frm_t`` from the framer through the
run-length decoder to the sequencer, ``fwd_t`` on the forward lane, ``rsp_t`` on the return path, and ``cmd_t`` and ``rsp_t``
through the queues between each endpoint's network and core sides. Every type named here is
defined in the package ``ctm_pkg``. What you see at the ports of the block is specified in the
interface specification.

Resets and clocks
-----------------

Each domain reset is released through one ``ctm_reset_sync`` in its own clock. The network and
tester resets are synchronized in ``ctm_top_pin``, the register, network and AXI resets of the
memory-fed build in ``ctm_top_mem``, and each core reset in its ``ctm_endpoint``. Every unit
receives the synchronized reset of each domain that it contains. The network reset is the AND of
``net_rst_ni`` and the inverted network soft reset of TAM_CTRL. Every queue between two domains is a
``ctm_async_fifo``, which holds both of its sides in reset while either side's reset is asserted and
reports ``wr_up_o`` and ``rd_up_o``. The storage of the FIFO, like that of the fabric hop buffers and
the framer's beat queue, is a ``ctm_regfile`` whose rows are each clocked through their own
``ctm_clock_gate`` and written without a per-bit enable mux.

The block's ``test_mode_i`` reaches every ``ctm_reset_sync`` and the clock gates of the tester,
network and core domains, including the two reset synchronizers inside each ``ctm_async_fifo`` and
the row gates of each ``ctm_regfile``. The one exception is the response buffer of
``ctm_axi_writer``, whose row gates have their test enable tied low because the host has no
test-mode input. With ``test_mode_i`` set, each synchronized reset is the pin's own reset (for a
FIFO, the AND of its two side resets) and every row is clocked at every edge, so scan can load and
observe the rows. The FIFOs do not work as queues in this mode. ``tb_async_fifo`` and
``tb_regfile`` check both modes.

The reader's 4 KB buffer is a ``ctm_ram_1r1w`` of 256 entries of 128 bits, with one write port and
one registered read port on the network clock. In the ASAP7 build (``CTM_ASAP7``, which implies
``CTM_RAM_MACROS``) a shape over 4,096 bits is placed on the platform's ``fakeregfile_128x64``
macros, two banks of two side by side for the reader, and any shape over 4,096 bits that does not
tile them stops elaboration. Smaller shapes, and every shape in the RTL simulation, use a flop
array. The macro gives its read data only in the cycle after the read, 218 ps after the clock, so
the wrapper holds it until the next read, as the flop array does. A read of the entry that is
written in the same cycle returns old data from the flop array and unknown data from the macro
models, and no user relies on it.

Clock crossings
~~~~~~~~~~~~~~~

The table lists every crossing, what each side sees while the other side is in reset, and the
register that first takes a valid, ready or level that changes because of the other side's reset.
A FIFO's reset synchronizers assert at once when either side's reset is asserted, so ``wr_ready_o``,
``wr_free_o``, ``rd_valid_o``, ``rd_data_o`` and the up flags change at a time unrelated to the clock
of the side that reads them. A consumer that is not named with a register below uses such a signal
in logic ahead of several flops, and the known issues list each of these. The test column names the
testbench and phase that resets each side alone in mid-traffic and makes an access in the first
cycle after the reset ends.

.. list-table::
   :header-rows: 1

   * - crossing
     - while the other side is in reset
     - first register
     - test
   * - ingress queue, tester to network (``ctm_tp_ingress``, ``u_fifo``)
     - The tester side is not ready and is down, so ``tp_stop_o`` is high. The network side sees no
       valid, and its link drops two cycles later, which sends a cut.
     - ``tp_stop_q`` on the tester side. On the network side ``stage_valid_q`` and ``stage_q`` take
       the valid and the word, which moves on to ``word_q`` one cycle later only if the up flag is
       still high then. ``word_valid_q`` is the one flop that takes the up flag for this, and
       ``u_read_up_sync`` takes it for the cut.
     - ``tb_tp_port`` phases "tester reset" and "network reset"
   * - TAM enable into the tester domain (``ctm_tp_ingress``, ``u_tam_en_sync``)
     - a TRST or network reset lowers the enable, and the tester side raises ``tp_stop_o``. In a
       tester reset the synchronizer holds 0.
     - ``u_tam_en_sync``
     - ``tb_tp_port`` phases "TAM disable" and "tester reset"
   * - overflow count, tester to network, and the network reset in the tester domain
       (``ctm_tp_ingress``, ``u_overflow_sync``, ``u_tp_net_reset_sync``)
     - A tester reset keeps the Gray count, which stops because the queue is down, so the network
       side reads the same value throughout. A network reset clears the count on both sides, and
       the tester side releases it two tester edges after the network side.
     - ``u_overflow_sync``, ``u_tp_net_reset_sync``
     - ``tb_tp_port`` phases "tester reset", "network reset", "overflow count across a tester
       reset" and "overflow count across a network reset"
   * - egress queue, network to tester (``ctm_tp_egress``, ``u_fifo``)
     - The network side is not ready, and a response that was partly pushed is discarded and
       counted lost once the up flag is seen low. The tester side sees no valid, and its read
       pointer and read word change at once. The word read at that edge is not presented, and
       ``tp_out_valid_o`` falls at the first or second tester edge.
     - ``u_write_up_sync`` takes the up flag on the network side, and ``write_room_q`` takes the
       up flag and the free count, so ``in_ready_o`` comes from flops. On the tester side
       ``hold_valid_q`` and ``hold_entry_q`` take the read valid and word, which move on to
       ``tp_out_valid_q`` and ``tp_out_data_q`` one edge later only if ``read_up`` is still high
       then. ``tp_out_valid_q`` is the one flop that takes the up flag, and ``tp_out_data_o`` is
       gated by it. ``tp_out_last_q`` is loaded beside ``tp_out_data_q``, and the delivered count
       steps at the edge that takes a last word, when ``tp_out_valid_q`` and ``tp_out_last_q`` are
       both high. A tester reset clears ``hold_valid_q`` and ``tp_out_valid_q`` without a clock,
       so a last word that is held or presented but not yet taken is never counted and its
       response is charged as lost. A network reset clears the count itself.
     - ``tb_tp_port`` phases "tester reset", "tester reset at each word of a response", "network
       reset" and "network reset within a response" (8 offsets), and ``tb_top_egress_reset``
   * - delivered count, tester to network, and the network reset in the tester domain
       (``ctm_tp_egress``, ``u_delivered_sync``, ``u_tp_net_reset_sync``)
     - A tester reset keeps the count, and a network reset clears it on both sides. When the
       queue comes back from a flush, the network side charges as lost the last words pushed and
       not yet delivered. The two counts differ by at most the queue depth of 8 plus 3
       (``LAST_SPAN``), one each for the holding register, the output register and the skew
       between the pointer and count synchronizers, so 4 bits hold them.
     - ``u_delivered_sync``, ``u_tp_net_reset_sync``
     - ``tb_tp_port`` phases "tester reset", "tester reset at each word of a response" and
       "network reset" (lost count)
   * - TAM_CTRL, TCK to network (``ctm_tap``, ``u_trst_net_sync``, ``u_ctrl_sync``)
     - TRST clears TAM_CTRL and the update toggle. Because a short pulse can leave the toggle
       unchanged and fall between two network edges, TRST also asserts ``u_trst_net_sync`` without a
       clock, which holds ``trst_hold_n`` low over at least two network edges. ``u_ctrl_sync`` takes
       it, and the network side lowers the enable within 4 network cycles of TRST falling. A
       network reset lowers the enable, and the network side reloads it from TAM_CTRL once it is
       out of reset.
     - ``u_ctrl_sync``
     - ``tb_tap_resets`` phases "network reset during TAM_CTRL writes" and "TRST during TAM_CTRL
       writes", and ``tb_tap`` phase "short TRST pulses" (0.4 ns at four offsets from the network
       edge, at both toggle parities)
   * - TAM_STATUS, network to TCK (``ctm_tap``, ``u_status_sync``, ``u_status_req_sync``,
       ``u_status_ack_sync``)
     - The status word crosses as a snapshot with a two-phase handshake. The network side loads
       ``status_snap_q`` from ``status_i`` when it sees the request change and acknowledges in the
       same cycle, and the snapshot then holds still until the next request. ``u_status_sync``
       carries the snapshot into TCK. The acknowledge passes ``u_status_ack_sync`` and one more flop
       (``status_ack_seen_q``), so when it has arrived every bit of ``u_status_sync`` has settled.
       ``status_tck`` then takes the snapshot and ``status_req_q`` toggles. One round takes 4 to 5
       TCK cycles. Both halves of the handshake reset only with TRST
       (the network half through ``u_trst_net_sync``), so a network reset leaves it running and
       TAM_STATUS shows the reset values of the status sources. After TRST, ``status_tck`` reads
       zero until the first round completes, within 5 TCK cycles.
     - ``u_status_req_sync`` and ``status_ack_q`` on the network side, ``u_status_sync`` and
       ``u_status_ack_sync`` on the TCK side
     - ``tb_tap_resets`` phases "network reset during TAM_STATUS reads" and "TRST during TAM_CTRL
       writes", and ``tb_tap`` phase "TAM_STATUS across a skewed count step"
   * - command queue, network to core (``ctm_endpoint``, ``u_cmd_fifo``)
     - The network side is not ready and is down, and its free count reads the full depth. The core
       side sees no valid, and the flush follows through ``u_flush_sync``.
     - ``queue_up_q`` and ``queue_free_q`` of ``ctm_endpoint`` on the network side, which feed
       ``ep_up`` and the slicer's credit. On the core side the valid still reaches
       ``buffer_count_q`` and ``buffer_q``, and ``queue_up_q`` of ``ctm_ep_core`` flushes the core
       side from the next edge, which masks the pulses of an entry taken at that edge and keeps it
       from writing a common register.
     - ``tb_endpoint`` phases "core reset with a query and a write outstanding" and "network reset
       during traffic"
   * - response queue, core to network (``ctm_endpoint``, ``u_rsp_fifo``)
     - The core side is not ready, and the flush follows. The network side sees no valid, and the
       domain goes down.
     - ``queue_up_q`` of ``ctm_ep_core``, whose flush clears the status, chunk and wrapper state
       that the ready reaches. On the network side ``queue_up_q`` of ``ctm_endpoint``, and
       ``ctm_ep_rsp`` offers a response built from core words only if ``ep_up`` is still high in
       the cycle after its last word, and retires a SIGN without REPORT by its completion under the
       same check. Otherwise it drops the response and answers the query as domain down.
     - ``tb_endpoint`` phases "core reset in a WRAP" and "network reset during traffic"
   * - core alive, heartbeat, buffer idle and write acknowledge, core to network (``ctm_endpoint``,
       ``u_core_up_sync``, ``u_heartbeat_sync``, ``u_idle_sync``, ``u_ack_sync``)
     - a core reset clears the alive flag, the heartbeat and the acknowledge, so the domain goes down
       and a write outstanding completes as missed. It sets the idle flag, which is then unused,
       because a down domain drops any held commit. A network reset clears the synchronizers.
     - the four synchronizers
     - ``tb_endpoint`` phases "core reset with a query and a write outstanding" and "network reset
       during traffic"
   * - domain flush, network to core (``ctm_ep_core``, ``u_flush_sync``, ``u_flush_hard_sync``)
     - a network reset sets the flush, which the core side takes two core edges later. A core
       reset clears the synchronizers.
     - ``u_flush_sync``, ``u_flush_hard_sync``
     - ``tb_ep_core`` test ``core_reset_mid_traffic``, ``tb_endpoint`` phase "network reset during
       traffic"
   * - host reader and writer, network reset and AXI reset on ``net_clk_i`` (``ctm_axi_alive``,
       ``u_net_alive_sync``, ``u_axi_alive_sync``)
     - The AXI side sees the network side down through ``u_net_alive_sync``. It finishes an
       offered burst with no strobes, and its write responses publish nothing. The network side
       sees the AXI side down through ``u_axi_alive_sync`` from the second edge after the
       assertion. It then flushes the buffer, the burst queue and the words taken in those two
       edges, accepts and drops the rest of the response in progress, and refuses words until
       both sides are up. Neither side takes a descriptor or a word at the first four edges after
       either reset is released.
     - the two synchronizers, ``desc_ready_q`` for the descriptor ready of ``ctm_axi_reader``,
       and the ``settle_*_q`` stages and ``u_light_sync`` of ``ctm_axi_writer``. Every
       network-side flop that the input ready, software or an interrupt sees (``wptr_q``,
       ``stopped_q``, ``packet_q``, ``error_q``, ``buffer_count_q``, ``queue_count_q``) takes the
       channel half's publishes, failures, row frees and burst issues only after three settle
       stages, and a publish or failure is applied only while ``axi_alive_sync`` is high. An AXI
       reset that asserts at the capture edge shows in ``axi_alive_sync`` by the third edge, so a
       capture that it may have torn is dropped, and the flush clears the stages and the counts.
       Only ``queue_read_q`` takes the burst issue at once, because it addresses the queue head,
       and the flush clears it before the channel half is up again.
     - ``tb_mem_host`` directed tests ``net_reset``, ``srst`` and ``axi_reset``, and the AXI reset
       around a response's last word. ``tb_axi_host`` scenarios "writer AXI reset mid-packet",
       "writer AXI reset around a response's last word", "writer AXI reset around a
       publishing write response" and "writer empty ring across a network reset". Assertions
       ``wptr_from_publish``, ``wptr_still_while_axi_down`` and ``not_full_in_reset``.
   * - domain resets (``ctm_reset_sync`` in ``ctm_top_pin``, ``ctm_top_mem`` and ``ctm_endpoint``)
     - assertion at once, release two edges of the domain's clock after the pin rises, and the
       pin itself in test mode
     - the synchronizer's second flop
     - ``tb_regfile`` phase "reset synchronizer", ``tb_top_resets`` (every reset of
       ``resets.tam``)

Framer stream
-------------

The framer hands the run-length decoder one ``frm_t`` beat per accepted word with valid and ready,
and the decoder hands the sequencer the beats of the expanded stream in the same form.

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
The decoder also closes a failed RLSHIFT with ``FRM_ERR`` in place of a good CRC beat, with
``ERR_LENGTH`` or ``ERR_ENCODING`` in bits 7:0 and zero in bits 31:8.

Run-length decoder
------------------

``ctm_rl_decode`` expands every RLSHIFT into the SHIFT packet that it encodes and passes every other
beat unchanged. The sequencer handles type 14 as a SHIFT. It checks G in 1 to 8 and a length of at
least 1 + 2G, forwards ``MSG_SHIFT`` with G, and closes the packet at the CRC or ``FRM_ERR`` beat
without counting words. Its ERROR responses therefore name the RLSHIFT header as it was sent.

The decoder holds a four-entry input buffer whose entries shift toward entry 0, so the head and the
beat behind it are always in the same flops. ``in_ready_o`` is high while an entry is free, from
the level flops and a flop that holds it low until the cycle after reset, and it does not depend on
``out_ready_i``. Outside an RLSHIFT, with the buffer empty, the input beat is offered to the
sequencer in the cycle that it arrives and enters the buffer only when the sequencer does not take
it. Every beat outside an RLSHIFT, a CFG included, therefore reaches the sequencer with no added
cycle unless beats of an earlier packet still wait in the buffer, and the broadcast write timing is
unchanged. This is the one path through the decoder without a flop. Every other output beat comes
from the head, from the repeat stage or from the closing code, all of them flops, and
``out_ready_i`` reaches no output.

.. list-table:: Decoder modes
   :header-rows: 1

   * - mode
     - beats at the head
     - output
   * - ``ModePass``
     - every beat outside an RLSHIFT
     - unchanged. An RLSHIFT header leaves unchanged and selects ``ModeWord0`` when it passes the
       length rule, and ``ModeDrop`` without a closing code when it fails.
   * - ``ModeWord0``
     - word 0, when it was not yet buffered behind the header
     - nothing. E below 2G sets code 3 and a reserved bit code 6, both with ``ModeDrop``. Otherwise
       E - 2G is loaded as the body count. Word 0 that is already in entry 1 when the header leaves
       is checked and taken in the same cycle, and the mode is skipped.
   * - ``ModeDescriptor``
     - the 2G descriptor words
     - unchanged
   * - ``ModeBody``
     - control words, literal words and the closing beat
     - the expanded body words, then the CRC beat unchanged when the body count is zero and no token
       is open. A good CRC beat that comes earlier becomes ``FRM_ERR`` with code 6, and a bad one or
       a cut passes unchanged.
   * - ``ModeDrop``
     - the rest of a failed packet
     - nothing until the closing beat. Every buffered payload word ahead of the closing beat is
       dropped in one cycle, and the closing beat is offered from whichever entry holds it. After a
       fault a good CRC beat becomes ``FRM_ERR`` with the recorded code. After a header that failed
       the length rule it passes unchanged, because the sequencer has already given that packet
       code 3. A bad CRC beat or a cut always passes unchanged.

A control word is taken from the head when no token is open. To avoid a lost output cycle between
tokens, it is also taken in the cycle of the previous token's last word: from the head behind the
last word of a REPEAT, and from entry 1 behind the last literal or descriptor word, which pops two
entries in one cycle. A control word that arrives later starts its token one cycle after it reaches
the head. Its checks look only at its own bits, at the number of body words output so far (held up
to 32) and at whether any body word is still missing. A token that would run past E - 2G is stopped
in the cycle of the last body word, so the closing beat can follow in the next cycle. The output is
the same as if the fault were raised at the token's first word beyond the count.

With the sequencer taking every beat, each output beat of an RLSHIFT leaves no later than the cycle
after the beat before it, or two cycles after the last input word that it needs was accepted,
whichever is later. The interface specification allows six. A beat of a later packet that was taken
while a REPEAT ran waits in the buffer behind it, so it can leave many cycles after it was taken,
and only the first of the two bounds holds for it.

Two paths are longer than one step of the per-cycle budget. The first stage of the history read
selects by the distance of a control word that is decoded in the same cycle, so the word's checks
against the fill count come ahead of the 8-way select. E - 2G is computed in the cycle in
which word 0 is taken, behind the header's length check when word 0 sits behind the header, and
the result passes through the body count's decrement before its flop, although no body word can
leave in that cycle. Both met timing in the figures below.

The parameters ``HISTORY`` and ``COUNT_W`` exist so that the proof can run at a reduced size, and the
block uses their defaults of 32 and 16. A distance above ``HISTORY`` and a count with a bit set at or
above ``COUNT_W`` are encoding errors.

The last 32 body words are kept in a shift register. Entry 0 holds the newest, and every body word
that leaves shifts it. A REPEAT of distance d therefore reads entry d - 1 for its whole length. The
read takes two stages to stay within one 8-way select per stage. The first stage takes, from each
group of eight entries, the word at position (d - 1) mod 8 of the history as it will stand in the
next cycle (entry k - 1 when a body word leaves in the current cycle, entry k otherwise), and
registers the four candidates. The second stage selects the candidate of group (d - 1) div 8 as the
output. For distance 2 the first stage reads entry 0, which holds the word that left one cycle
earlier. For distance 1 the output reads entry 0 directly and skips both stages, because the first
stage would need the word that leaves in the same cycle. A REPEAT thus gives one word per cycle from
its first cycle, and the input buffer fills behind it.

A fault stops the output at once and records the closing code. The payload words already
buffered are dropped in one cycle, and later ones as they arrive. A network reset returns the
decoder to ``ModePass`` with an empty buffer. The history and the candidates have no reset, and a
REPEAT reads only entries written in its own packet, because the distance is checked against the
fill count.

.. list-table:: Decoder synthesized alone (``make synth-time-rl_decode``)
   :header-rows: 1

   * - figure
     - value
   * - cells
     - 7,384
   * - flops
     - 1,358, of which 66 have a reset
   * - worst setup slack, slow corner
     - +592.6 ps, from the buffer level to ``out_o``, against the 20 % output delay
   * - worst setup slack between flops, slow corner
     - +861.3 ps
   * - worst hold slack between flops
     - +83.9 ps at the slow corner, +38.8 ps at the fast corner

The closing beat of a failed packet is selected from the buffer entries by constant indices. An
indexed read at the found position makes Yosys infer the buffer as a memory whose read address
depends on its own read data, and the conversion for the proof then stops with a logic loop,
although the netlist has none.

The decoder is also a unit of ``make pnr`` (``rl_decode``). Its layout figures are in Verification
(Sign-off runs, Release 1.2).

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
     - write tag, the low byte of the 16-bit CFG_DONE sequence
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
   * - ``MSG_SIGN``
     - bit 7 CHECK, bit 6 REPORT
     - group bit mask
     - signature id word (bits 15:0), expected signature word

An END word with ``good`` clear, and every ``MSG_ABORT``, aborts the open pattern of every endpoint
and clears its chain-valid flag. The slicer takes the END of every SHIFT packet at every endpoint
whose domain is up, whether or not its group was in the packet. It pushes a ``CMD_END`` with
verdict 0 for a packet whose CRC fails, so that END reaches every core side and sets its void flag.
A good END that leaves the endpoint's load open is carried as a commit flag instead (see
`Command queue`_). ``MSG_ABORT`` becomes a
``CMD_ABORT`` at every endpoint, and a write to EP_GROUP, EP_SHAPE or EP_LENGTH pushes one while the
domain is up. No abort event needs a command of its own. The sequencer sends ``MSG_ABORT`` after every packet that it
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

The network side of an endpoint pushes ``cmd_t`` entries into a 32-entry ``ctm_async_fifo``. An
entry holds the command, its argument and a commit flag.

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
     - ``cmd_start_t``: pattern length in shift cycles, pattern id, divider, response mode and chain
       count
   * - ``CMD_END``
     - bit 0 is the verdict of the packet. Only an END with verdict 0 is queued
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
   * - ``CMD_SIGN``
     - ``cmd_sign_t``: CHECK, REPORT and signature id
   * - ``CMD_SEXPECT``
     - ``cmd_sexpect_t``: expected signature, always the entry right behind its ``CMD_SIGN``

The slicer issues every END as a ``CMD_END`` whose ``cmd_end_t`` argument holds the verdict
(``good``) and ``load_open``, set when the endpoint's load has cycles still to come in a later
packet. ``ctm_ep_commit`` sits between the slicer and the queue. It remembers whether a
``CMD_START``, ``CMD_SHIFT`` or ``CMD_PACK`` has passed since the last commit left. A good END that
finds no such entry and no held commit has nothing to commit and is dropped, so that the ENDs of
packets for other groups never take entries in the queue of an endpoint that is busy, for example
with an unload whose response path is stopped. A good END with ``load_open`` set is held. Such an
END inside a load is not queued, because at a divider of 1 it would take a pulse slot, and because
the core side reads at most one entry per core cycle, it would also take a cycle of the read
bandwidth that a group of one shift cycle per entry needs in full. It sets a pending commit instead,
and the next entry that the stage passes carries the commit flag and clears it. Consecutive held
ENDs merge into one commit. An END that closes the load is queued as it is and commits by itself,
with the flag clear. It follows the load's last shift cycle, so it takes no pulse slot of a pattern.
A bad END is always queued and carries any pending commit, so the core side first commits the
results of the packets before it and then aborts. A ``CMD_SEXPECT`` never carries the flag, which
its ``CMD_SIGN`` takes.

A held commit must still reach the core side when no entry follows, or a network reset or a lost
domain would discard results that the END committed. ``ctm_ep_core`` flags an empty command buffer
(``idle_o``) from the same edge as its buffer count, and ``u_idle_sync`` brings the flag into the
network domain. Once the commit is held, the slicer has nothing but ENDs on the way
(``ends_only_o``), the stage passes no entry, the queue's free count shows it empty and the flag is
set, all for four network cycles in a row, the stage queues a lone good ``CMD_END`` itself. The ENDs
of other groups' packets that the stage holds or drops meanwhile do not restart the wait, and the
lone END also covers an END held in its own cycle. The free count passes one flop more than the
flag, so the two seen together mean that the core side has popped every entry and has none left in
its buffer. An entry that the first-pulse hold keeps in the buffer therefore also keeps the lone END
back, and the END meets the pattern's next data only in a gap that has already begun. The pending
commit is lost whenever the queue or the endpoint is down, because the core side flushes then.

The two entries of a SIGN are pushed in consecutive cycles and only when the queue has room for
both, so the core side never holds a ``CMD_SIGN`` at the head without its ``CMD_SEXPECT`` close
behind. In signature mode the slicer puts the mask bits of each cycle in the mask field and zeros in
the expected field. In signature unmasked mode it sets every mask bit, and the core side keeps the
chains at and above the chain count out of the MISR. The response mode is registered at the pattern
start beside the chain count and selects the split in the pipeline stage that already separates
stimulus, expected and mask, so the window and issue paths are unchanged.

``ctm_ep_net`` selects a SIGN by the EP_GROUP value that it holds when the header arrives, keeps the
signature id from the second word and hands the slicer one ``CMD_SIGN`` request with the expected
signature beside it. The slicer grants the request only while the queue has an entry free for every
command in flight plus two. It holds the expected signature and issues ``CMD_SEXPECT`` in the next
cycle. Nothing else can issue in that cycle, because no SHIFT word reaches the slicer in the cycle
after a message ends, the accumulator had no complete cycle at the grant, and requests are refused.
Both entries carry the drop flag taken at the grant, and a ``CMD_SEXPECT`` is pushed only right
behind a pushed ``CMD_SIGN``. A SIGN with both flags clear that is dropped at a down domain counts
one dropped command. Its ``CMD_SEXPECT`` and every owned SIGN are never counted.

A group of up to eight chains packs its shift cycles so that the queue holds more of them. Each of
the three 16-bit fields of ``cmd_shift_t`` is split into lanes of 4 bits (up to four chains) or 8
bits (five to eight chains), and lane l holds shift cycle l of the entry, chain 0 in the lane's bit
0. A group of nine chains or more has one lane of 16 bits and always uses ``CMD_SHIFT``. The slicer
starts a ``CMD_PACK`` entry only once all of its cycles are in its accumulator, so an entry never
waits for a later word. It sends a cycle alone as ``CMD_SHIFT`` in the last cycles of a pattern,
when fewer than one entry's cycles remain, and ahead of an END or any other command, so that the
cycles of a packet always enter the queue ahead of the commit of its END. The shift control takes
one lane per pulse and pops the entry after its last lane, so it still fires one pulse per core
cycle at a divider of 1.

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

A pattern starts with the group's first frame word of a packet whose descriptor has pattern start
set. The slicer holds the start and its pattern id from the descriptor and issues ``CMD_START`` on
the cycle that takes that word, which enters the emptied accumulator in the same cycle, so a pattern
start costs the forward lane no cycle. The start waits only for queue credit and for an open packed
entry to finish, as any issue does. A held start that meets the packet's END, an abort or the next
SHIFT header first is dropped and opens nothing, and so is one whose domain is down when the word
arrives.

The core side answers through a 4-entry ``ctm_async_fifo`` of ``rsp_t``. Each answer begins with a
``core_rsp_hdr_t`` word and ends with ``last``. A status answer carries status words 0 to 3, and the
network side adds the down and missed flags to word 0 and appends word 4. The completion of a SIGN
with CHECK or REPORT set has type ``PKT_SIGN_RSP``, its verdict (``sign_code_e``) as code, the low
byte of the signature id as tag and one data word, the MISR value that the SIGN took. The network
side sends it as SIGN_RSP with the signature id that it kept when REPORT is set, and drops it
otherwise. Unload and wrapper data
come in chunks of at most five words, and the network side numbers the chunks.

``ctm_ep_rsp`` keeps each SIGN with CHECK or REPORT set in its four-entry list of status queries and
WRAP packets (see `Wrapper controller`_), with the signature id and both flags. The entry is pushed
as the SIGN is handed to the slicer and is bound when the domain is up then. The core's completion
retires a bound entry. With REPORT set its data word becomes a SIGN_RSP of length 2. Without
REPORT the completion is assembled in the same way but never offered. An unbound entry at the head
of the list is retired locally once the slicer is idle. It counts one missed check when CHECK is set
and is answered with code 3 and data word 0 when REPORT is set. The lane waits at a SIGN only while
the list is full, which the local answers drain while the domain is down.

A completion retires its SIGN only when ``ep_up`` is still high in the second cycle after its last
word was taken, which is the check that every response built from core words passes before it is
offered. A core reset that asserts at the edge where the network side takes a word can tear that
word into anything, also into the header of the completion that the head entry waits for, and the
registered up flag shows the reset one edge later. If the check fails, the unit returns to idle
without popping the entry, so the entry is unbound and retired locally with its missed check. Every
SIGN with CHECK set therefore ends either in a verdict on the core side that the network side has
confirmed, or in exactly one missed check. The rule also counts a missed check for a completion that
was taken whole less than one network cycle before the reset, whose verdict the reset clears. A SIGN
without REPORT holds the head of the list for two cycles after its completion, and no core word is
taken in them.

The missed check count is held in ``ctm_ep_rsp``. ``ctm_ep_net`` flags a CLEAR that selects the
endpoint while the domain is up as the write passes, and a check missed in the same network cycle
counts after the clear. Each entry of the outstanding list also keeps a count of its own, loaded
with the count as it stands after the cycle that takes the entry and stepped with every later
missed check, which only a SIGN ahead of it can cause. A CLEAR leaves these counts alone, so a
status answer reports in bits 31:16 of word 4 the count of its entry, in local and core answers
alike, which is the count in command order. Core answers keep every core-held bit of word 0 and get only the down and missed flags
patched in.

``ctm_ep_rsp`` copies every answer into its assembly buffer before it offers the response. The
queue's read side is reset with its write side when the core domain goes down, and a response that
had only partly left would block the merges of the return path. The buffer holds the five data
words. The header and source words are rebuilt as they leave, from the stored packet type, sequence
number and code, with the length taken from the index of the last word.

The core side is ``ctm_ep_core``. It holds a two-entry command buffer in front of the queue's read
side, answers status queries from the committed results, and dispatches the head entry in queue
order to the unit that executes it.

A head entry with the commit flag executes the good END before its own command. For a command other
than shift data, the dispatcher offers the shift control a ``CMD_END`` with verdict 1 in place of
the head and holds every other take. When the shift control takes it, the flag of the head is
cleared and the entry stays, so it is dispatched as usual in a later cycle. A flagged shift or
packed entry goes to the shift control with its flag. At the entry's first issue (lane 0 of a
packed entry), or as it is popped without a pulse when no pattern is live, the shift control
executes the END in the same cycle, ahead of the entry's own shift cycle. The compare unit then
sees the commit and the sample in one event. The commit takes the pending results from before the
sample, and the sample starts the next pending results, first failure included. The other users of
the ordered events (the MISR, the unload packer and the compaction flag of ``ctm_ep_core``) take
no action on a commit, so they see the pair as a plain sample.

The shift control counts a stall at every pulse slot of a live pattern after its first pulse at
which it issues no pulse, with no launch, unload or flush under way. It does not look at the
buffer, so a slot counts whether the data has not arrived or a command at the head holds it back,
such as a CFG, STATUS, SIGN or WRAP. Every such slot restarts the slot timer as a pulse does, so the
pulses of a pattern stay on the grid of its divider. A slot in which a command closes a pattern
that is not completely loaded (a bad END, an ABORT, an UNLOAD, a LAUNCH or a new start) still
counts, because the pattern is live in that cycle. A flush counts none.

.. list-table::
   :header-rows: 1

   * - unit
     - executes
   * - ``ctm_ep_shift``
     - pattern starts, shift data, ENDs, aborts, launches and the pulses of unloads
   * - ``ctm_ep_compare``
     - compares and the committed results
   * - ``ctm_ep_sign``
     - SIGNs, with the MISR (see `Signature register`_)
   * - ``ctm_ep_unload``
     - sizing, packing and chunks of unloads
   * - ``ctm_ep_wrap``
     - wrapper operations (see `Wrapper controller`_)
   * - ``ctm_ep_cfg``
     - writes to the common registers

``ctm_ep_unload`` sizes an unload when the dispatcher hands it the ``CMD_UNLOAD``. It multiplies the
cycle count by the chain count in two steps of one add each and keeps the bits still to be sent.
Each chunk is opened at once with its final flag, which is set when 160 bits or fewer remain, and
its words are written to the response queue as the packer completes them. A chunk's words therefore
cross while the chains shift, and the network side sends the chunk once it is whole. The packer
feeds an 8-word buffer, and an unload pulse is issued only while that buffer has room for the words
of every pulse in flight plus a final partial word. Four queue entries cover the pointer round trip
while the network side sends the previous chunk.

Signature register
------------------

``ctm_ep_sign`` holds the MISR (``ctm_ep_misr``) and executes SIGNs. The MISR sits beside
``ctm_ep_compare`` and takes the same aligned sample stream from ``ctm_ep_shift``: the sample of the
edge that carries each pulse and the mask bits of the same shift cycle. At ``CMD_START`` the shift
control marks the load compacted when its mode is a signature mode and chain-valid is set, and
``ctm_ep_core`` keeps that flag and the chain count (0 read as 1, above 16 as 16) from the start
event until the next one. The discard event of an abort and a flush clear the flag, in line with the
samples ahead of them. The register steps on every sample of a compacted load. A step is one AND of
sample, mask and chain decode and one XOR of up to three inputs per bit, all from flops, so the
input word is not registered.

The shift control raises ``void_o`` when it dispatches a ``CMD_ABORT`` or a ``CMD_END`` with verdict
0, during a flush, when it takes a ``CMD_UNLOAD`` of one or more cycles while a pattern is open, and
when a signature load starts with chain-valid clear. This is the dispatch cycle of the command, so
the void flag follows command order against a SIGN.

Such an UNLOAD aborts the open pattern in the cycle that takes it, as a ``CMD_ABORT`` would. The
abort is counted, the discard event drops the pending results, chain-valid clears, and the pattern
is marked aborted, so its later shift entries are popped without a pulse and its LAUNCH is skipped.
The unload starts in the same cycle. An UNLOAD of zero cycles leaves the pattern alone.

A SIGN executes in four steps, and the dispatcher takes no other command from the first step until
the completion has been written. The assertions ``no_dispatch_after_sign_take`` and
``no_dispatch_during_sign_answer`` of ``ctm_ep_core`` check this.

.. list-table::
   :header-rows: 1

   * - step
     - action
   * - take
     - ``CMD_SIGN`` is at the head of the two-entry buffer with its ``CMD_SEXPECT`` in the second
       entry, and the shift and compare pipelines are empty, as for STATUS and CFG. Both entries
       leave the buffer. The signature, the void flag, the flags, the id and the expected value
       are registered, the register clears to 0 and the void flag clears unless it is set in the
       same cycle.
   * - verdict
     - the 32-bit equality of signature and expected value gives the ``sign_code_e`` verdict
   * - merge
     - a CHECK's outcome enters the committed results of ``ctm_ep_compare`` (fail, failing and void
       signatures, first failure), and the completion starts
   * - completion
     - a ``core_rsp_hdr_t`` word and the signature word, with ``last``, for a SIGN with CHECK or
       REPORT set

Because no command is dispatched during these steps, a commit of compare results never meets a
merge, and a STATUS or CLEAR behind the SIGN sees its outcome. A SIGN in the middle of a pattern
therefore delays the next pulse by the pipeline drain and the SIGN steps, and each pulse slot in
that time counts a stall.
A flush after the take drops the completion, but the check still counts in the committed results.
Nothing waits for the dropped completion, because a network reset clears the network side's list of
SIGNs with the rest of its state, and a loss of domain has already unbound them there, so they are
answered as domain down. SIGN entries still in the buffer are dropped with the flush.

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
``CMD_WRAP`` or ``CMD_WDATA``, no launch, unload, status answer or register write is active, and the
shift and compare pipelines are empty, as it does for CFG and STATUS. The last scan pulse ahead
has then fired, so the first WRCK pulse follows it by construction. The controller blocks every
other command from the first operation of a packet until the packet's final chunk has been sent.
Its operation state machine has these states:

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

Clock pin cell
--------------

A ``ctm_wbr_cell2`` with CLOCK_PIN set keeps the shift, transfer and update flops of the other
two-bit cells and replaces the output mux with the path below. The pin is
``(gated & clk_enable) | (level & level_enable)``, built by ``ctm_clock_merge`` as one AO22 cell on
ASAP7, so that a change of any one input gives at most one edge.

.. list-table::
   :header-rows: 1

   * - signal
     - clock
     - function
   * - ``level``
     - WRCK flops
     - held value, ``safe_sel | update_q`` or ``!safe_sel & update_q`` as SAFE_VALUE gives, so one
       gate whose two inputs never change at the same edge
   * - ``select_sync``
     - functional, ``ctm_sync``
     - ``func_sel`` from the WIR, reset to 1
   * - ``gate_en_q``
     - functional
     - ``select_sync`` one edge later, reset to 1, the enable of ``ctm_clock_gate``, whose test
       enable is ``test_mode_i``
   * - ``level_on_q``
     - functional
     - ``!gate_en_q & !select_sync``, reset to 0, so it rises one edge after the gate enable fell
   * - ``wait_q``, ``stopped_q``
     - WRCK
     - count of pulses with SelectWIR and the cell's update low while ``func_sel`` is low, and the
       flag set at the STOP_PULSES-th of them and cleared by ``func_sel``
   * - ``clk_enable``
     - mixed
     - ``test_mode | func_sel | !stopped_q``
   * - ``level_enable``
     - mixed
     - ``!test_mode & !func_sel & (level_on_q | stopped_q)``

``level_on_q`` is high only after ``gate_en_q`` has been low at the previous edge, so the latch of
the clock gate holds 0 whenever the level path is on (assertion ``level_after_close``). Every
functional-clock flop resets to the value that its input has after a reset, because ``func_sel`` is
then 1, so ``wrstn_i`` is released on that clock without a synchronizer. ``stopped_q`` changes only
at pulses with SelectWIR and the update low, which never move ``func_sel`` or ``level``, and
``func_sel`` clears its effect at once on the return to WS_BYPASS, because WRCK may not pulse again
for a long time. The cases that remain, where ``level_on_q`` changes together with ``func_sel`` or
``level``, are excluded by the rules of the interface specification (Core wrapper, Clock pins).

``test_mode_i`` acts only on the gate's test enable and the two merge enables, so the pin is the
gated clock with the gate held open, and no flop sees it. The
assertions ``test_mode_low_phase`` and ``test_mode_high_phase`` compare the pin with ``cell_i`` at
each rising and falling edge of the functional clock, from the first falling edge after
``test_mode_i`` rose. They are clocked by ``cell_i`` because a WRCK edge that coincides with a
functional rising edge would only ever sample the low phase. With ``test_mode_i`` low every term
above is unchanged, and the wrapper proof ties it low.

Host word stream
----------------

``ctm_host`` passes the reader's words to the framer while ENABLE is set. The cycle after ENABLE
falls carries the cut to the framer, and ``drop_q`` is set if the reader is busy then. While
``drop_q`` is set the reader's words are taken and dropped, whatever ENABLE does, and it clears in
the first cycle in which the reader is idle, which comes before the reader takes the next
descriptor. The gate on the word valid is two flops, ENABLE and ``drop_q``, so it adds no logic
level to the framer's input.

Ring writer
-----------

``ctm_axi_writer`` turns the egress stream into ring bursts in two halves on ``net_clk_i``. The
network half packs words into beats, gives each beat its ring slot, gathers beats into the open
burst and queues closed bursts. The channel half takes a closed burst from the queue, drives AW and
W from the buffer, and keeps a record of each outstanding burst until its write response returns.
The write pointer and the stop flag sit in the network half, so an interconnect reset leaves them.

.. list-table::
   :header-rows: 1

   * - state
     - reset
     - content
   * - ``pack_q``, ``pack_count_q``
     - network
     - the words of the beat being packed, and their count
   * - ``mid_response_q``, ``skip_q``
     - network
     - whether the egress is inside a response, counting the words that were dropped, and whether
       the rest of that response is dropped after a flush
   * - ``alloc_ptr_q``, ``alloc_next_q``, ``alloc_addr_q``
     - network
     - ring offset of the next beat and of the one after it, and the next beat's address. They are
       reloaded from RING_WPTR (or 0 at a ring restart) while either half is down. The reset value
       is an empty ring (offsets 0 and 1), and ``size_last_q`` resets to the smallest ring, so the
       ring never reads as full in reset or in the flush after it.
   * - ``u_buffer``
     - none
     - ``ctm_regfile`` of 32 rows of 128 bits, with a 2-bit last-word field per row in flops
   * - ``open_q`` and the ``open_*_q`` fields
     - network
     - first row, address, length and last response end of the burst being gathered
   * - ``queue_q``
     - network
     - four closed bursts (``burst_t``: address, length, first row, response end)
   * - ``awvalid_q``, ``w_row_q``, ``w_left_q``, ``void_q``
     - AXI
     - the burst on the channels, the next row to read and the beats left. ``void_q`` sends the
       remaining beats with no strobe after a ring restart or a network reset.
   * - ``pending_*_q``, ``outstanding_q``
     - AXI
     - per outstanding burst, whether it belongs to the current ring and where RING_WPTR moves on OKAY
   * - ``settle_*_q``
     - network
     - three stages for each publish with its response end, failure, write error, row free and
       burst issue of the channel half, on its way to the network half
   * - ``wptr_q``, ``stopped_q``
     - network
     - RING_WPTR in beats, and the stop after a write error

A beat's row is written one cycle after its last word arrives, from ``pack_q``, and a row is freed
when its beat is loaded into the W register. The network half counts the free three edges later, for
bursts that are not void, and it empties the buffer and the queue itself on a flush, so the two
halves never have to agree on a row count after a reset. The queue pointers carry a wrap bit, so the
channel half sees a waiting burst from the pointers while the count still holds the issued one.
Every handshake of the channels has a concurrent assertion, as do the 4 KB and ring-end limits of
each burst, the outstanding count and the buffer and queue limits.
