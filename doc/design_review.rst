Design review
=============

The plan was reviewed before any design work by reviewers who had only the requirements and the
plan. They worked concrete cases through it, recomputed its budgets and reported each fault with the
case that shows it. Rows 1 to 14 come from that review and rows 15 to 20 from a second review of the
corrected plan. The plan was then fixed as the table states, and the interface specification carries
the result. Rows 21 to 28 were found later, in the design, by unit tests, the protocol models, a
reading of the RTL against the specification, the full-size target run and the memory-fed tests.
Rows 29 to 53 were found in the sign-off work on known weaknesses, in the design and its tests.
Rows from 54 on come from the review of signature compaction, held before its design work by a
reviewer who had only the requirements, the plan and the interface specification of the block as
built. Rows 59 and 60 come from a review of the signature compaction RTL against the interface
specification and the Microarchitecture document, during the release sign-off, with the RTL frozen.
Rows 61 and 62 come from the known weaknesses of release 1.1. Rows 63 to 67 come from the review
of run-length decompression, held before its design work by a reviewer who had only the
requirements, the plan and the interface specification of the block as built, and row 68 from its
proof. Row 69 comes from a top-level test that failed on the run-length branch. Rows 70 to 73 come
from an independent checker of the run-length rules, written from the interface specification
alone during the sign-off of run-length decompression, and row 74 from a reading of the decoder
RTL against the specification in the same sign-off. Row 75 comes from a change to the hunt's
tiles in the same work, and rows 76 to 78 from hunt seeds that failed after it. Rows 79 to 82
come from checks of release 1.2 at the ports of ``ctm_top_pin`` at full size and from a reading of
its lint waivers. Row 79 changes the architecture's command queue, which no longer holds the END
marker of a SHIFT packet as an entry of its own. Row 83 comes from a check of release 1.2.1 at the
ports of ``ctm_top_pin`` at full size, and changes the fix of row 79 again: an END that closes the
endpoint's load is queued, and a held END is queued on its own once the queue has stayed empty.
Rows 84 to 87 come from a review of that change, held during its design by a reviewer who had the
requirements, the interface specification, the Microarchitecture document and the change, worked
the cases through it, read the endpoint's RTL and checked two of them in a simulation of one
endpoint. Rows 88 to 90 come from a second review of the changed design by another reviewer with the
same documents, who also ran the checks of the change and simulated two endpoints on one broadcast
lane. Row 91 comes from ``make hunt`` in the sign-off of that change.
The last column names the test or run that was written to cover the case.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 12

   * - no.
     - failing case
     - severity
     - fix, or reason for none
     - test or run
   * - 1
     - A broadcast write issued behind queued shift cycles and a launch lands through its own
       handshake a few core cycles later, ahead of the queued capture, and is still reported
       complete.
     - serious
     - Common-register writes travel through the command queue and are acknowledged when executed.
       The 64 + 4 cycle target applies with empty queues, and the latency behind queued data is
       reported as well.
     - ``tb_top_bcast``, ``make model``
   * - 2
     - A tile whose clock stops with a full queue keeps the next word in its hop. Credits run out,
       the lockstep fork stops all eight branches, and the status query that would find the tile
       waits behind it.
     - serious
     - A heartbeat timeout takes the domain down exactly as a core reset does. The asynchronous
       flush empties its core side, and words addressed to it are dropped and counted.
     - ``tb_fabric_ep`` (core clock stop mid-pattern, whose pattern of 80 or 81 cycles fills the
       stopped endpoint's queue), ``tb_top_resets``, ``make model``
   * - 3
     - An endpoint that stops or resets after sending part of a status response leaves the
       packet-atomic merge of its hop waiting for a last word, which blocks the branch and the
       CFG_DONE of the root. A query flushed by a reset gets no answer, one that survives a stop
       gets two, and a long unload holds both merges.
     - serious
     - Responses are at most 8 words and leave an endpoint only when complete. Unload and wrapper
       data go in numbered chunks. The network side answers every query exactly once, with the
       domain-down code when needed.
     - ``tb_endpoint``, ``tb_top_resets``, ``tb_top_unload_pause`` (a CFG to the other domains
       completes while a 12,000-cycle unload streams, and a broadcast behind the unload lands after
       its last pulse)
   * - 4
     - A CRC error in packet 2 of a three-packet pattern leaves partly shifted stimulus in the
       chains, and the next pattern commits false fails in every tile. A core reset released in
       mid-pattern, or a corrupted descriptor that hides the endpoint's own group, does the same.
     - serious
     - A bad END aborts every open pattern, and an endpoint rejoins at its group's next pattern
       start. A chain-valid flag, set only by launching a fully committed pattern, suppresses and
       counts the compares of the next load while it is clear.
     - ``tb_top_errors``, ``tb_ep_core``
   * - 5
     - A flipped length bit makes the framer cut through thousands of words, so later control
       packets are taken as payload. A TRST or TAM disable in mid-packet left the framer waiting,
       and the header of the next program became payload.
     - serious
     - The header carries an 8-bit check that must pass before its length is used. After any error
       or cut the framer aborts the partial packet and hunts for the next boundary.
     - ``tb_framer``, ``tb_top_errors``, ``tb_top_resets``
   * - 6
     - An endpoint moved to another group waited for a pattern start that its slicer recognized only
       by the old group id, so it silently stopped taking part.
     - serious
     - Group registers take effect at once, and a write to them during an open pattern aborts it.
     - ``tb_endpoint``, ``tb_top_resets``
   * - 7
     - Sampling scan-out one core cycle after each pulse never compares the value captured in the
       last flop and shifts the compared stream by one bit.
     - serious
     - Scan-out is sampled on the core edge that carries the pulse.
     - ``tb_ep_core`` (chains of 1 to 3 flops), ``tb_top_shift`` (chains of 2 and 3 flops against
       kyupy)
   * - 8
     - With tiles and cores in an 8 to 1 mix, each tile launch blocks the lane while the tile queues
       are full, and the cores fall further behind with every tile pattern until they stall.
       Listing the cores first starves the tiles instead.
     - serious
     - The ATE compiler sets W and N per packet from the consumption over the whole period, launch
       gaps included. Every command queue holds at least 16 words of shift data.
     - ``make targets-full`` (``tb_top_targets`` with ``+full``, ten tile patterns per core
       pattern). The CI program of ``tb_top_targets`` mixes tiles and cores 2 to 1.
   * - 9
     - The broadcast lane is paced by the slowest tile, so a tile with a 0.5 % faster clock drains
       about two entries per 412-cycle pattern. Equal clock periods in the testbench would hide
       this.
     - serious
     - Core-side pacing stays. The queue absorbs the drift within a pattern and refills during each
       launch gap, and the target is measured with every tile on its own clock within 0.5 % of
       nominal.
     - ``tb_top_targets``
   * - 10
     - Issuing each 256-byte burst only when 256 bytes are free in a 2 KB read buffer keeps at most
       1,792 bytes ahead of a burst. That covers 448 of the 500 cycles of read latency, and the
       memory-fed build reaches about 90 % of full rate.
     - serious
     - The read buffer holds 4 KB (256 by 128 bits).
     - ``tb_mem_rate`` and ``tb_axi_rate`` (both failing, see row 27 and the known issues),
       ``tb_mem_rate_burst``, ``tb_axi_rate_burst``
   * - 11
     - The full-size tile models hold 843,776 scan cells, which costs about 1.4 s of simulation per
       tile pattern.
     - minor
     - Chain count and length of the tile model are parameters, and only the target runs use the
       full size.
     - ``.ci/run`` (time of the ``make test`` job), ``make targets-full``
   * - 12
     - The payload efficiency counted received packet words and left the idle words out.
     - minor
     - Every word that the framer accepts counts, idle words included.
     - ``tb_top_targets``
   * - 13
     - A write reported missed because its domain's clock stopped lands later with an old value,
       once the clock restarts.
     - minor
     - The domain flush empties the command queue, so a missed write never lands. A write executed
       just before the stop is still reported missed.
     - ``tb_top_bcast``, ``make model``
   * - 14
     - An endpoint that unloads while the egress is stalled fills its command queue, which stalls
       the forward lane.
     - minor
     - None in the design, because the stall is the intended backpressure. The interface
       specification states it (Where requests meet). The testbench's ATE compiler holds nothing
       back behind an unload, and a program that must keep the stream moving waits with
       ``wait idle`` after the UNLOAD.
     - ``tb_top_unload_pause`` (the stream held while the unloading endpoint's queue is full, 20
       tester clock stops during two long unloads, every answer whole and in order)
   * - 15
     - A CRC error in a LAUNCH, or a corrupted SHIFT header inside a multi-packet pattern, drops a
       packet without any END reaching the endpoints. A launch is lost or chains are launched with
       missing bits, and false fails are committed.
     - serious
     - After every discarded packet and every framing error the sequencer sends an abort message to
       all endpoints. It aborts patterns that are loaded but not launched and clears chain-valid.
     - ``tb_sequencer`` (an abort after every bad packet and every header error), ``tb_top_errors``
       (a LAUNCH with a bad CRC). At the top level the only header error is in a STATUS packet, so
       a corrupted SHIFT header inside a pattern is run in ``tb_sequencer`` alone.
   * - 16
     - The asynchronous flush on a network reset changes the enables of retained registers and clock
       gates close to a core clock edge. TILE_CTL can end up with mixed bits, or a runt scan pulse
       is cut.
     - serious
     - The core side synchronizes the flush with two flops, and retained registers and clock-gate
       enables change only synchronously. Only the read side of the command queue is cleared
       asynchronously, which merely drops its valid.
     - ``tb_ep_core``, ``tb_top_resets``
   * - 17
     - A network reset abandons AXI bursts in flight in the memory-fed build.
     - serious
     - The AXI channel state of the reader and the writer sits on the interconnect reset. On a
       network reset outstanding reads are drained and discarded before a new descriptor is taken,
       and a write burst whose address was offered completes with all its beats, so no write burst
       is left open. A beat already offered completes unchanged, and the beats first offered from
       the third cycle after the reset carry zero strobes (row 34).
     - ``tb_mem_host`` (``net_reset``, ``srst``)
   * - 18
     - Clocks of broadcast tiles that differ by up to 1 % add up across patterns. The lead of the
       fast tile's queue grows until it stalls every pattern.
     - serious
     - An endpoint holds the first shift pulse of a pattern until its queue is full or already holds
       the rest of the pattern, until a non-shift command is at the head, or until the queue has
       not grown for 64 pulse slots (row 21).
     - ``tb_ep_core``, ``tb_top_targets``
   * - 19
     - A hunt that resumes at an idle word followed by a passing header locks onto scan data with
       about 14 % probability in 100 zero words.
     - serious
     - A hunting framer resumes only after the three-word SYNC sequence of 96 bits, which the ATE
       sends at the start of every program and after every error. A plain CRC error keeps the
       checked boundary.
     - ``tb_framer``, ``tb_top_errors``
   * - 20
     - A tester reset in the middle of a response leaves the output stream misframed.
     - serious
     - The tester-side egress discards the rest of the cut response, restarts with a header on a
       64-bit boundary and counts the lost responses in the root status.
     - ``tb_tp_port``
   * - 21
     - A CFG packet placed inside a pattern's first packet lands behind too few shift entries to
       release the first-pulse hold. The write never reaches the head of the queue, and the
       sequencer waits for its completion forever.
     - serious
     - The hold also ends once the queue has not grown for 64 pulse slots. It first counted 64
       core cycles, which let a core pattern paused by a tile launch gap start early.
     - ``tb_ep_core``
   * - 22
     - The end of each acknowledgment chain merged its endpoint with itself, so a miss at hop 16
       counted twice.
     - serious
     - The last hop merges with a neutral value.
     - ``make model``, ``tb_fabric``
   * - 23
     - A CFG write taken into the core side's command buffer just before the core clock stops is
       reported missed and then lands when the clock restarts, because the synchronized flush
       arrives two edges late.
     - serious
     - Once the heartbeat is lost, the flush is also asserted asynchronously into its synchronizer,
       so the first edge after a restart already sees it.
     - ``tb_endpoint``
   * - 24
     - Endpoints derived their hop from the full-size branch count, so at reduced sizes a mask
       selected whole branches.
     - serious
     - Each endpoint takes the branch count of its fabric as a parameter.
     - ``tb_fabric_ep``, and ``tb_top_smoke``, ``tb_top_shift`` and the other top-level tests at 2 x 3
       and 2 x 4
   * - 25
     - A fast tile reaches the next pattern start while the slowest tiles are still in their capture
       handshake with full queues, so its first-pulse hold releases at once and it carries a lead of
       up to about ten cycles into the pattern. With the drift of the pattern and the queue's
       pointer round trip, a 16-entry command queue runs dry and the tile stalls.
     - serious
     - The command queue holds 32 entries (1,664 bits of flops per endpoint).
     - ``tb_fabric_ep`` (broadcast drift scenario, which stalls with 16 entries)
   * - 26
     - Tiles at 200 MHz and four 4-chain cores at 100 MHz share the lane. A 32-entry queue held 32
       shift cycles whatever the chain count, 320 ns for such a core, and the first-pulse hold filled
       it, so the frames that deliver a core's share of each tile launch gap found no room. The
       full core queue paced the lane and the tiles drained. The ATE compiler also spread a core's
       last words over a whole tile packet and carried the unsent share into the core's next
       pattern, so the core ran dry at the end of each pattern and then filled and paced the lane
       at the start of the next. ``make targets-full`` counted up to 317 stalls per endpoint, most
       of them mid-pattern.
     - serious
     - A group of up to four chains packs four shift cycles into one entry (``CMD_PACK``), and one of
       five to eight chains packs two, so such a core's queue holds 128 cycles in the same 1,664
       bits. A packed group holds its first pulse for 16 entries only, which leaves room above it.
       The ATE compiler ends a packet where a group riding along runs out of data, carries no
       remainder past the end of a pattern (interface specification, Shift layout), and takes the
       period at clocks 0.5 % slow with a 72 ns launch gap, which matches the measured 2,142 ns per
       tile pattern.
     - ``tb_top_targets`` (the CI program stalls up to 7 times per tile with the old queue),
       ``tb_ep_core`` (packed entries at dividers 1 and 3), ``tb_endpoint``, ``make targets-full``
   * - 27
     - With 500 cycles from a read request to its first beat, each burst holds its outstanding slot
       for about 517 cycles, while eight bursts of 64 words last 512 cycles at one word per cycle.
       The reader drains its buffer at the end of every round, so the reader alone gives 0.9906
       words per cycle and the framer 0.990 at the top level. Row 10's 4 KB buffer removes the room
       limit but not this one.
     - serious
     - None within eight outstanding bursts. Full rate holds up to 495 cycles of
       latency, and the miss is listed as a known issue.
     - ``tb_axi_rate``, ``tb_mem_rate`` (both failing and listed)
   * - 28
     - As first specified, the two-bit cell's transfer copied the preparatory flop into the primary
       flop, so one load gave only one change on the pin and a second Transfer and Update pair
       repeated it. The wrapper reference document exchanges the two flops.
     - minor
     - TransferDR swaps the primary and preparatory flops.
     - ``tb_wrapper``, ``tb_top_lifo``
   * - 29
     - A WRAP right behind the last shift entry started once the shift control was idle, while scan
       pulses were still in its two-stage pipeline. Only the path through the wrapper controller
       kept the first WRCK pulse two to three core cycles behind the last scan pulse, and nothing
       enforced that margin.
     - serious
     - A WRAP waits for the shift and compare pipelines to drain, as CFG and STATUS do. An assertion
       checks that no WRCK pulse is enabled while a scan pulse is in the pipeline.
     - ``tb_ep_core`` (WRAP behind the last shift entry, its END and an unload at divider 1 with 16
       chains, pin order in every case), ``tb_top_wrap_order``
   * - 30
     - An unload chunk started only once six words waited, with room kept for two more in the
       eight-word buffer. At 16 chains this lost about one pulse slot per chunk, 57, 19, 19 and 0
       late pulses in 200 at dividers 1 to 4 with a 200 MHz core clock.
     - serious
     - The unload is sized (cycles times chains) when it starts, so each chunk opens at once with a
       known final flag and streams its words. The network side still sends only whole responses.
     - ``tb_endpoint`` (unload rate at dividers 1 to 4, failing on any late pulse)
   * - 31
     - A WIR update from WS_BYPASS to WS_INTEST while the LIFO's functional clock is high, with an
       update value of 1. The plain output mux switches with both inputs at 1 and can glitch low,
       which gives the LIFO an extra rising edge. A switch in the middle of a low phase gives a runt
       pulse. Gating the clock alone would hang when the functional clock is stopped.
     - serious
     - A clock-pin form of the two-bit cell (``CLOCK_CELL2``). Its clock gate's enable crosses into
       the functional clock domain, and the held value is switched in one functional edge after the
       gate has closed. A count of ``STOP_PULSES`` WRCK pulses forces the held value when the
       functional clock is stopped. The return to WS_BYPASS removes the held value at once. The two
       paths meet in one AO22 cell.
     - ``tb_wrapper`` (clock pin test with the pin monitor), ``dv/formal/wrapper``, ``tb_top_lifo``
   * - 32
     - Single-beat ring writes with eight outstanding at 500 cycles from AW to B move 32 words per
       about 500 cycles, while an unload streams one word per cycle, so the egress and then the
       lane stall.
     - serious
     - Beats are gathered in a 32-beat buffer into INCR bursts of up to 16 beats, split at the ring
       end and at 4 KB boundaries, with eight outstanding. A burst closes early after a response
       end or 16 idle cycles, but only below four outstanding bursts with none waiting, because
       closing at every response end gave 0.13 words per cycle.
     - ``tb_axi_host`` (writer rate, early close, splits), ``tb_mem_ring_rate``
   * - 33
     - With a burst open while the ring fills, software frees only up to RING_WPTR, which waits for
       that burst's B response, while the burst waits for more beats.
     - serious
     - The open burst closes when the ring has no room for another beat.
     - ``tb_axi_host`` (full ring), ``tb_mem_host`` (ring full)
   * - 34
     - A network reset or ring restart while a burst is half sent on W. The rows refill from row 0,
       so the burst's remaining beats would write new data to old addresses.
     - serious
     - The remaining beats go out with zero strobes, and their rows are not freed.
     - ``tb_axi_host`` (network reset in mid-burst, ring rewritten)
   * - 35
     - A write pointer that moves past a failed burst publishes responses whose data never landed.
     - serious
     - RING_WPTR moves only on an OKAY response, in ring order, and an error stops the ring until
       it is restarted.
     - ``tb_axi_host`` (error with bursts outstanding), ``tb_mem_host`` (write error)
   * - 36
     - Unit layout of the fabric root. Its ``ctm_regfile`` buffer rows are clocked through a clock
       gate, 183 ps after the edge at the slow corner (154 ps of tree and 29 ps of gate), while
       their data comes from ports whose 83 ps minimum delay was taken against the ideal clock.
       Hold repair stopped at the flow's buffer limit (RSZ-0060) after 207 buffers, worst -100 ps,
       and the hop failed the same way after 387.
     - serious
     - A unit's network inputs are timed from the clock arrival at one of its own ungated network
       flops, as the neighbour's launch would be in the block under one balanced tree, plus 11 ps,
       the shortest clock-to-port delay measured at the fast corner in the placed hop. Every routed
       unit reports its own shortest clock-to-port delay, and ``make pnr`` fails a unit below 11 ps.
     - ``make pnr`` (fabric root 33 hold buffers and +12.5 ps hold, hop 76 buffers and +10.7 ps)
   * - 37
     - A core reset lands at a network edge where the endpoint's up flag, the slicer's credit and
       its word ready are taken straight from the command queue's up flag and free count. The hop
       and the slicer can disagree on a word, and the slicer's frame position slips.
     - serious
     - ``ctm_endpoint`` registers the queues' up flags and the free count, less the push of the
       same edge, and every user takes these flops.
     - ``tb_endpoint`` (core reset with a query and a write outstanding), ``tb_fabric_ep``, and the
       assertions ``push_has_credit``, ``free_never_ahead`` and ``down_follows_queue``
   * - 38
     - A network reset lands at the core edge where the core side takes a queue entry into its
       buffer. A stale entry, for example an old CFG, runs and rewrites a common register that must
       survive the network reset, before the flush arrives two core edges later.
     - serious
     - The core side registers the queue's up flag and flushes from the next edge, which masks scan
       and WRCK pulses, blocks dispatch and clears the buffer. Common-register writes are gated by
       the same flop.
     - ``tb_ep_core``, ``tb_endpoint`` (network reset during traffic), and the assertions
       ``no_pop_while_queue_down`` and ``no_write_while_queue_down``
   * - 39
     - A one-sided reset lands at an edge where a consumer uses a FIFO output in logic ahead of
       several flops: the ingress loads a stale word (tester reset), the egress and its pairing
       flops disagree on a response's first word (tester reset), the response path of the endpoint
       offers a malformed response (core reset), or the reader pops a descriptor that it never
       starts, or starts twice (AXI reset).
     - moderate
     - Each consumer takes the output through a flop first: a check stage in ``ctm_tp_ingress``
       (one more network cycle of ingress latency), a registered ready in ``ctm_tp_egress``, a
       second-cycle confirmation of ``ep_up`` before ``ctm_ep_rsp`` offers a response built from
       core words, and a registered descriptor ready in ``ctm_axi_reader``. The writer's input
       ready is left as it is and listed.
     - ``tb_tp_port``, ``tb_endpoint``, ``tb_axi_host``, ``tb_mem_errors``, and the assertions that
       state each invariant. Zero-delay simulation cannot provoke these races.
   * - 40
     - ``axi_rst_ni`` asserts in the cycle in which the egress offers a response's last word. The
       ring writer's input ready came straight from the AXI side's alive flag, which the reset
       clears at once, so the writer and the egress could disagree on whether that word was taken,
       and a word offered again could start a response in the ring.
     - moderate
     - The input ready comes from network flops only. The writer learns of the AXI reset through
       its two-flop synchronizer, discards the words taken in those cycles, and takes and drops the
       rest of the response in progress up to its last word. The interface specification (Memory-fed
       build, AXI transfers, Resets) gives the rule edge by edge.
     - ``tb_mem_host`` (AXI reset at each of 8 cycles around a response's last word, ring
       restart, then a program checked against the reference model), ``tb_axi_host``, and the
       assertions ``axi_down_drops_input``, ``flush_word_not_buffered`` and
       ``buffer_starts_at_first_word``
   * - 41
     - A network reset lands just before a ``tp_clk_i`` edge while a response is being sent. The
       egress queue's read pointer and word change at once, so the tester-side output register could
       take a 64-bit word made partly of the old entry and partly of another, with valid high.
     - minor
     - Each word waits one tester cycle in a holding register and is presented only if the queue's
       read side is still up at the next edge. The data output is gated by that valid flop. The
       interface specification (Tester port, Output) states what the tester sees when a network
       reset cuts a response.
       Latency rises by one tester cycle and the rate is unchanged.
     - ``tb_tp_port`` (network reset at 8 offsets within a response), ``tb_top_egress_reset``, and
       the assertions ``present_entry_read_up``, ``present_when_still_up`` and ``hold_as_read``
   * - 42
     - Scan test of the block with a wrapper instruction other than WS_BYPASS. The functional
       clock gate of a clock pin cell had its test enable tied low and the pin could carry the held
       value, so the core behind it got no scan clock.
     - moderate
     - ``ctm_wrapper`` has a ``test_mode_i`` input that opens every clock pin gate and keeps the held
       value off the pin. The switch logic runs on underneath.
     - ``tb_wrapper`` (test-mode phase), and the assertions ``test_mode_low_phase`` and
       ``test_mode_high_phase``
   * - 43
     - The top-level harness tied the LIFO core's functional clock low, so the top-level tests
       reached only the stopped-clock path of the clock pin cell.
     - minor
     - A harness parameter runs a functional clock on the LIFO's clock pin, with functional inputs
       that neither push nor pop, and the pin monitor checks every switch, edge and phase width.
     - ``tb_top_lifo_clock``
   * - 44
     - A pattern is shifted and launched on four tiles, three STATUS queries follow, and a network
       reset lands while the tiles are still shifting. The reference model took the launch as
       executed when it read the packet and expected no abort, while the endpoint rightly dropped
       the queued launch and counted an abort.
     - minor
     - The model takes a launch as executed only once a later answer of that endpoint has arrived,
       and otherwise leaves the endpoint's abort count open at a network reset. The program that cuts
       responses confirms each launch with a status answer first, so its checks stay exact.
     - ``tb_top_egress_reset``, ``tb_top_resets``
   * - 45
     - ``axi_rst_ni`` asserts at the edge where a write response publishes. RING_WPTR loaded the
       ring end of the pending head from flops on the AXI reset, so it could keep a mix of old and
       new bits, and the flush keeps RING_WPTR because writing resumes there. Software then reads
       ring bytes that never landed. The buffer and queue counts that the input ready reads could be
       torn the same way.
     - serious
     - Publishes, failures, write errors, row frees and burst issues reach network state through
       three stages, and a publish or failure applies only while the synchronized AXI alive flag is
       high. A write response taken at the last two edges before the reset publishes nothing.
       RING_WPTR moves in the fifth cycle after the write response handshake.
     - ``tb_axi_host`` (AXI reset at each edge around a publishing write response), the assertions
       ``wptr_from_publish``, ``wptr_to_published_end`` and ``wptr_still_while_axi_down``, and the
       M045 proof
   * - 46
     - Unit layout of the endpoint. The reset pins of the command queue's reset synchronizers and
       of the core side's flush synchronizer are cleared from flops of the other clock domain, and
       those six paths were timed as recovery checks between two asynchronous clocks.
     - minor
     - The constraints give the paths into the reset pins of these synchronizers the same maximum
       delay of one network period as every other crossing, with no removal check, because each
       synchronizer releases through its own two flops.
     - ``make pnr`` (endpoint, 345 constrained crossings and none timed as synchronous)
   * - 47
     - The core clock stops in the one core cycle between the take of a CFG from the command buffer
       and its write into the common registers. The network side reports the write missed after
       the heartbeat timeout, and the registered write then lands at the first core edge after the
       clock restarts. A CLEAR lost in the same place wipes counts that the tester was told were
       kept.
     - serious
     - The write stage is gated by the lost-domain flush, which is asserted without a clock, so a
       write held in that stage is dropped at the restart. The assertion
       ``common_still_after_domain_loss`` states it.
     - ``tb_endpoint`` (clock stop with a write and with a CLEAR in the write stage)
   * - 48
     - The tester port has counted 12 overflow words, and ``tp_rst_ni`` is then held for 4 tester
       cycles. The Gray count was cleared with the ingress queue, so the overflow count in root
       status word 2 returned to 0, although only a network reset clears the root counters. The
       clear is no single Gray step, so the network side could also read a value that was never
       reached.
     - serious
     - The count is reset by the network reset through its own synchronizer in the tester domain
       and keeps its value through a tester reset, during which it cannot step because the queue is
       down. The assertions ``overflow_held_in_tester_reset``, ``overflow_single_step`` and
       ``overflow_count_monotonic`` state it.
     - ``tb_tp_port`` (tester resets with a count held, one within an overflow burst, and a network
       reset)
   * - 49
     - ENABLE is cleared in the middle of a descriptor and set again a few cycles later, with read
       bursts still outstanding. The word gate followed the current ENABLE level only, so after the
       cut the framer took the rest of the descriptor. A SYNC sequence in that tail made the framer
       execute packets that software meant to abort.
     - serious
     - ``ctm_host`` keeps the descriptor cut from the cycle after ENABLE falls until the reader is
       idle, and takes and drops its words, those of the outstanding bursts included. The
       descriptor completes and is counted in DESC_DONE. The assertions
       ``no_word_of_cut_descriptor`` and ``next_descriptor_not_cut`` state it.
     - ``tb_mem_host`` directed test ``enable_recut``
   * - 50
     - TAM_CTRL is written with 8'h01 and then 8'h05, which leaves the update toggle at 0, and TRST
       is pulsed low for 0.4 ns between two network edges. TRST clears TAM_CTRL without changing
       the toggle, and the network side's synchronizer never samples TRST low, so ENABLE stays high,
       the link is not cut and the partly received packet takes the next program's SYNC as payload.
     - serious
     - TRST asserts a reset synchronizer in the network clock without a clock edge, which holds its
       output low over at least two network edges, and the enable logic takes that output instead
       of TRST. The assertions ``enable_off_after_trst_pulse`` and ``toggle_marks_change`` state
       it.
     - ``tb_tap`` (0.4 ns TRST at four offsets from the network edge, at both toggle parities)
   * - 51
     - The packet error count steps from 8'h0F to 8'h10 with bit 12 reaching the TCK synchronizer
       0.4 ns after the other changed bits, which the crossing's maximum delay of one network period
       allows, and a TCK edge falls between them. TAM_STATUS reads 8'h00, neither the old nor the
       new count.
     - minor
     - TAM_STATUS crosses as a snapshot that the network side loads on a request from TCK and holds
       until TCK has taken it, so TCK takes only bits that have settled through a synchronizer. The
       assertion ``snapshot_held_while_taken`` states it.
     - ``tb_tap`` (count step with skewed bits, the TCK edge placed between them)
   * - 52
     - 300 CFG packets follow a reset. CFG_DONE of write 256 reports sequence 0, because the
       sequencer kept only the 8-bit fabric tag, while the specification and the reference model
       count 16 bits.
     - serious
     - The sequencer counts writes in 16 bits, reports all of them in CFG_DONE and sends the low
       byte as the fabric tag. The assertion ``write_tag_steps_by_one`` states it.
     - ``tb_sequencer`` (300 CFG packets after a reset)
   * - 53
     - A tester reset, TRST, a TAM disable, a network reset or NET_SRST cuts a SHIFT packet after
       the descriptor of a group with pattern start set and before the group's first frame word, or
       a descriptor lists a group with pattern start and N = 0. The slicer issued the pattern start
       at the descriptor, so every endpoint of the group counted an aborted pattern, and an
       unchecked load with compare on and chain-valid clear, for a pattern that the interface
       specification never opened.
     - minor
     - The slicer holds the pattern start and its pattern id from the descriptor and issues the
       start on the cycle that takes the group's first frame word of the packet. That word enters
       the emptied accumulator in the same cycle, so the forward lane loses no cycle. A held start
       is dropped at the packet's END, an abort or the next SHIFT header. The assertions
       ``start_with_own_word``, ``start_before_first_word``, ``start_dropped_at_end``,
       ``start_dropped_at_header`` and ``start_dropped_at_abort`` state it.
     - ``tb_top_hunt`` seed 3, ``tb_endpoint`` (pattern starts with no word of the group and SHIFT
       packets cut ahead of the group's first word, with the open flag, chain-valid, aborts and
       unchecked loads checked against the unit model), ``tb_top_targets`` (CI-sized run of
       ``make test-tb_top_targets``, 97.27 % payload efficiency and no stall, as before the change)
   * - 54
     - With chain k feeding bit k of the MISR alone, an error in chain 3 at compacted cycle 100 and
       one in chain 4 at cycle 101 (two flops on one net at adjacent depths) cancel, because the
       first difference shifts into bit 4 just as the second arrives. Every pair of errors at
       (k, t) and (k + j, t + j) cancels in the same way, so a defect of that shape passes in every
       pattern.
     - serious
     - Chain k enters the MISR at bits k and 31 - k, and the interface specification gives the map
       with a worked example. Two single-bit errors in different chains then cancel only at least
       3,281,448 compacted cycles apart (chain 7, then chain 13), and two in one chain only
       2^32 - 1 cycles apart. Verification reports the shortest cancelling distance of every chain
       pair.
     - ``tb_misr`` (two errors in every chain pair at the diagonal offset and eight others, both
       orders), ``make misr-distance``
   * - 55
     - In signature mode the program runs SHIFT p5, LAUNCH, SIGN 5, SHIFT p6, LAUNCH, SIGN 6, and the
       last SHIFT packet of p5 fails its CRC. The abort voids SIGN 5, whose execution clears the
       void flag. The LAUNCH of p5 is skipped, so p6 starts with chain-valid clear and is not
       compacted, and nothing voids interval 6. SIGN 6 compares 0 with the signature of p5's
       response and every good tile fails. A clock stop, a core reset, an UNLOAD or a discarded
       packet with no pattern open inside an interval leads to the same false fail.
     - serious
     - A load in a signature mode that starts with chain-valid clear sets the void flag, and so
       does every abort event, whether or not a pattern is open. A flush or abort that meets a
       SIGN wins over the SIGN's clear. A program opens its first interval with a SIGN after its
       first LAUNCH.
     - ``tb_top_sign_void`` (each case with the model's void verdict, followed by a clean interval
       that passes), ``tb_top_sign_resets``, ``tb_mem_sign``
   * - 56
     - A SIGN carries a 32-bit expected signature, a 16-bit id and two flags, 50 bits in all, while
       a command queue entry has a 4-bit kind and a 48-bit argument.
     - serious
     - A SIGN takes two queue entries that are pushed together, as a WRAP operation and its data
       are.
     - ``tb_top_sign_queue`` (SIGNs behind full tile queues at dividers 32 and 128, between
       patterns and in the middle of one, waiting with one entry free), ``tb_endpoint`` (a SIGN
       behind a full queue and one with exactly one entry free, which waits for the second)
   * - 57
     - A faulty tile's clock stops as the final SIGN with CHECK set arrives, and restarts before
       the final STATUS. The SIGN is dropped and the void flag is never counted, so the status
       shows no fail, no failing signature and no void signature, and the failure is lost.
     - serious
     - The network side owns every SIGN with CHECK or REPORT set. It counts a missed check when it
       drops one at a down domain or retires one at a loss of domain, and answers one with REPORT
       set once with the domain-down code. A tile passes only when its fail flag and its failing,
       void and missed check counts are all zero.
     - ``tb_top_sign_missed`` (clock stop around the final SIGN, core reset with a SIGN queued,
       SIGNs to a core held in reset and to a stopped core), ``tb_endpoint``, the ``ep_sign``
       proof of ``make formal``
   * - 58
     - The plan said both that masked bits enter the MISR and that they enter as 0, and it gave no
       rule for CLEAR against the MISR. A model and a design that read these apart disagree on
       every signature, or on every interval that spans a CLEAR.
     - minor
     - A chain's bit enters only where its mask bit is 1. CLEAR leaves the MISR and the void flag
       as they are. Where requests meet gains the SIGN rows.
     - ``tb_top_sign_bcast`` (noise on every masked scan-out bit, every check passes),
       ``tb_top_sign_void`` (a CLEAR inside an interval), ``tb_top_sign_meet`` (the SIGN rows of
       Where requests meet against group register writes, UNLOADs and discarded packets),
       ``tb_misr``
   * - 59
     - A SIGN sits between the shift cycles of a pattern whose entries are all queued, at a divider
       of 1 to 6. Its take pops both of its entries from the full two-entry command buffer, which
       takes no entry in that cycle, so the buffer is empty in the next one. That cycle is a pulse
       slot of the open pattern, and the shift control counts a stall because it sees no head
       entry, although the data has arrived. The stall count is one too high for every such SIGN.
     - minor
     - None in release 1.1, whose RTL was frozen. Release 1.1.1 fixes it: the shift control
       counts a running SIGN as a head entry, as it counts a running wrapper operation, so the slot
       after the take counts no stall. Row 79 replaced that rule: every pulse slot of a pattern
       without a pulse is now a stall, as the scan ports show it, so the slots of a SIGN or WRAP in
       mid-pattern are counted.
     - ``tb_ep_sign_stall`` (failed at dividers 1, 2, 4 and 6 in release 1.1, passes at 1, 2, 4,
       6 and 8), ``tb_ep_core`` (the exact stall count around a SIGN in mid-pattern),
       ``tb_endpoint`` (a SIGN between two packets of a queued pattern at dividers 1, 2, 4, 6 and
       8)
   * - 60
     - An UNLOAD reaches an endpoint in the middle of a load in a signature mode. It clears
       chain-valid but leaves the pattern open, and the rest of the load is still compacted, now
       from what the unload left in the chains (its zeros and the stimulus shifted in before it).
       Nothing sets the void flag, so the check of the interval fails on a good core instead of
       being void.
     - minor
     - None in release 1.1, whose RTL was frozen. Release 1.1.1 fixes it: an UNLOAD of one or
       more cycles that reaches an endpoint while a pattern is open aborts that pattern first. The
       abort is counted, chain-valid clears, the void flag is set and the group's further data and
       LAUNCH are skipped until its next pattern start (interface specification, Unload).
     - ``tb_top_sign_meet`` (an UNLOAD in the middle of a load in compare, signature and signature
       unmasked mode, with the abort, void, unchecked, fail, pulse and capture counts of the model,
       and UNLOADs of zero cycles that abort nothing), ``tb_endpoint``
   * - 61
     - A core reset asserts at the network edge that takes the header of the completion of a SIGN
       with CHECK set and REPORT clear. The torn word reads as that header, the response unit
       retires the SIGN as it takes it, and the SIGN ends with neither a verdict nor a missed
       check. A tile that is reset between its final SIGN and its final STATUS can then pass.
     - serious
     - Fixed in release 1.1.1. The completion retires its SIGN only if the domain is still up two
       network cycles after its last word, as every response built from core words does.
       Otherwise the SIGN is retired with a missed check.
     - ``tb_ep_sign_reset`` (a core reset at every core cycle around the completion, 13 failures
       on the release 1.1 unit), the ``ep_sign`` proof of ``make formal`` with torn completion
       words
   * - 62
     - The assertions of ``ctm_ep_rsp`` on the header words that it takes fire on a word torn by a
       core reset, which the unit then drops correctly.
     - minor
     - Fixed in release 1.1.1. Each assertion allows a header that breaks its rule only when the
       domain is down two network cycles later.
     - ``tb_fv_ep_sign`` (torn words of every type and tag)
   * - 63
     - An RLSHIFT with G = 1, E = 10 and a LITERAL of 8 has bit 20 (or 31) of word 0 flipped by a
       link error, and its CRC fails. Read as 32 bits, E asks the decoder to fill over a million
       (or 2^31) zero words before the bad END, holding ``tp_stop_o`` for up to 3.6 s. Read as 16
       bits, the same packet with a good CRC commits in one reading and aborts in another. Bit 15
       flipped still fills 32,768 words.
     - serious
     - E is bits 15:0 of word 0, and bits 31:16 are reserved. There is no zero fill: at the first
       encoding error, or when the CRC or cut beat comes before E is reached, output stops and the
       packet closes with that beat. The lane never carries more than the E - 2G body words that
       word 0 announces, and the interface specification gives the words that leave after each
       fault.
     - ``tb_rl_decode`` (each bit of word 0 flipped under a bad CRC, with the words that leave and
       the close within six cycles of the CRC beat), ``tb_top_rlshift_errors`` (the same at the top
       level with the scan pulse counts), ``tb_top_rlshift_resets`` (the time of the ERROR with bit
       15 flipped), the ``rl_decode`` proof of ``make formal`` (at most E - 2G body words)
   * - 64
     - An RLSHIFT with a good CRC and a token of operation 2 gets the CRC code in its ERROR, and one
       with E = 1 and G = 1 gets the length code where the plan called it an encoding error.
     - minor
     - Encoding errors get code 6, sent on an ERR beat only when the CRC checked. G outside 1 to 8,
       a payload shorter than 1 + 2G and E below 2G are length errors. The code order is cut, CRC,
       type, length, encoding.
     - ``tb_rl_decode`` (each fault alone under a good CRC, a bad CRC and a cut, and every ordered
       pair), ``tb_top_rlshift_errors`` (codes 1 to 6 for RLSHIFT faults, two at a time)
   * - 65
     - A failed RLSHIFT is reported with the regenerated SHIFT header, or with a bare code when TRST
       cuts it before word 0, while a model expects the header as sent.
     - minor
     - The decoder passes the RLSHIFT header unchanged and the sequencer handles type 14 as a
       SHIFT, so every ERROR names the packet as it was sent.
     - ``tb_top_rlshift_resets`` and ``tb_mem_rlshift_errors`` (a cut after the header and before
       word 0, ERROR 5 naming the RLSHIFT header), every ERROR data word of the RLSHIFT tests
   * - 66
     - The control word ``32'h0003_0007`` is a LITERAL of 8 with distance bits set. One reading
       aborts and the other commits.
     - minor
     - A LITERAL's distance bits must be zero, and every other bit outside the fields is reserved.
       A set reserved bit is an encoding error.
     - ``tb_rl_decode`` (both faults in the fault scenarios and the random streams),
       ``tb_top_rlshift_errors``
   * - 67
     - A full-rate tester sends a REPEAT of 100 words. The decoder holds its input, the ingress
       FIFO fills in about 40 cycles and ``tp_stop_o`` rises with the fabric idle, against the rule
       that only the fabric or a configuration write stops a full-rate tester.
     - minor
     - The rule gains the decoder.
     - ``tb_top_rlshift_resets`` (``tp_stop_o`` at full rate behind REPEATs of 199 words with the
       fabric idle, skid words only and no overflow), the ``tb_rl_decode`` cover point of a full
       input buffer during a REPEAT, the decoder's cover property ``buffer_full_in_repeat``,
       which ``make coverage`` requires in ``tb_rl_decode`` or ``tb_top_rlshift``, and
       ``tb_top_rlshift_stop`` (``tp_stop_o`` high for 2 us at full rate behind REPEATs of 117
       words to tiles in compare mode, skid words only, no overflow, every result checked by the
       model)
   * - 68
     - The decoder picked the closing beat of a failed packet by an index computed from the input
       buffer's own contents. Yosys then took the buffer for a memory whose read address depends
       on its read data, and the proof's conversion stopped with a logic loop, although the netlist
       has none.
     - minor
     - The closing beat is picked with constant indices in the same priority loop.
     - the ``rl_decode`` proof of ``make formal``
   * - 69
     - A network reset fell while the LIFO's clock pin held a 1 under WS_INTEST and its functional
       clock was low. WRSTN cleared the held value and opened the gate at once, and the next
       functional rise reached the pin 3229 ps later, under the half period of 3659 ps that the top
       pin monitor demands. The specification did not say what WRSTN does to a phase.
     - minor
     - The specification (Core wrapper, Clock pins) states that the phase in which WRSTN falls can
       be short, and the pin monitor leaves that phase out. The cell is not changed, because an
       asynchronous reset of the held value must end it at once.
     - ``tb_top_lifo_clock`` (the network reset of ``lifo_clock.tam`` with the pin held at 1)
   * - 70
     - An RLSHIFT header with G = 0 is cut before word 0. The faults table sends nothing to the
       endpoints, while the row of Where requests meet for a cut before word 0 sends the start of a
       SHIFT.
     - minor
     - The row of Where requests meet now applies to a header that passes the length rule.
     - ``make rl-check`` (the cut before word 0 of a header with G = 0 in ``rl_example.txt``)
   * - 71
     - The control word allows counts up to 65,536, but a body holds at most 65,533 words, and a
       SHIFT of E 65,534 or more cannot be sent as an RLSHIFT within the 16-bit length.
     - minor
     - The specification states both limits and that such a SHIFT is sent plain.
     - ``make rl-check`` (a count of 65,536 against a body of 65,533 words), ``tb_rl_decode``
   * - 72
     - A model cannot predict the ERROR header word, because the aux field of responses is not
       specified.
     - minor
     - Every response header has aux 0. The test environment checks it on every response.
     - every top-level test (the response parser of the test environment)
   * - 73
     - "Handled exactly as that SHIFT" disagrees with the length rule of type 14 and with an
       ERROR that names the RLSHIFT header, and "``tp_stop_o`` rises only when" leaves out ENABLE
       and resets.
     - minor
     - The wording of Packet handling and of the tester port's Input section is aligned with the
       RLSHIFT section.
     - none, a wording fix
   * - 74
     - A CFG accepted by the decoder while a REPEAT of 58 words runs leaves 58 cycles after it was
       accepted, against "at most one network cycle of added latency" for every other packet, which
       the same row contradicts by accepting input whenever the buffer has room.
     - minor
     - The interface specification (Performance) counts the added cycle from the later of the
       acceptance and the departure of the beat ahead. The RTL is not changed.
     - ``tb_rl_decode`` (plain packet behind a REPEAT, closing beat around a REPEAT)
   * - 75
     - Lengthening the hunt's 9-chain tiles from 12 to 200 cells holds the LAUNCH back past the
       fixed reset window of the hunt's reset sweep, so the sweep left those tiles out and fell from
       1050 checks to 774.
     - minor
     - Each 9 x 200 tile is swept in 46 rounds of its own, with the reset placed from 30 ns before
       to 60 ns after its own last shift pulse, and a cut-off capture request is expected at each.
     - ``tb_top_hunt_reset_cut`` (2800 passed on seed 1)
   * - 76
     - A TRST placed 500 ns after a WRAP was presented fell while the WRAP still waited in the
       tester port behind slow shift data. The port dropped it with the cut, as it must, and the
       reference model still expected its answer, so the weighted hunt's seed 3 failed 16 checks.
       The specification did not say that words the framer has not taken are dropped.
     - minor
     - The environment waits for the framer to take every presented word before a link event, and
       the specification (Clocks and resets) states that such words are dropped and never answered.
     - ``tb_top_wrap_trst`` (a WRAP behind backed-up shift data, then TRST, and a WBR update then a
       tester reset), seed 3 of ``tb_top_hunt_weighted``
   * - 77
     - A root STATUS that the framer has taken waits behind held packets while TRST cuts the link,
       and its answer counts the cut. The reference model froze the root's counts at the STATUS
       packet's CRC word and expected one link error fewer, so the weighted hunt's seed 190 failed.
       The specification did not say when the root reads its counts.
     - minor
     - The specification (Responses) states that the root reads its counts when it builds the
       answer, and the model accepts a later cut counted or not until the answer arrives. The RTL
       is not changed.
     - ``tb_top_hunt_weighted_seed190``
   * - 78
     - A SHIFT that carries endpoint 3's pattern start, behind 9 x 200 tiles at dividers 4 and 2,
       is cut by NET_SRST after the start has passed the framer. The start is still in the fabric
       or the queue and is dropped, but the model counted an unchecked load and an abort, so the
       weighted hunt's seed 167 failed two checks.
     - minor
     - The design follows the specification, which now states both outcomes (Clocks and resets,
       network reset row). The model leaves those two counts unknown after such a reset.
     - ``tb_top_hunt_weighted`` seed 167, ``tb_top_resets`` (the model's cover point for a network
       reset behind a pattern start of the cut packet)
   * - 79
     - One group of one endpoint, 16 chains, divider 1, each pattern sent as two SHIFT packets with
       300 to 900 network cycles between them. The END of the first packet was a queue entry of its
       own and took a pulse slot, which the stall count missed because it counted only while the
       queue was empty (g - 2 stalls counted for g - 1 empty slots). With the second packet queued
       in time, the END still cost one slot per pattern, and on the stall-target mix 284 of
       206,968 slots passed without a pulse while every stall count read 0. At divider 1 the core
       side reads one entry per core cycle, so no buffer depth gives the END a cycle of its own.
     - serious
     - A good END is no longer queued. It sets a commit flag on the next entry that the endpoint
       queues, and the core side commits before that entry, in the same cycle as its first shift
       cycle when it is shift data. Every empty pulse slot from the first pulse of a pattern to its
       last shift cycle is counted as a stall (interface specification, Scan shifting).
     - ``tb_top_end_stall``, ``tb_top_end_stall_rl``, ``tb_mem_end_stall``,
       ``tb_mem_end_stall_rl``, ``tb_ep_core``, ``tb_endpoint``, ``tb_ep_sign_stall``,
       ``make targets-full``
   * - 80
     - The stall target was judged from each endpoint's own stall field and a census of the signal
       that drives it, so the slots of row 79 passed unseen and the target run reported 0 stalls.
     - serious
     - A scan-port monitor counts the empty pulse slots of every pattern from ``scan_clk_o`` and
       the core clock, and the target runs require its count to be zero and equal to the reported
       stall count of every endpoint.
     - ``tb_top_targets``, ``tb_top_rl_targets``, ``make targets-full``
   * - 81
     - STATUS with ALL set, and ``tp_rst_ni`` falls 200 ps after the tester edge that presents the
       last word of a response. The egress had counted the response delivered at the presenting
       edge, so the flush charged one response too few as lost.
     - serious
     - A response counts as delivered at the edge at which the tester takes its last word, and the
       span between last words pushed and delivered is the queue depth plus three.
     - ``tb_tp_port``, ``tb_top_rsp_reset``
   * - 82
     - The lint waiver of SYNCASYNCNET covered every file, so a new synchronous use of an
       asynchronously asserted reset anywhere would have passed ``make lint``.
     - minor
     - The rule is waived only on the reset-domain crossings of the Microarchitecture document
       (Clock crossings), by file and signal, and holds everywhere else in both builds and the
       wrapper.
     - ``make lint``
   * - 83
     - Two groups of six endpoints, compare mode, divider 1, one complete load with failing bits in
       a good SHIFT packet and nothing else to those endpoints. The END's commit waited for the
       next entry, so it was still held on the network side when, 2000 network cycles after the
       last scan pulse, the network was reset or a core clock stopped. The flush then aborted the
       loaded pattern and discarded its results, and every endpoint reported no failure with one
       abort and one unchecked load.
     - serious
     - The slicer marks whether the packet leaves the endpoint's load open. An END that closes the
       load, or comes with no load open, is queued behind the load's last shift cycle and commits by
       itself. An END inside a load is still carried by the next entry, and ``ctm_ep_commit``
       queues it on its own once the queue and the core side's buffer are empty. The interface
       specification (Compare) bounds the time until the commit reaches the core side.
     - ``tb_top_commit_reset`` (``make commit-full``), ``tb_mem_commit_reset``, ``tb_endpoint``,
       the ``ep_commit`` proof
   * - 84
     - A load of EP_LENGTH 3 whose first packet carries its start and two cycles. Both entries wait
       in the core side's buffer under the first-pulse hold, so the queue is empty, and a lone END
       queued after a fixed wait in heartbeat edges would land between them and the load's next
       data and take a pulse slot once the hold ends.
     - minor
     - The lone END waits for the core side's flag of an empty buffer (``idle_o``) as well as for
       the empty queue, so an entry held in the buffer keeps it back.
     - ``tb_endpoint``, the ``ep_commit`` proof
   * - 85
     - A load open at one endpoint, with its END held, while short SHIFT packets for other groups
       follow back to back. Each of their ENDs passed the slicer's pipeline and restarted the wait
       for the lone END, which was never queued. A network reset 1,117 cycles after the last pulse
       discarded 64 committed failing bits.
     - serious
     - The wait counts on the slicer having only ENDs on the way (``ends_only_o``), is not
       restarted by an END that the stage holds or drops, and the lone END may leave in the cycle
       that another END is held.
     - ``tb_endpoint``, the ``ep_commit`` proof
   * - 86
     - An endpoint with no load open and an unload of 1000 cycles stopped by its response path,
       while 40 SHIFT packets for another group pass. Each good END was queued at the endpoint, so
       its queue filled after 34 of them and the lane stopped for every endpoint until the response
       path reopened.
     - serious
     - A good END is queued or held only when a pattern start or shift data has passed since the
       last commit, and is dropped otherwise.
     - ``tb_endpoint``, the ``ep_commit`` proof
   * - 87
     - Two endpoints in one packet, the first one's words early and the tail paced by the second
       one's full queue. The first endpoint executes its last shift cycle while its END still waits
       in the hop buffers, so a reset 16 core and 16 network cycles after its last pulse drops the
       END, against a bound counted from the last shift cycle alone.
     - minor
     - The interface specification (Compare) counts the bound from the later of the last execution
       and the arrival of the END, which an answer of the endpoint to a later packet shows.
     - none
   * - 88
     - The last change of the commit stage (rows 85 and 86) landed ahead of the endpoint
       testbench's model, the commit stage proof and the mutant rows on its lines, so
       ``tb_endpoint`` failed, the proof and mutant M117's equivalence check did not elaborate, and
       two mutant rows named lines that were gone.
     - serious
     - The model, the proof, the M117 check and the mutant table were brought to the present stage
       before the release was declared.
     - ``tb_endpoint``, the ``ep_commit`` proof, ``make mutants-ci``
   * - 89
     - EP_LENGTH 0, its reset value, with a pattern start in compare mode and a LAUNCH. The endpoint
       pulses nothing, closes the pattern, sets chain-valid at the LAUNCH and counts one unchecked
       load, while the reference model takes the length as 1. The interface specification gives the
       range as 1 to 65535 and no rule for 0.
     - minor
     - None in this release. The Known issues document lists the gap.
     - none
   * - 90
     - A TILE_CTL write that reaches a tile 0 to 9 network cycles after the last pulse of a load left
       open carries the held commit and waits for it, so it is acknowledged about 7 network cycles
       later than on an idle endpoint, against a broadcast write target that was last met by 0.1
       network cycle.
     - minor
     - The interface specification (Broadcast configuration) states the target with no commit held
       and gives the added time.
     - none
   * - 91
     - A STATUS behind a pattern whose later packets are held back, so that the pattern stalls
       while the answer waits for the response queue. The stall count went on rising, so word 2 of
       the answer changed while it was offered and not yet taken, which assertion
       ``response_held`` of ``ctm_ep_core`` caught on seed 131 of the hunt's signature
       configuration. The count had been read live since stalls were first counted behind a
       command in the queue (row 79).
     - serious
     - The answer takes the stall count of the cycle in which it begins, and the interface
       specification (STATUS) says that the counts are those at the STATUS's execution.
     - ``make hunt`` (signature configuration, seed 131)
