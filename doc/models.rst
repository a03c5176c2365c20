Protocol models
===============

Two protocols of the block are model-checked in Murphi: the broadcast configuration write with its
acknowledgment chain (``model/bcast.m``), and the credit flow of the forward lane with its lockstep
fork (``model/fabric.m``). Each model is built at the smallest size at which requests collide, and
the checker explores every reachable state. The models follow the architecture and the
microarchitecture's acknowledgment chain. Where those were silent, the model makes a choice, and
the choices below are part of the specification.

Signature compaction is not model-checked. A SIGN and its completion travel through the command
queue and the response path that these models already cover, and the rules that a SIGN adds (the
void flag against aborts, flushes and CLEAR, and the missed check of a SIGN that a domain loss
retires) are followed by the reference model of the top-level tests. That model accepts either
outcome where the interface specification allows two, as described in Verification (Environment).

Running the models
------------------

You run both models with ``make model``, which calls ``scripts/run_models.sh``. The script installs
the Debian package ``rumur`` when it is missing, generates each verifier, compiles it with
``cc -O2 -mcx16`` and runs it with a limit of 300 s. It prints progress every 20 s and closes with
one ``N passed, N failed`` line. A model fails when its verifier does not build, when it reports an
error and when it runs past the limit. The verifier's output, including any counterexample trace,
is kept in ``build/model/<model>.log``. ``MODEL_THREADS`` (default 4) and ``MODEL_TIME_LIMIT``
(seconds) change the defaults. The models are not part of CI.

Broadcast write model
---------------------

The model holds the sequencer, the broadcast root, one branch of two hops with their acknowledgment
chain registers, and two endpoints. Each endpoint has a network side and a core side.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - part
     - as modeled
   * - sequencer
     - issues one CFG write at a time to a common register with any of the four endpoint masks and
       an incrementing 1-bit tag, waits until the root shows that tag with done set, checks the
       result and then releases the stream
   * - forward lane
     - carries the write message to hop 0 and then hop 1, and holds it at a hop whose endpoint is
       selected, up and has a full queue. Shift data can enter an endpoint's queue ahead of the write
   * - endpoint network side
     - on the message, records the tag and completes at once when masked out (done) or down (done
       and missed). Otherwise it pushes the write into the queue and completes on the next
       acknowledge edge. A domain that goes down with a write open completes it as missed
   * - command queue
     - two entries of shift data or register writes. The domain flush empties it
   * - core side
     - pops shift entries, executes the write at the head and toggles its acknowledge. Its clock can
       stop and restart, and its reset can assert and release, in any state
   * - acknowledge crossing
     - a synchronizer stage and an edge detector whose reference follows the synchronizer in every
       cycle. Each moves as its own step, so an acknowledge can still be in flight when the domain
       goes down
   * - chain and root
     - each hop registers ``ack_merge`` of its endpoint and the hop behind, and the root registers
       the branch. Every register update is its own step, so registers can lag one another in any
       order

Every rule can fire in any order, so the model contains every relative timing of the real design
and more. Checks are made in the rules, where the event happens, and as invariants.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - check
     - failing case
   * - a write reported complete was executed exactly once by every selected domain
     - the sequencer closes with no miss while a selected core has not executed it, or a core
       executes a write twice
   * - a missed domain is reported
     - a selected core that did not execute the write is not counted, or the missed count or the
       first missed id differs from the endpoints that missed
   * - no stale write lands
     - a core executes a write after that write or a newer one was reported
   * - no unexpected message
     - a write message reaches an endpoint with a write still open, an acknowledge edge reaches an
       up endpoint with no write open, or the root closes a write before both endpoints have seen it
   * - queue and flush
     - a down domain holds a queued entry, or an open write is neither queued nor executed
   * - progress
     - once the domains stop changing, some state is not followed by one in which the sequencer can
       issue again, or a running domain does not come back up

The progress checks are liveness properties. A ghost step marks the point after which no clock
stops or restarts and no reset changes, and from every state after it the checker requires a path
to the sequencer being idle and to every running domain being up.

Decisions
~~~~~~~~~

The model fixes these rules, which the specification must state in the same form:

* The hop at the end of a branch merges its endpoint's value with a neutral value behind it (the
  endpoint's own tag, done set, no miss). Merging the endpoint's value with itself, as the
  acknowledgment chain description reads, counts a miss of that endpoint twice.
* The reference of the acknowledge edge detector follows the synchronizer in every cycle, also
  while the domain is down. Only the effect of an edge, completing the open write, is gated by the
  domain being up. An edge that arrives while the domain is down is dropped.
* A domain comes back up only after its acknowledge synchronizer and edge detector have settled, at
  least three network cycles after the core's acknowledge toggle last changed. Two heartbeat edges
  after the flush take at least eight core cycles, which meets this at every core clock up to the
  network clock.
* A core reset takes the domain down at once, because the queue's write side drops its up flag
  asynchronously. A stopped clock takes it down only at the heartbeat timeout, and a clock that is
  running never times out.
* A selected endpoint whose queue is full holds the write message in its hop, which stalls the lane
  until the core drains an entry or the domain goes down.
* A write that a core executed while its acknowledge was still in flight when the domain went down
  is reported missed, as the architecture allows.
* The tag must have at least one bit. With a 1-bit tag the model passes, because the sequencer
  waits for each completion and every chain register shows the last tag before the next write is
  issued. The model uses 1 bit, the tightest case, and the block's 8-bit tag only adds margin. The
  same model with a 2-bit tag also passes, with 6,219,104 states. Without a tag it fails at once,
  because the root still shows the last write as done when the next one is issued.

Left out
~~~~~~~~

The model has one branch, so the root's merge of eight branches is reduced to one register.
Endpoint registers, which complete at once, status queries, network reset and the shift data's
content are not modeled. The three words of the write message travel as one token, and the heartbeat
timeout is a single step instead of a count.

Fabric model
------------

The model steps the forward lane one network clock at a time. The root forks each word into two
branches of two hops in lockstep, every hop holds four words, and credits return through a register,
so a credit reaches the hop behind one cycle after its word has left. In every cycle the source may
offer a word and each endpoint may accept or refuse the word at the head of its hop. Each word
carries a sequence number modulo 8.

A word leaves a hop when its endpoint has taken it and, except at the last hop, the next hop has a
credit. A hop offers its head word to its endpoint once. A ``taken`` flag records that the endpoint
has the word, and the word stays in the hop until the next hop has a credit. The last hop drops a
word once its endpoint has taken it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - check
     - failing case
   * - order at every endpoint
     - an endpoint takes a word other than the next in sequence, so a word was lost, duplicated or
       reordered
   * - credits
     - a credit count leaves 0 to 4, a word arrives at a full hop, or a hop's credits plus the next
       hop's fill plus the credit in the return register differ from 4
   * - progress
     - some state is not followed by one in which the root forks a word, by one in which every
       endpoint takes a word, or by one in which every hop is empty

A source offer without credits, or an accept with no word waiting, is left out of the inputs, because
it equals a refusal. The model leaves out the return path, the message kinds and the mask
substitution. Every word goes to every endpoint, which is the hardest case for the fork, and a down
endpoint that drops its words behaves as an endpoint that always accepts. The model does not check
that the credit loop sustains one word per cycle. With the return register, a credit comes back
three cycles after it was spent, which four credits cover.

Results
-------

The figures are from one run of ``make model`` with four verifier threads, which took 1 min 47 s
in all. Run times depend on the load of the machine and can be several times longer.

.. list-table::
   :header-rows: 1

   * - model
     - size
     - states
     - rules fired
     - run time
   * - ``bcast``
     - 1 branch, 2 endpoints, queue of 2, 1-bit tag
     - 3,109,552
     - 23,317,352
     - 47 s
   * - ``fabric``
     - 2 branches of 2 hops, 4 words per hop, sequence modulo 8
     - 186,320
     - 2,763,712
     - 53 s

Both models pass. Before the decisions above were taken, the checker found the counterexamples
below, each in a few steps. Every one is a test case for the RTL.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - model rule checked
     - stimulus
     - expected
   * - end hop merging its own value twice
     - Broadcast a TILE_CTL write to all domains while ``core_rst_ni`` of an endpoint at the last
       hop of its branch is held low. Repeat with the first and the last endpoint of one branch
       held in reset.
     - CFG_DONE is incomplete with a missed count of 1 and that endpoint's id as first missed. In
       the second case the count is 2 and the first missed id is the lower one.
   * - domain up before the acknowledge has settled
     - Let endpoint e execute one write, so that its acknowledge toggle is 1. Pulse
       ``core_rst_ni[e]``, and as soon as e is up again, broadcast a write while e's queue holds
       shift data ahead of it.
     - CFG_DONE reports the write complete only after e's ``common_o`` shows the new value. The
       toggle's return to 0 in reset never completes a write.
   * - no flush of the queue when the domain goes down
     - Broadcast a write and stop e's clock once the write is in its queue. After the heartbeat
       timeout, restart the clock and broadcast a second write with another value.
     - The first CFG_DONE is incomplete with e missed, e's register never takes the first value,
       and the second write completes with the second value.
   * - no tag on the chain
     - Send two broadcast writes back to back, the second to domains whose queues hold shift data
       ahead of it.
     - The second CFG_DONE leaves only after every selected domain has executed the second write.
   * - endpoint taking a held word again (no ``taken`` flag)
     - In ``tb_fabric``, let the endpoint of hop h accept every word while the endpoint of hop h+1
       refuses until hop h+1 is full, then release it.
     - The endpoint of hop h sees every word exactly once and in order.
   * - root forking when only one branch has a credit
     - In ``tb_fabric``, stall the first endpoint of one branch for more than four words while the
       other branch drains.
     - The root stops both branches, and the stalled branch later receives the whole sequence
       without a gap.

The broadcast cases belong in ``tb_top_bcast``, with the first also in ``tb_fabric`` on the
acknowledgment chain alone.
