=====================================
Hamlet-BISR Access Network
=====================================

1. Function
===========

The access network connects many Hamlet-BISR controllers on one die to one
host APB4 port and to one shared fuse box. It is a tree of registered nodes.
The root holds the host port, its own registers and the fuse server with the
fuse box port. Hubs fan the tree out, and a leaf sits beside each controller,
facing the controller's APB port and fuse port.

Two kinds of traffic cross the tree. Register accesses go from the host to
one controller, or as a broadcast write to all of them, and their responses
come back. Fuse reads and program pulses go from every controller to the fuse
box, and their responses come back. Each controller keeps its own fuse
controller with its directory, block format, verify and reload, and the root
maps the controller's fuse addresses into a private window of the fuse box,
so a controller sees the same fuse array that it would see alone.

The network and its controllers share one clock. The network has one
synchronous, active-low reset (``rst_n``) for every node. Each controller
keeps its own reset, which may be asserted alone, and the leaf only observes
it. The network is usable without a controller behind every leaf, and a
controller is usable without the network.

1.1 Units
---------

The four units are listed in this table. Each is a directory under
``rtl/tan/`` with one module per file, and ``rtl/include/hb_tan_defs.vh``
holds the codes that they share.

.. list-table:: Units
   :header-rows: 1

   * - Unit
     - Modules
     - Job
   * - hb_tan_link
     - ``hb_tan_link_child``, ``hb_tan_link_parent``
     - one end of a link: flit serializer and receiver, credits of the up
       link, registered sidebands
   * - hb_tan_root
     - ``hb_tan_root`` and its parts
     - host APB4 slave, root registers, down sender, fuse server with the
       window table, fuse box port
   * - hb_tan_hub
     - ``hb_tan_hub``
     - one parent port and 2 to 8 child ports, down routing, up buffers and
       arbiter, broadcast merge, sidebands
   * - hb_tan_leaf
     - ``hb_tan_leaf``
     - APB4 master to its controller, fuse port facing the controller with
       a wait output, controller reset handling

1.2 Builds
----------

Three network builds are defined. Their tops are in ``rtl/tan/top/``.

.. list-table:: Network builds
   :header-rows: 1

   * - Build
     - Tree
     - Behind the leaves
     - Fuse box
     - Windows (base, size in bits)
   * - ``hb_tan_test``
     - root, hub A of 3 ports (leaves 0 and 1 through hub B of 2 ports,
       leaf 2, leaf 3)
     - four ``hb_bisr_net`` controllers (small build with the wait port)
     - 8,192 bits, read 6 and pulse 12 cycles at reset
     - (0, 1,024), (1,024, 2,048), (3,072, 1,536), (4,608, 1,024)
   * - ``hb_tan_stress``
     - as ``hb_tan_test``
     - top ports, driven by testbench requesters and APB slaves
     - 8,192 bits, read 6 and pulse 12 cycles at reset
     - (0, 512), (512, 1,024), (2,048, 2,048), (4,096, 4,096)
   * - ``hb_tan_synth``
     - root, one hub of 4 ports, each leading to a hub of 4 ports
     - top ports of 16 leaves
     - 65,536 bits, read 16 and pulse 64 cycles at reset
     - leaf i at (4,096 i, 4,096)

Every window of ``hb_tan_test`` is at least as large as its controller's fuse
array (1,024 bits) and lies inside the fuse box, and the port ranges of every
hub tile the range of the port above it. The build top checks both at
elaboration and fails to elaborate otherwise. A controller behind a window
shorter than its fuse array would have a block cut at the window edge and
would burn a header at every later insertion.

2. Addressing
=============

A leaf identifier is 8 bits. Leaves are numbered 0 to LEAVES-1 in every
build. Identifier 254 is the broadcast and 255 names the root's own
registers.

Every hub port covers a contiguous range of identifiers given by the hub's
``PORT_LOW`` and ``PORT_HIGH`` parameters. The ranges of one hub do not
overlap, together they cover exactly the range of the port above the hub,
and a port that leads to a leaf covers that leaf's identifier only. The
root's child port covers 0 to LEAVES-1.

The host address is 20 bits. Bits 19:12 are the target identifier and bits
11:0 the register offset of the controller, or of the root for identifier
255.

3. Links
========

A link joins a parent end (the root, or a child port of a hub) to a child end
(the parent port of a hub, or a leaf). Every link output is driven straight
from a flop and every link input is captured in a flop before any logic uses
it, so a hop can span a long wire in one cycle. A flit registered onto the
link at clock edge t is in the receiver's input flop at edge t+1.

3.1 Signals
-----------

The link signals are listed in this table, named from the parent end.

.. list-table:: Link signals
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Description
   * - ``dn_valid``
     - parent to child
     - 1
     - a down flit is on ``dn_flit``
   * - ``dn_flit``
     - parent to child
     - 8
     - down flit
   * - ``up_valid``
     - child to parent
     - 1
     - an up flit is on ``up_flit``
   * - ``up_flit``
     - child to parent
     - 8
     - up flit
   * - ``up_credit``
     - parent to child
     - 2
     - one-cycle credit return, bit 0 request class, bit 1 response class
   * - ``irq``
     - child to parent
     - 1
     - OR of the interrupts of every controller below
   * - ``ready``
     - child to parent
     - 1
     - AND of the ready outputs of every controller below

3.2 Packets
-----------

A packet is flit 0 (the identifier), flit 1 (the header) and its payload,
sent in consecutive cycles with valid high. Packets never interleave on a
link, and two packets may follow back to back with valid staying high. The
receiver takes the packet length from the header. The header is
{5'b0, flag, type}, and reserved bits are sent as zero and ignored.

The four packet types are listed in this table. Bit 1 of the type marks an up
packet, and bit 0 of an up packet's type is its credit class.

.. list-table:: Packet types
   :header-rows: 1

   * - Type
     - Code
     - Direction
     - Class
     - Flag
     - Identifier
     - Length (flits)
   * - REG_REQ
     - 0
     - down
     - none
     - write
     - target leaf, or 254
     - 4 for a read, 8 for a write
   * - FUSE_RSP
     - 1
     - down
     - none
     - refused
     - requesting leaf
     - 6
   * - FUSE_REQ
     - 2
     - up
     - 0 (request)
     - program
     - requesting leaf
     - 4
   * - REG_RSP
     - 3
     - up
     - 1 (response)
     - error
     - answering leaf, or 254 for a merged broadcast response
     - 6

Inside a node a packet is a 64-bit word in which flit k occupies bits
8k+7 to 8k. The payload fields are listed in this table. Fields of more than
one byte are sent lowest byte first.

.. list-table:: Payload fields
   :header-rows: 1

   * - Field
     - Packet bits
     - Flits
     - Used by
   * - register offset
     - 27:16
     - 2, and 3 bits 3:0
     - REG_REQ
   * - write strobes
     - 31:28
     - 3 bits 7:4
     - REG_REQ (zero for a read)
   * - write data
     - 63:32
     - 4 to 7
     - REG_REQ write
   * - read data
     - 47:16
     - 2 to 5
     - FUSE_RSP and REG_RSP (zero after a program, a write, a refusal, an
       error or a broadcast)
   * - fuse address
     - 31:16
     - 2 and 3
     - FUSE_REQ: word address of a read, bit address of a program

3.3 Flow control
----------------

The down direction has no flow control. It carries at most one REG_REQ in
the whole network and at most one FUSE_RSP per leaf, and every receiver
takes a flit in every cycle.

The up direction has one packet buffer per class at the parent end of every
link. The child end holds one credit per class, which is 1 after reset and
never more than 1. It starts a packet of a class only while it holds that
class's credit, and it spends the credit with the packet's first flit. The
parent end pulses the class's ``up_credit`` bit for one cycle when its node
frees the buffer, and the child end takes the credit back in the cycle after
its input flop captures the pulse. A child end can start a packet in the
cycle after it sent the last flit of the previous one.

3.4 Sidebands
-------------

``irq`` and ``ready`` are levels, registered at both ends of every hop. A
leaf forwards its controller's ``irq`` and ``ready``, a hub sends the OR of
its ports' ``irq`` and the AND of their ``ready``, and the root shows both in
its registers. The ready and irq summaries at the root are current at most
2 (H + 1) + 2 cycles after a change at a leaf H hub levels below.

4. Root
=======

4.1 Host port
-------------

The root accepts one host access at a time. A transfer starts from its setup
phase (PSEL high, PENABLE low), and the outcome depends on the identifier as
this table gives. PREADY is low during reset and while an access waits for
the network. The root's APB outputs come from flops.

.. list-table:: Host accesses
   :header-rows: 1

   * - Identifier
     - Read
     - Write
   * - 0 to LEAVES-1
     - REG_REQ to that leaf, PREADY when its REG_RSP returns, PRDATA and
       PSLVERR from the response
     - REG_REQ to that leaf, PREADY when its REG_RSP returns, PSLVERR from
       the response
   * - LEAVES to 253
     - PSLVERR, read data zero, nothing sent
     - PSLVERR, nothing sent
   * - 254
     - PSLVERR, read data zero, nothing sent
     - REG_REQ to every leaf, PREADY when the one merged REG_RSP returns,
       PSLVERR if any leaf answered with an error
   * - 255
     - root register, no wait beyond the register stage
     - root register, no wait beyond the register stage

An access phase that the host still holds in the first cycle after a network
reset has no setup phase that the root saw. It is completed with PSLVERR in
the second cycle after reset and is never sent into the network, because its
REG_REQ may already have been performed before the reset. Such a write may
have taken effect once at its controller. A setup phase in the first cycle
after reset starts a normal access.

4.2 Root registers
------------------

The root registers hold the configuration, the fuse box timing, fuse
statistics, the interrupt and the ready summary. Their map is given in the
interface document, section 5.4. FUSE_TIMING resets to the build's
parameters, which are the fuse box's required read access time and pulse
width, so a network reset alone returns it to values that program correctly
while controllers go on programming.

4.3 Fuse server
---------------

The fuse server serves one FUSE_REQ at a time from the request buffer of the
root's child port. It frees the buffer, and so returns the credit, in the
cycle in which an access starts, so the next request travels while the
current one is served. Requests are served in the order in which they arrive
at the root.

The window table holds a base and a size in bits for every leaf, both
multiples of 32, from the build's ``WIN_BASE`` and ``WIN_SIZE`` parameters.
The server checks a request against its leaf's window in a registered stage
before the fuse box port is driven, as this table gives.

.. list-table:: Fuse requests at the root
   :header-rows: 1

   * - Request
     - Inside the window when
     - Access
   * - read of word w
     - 32 w < size
     - ``m_fuse_read`` high for READ_CYCLES cycles at word base/32 + w, data
       sampled in the last cycle and returned in FUSE_RSP
   * - program of bit b
     - b < size
     - ``m_fuse_prog`` high for PULSE_CYCLES cycles at bit base + b, FUSE_RSP
       with zero data when the pulse ends

A request outside its leaf's window, or from an identifier without a window,
is refused. No access is made, the FUSE_RSP carries the refused flag and zero
data, REFUSED counts it, REFUSED_ID takes the identifier and
IRQ_STATUS.REFUSED is set. The fuse box port is low for at least one cycle
between any two accesses, a read and a pulse are never high together, and
the address is stable for the whole access. Only the network reset cuts a
pulse short.

The counters count an access when it starts. After a refusal, REFUSED_ID
changes one cycle after the request leaves the buffer, IRQ_STATUS.REFUSED
two cycles after and REFUSED three cycles after, so each is current before
the refused FUSE_RSP reaches its leaf. FUSE_TIMING reads back as written,
and the clamp of READ_CYCLES and PULSE_CYCLES is applied when an access
starts.

4.4 Down sender
---------------

The root serializes its REG_REQ and FUSE_RSP packets onto the down link. When
both are waiting, it alternates between them at packet boundaries. A packet
that has started is always sent whole.

5. Hub
======

A hub forwards a down flit in the cycle after its input flop captured it, to
the port whose range holds the packet's identifier, or to every port for
identifier 254. The port choice is made from flit 0 and kept for the rest of
the packet. An identifier that no port covers is not forwarded, which cannot
happen in a legal build.

When a broadcast REG_REQ passes, the hub sets one pending bit per port. A
REG_RSP with identifier 254 from port p is taken from its buffer and not
forwarded, clears bit p and ORs its error flag into the merge register. When
the last bit clears, the hub offers one REG_RSP with identifier 254, the
merged error and zero data upward. One merge register per hub is enough,
because only one host access is in flight.

The up sender chooses among the whole packets in its child buffers and the
merged response, round robin over ports and classes at packet boundaries,
and only among packets whose class credit it holds from its parent. A buffer
is freed, and its credit returned to the child, in the cycle in which the
parent link end takes its packet. A hub forwards an up packet only once the
packet is whole in its buffer.

6. Leaf
=======

6.1 Register side
-----------------

A leaf performs a REG_REQ addressed to its own identifier, or a broadcast, as
one APB4 transfer on its controller's port: a setup cycle, then the access
phase until PREADY. It answers with a REG_RSP that carries the request's
identifier, PSLVERR as the error flag, and PRDATA for a read or zero for a
write. The leaf's APB outputs come from flops, PPROT is zero and PSTRB is
zero for a read.

While the controller's reset is low, the leaf starts no transfer and answers
at once with the error flag. If the controller's reset falls during a
transfer, the leaf ends the transfer in the next cycle and answers with the
error flag. A unicast REG_REQ for another identifier, which only a build
error can deliver, is answered with the error flag and no transfer.

6.2 Fuse side
-------------

The leaf's fuse port faces the controller's fuse port and adds the wait
output ``s_fuse_wait``. Wait is high except while the leaf presents a
response.

An access starts when ``s_fuse_read`` or ``s_fuse_prog`` is high after a
cycle in which both were low. The leaf sends FUSE_REQ with its identifier,
the program flag and the word address of a read or the bit address of a
program, and keeps wait high until the FUSE_RSP for its identifier arrives.
It then drives the read data with wait low and keeps both until the
controller drops its request, and wait goes high again in the cycle after.
A controller whose own count runs longer than the network's answer
therefore still sees one access, and the controller drops both requests for
at least one cycle between accesses. A refused response is presented like
any other, with zero data.

The leaf offers no fuse request while a register transfer is pending or open
at it, and its link sends that transfer's REG_RSP first. A request that meets
a register transfer therefore has the first flit of its FUSE_REQ on the link
7 cycles after the last cycle of the transfer, instead of one cycle after the
request.

The leaf has one fuse request in flight. If the controller's request drops
before the response is presented, which only a controller reset does, the
leaf discards the response when it arrives and starts no new request before
then.

6.3 Controller behind a leaf
----------------------------

The controller build ``hb_bisr_net`` brings the fuse wait input
``s_fuse_wait`` out (specification, section 10). Every fuse read and pulse of
the controller ends in the first cycle in which its own count has expired
and the wait is low. Behind a leaf the controller's FUSE_TIMING can be set
to its minimum, because the root times the fuse box. The controller's reload
then takes a number of cycles that depends on the network's load (section
9.4).

7. Resets
=========

A reset of the network alone, or of one controller alone, has the outcomes
listed in this table. No network port accepts a transfer while the network
is in reset: PREADY is low, every link valid and credit is low, the leaves'
APB ports are idle, the wait outputs are high and the fuse box port is low.
As in the controller, PREADY, the leaves' PSEL and PENABLE, the wait outputs
and the fuse box strobes are their flops gated with the reset, so they take
their reset value in the first cycle of a reset. A leaf's PSEL and PENABLE are
also gated with its controller's reset. The sideband flops reset low, so the
ready and irq summaries at the root read low after a network reset until the
leaves' levels have crossed the tree (section 3.4).

.. list-table:: Reset cases
   :header-rows: 1

   * - Case
     - Outcome
   * - Network reset during a unicast register access
     - Every node clears. The host access held across the reset completes
       in the second cycle after reset with PSLVERR and is not resent. A write
       may have taken effect once at its controller, and a transfer cut at
       the leaf ends with PSEL low in the reset cycle.
   * - Network reset during a broadcast write
     - As for a unicast access. Every, some or no controller may have taken
       the write.
   * - Network reset during a fuse read
     - The read is cut. The controller still holds its request and waits, so
       the leaf sends it again after reset as a new access, and the
       controller samples the data of that new read.
   * - Network reset during a pulse
     - The pulse is cut. The leaf sends the held request again after reset,
       so the bit gets a full pulse. FUSE_TIMING is back at its reset
       values, which program correctly.
   * - Network reset after a pulse has ended at the fuse box but before its
       FUSE_RSP reaches the leaf
     - The leaf sends the held request again, so the bit gets a second full
       pulse. A pulse only sets a bit, so the fuse contents do not change.
   * - Network reset while a response is presented
     - Wait goes high in the reset. If the request is still high after the
       reset, it is sent again as a new access.
   * - Controller reset during a register access
     - The leaf ends the transfer and answers with the error flag. A REG_REQ
       that arrives while the controller is in reset is answered with the
       error flag and no transfer.
   * - Controller reset during a fuse read or a pulse
     - The controller drops its request. The leaf discards the response
       when it arrives and starts no new request before then. The root
       completes the access, and a pulse is never cut by a controller reset.
       A FUSE_REQ already taken by the leaf's link is still sent, so its
       pulse is made although the controller has been reset.
   * - Controller reset while a response is presented
     - The request drops, so the leaf raises wait in the next cycle.
   * - Host access in the first cycle after a network reset
     - A setup phase is served normally. An access phase without its setup
       phase completes with PSLVERR.
   * - Fuse request in the first cycle after a network reset
     - Sent as a new access.
   * - Fuse request in the first cycle after a controller reset
     - Sent as soon as no response is still owed to the request made before
       the reset.
   * - Register access in the first cycle after a controller reset
     - Performed normally. The controller itself refuses START until its
       reload has finished.

8. Ordering and progress
========================

At most one REG_REQ is in flight in the whole network, and a broadcast
reaches each leaf exactly once. Every leaf has at most one fuse request in
flight, so the up direction holds at most one fuse request per leaf and one
register response per hub port, and every FUSE_RSP goes to the one leaf that
waits for it.

Both up classes drain at the root without waiting on anything else. The root
always takes the REG_RSP that it waits for, and the fuse server frees its
buffer when an access starts, because sending a FUSE_RSP down never blocks.
No cycle of waits exists, so the network cannot deadlock, and round-robin
arbitration at every hub bounds how long a fuse request waits (section 9.3).

9. Latency and bounds
=====================

9.1 Hop latency
---------------

The cycle counts of each node are listed in this table. They are measured by
the designers' unit benches and checked end to end by the network tests.

.. list-table:: Node latencies
   :header-rows: 1

   * - Path
     - Cycles
   * - Hub: down flit on the parent link to the same flit on a child link
     - 2
   * - Hub: last flit of an up packet on a child link to its first flit on
       the parent link, idle and holding the credit
     - 3
   * - Leaf: REG_REQ last flit captured to PSEL
     - 2
   * - Leaf: PREADY to REG_RSP first flit on the link
     - 1
   * - Leaf: controller request to FUSE_REQ first flit on the link
     - 1
   * - Leaf: FUSE_RSP last flit captured to wait low
     - 1
   * - Root: setup phase to REG_REQ first flit on the link
     - 1
   * - Root: REG_RSP whole in its buffer to PREADY
     - 1
   * - Root: FUSE_REQ whole in its buffer to fuse box port high
     - 2
   * - Root: end of access to FUSE_RSP first flit on the link
     - 2
   * - Root: credit pulse of a pop to the next request whole in the root's
       buffer, when the hub above holds it (refill gap G)
     - 9

A packet that starts on a link takes its length in cycles there, so a
REG_REQ write can hold the root's down sender for up to 7 cycles ahead of a
FUSE_RSP, and a REG_RSP can hold a hub's up link for 6 cycles ahead of a
FUSE_REQ. The hub's up arbiter keeps one round-robin pointer per class and
alternates the classes when both have a packet, so a response never moves
the request pointer past a waiting request.

9.2 Register round trip and fuse read latency
---------------------------------------------

The architecture budgets 64 cycles from PSEL to PREADY for a unicast register
read on an idle network with two hub levels, and 64 cycles from the leaf's
request to the controller's sample for a fuse read on an idle network with
two hub levels and a 16-cycle access.

With the latencies of section 9.1 and a controller that answers without
wait states, a unicast read on an idle network takes 18 + 10 H cycles from
PSEL to PREADY for a leaf H hub levels below the root, which is 38 cycles
for leaves 0 and 1 of the test build. A write sends a REG_REQ four flits
longer. A fuse read on an idle network with a T-cycle access takes
17 + 8 H + T cycles from the request to the sample, which is 49 cycles for
leaves 0 and 1 with T = 16. Both figures count the first and the last cycle,
that is the first cycle of PSEL and the cycle with PREADY high, or the first
cycle of the request and the cycle of the sample. The stress tests measure
both (README).

9.3 Fuse wait bound
-------------------

The fuse wait W of a leaf is counted from the cycle in which the first flit
of its FUSE_REQ is on the leaf's up link to the first cycle in which the root
drives the fuse box port for it. Its bound uses the terms of this table.

.. list-table:: Terms of the fuse wait bound
   :header-rows: 1

   * - Term
     - Meaning
   * - N
     - LEAVES
   * - H
     - hub levels between the leaf and the root
   * - T
     - the larger of READ_CYCLES and PULSE_CYCLES
   * - Lr
     - REG_RSP length, 6 flits
   * - D
     - one hop of a FUSE_REQ, its 4 flits plus 2, so 6 cycles
   * - G
     - the refill gap of section 9.1, 3 + D = 9 cycles
   * - P
     - the root's service period, max(T + 1, G)

The bound is

   W <= (H + 1) D + 1 + (N - 2 + H) P + H Lr

The first two terms are the transit on an idle network, in which the last
hop takes one cycle more than the others because the root checks the window
in a registered stage before it drives the port. The third counts the
accesses served ahead: every other leaf has at most one request ahead, and
every hub level above the leaf's own hub adds one more, because a request
buffered there before the leaf asked is served first and its leaf may ask
again. The last counts one REG_RSP that the arbiter of each hub level can
send ahead of the request. For the test and stress builds (T = 12, so
P = 13) the bound is 83 cycles for leaves 0 and 1 (H = 2) and 58 cycles for
leaves 2 and 3 (H = 1). The cycle model of the hub's up path has no window
stage, so its own bound lacks the added cycle.

The controller sees the wait from its request to the cycle in which the leaf
drops ``s_fuse_wait``. That adds the time from the request to the first flit,
the access itself (T at most), two cycles from the end of the access to the
first flit of the FUSE_RSP, up to 7 cycles behind a REG_REQ write at the
root's down sender, 2 (H + 1) cycles of hops, the 6 flits of the response and
one cycle at the leaf. The time to the first flit is one cycle, or, for a
request that meets a register transfer at its leaf, the hold of section 6.2,
which ends at most 7 cycles after the last cycle of that transfer. The
protocol models check the bound at their size (``doc/protocol_models.rst``).
The stress tests check the wait to the fuse box access of every leaf against
W, and the controller-visible wait against a looser sum of idle transits.

9.4 Reload of all controllers at once
-------------------------------------

After a common reset every controller reloads at the same time. Each
controller's reload reads its directory and then its headers and block words
with a two-word prefetch, and stalls its rotation when a word has not
arrived. The controller's specification (section 10.4) bounds the reload by
FUSE_BLOCKS (L + 92) cycles plus R - 14 for every read that is held R > 16
cycles. Behind the network R is at most the controller-visible wait of
section 9.3, so the reload of every controller is bounded by the same
formula with that R. In the test build each controller alone reloads in
1,088 cycles, and with four controllers reloading together each one takes
between 1,375 and 1,541 cycles in the test build bench, inside the bound.

10. Microarchitecture
=====================

10.1 Link ends
--------------

Both link ends share ``hb_tan_link_rx``, which captures the incoming valid and
flit in flops and counts the flit index and the last flit of each packet
from its header. ``hb_tan_link_child`` adds the up serializer, which takes a
whole packet into its own shift register at the handshake and sends it from
the next cycle, and one credit flop per class. ``hb_tan_link_parent`` adds the
two class buffers of the up direction (4 and 6 flits), writes flit 0 into
every free buffer because the class is known only at flit 1, and pulses the
class credit from a flop in the cycle after a pop. Its down output is a
register stage for the flits that its node forwards.

10.2 Leaf
---------

The leaf takes the fields of a down packet flit by flit into the registers
that drive its APB port and its read data, so it never holds a whole packet.
The register side has four states (idle, pending, setup and access). A
transfer leaves pending only while the link can take the answer, and the
answer goes to the link in the cycle that ends the transfer, with PRDATA
taken straight from the bus. The fuse side has four states (idle, waiting,
stale and presenting) and an armed flag. The flag is set by every cycle with
both requests low and by the network reset, and is cleared when an access
starts, so an access starts when the flag is set, a request is high and no
request is in flight. A request that drops while waiting moves to stale,
and the answer is discarded there.

10.3 Hub
--------

The hub holds one route register for the down packet in progress, taken
from flit 0, and steers the valid of every child port from it while all
ports see the same flit. The merge keeps one pending bit per port, an error
bit and a merged-response flag. The up arbiter keeps a round-robin pointer
for the request buffers, one for the response buffers with the merged
response last, and the class granted last. A grant is held until the parent
link end takes the packet, so the offered packet stays stable. One AND-OR mux
at the response width selects the packet.

10.4 Root
---------

The root is split into the host port (``hb_tan_root_host``), the registers
(``hb_tan_root_regs``), the fuse server (``hb_tan_root_fuse``) and the down
sender (``hb_tan_root_send``). The host port builds the REG_REQ from the
held APB inputs, because the host keeps them stable until PREADY. The fuse
server compares the address with every window's limits against constants
in parallel and selects one result by identifier in a registered check
stage, then drives the port from an access stage with its own counter. An
access starts only while its response register is free, so its answer is
never held up. The down sender copies a FUSE_RSP so the server can write its
next answer while the previous one is sent, and alternates with a pending
REG_REQ at packet boundaries.
