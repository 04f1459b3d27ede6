=====================================
Access Network Protocol Models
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
