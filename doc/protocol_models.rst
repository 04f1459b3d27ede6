=====================================
Protocol Models
=====================================

1. Models
=========

The link protocol of the access network is checked with two Murphi models,
compiled by Rumur into C verifiers. Both are built at the smallest size where
requests collide: the root, one hub of two ports and two leaves.

``dv/protocol/tan_messages.m`` works with whole packets. It covers host
register accesses to either leaf and broadcast writes, fuse requests from
both controllers, refusals, controller resets and network resets, and checks
that every request gets exactly one response at its requester, that no credit
or buffer is lost or overrun, and that the network can always return to quiet.

``dv/protocol/tan_hub_up.m`` works cycle by cycle on the up path: the child
link flops, the per-port per-class buffers, credit counters and credit pulses,
the hub's round-robin arbiter, the broadcast merge register, the parent link
serializer, and the root's one-entry fuse buffer with its early credit
return. It checks the flow control and the fuse-wait bound of section 4.

``dv/protocol/scr_coherence.m`` checks the data coherence of the scrub
engine cycle by cycle. It is described in section 7, and its runs are listed
there.

``make model`` (``dv/protocol/model.mk``) needs ``rumur`` and ``cc`` on the
path and installs nothing. It builds every run in ``build/protocol`` with
``cc -O2 -mcx16 -lpthread``, runs each verifier with two threads and a limit
of 300 s, and ends with an 'N passed, N failed' line. A missing tool, a build
error, a time-out or any error found is a failure. The runs are listed in
this table.

.. list-table:: Runs of make model
   :header-rows: 1
   :widths: 22 50 28

   * - Run
     - Model and constants
     - Expected result
   * - tan_messages
     - message model as checked in
     - no error
   * - tan_hub_up_t2
     - cycle model, T = 2
     - no error
   * - tan_hub_up_t3
     - cycle model, T = 3
     - no error
   * - tan_hub_up_t4
     - cycle model, T = 4
     - no error
   * - tan_hub_up_t12
     - cycle model, T = 12 (T + 1 above the refill gap)
     - no error
   * - tan_hub_up_tight
     - cycle model, T = 3, BOUND = 26
     - stops on the fuse-wait assertion

The last run shows that the wait assertion can fail. The worst wait at T = 3
is 27 cycles, one above its bound. At T of 2 to 4 the root's buffer is never
whole while an access is running, because the refill gap is longer than the
access, so the T = 12 run is needed to exercise the buffer waiting for the
server.

2. Message model
================

2.1 Behaviour
-------------

Every unit is a set of rules that take one packet or one event at a time, in
any order. The links are FIFOs (three packets from the root to the hub, two
from the hub to each leaf and on every up link), and a packet pushed into a
full FIFO is an assertion. The arbiters at the root, the hub and the leaves
choose nondeterministically, which covers round robin and every other order.

The host starts an access to leaf 0, leaf 1, identifier 254 (broadcast write)
or an identifier the root refuses. The root sends the REG_REQ when it sees
the setup phase and completes the access when the REG_RSP returns. The hub
sets its merge bits as the broadcast passes, consumes each broadcast
response at once and offers the merged response.

Each controller raises a fuse request of one of two kinds, inside or outside
its window. A read and a program behave the same in the network, so both are
carried as a program, and the pulse checks apply to every request. The leaf
starts an access, sends FUSE_REQ when it holds the request credit, presents
the response with wait low and keeps it until the controller drops the
request. The root takes FUSE_REQ into its one-entry buffer, pops it and
returns the credit when the access starts, and sends FUSE_RSP with the
refused flag when the access ends.

A controller reset drops the request at any point. A network reset clears
every unit, link and credit at once. The controllers and the host keep their
state, so a held host access is completed by the root with PSLVERR and a
request still high is taken as new by its leaf.

2.2 Properties
--------------

The checks are listed in this table. An assertion stops the run at the first
packet a state does not expect.

.. list-table:: Checks of the message model
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Condition
   * - FUSE_RSP expected
     - arrives at the leaf of its identifier, which has a request in flight
   * - one fuse packet per request
     - a leaf with a request in flight has exactly one FUSE_REQ or FUSE_RSP
       of its own in the network, and a leaf without one has none
   * - response to the current access
     - a response is presented only to a controller still holding the access
       that made the request, with the refused flag matching its window
   * - one FUSE_REQ and one pulse per access
     - a controller access causes at most one FUSE_REQ and one pulse between
       network resets
   * - refusal at the requester
     - a request outside its leaf's window is answered refused at that
       leaf, and one inside is not
   * - REG_RSP expected
     - arrives only while the host access it answers is in its access phase,
       from the target leaf or merged for a broadcast
   * - REG_REQ expected
     - arrives at a leaf with no register response pending
   * - merge register
     - a broadcast finds no merge open, and every broadcast response clears a
       set bit
   * - credits conserved
     - for each link and class, credit held plus packets in flight plus the
       occupied buffer is exactly one
   * - no overrun
     - no push into a full link FIFO or a full buffer
   * - return to quiet
     - liveness: from every state a quiet state can be reached (all idle,
       no packet, every credit home, both controllers idle)

Resets are rationed by budgets (two network resets, two resets of each
controller). A reset is allowed in any state, also the initial one, so every
configuration that can be reached is also reached with the budgets spent.
The liveness check therefore cannot escape a stuck state through a reset.

2.3 Result
----------

The run found no error. Results are given in this table.

.. list-table:: Message model result
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - States explored
     - 4,147,293
   * - Rules fired
     - 24,860,493
   * - Run time, two threads
     - 156 s to 216 s, depending on the load of the machine (limit 300 s)

2.4 Not covered
---------------

The message model leaves out the following.

- Data, addresses, PRDATA, error flags and the root's own registers
  (identifier 255).
- The window arithmetic. A request carries only whether it is inside its
  window, and the root refuses it by that flag and its identifier, so the
  model checks that a refusal reaches the right controller and that no
  access is performed twice, not the address mapping.
- The timing of credit pulses. A popped buffer returns its credit at once,
  and the cycle model covers the pulse.
- Flit order inside packets and the down sender's round robin (covered by
  the nondeterministic choice).
- The APB transfer at the leaf and a controller reset during it. The leaf
  answers every REG_REQ once in either case.
- More than two network resets or two resets of a controller per run.
- Fairness. Liveness is "can return to quiet", not "will".

3. Hub up path cycle model
==========================

3.1 Timing
----------

One rule is one clock cycle. Its inputs are a new fuse request at each idle
leaf and a new host access (unicast to either leaf, or broadcast) when the
host is idle. Everything else is fixed by the timing in this table, and
every stage named in it is one flop.

.. list-table:: Cycle timing of the up path
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Cycle
   * - handshake at a sender (leaf or hub parent port)
     - h
   * - first flit in the sender's link flop
     - h + 1
   * - first flit in the receiver's input flop
     - h + 2
   * - buffer whole (4-flit FUSE_REQ)
     - h + 6
   * - buffer popped by the hub arbiter or the root server
     - s, the cycle of the handshake or the access start
   * - credit pulse on the link
     - s + 1
   * - credit pulse in the child's input flop
     - s + 2
   * - credit usable by the child's arbiter
     - s + 3
   * - fuse box port driven
     - s + 1 to s + T
   * - fuse box port low, next pop allowed
     - s + T + 1
   * - leaf's next FUSE_REQ handshake, earliest
     - s + T + 15 (FUSE_RSP down, present, drop, raise)

A serializer takes a new packet while it sends the last flit of the previous
one. The hub arbiter keeps one round-robin pointer per class, over the
ports' request buffers and over the ports' response buffers followed by the
merged response, and it alternates the classes when both have a packet,
among the whole buffers whose class credit the hub holds. The root takes a REG_RSP in the first cycle it is whole. The
leaf alternates between its own two classes when both are ready. The host
may start a new access in the cycle after its REG_RSP is taken, and the
leaf may offer the REG_RSP at once, which is more register traffic than the
network can make.

3.2 Properties
--------------

The checks are listed in this table.

.. list-table:: Checks of the cycle model
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Condition
   * - no buffer overrun
     - a first flit never arrives at a whole buffer, at the hub or the root
   * - packets never interleave
     - each receiver sees flit indices 0 to length - 1 in consecutive cycles
   * - credits conserved
     - per link and class: credit + captured pulse + pulse on the link +
       packet in flight or buffered is exactly one, and no credit exceeds one
   * - merge register
     - every broadcast response clears a set bit, the merged response is not
       overwritten, and the root receives it only for a broadcast
   * - whole packets leave
     - liveness: every hub buffer and the merge register can empty
   * - fuse-wait bound
     - a leaf's wait from its first flit to the first cycle of its access is
       at most BOUND (section 4)

3.3 Result
----------

Every run found no error, and the bound run at 26 stopped as expected.
Results are given in this table.

.. list-table:: Cycle model results
   :header-rows: 1
   :widths: 16 16 18 18 16 16

   * - T
     - BOUND
     - States
     - Rules fired
     - Time
     - Worst wait
   * - 2
     - 27
     - 107,398
     - 154,676
     - 1 s
     - 27
   * - 3
     - 27
     - 113,748
     - 163,196
     - 1 s
     - 27
   * - 4
     - 27
     - 120,622
     - 172,404
     - 2 s
     - 27
   * - 12
     - 31
     - 187,428
     - 259,550
     - 3 s
     - 31

The worst wait was found by lowering BOUND until the assertion fired. The
same search gave 27 cycles at T = 8 (bound 27). The bound is reached at
every T that was run, so it is exact for this tree. With one round-robin
pointer over ports and classes together, an arbiter that the hub does not
use, the worst wait at T = 12 was 28 cycles.

3.4 Not covered
---------------

The cycle model leaves out the following.

- Network and controller resets.
- The down path. A leaf's next handshake is allowed 15 cycles after the
  last cycle of its access, or any cycle later. The real path allows one
  cycle less (FUSE_RSP sent after the access, 6 flits over two hops,
  presented, dropped for one cycle and raised), and runs with no
  turnaround at all gave the same worst waits.
- Refusals. Every request holds the fuse box port for T cycles.
- More than one hub level or two leaves, so the terms of the bound for
  deeper trees are derived, not checked.

4. Fuse-wait bound
==================

The fuse wait W of a leaf is counted from the cycle its FUSE_REQ's first
flit is on the leaf's up link to the first cycle the root drives the fuse
box port for it. Its bound uses the figures in this table.

.. list-table:: Terms of the bound
   :header-rows: 1
   :widths: 16 84

   * - Term
     - Meaning
   * - N
     - LEAVES
   * - H
     - hub levels between the leaf and the root
   * - T
     - the larger of READ_CYCLES and PULSE_CYCLES
   * - Lq
     - FUSE_REQ length, 4 flits
   * - Lr
     - REG_RSP length, 6 flits
   * - D
     - one hop, Lq + 2 = 6 cycles
   * - G
     - the root's refill gap, 3 + D = 9 cycles
   * - P
     - the root's service period, max(T + 1, G)

The bound is::

    W <= (H + 1) * D + (N - 2 + H) * P + H * Lr

The first term is the wait on an idle network. Each of the H + 1 hops takes
D cycles from the first flit on one link to the first flit on the next, and
the root pops the request in the cycle it is whole and drives the port in
the next.

The second term counts the accesses served ahead. Every other leaf has at
most one request ahead (N - 1), and each hub level above the leaf's own hub
adds one more (H - 1), because a request buffered there before the leaf
asked is served first and its leaf may ask again. Each access ahead delays
the next pop by P. The fuse box port is busy for T cycles and low for one,
and the root's buffer cannot refill sooner than G after a pop, because the
credit reaches the top hub's arbiter 3 cycles after the pop and the request
then needs one hop.

The third term is the register traffic. At each hub level the round-robin
arbiter can grant one REG_RSP ahead of the request after the credit
returns, and it holds the link for Lr cycles. Only one host access is in
flight, so there is at most one such packet per level.

For the model's tree (N = 2, H = 1) the bound is 27 cycles for T up to 8,
and the model found 27, so the bound is exact there. For the test build
(READ_CYCLES 6, PULSE_CYCLES 12, so T = 12 and P = 13) it gives 82 cycles
for leaves 0 and 1 (H = 2) and 57 cycles for leaves 2 and 3 (H = 1). The
root of the RTL checks the window in a registered stage that the model does
not have, so the network specification adds one cycle to the bound, and the
stress tests measure against that.

5. Counterexamples
==================

Every counterexample found is listed below as a case for the network
testbench. Cases 1 to 4 come from the message model, with a leaf changed as
described. Case 5 comes from the cycle model.

5.1 Request raised while a discarded response is awaited
--------------------------------------------------------

An access starts when a request is high after a cycle in which both
requests were low. A leaf that reads this rule as an edge detector loses a
request raised while it waits for a response to discard.

- Configuration: stress build, testbench requester on leaf 0.
- Stimulus: leaf 0 requests a program inside its window. While the FUSE_REQ
  is in flight the controller reset drops the request for one cycle or
  more, then a new request is raised and held before the old FUSE_RSP
  arrives.
- Expected: the old response is discarded, then exactly one FUSE_REQ for
  the new request is sent and answered.
- Observed: no FUSE_REQ for the new request, wait stays high and the
  requester hangs (liveness violation).
- Resolution: the leaf keeps an armed flag, set by every cycle with both
  requests low and by the network reset, and cleared when an access starts.
  An access starts when the flag is set, a request is high and no request
  is in flight.

5.2 Stale response presented to a new access
--------------------------------------------

- Configuration: stress build, testbench requester on leaf 0.
- Stimulus: leaf 0 requests a program inside its window. While the FUSE_REQ
  is in flight the controller reset drops the request, then a program
  outside the window is raised.
- Expected: the first FUSE_RSP is discarded, the second request is sent and
  answered refused.
- Observed (leaf without the drop flag): the first response is presented to
  the second request, not refused.
- Resolution: the leaf records a drop while a request is in flight and
  discards the response when it arrives.

5.3 Response shorter than the controller's count
------------------------------------------------

- Configuration: stress build, testbench requester that holds its request
  longer than the network's answer.
- Stimulus: one program inside the window.
- Expected: one FUSE_REQ, one pulse, wait low until the request drops.
- Observed (leaf that raises wait after one cycle and takes the still-high
  request as new): a second FUSE_REQ for the same access.
- Resolution: wait stays low, with the data, until both requests are low.

5.4 Request held across a network reset
---------------------------------------

- Configuration: stress build, testbench requester on leaf 1.
- Stimulus: leaf 1 raises a request and holds it. The network reset is
  asserted while the request is high, at each point from before its
  FUSE_REQ is sent to after its response is presented.
- Expected: after the reset the leaf sends one new FUSE_REQ and the
  requester is answered.
- Observed (leaf that clears its armed flag at reset): no FUSE_REQ, the
  requester hangs.
- Resolution: the network reset sets the armed flag.

5.5 Worst fuse wait with a register response ahead
--------------------------------------------------

- Configuration: root, one hub of two ports, two leaves, T = 3 (cycle
  model). In the test build the same pattern applies at hub A.
- Stimulus, with cycle 0 the first flit of both leaves' FUSE_REQs: the hub
  grants leaf 1 in cycle 5. A host read of leaf 1 is started so that its
  REG_RSP (first flit in cycle 7) is whole at the hub in cycle 14, the
  first cycle the hub's request credit is usable after the root popped
  leaf 1's request in cycle 11.
- Expected: leaf 0's access starts within the bound.
- Observed: the round robin grants leaf 1's REG_RSP in cycle 14 ahead of
  leaf 0's FUSE_REQ, which is granted in cycle 20 on the REG_RSP's last
  flit, popped at the root in cycle 26, and its access starts in cycle 27.
  A bound that counts only the accesses ahead and one register packet,
  (N - 1) * (T + G) + Lr = 18 cycles, is exceeded. The bound of section 4
  gives 27.
- Resolution: the bound of section 4. The network testbench sweeps the
  host access start against two simultaneous fuse requests and checks the
  measured wait of every leaf against the formula.

6. Decisions for the specification
==================================

The models fix the following points, which the specification must state.

- Start of a leaf access: an armed flag as in 5.1, not an edge detector.
- A FUSE_REQ captured before a controller reset is still sent when the
  credit allows, and its response is discarded. A pulse inside the window
  may therefore be issued for a controller that has been reset.
- A controller whose count runs longer than the network's answer and whose
  request is still high across a network reset gets a second access. For a
  program this is a second full pulse at the same bit.
- A REG_RSP marked broadcast is popped from its hub buffer in the first
  cycle it is whole, without the arbiter, and its credit pulse follows. The
  merged response is an arbiter source of its own, offered in the cycle
  after the last bit clears.
- A hub buffer is popped in the cycle its packet is handed to the parent
  serializer, and the credit pulse is on the link in the next cycle.
- The child's credit counter is a flop. A pulse in the input flop in cycle
  t adds the credit at the end of t, and a packet of that class can start
  in t + 1 at the earliest. There is no bypass from the pulse to the
  arbiter, and the bound assumes none.
- A serializer accepts the next packet while it sends the last flit of the
  current one.
- Hub arbiter order: one round-robin pointer per class, the merged
  response last among the responses, and the classes alternate when both
  have a packet.
- The root pops its fuse buffer in the cycle the access starts, registers
  the window check in that cycle and drives the port from the next. The
  next pop is allowed in the first cycle the port is low again, so the
  period of back-to-back accesses is T + 1.
- The root takes a REG_RSP in the first cycle it is whole.
- A FUSE_REQ cannot arrive during a network reset: every link flop,
  buffer, credit and the server are reset, so a packet partly sent is lost
  and an access in progress is cut. A request still high after the reset
  is sent again by its leaf.
- A host setup phase that falls in a network reset is seen by the root as
  an access phase without its setup, and is completed with PSLVERR.

7. Scrub engine coherence model
===============================

7.1 Model
---------

``dv/protocol/scr_coherence.m`` holds one memory of two rows of two words
(CM = 2), one spare row and two spare columns. Spare column 0 is in use from
the start for a column of mux 0, and spare column 1 is free. The hard cell
is placed in word (1, 1), so a row repair copies row 1 and a column repair
copies its column of mux 1 in both rows. This is the smallest group in which
the functional port, the fix and the migration meet on one word, one row and
one spare-column cell.

One rule is one clock cycle. Its inputs are the functional access of the
cycle (idle, a read, or a write to one of the four words), taken only while
``ready`` is high, and at most one event. The model contains the port with
its ready flop and starvation guard (STEAL = 2), the fixed-priority issue of
migration, fix and walk accesses, the ECC pipeline, the two fix slots with
their tracker, and the migration unit with the spare test, the copy, the
two-entry mirror queue, the read-modify-write of spare-column cells with its
held retry, and the update window. The events are a soft error in one cell,
the hard cell appearing, an engine reset, software enabling scrub and repair
again after that reset, the end of the capture rotation, the end of the write
rotation, and a flaw in the spare under test. The rotations are counters
that end at any cycle after they start.

FULL_DRAIN adds the full-queue rule that the engine is built with. A full
queue then keeps ``ready`` low until the queue and any crossing write have
drained and the step has had one access, or has none waiting. Mirror
entries go first in every cycle after one in which the migration unit held
``ready`` low, and such a cycle with nothing to do is kept by a discarded
read, so that no write-back reaches the port while ``ready`` is held.

Every bit of a word carries the same data in the model, so a cell holds only
whether it has the last functional write of its word (fresh) or older data
or a test pattern (stale), plus one flipped bit. The bulk of a word is one
cell, and the columns that spares replace are cells of their own: the column
of spare column 0 in each word (r, 0) and the hard cell's column in each word
(r, 1). A functional write makes the live cells of its word fresh and every
other copy of that word stale. These copies are the cells that no longer
serve the word, the scrub reads in flight, the fix slots, the word being
copied, the mirror entries, the crossing shadow and the bits saved by a
read-modify-write. Two values are enough, because a write of the data the
word already holds cannot show an error that a write of new data does not.

A read decodes the word as the code does. Each flipped bit, the hard cell
and each replaced-column cell whose freshness differs from the bulk is one
wrong bit. No wrong bit is CLEAN, one is CORRECTED at that bit, and two are
UNCORRECTABLE. The hard cell always reads inverted until its row or column
is repaired. A soft error never hits a cell of the hard cell's word, so no
word holds two injected errors.

7.2 Timing
----------

The cycles at which the model acts are given in this table, for an access
taken in cycle t.

.. list-table:: Cycle timing of the coherence model
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycle
   * - access on the macro port, functional or engine
     - t
   * - a write is visible to a read
     - t + 1
   * - read data in the raw register, write of a read-modify-write
     - t + 3
   * - ECC result, fix decision, corrected copy word
     - t + 6
   * - write-back or copy write presented, earliest
     - t + 7
   * - ``ready`` low after a hold or a steal asserted in t
     - t + 1
   * - access served by the new repair after a strobe in t
     - t + 1

7.3 Properties
--------------

The checks are listed in this table. All of them are assertions or
invariants, except the last two.

.. list-table:: Checks of the coherence model
   :header-rows: 1
   :widths: 36 64

   * - Check
     - Condition
   * - every word decodes to its last write
     - in every cycle each word, read through the repair, is not
       UNCORRECTABLE and decodes to its last functional write, which covers
       every functional read
   * - every live cell holds the last write
     - the cells that serve a word are fresh, flips aside, so no engine
       write has undone a functional write
   * - write-back undoes a functional write
     - a fix write-back carries the word's last data
   * - read-modify-write undoes a write to spare column 0
     - the spare column 0 bit written back is the cell's present content or
       clean last data
   * - spare row, crossing cell or spare column misses the last data
     - at the update strobe every cell of the new spare is fresh
   * - mirror queue overflow, mirror entry left at the update
     - no entry goes into a full queue, and the queue is empty at the strobe
   * - hard cell reported where none is
     - HARD is classified only for the hard cell's word and bit
   * - copy read uncorrectable
     - never happens within the model's error budget
   * - repair makes no progress
     - with STALL above 0, a repair goes at most STALL cycles without a
       phase change or a test, copy or check step, the rotations aside
   * - repair ends
     - liveness: from every state the repair unit can return to idle
   * - hard cell repaired
     - liveness: from every state the hard cell can be repaired, unless both
       spares are marked bad

7.4 Runs and results
--------------------

Every run uses the model as checked in, with the constants in this table
changed. Unless a run says otherwise it allows one engine reset, one soft
error at any site and the hard cell, prefers a spare row (KIND 0) and checks
liveness. Results are given for two threads on a loaded machine.

.. list-table:: Runs of the coherence model
   :header-rows: 1
   :widths: 20 32 20 10 10 8

   * - Run
     - Constants
     - Expected result
     - States
     - Rules fired
     - Time
   * - scr_row
     - KIND = 0, SOFTS = 0, RESETS = 0
     - no error
     - 87,392
     - 493,017
     - 53 s
   * - scr_column
     - KIND = 1, SOFTS = 0, RESETS = 0
     - no error
     - 131,280
     - 596,982
     - 67 s
   * - scr_scrub
     - HARDS = 0, RESETS = 0
     - no error
     - 2,370
     - 11,861
     - 0 s
   * - scr_soft_row
     - KIND = 0, RESETS = 0, SOFT_SITE = 2, LIVE = 0
     - no error
     - 434,385
     - 2,840,624
     - 115 s
   * - scr_soft_column
     - KIND = 1, RESETS = 0, SOFT_SITE = 4, LIVE = 0
     - no error
     - 948,226
     - 4,864,911
     - 202 s
   * - scr_reset_row
     - KIND = 0, SOFTS = 0
     - no error
     - 185,632
     - 1,397,750
     - 105 s
   * - scr_reset_column
     - KIND = 1, SOFTS = 0
     - no error
     - 273,084
     - 1,662,967
     - 128 s
   * - scr_flaw
     - KIND = 0, SPARE_FLAW = 1, SOFTS = 0, RESETS = 0
     - no error
     - 219,477
     - 1,111,123
     - 110 s
   * - scr_stall_row
     - KIND = 0, STALL = 8, LIVE = 0, SOFTS = 0, RESETS = 0
     - no error
     - 130,563
     - 702,319
     - 30 s
   * - scr_stall_column
     - KIND = 1, STALL = 15, LIVE = 0, SOFTS = 0, RESETS = 0
     - no error
     - 250,967
     - 1,048,455
     - 43 s
   * - scr_ready_row
     - KIND = 0, LOW_MAX = 7, LIVE = 0, SOFTS = 0, RESETS = 0
     - no error
     - 98,705
     - 569,427
     - 24 s
   * - scr_ready_column
     - KIND = 1, LOW_MAX = 19, LIVE = 0, SOFTS = 0, RESETS = 0
     - no error
     - 146,006
     - 677,042
     - 28 s
   * - scr_stall_tight
     - KIND = 1, STALL = 14, LIVE = 0, SOFTS = 0, RESETS = 0
     - stops on "repair makes no progress"
     - 241,497
     - 996,551
     - 43 s
   * - scr_ready_tight
     - KIND = 1, LOW_MAX = 18, LIVE = 0, SOFTS = 0, RESETS = 0
     - stops on "ready low too long"
     - 136,887
     - 620,233
     - 26 s
   * - scr_built_row
     - KIND = 0, FULL_DRAIN = 1, SOFTS = 0, RESETS = 0
     - no error
     - 85,141
     - 459,969
     - 47 s
   * - scr_built_column
     - KIND = 1, FULL_DRAIN = 1, SOFTS = 0, RESETS = 0
     - no error
     - 121,130
     - 545,698
     - 57 s
   * - scr_built_stall_row
     - KIND = 0, FULL_DRAIN = 1, STALL = 16, LIVE = 0, SOFTS = 0, RESETS = 0
     - no error
     - 135,310
     - 666,095
     - 29 s
   * - scr_built_stall_column
     - KIND = 1, FULL_DRAIN = 1, STALL = 28, LIVE = 0, SOFTS = 0, RESETS = 0
     - no error
     - 255,951
     - 974,208
     - 42 s
   * - scr_built_ready_row
     - KIND = 0, FULL_DRAIN = 1, LOW_MAX = 8, LIVE = 0, SOFTS = 0, RESETS = 0
     - no error
     - 96,511
     - 530,414
     - 19 s
   * - scr_built_ready_column
     - KIND = 1, FULL_DRAIN = 1, LOW_MAX = 19, LIVE = 0, SOFTS = 0, RESETS = 0
     - no error
     - 133,520
     - 617,599
     - 25 s
   * - scr_fix_late
     - FIX_BYPASS = 0, SOFTS = 0, RESETS = 0
     - stops on "write-back undoes a functional write"
     - 93
     - 377
     - 0 s
   * - scr_queue_late
     - QUEUE_EARLY = 0, SOFTS = 0, RESETS = 0
     - stops on "mirror queue overflow"
     - 6,531
     - 28,909
     - 1 s
   * - scr_window_early
     - WINDOW_WAIT = 0, SOFTS = 0, RESETS = 0
     - stops on "spare row misses the last data"
     - 60,684
     - 331,636
     - 14 s
   * - scr_shadow
     - SHADOW_CANCEL = 0, SOFTS = 0, RESETS = 0
     - stops on "crossing cell misses the last data"
     - 79,993
     - 462,339
     - 21 s
   * - scr_no_yield
     - MIRROR_YIELD = 0, STALL = 8, LIVE = 0, SOFTS = 0, RESETS = 0
     - stops on "repair makes no progress"
     - 15,048
     - 58,548
     - 3 s
   * - scr_rmw_wback
     - KIND = 1, RESETS = 0, SOFT_SITE = 4, RMW_WBACK = 0
     - stops on "read-modify-write undoes a write to spare column 0"
     - 51,323
     - 222,076
     - 9 s

The longest run of ``ready`` low is 7 cycles for a row repair and 19 cycles
for a column repair, and the longest stretch without progress of a repair
is 8 and 15 cycles, all with STEAL = 2 and without a soft error. The row
figure is within the budget of 8 cycles for the update window, and
the column figure is not. A column mirror entry takes four cycles (read,
two-cycle gap, write), and a full queue, the copy's read-modify-write with
one restart by a write-back, and a window that starts with both entries
queued can follow each other with ``ready`` low throughout.

With FULL_DRAIN set the longest run of ``ready`` low is 8 cycles for a row
repair and at most 19 for a column repair. A repair then goes between 12
and 16 cycles without progress for a row and between 21 and 28 for a
column, because the mirror entries and their crossing writes go first while
the queue's hold lasts. These two bounds were not searched further.

Each run named after a rule puts back that rule as it stood before the
model changed it, and must stop on its assertion (section 7.5). The soft
errors of scr_soft_row and scr_soft_column hit word (1, 0) and the spare
column 0 cell of row 0, and scr_rmw_wback uses the second site. These two
runs with the hard cell are restricted to one site and skip the liveness
checks, because with every site, or with liveness, they pass the 300 s
limit. The STALL and LOW_MAX bounds are the smallest that pass, found by
lowering them until the assertion fired, and the two tight runs show that
these assertions can fail.

7.5 Counterexamples
-------------------

Each counterexample below changed a rule of the engine, and its name is the
name of its directed test in the engine testbench. Cycle t is the cycle in which the
first access of the case is taken. Word (r, m) is row r, mux select m.

7.5.1 model_fix_same_cycle
^^^^^^^^^^^^^^^^^^^^^^^^^^

- Configuration: any word holding one corrected error.
- Stimulus: walk read of word A in cycle t, CORRECTED. Functional write of
  new data to A in t + 6, the cycle of the read's ECC result.
- Expected: the fix is cancelled and A keeps the functional data.
- Observed: the tracker's dirty flop covers writes in t + 1 to t + 5 only,
  and the slot's own cancel starts in t + 7. The slot is filled in t + 6 and
  the write-back in t + 7 writes the old corrected word over the new data.
- Resolution: at the ECC result the read is dirty when the flop is set or
  when a snooped write to the same address is taken in that cycle.

7.5.2 model_queue_full_late
^^^^^^^^^^^^^^^^^^^^^^^^^^^

- Configuration: row repair of row 1 in its copy, one mirror entry queued.
- Stimulus: functional writes to row 1 in t and t + 1.
- Expected: ``ready`` is low in t + 1.
- Observed: with the hold taken from the registered count, the queue is full
  at the end of t, the hold starts in t + 1 and ``ready`` falls in t + 2, so
  the write in t + 1 overflows the queue. The column kind fails the same way.
- Resolution: the mirror hold is asserted in the cycle at whose end the
  queue will be full.

7.5.3 model_window_first_cycle
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

- Configuration: row repair of row 1, copy done, mirror queue empty.
- Stimulus: the write rotation ends in t - 1, so t is the first window cycle
  and ``ready`` is still high in it. Functional write to row 1 in t.
- Expected: the write reaches the spare row before the update.
- Observed: the queue is empty in t, the window counts as drained in t, and
  the strobe in t + 1 applies the repair while the new entry is still queued.
  Word (1, m) then reads the old data. The column kind fails the same way.
- Resolution: the window is drained no earlier than its second cycle, the
  first in which the window hold keeps ``ready`` low.

7.5.4 model_shadow_cancel
^^^^^^^^^^^^^^^^^^^^^^^^^

- Configuration: row repair of row 1, with spare column 0 in use for a column
  of word (1, 0).
- Stimulus: copy read of (1, 0) in t. Functional write of new data to (1, 0)
  in t + 2, whose mirror entry writes the spare row word and the crossing
  cell in t + 3. The copy's ECC result is in t + 6.
- Expected: the copy write of (1, 0) is cancelled and the crossing cell keeps
  the new bit.
- Observed: the copy write is cancelled, but the corrected old word still
  loads the crossing shadow, and the crossing write after the last word
  writes the old bit. After the update the word decodes correctly with one
  corrected error, so a testbench must compare the crossing cell itself.
- Resolution: a cancelled copy write also leaves the shadow alone.

7.5.5 model_mirror_starves_copy
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

- Configuration: row repair of row 1 with its first copy read pending,
  STEAL = 2, mirror queue empty.
- Stimulus: a repeated pattern of a functional read, a functional write to
  row 1 (the guard steals the next cycle), the stolen cycle and one idle
  cycle.
- Expected: the copy advances.
- Observed: with mirror entries always served before copy steps, every free
  cycle goes to the mirror entry or its crossing write. The queue never fills,
  each mirror grant clears the guard's counter, and the copy read is never
  issued, so the repair holds the chain for ever. The column kind fails the
  same way.
- Resolution: mirror and step accesses alternate. After a mirror access a
  pending test, copy or check access goes first, and mirror entries go first
  only when the step has no access to present.

7.5.6 model_rmw_after_writeback
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

- Configuration: column repair, spare test of spare column 1, a soft error
  in the spare column 0 cell of row 0.
- Stimulus: the walk finds the error in word (0, 0) and fills a fix slot. The
  test's first read of the spare-column cells of row 0 is taken in t. The
  fix write-back of (0, 0) is taken in t + 2, in the read-modify-write's gap.
  The test writes the row's spare-column cells in t + 3.
- Expected: the corrected bit stays.
- Observed: only functional writes cancel a read-modify-write, so it writes
  the flipped bit back. The reread then finds the same bit wrong and the fix
  reports a hard cell in spare column 0, which can start a needless repair.
- Resolution: an engine write-back to the row, taken between the first read
  and the last write, cancels the read-modify-write like a functional write.

7.6 Not covered
---------------

The coherence model leaves out the following.

- More than one memory, the change of scrub memory, the event queue and
  RATE above 0. Event reads would enter the fix like walk reads.
- The allocation policy and the hard-cell history. KIND names the preferred
  kind and the other kind is taken after a failed test. Software repair
  requests, refusals and the log, counters, registers and interrupt.
- The chain contents, the restore rotation, the chain multiplexer and the
  controller reset. Aborts (repair turned off, an uncorrectable copy read,
  grant loss) are not modelled, and the copy read is asserted correctable.
- The spare-row test patterns. The spare-row test is three writes and a
  read wait, and a flaw event fails it. The spare-column test is modelled
  access by access.
- Which bit of a word a column copy takes. Every bit of a word carries the
  same freshness, so a copy of the wrong bit would not be seen.
- Hard cells in spare cells, more than one soft error, and a soft error in
  the hard cell's word.
- More than one engine reset per run, and a second repair. The model
  asserts that a spare row and spare column 1 are never both in use.
- The class of the check read after the update.
- Fairness. Liveness is "can return to idle", and the STALL runs bound the
  cycles without progress under any traffic.

7.7 Decisions for the specification
-----------------------------------

Besides the rule changes of section 7.5, the model fixes the following
points, which the specification must state.

- A read-modify-write presents its write from the cycle in which the first
  read's data is in the raw register (t + 3). The write-back and the copy
  write are presented from the cycle after the ECC result (t + 7).
- A read-modify-write is atomic. Once its first read is taken, the migration
  unit presents nothing else until its last access, and mirror entries wait.
- The retry hold is asserted from the cycle of the cancel until the retry's
  last access is taken, so ``ready`` is low from the cycle after the cancel.
- The copy runs one word (row kind) or one row (column kind) at a time: read,
  ECC result, write. Copy reads do not overlap.
- A mirror entry leaves the queue when its last write is taken. A row entry
  for the word that holds an in-use spare column is a spare-row write
  followed at once by the crossing write, and it loads the crossing shadow
  when it is served.
- The window hold is asserted in every window cycle, the first included, and
  released in the strobe cycle.
- A fix slot stays busy from its ECC result to its reread's ECC result. A
  reread result belongs to the oldest slot waiting for one.
- The walk and the fix keep running during a repair, and a hard cell found
  during a repair is only logged.
- An engine reset is one cycle of ``rst_n`` low. An update strobe already in
  its flop in that cycle still applies the repair, because the reset clears
  the flop only at the end of the cycle.
- After an engine reset, software enables scrub and repair again at any
  later cycle, after the chain has been reloaded.
