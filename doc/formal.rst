=====================================
Hamlet-BISR Formal Verification
=====================================

1. Proofs
=========

Three properties of the design are proved with SymbiYosys on the formal build
(Sr = Sc = 2, two memories of 8 rows by 8 physical columns with a 4-bit word
and a column-mux factor of 2, 128 fuse bits in two headers).

- No fault is stored twice in the collector.
- The analyzer finishes within C(Sr+Sc, Sr) + 32 cycles of the last array
  operation, 38 cycles at this size.
- No fuse bit is programmed outside the window fixed before the first pulse.

Each proof reads one unit with a small harness from ``dv/formal`` through
``read_slang``. The harness instantiates the unit with the formal build's
parameters, and its own inputs are the free inputs of the proof. Assumptions
restrict them to what the neighbouring units can produce, and section 3 lists
each one with its reason. Every property is one expression in a clocked
``assert property``. Reset is asserted in the first cycle and is free after
it, so each proof also covers a reset in any later cycle.

``make formal`` runs the proofs listed below, one line per proof, and ends
with an 'N passed, N failed' line.

.. list-table:: Proofs run by make formal
   :header-rows: 1
   :widths: 14 12 44 16 14

   * - Proof
     - Unit
     - Property
     - Engine
     - Reach
   * - fc_unique
     - hb_fc
     - no cell is held by two of the pivot slots, row spills and column
       spills
     - abc pdr
     - unbounded
   * - fuse_window
     - hb_fuse
     - every program pulse lies in the window copied when it was fixed, and
       the window lies in the directory and the data area
     - smtbmc yices
     - unbounded, k-induction depth 4
   * - bist_latency
     - hb_bist
     - latency span 1 (section 2)
     - abc pdr
     - unbounded
   * - cmp_latency
     - hb_cmp
     - latency span 2
     - abc pdr
     - unbounded
   * - fc_latency
     - hb_fc
     - latency span 3, and ``s_fw_ready`` is high during the collection
     - abc pdr
     - unbounded
   * - csr_latency
     - hb_csr_seq
     - latency span 4
     - abc pdr
     - unbounded
   * - ra_latency
     - hb_ra
     - latency span 5
     - abc pdr
     - unbounded

A proof passes only when the engine reports PASS. A failed, undecided or
erroring proof, a proof that runs past its limit of 300 seconds
(``PROOF_SECONDS``) and a missing tool are failures, and ``make formal`` then
exits non-zero. Two proofs run at a time (``FORMAL_JOBS``). The logs and the
counterexample traces are written to ``build/formal``. The whole run took 97
seconds on the shared machine (``make formal``), most of it in fc_unique.

1.1 Collector
-------------

The cells held by the collector are the cells of the PIVOT, PIVOT_R and
PIVOT_C slots (row, column), of every valid row spill (row of its slot,
spill column) and of every valid column spill (spill row, column of its
slot). fc_unique proves that no two of these 3 x (Sr+Sc) cells are equal.

The fault-word stream, the seed start, the memory index, the captured segment
and the spare log are free. A seed start may come in any cycle, and the
segment and the log may change during seeding.

1.2 Fuse program window
-----------------------

The harness copies the window when hb_fuse raises its ``window_valid``: the
header index, the data start and the end, which is the data start plus the
block length. The copy is kept until ``fuse_prog_done``. fuse_window proves
that in every cycle with ``m_fuse_prog`` high a copy exists, the pulse
address lies in the copied header word or in the data span, and the window
lies inside the array: the header index is below FUSE_BLOCKS, the data start
is at least 32 x FUSE_BLOCKS and the end is at most FUSE_BITS. Because the
copy is taken when the window is fixed, a window that moved later would fail
the proof.

The array read data, the fuse wait input, the ring port from hb_rep, the
read access time, the pulse width, the programming start and the abort are
free, so the proof holds for every read and pulse that the wait lengthens. The header index
and the block length are not on the unit's ports, so the window is read from
the nets ``window_valid``, ``window_header``, ``data_start`` and
``block_length`` of hb_fuse. That the chosen header read zero and that the
data start lies past every programmed bit is the directory scan's function
and is not derived again here.

The proof is by k-induction, with these lemmas proved in the same run:

- the scan's running data start is at least 32 x FUSE_BLOCKS, and so is the
  published one once the reload has passed its first header,
- the programming sequencer is idle until the reload has finished, and the
  window is valid only in its header, data, verify, commit and finish states,
- while the window is valid the bit position lies in the header word in the
  header state, between the data start and the end in the data and verify
  states, and on the commit bit in the commit state,
- the window equals its copy while it is valid, and a pulse in progress lies
  inside the copy.

2. Analysis latency
===================

The analysis latency runs from the cycle t0 in which the last array operation
is transferred from hb_bist to the cycle of ``ra_done`` (specification,
section 8.4). A single proof over the top level would have to reach through
the reload and a whole session, so the latency is split into five spans, each
proved on its own unit. The spans meet end to end, and their bounds are set
once in ``dv/formal/hb_formal_budget.svh``. They are listed in this table.

.. list-table:: Latency spans of the formal build
   :header-rows: 1
   :widths: 6 34 34 12 14

   * - Span
     - From
     - To
     - Unit
     - Bound, cycles
   * - 1
     - transfer of the last array operation (t0)
     - ``bist_done`` and ``bist_last_issue``
     - hb_bist
     - 1 (exactly)
   * - 2
     - transfer of the last array operation (t0)
     - transfer of the fault word with ``m_fw_last``
     - hb_cmp
     - 8
   * - 3
     - transfer of the last fault word
     - ``fc_collect_done``
     - hb_fc
     - 1 (exactly)
   * - 4
     - both ``bist_done`` and ``fc_collect_done`` without ``fc_aborted`` seen
     - ``ra_start``
     - hb_csr_seq
     - 1 (exactly)
   * - 5
     - ``ra_start``
     - ``ra_done``
     - hb_ra
     - C(Sr+Sc, Sr) + 3 + Sr + Sc + 1 = 14

hb_csr starts the analysis only after both done pulses, so the latency is at
most max(span 2 + span 3, span 1) + span 4 + span 5 = max(8 + 1, 1) + 1 + 14
= 24 cycles, against the budget of 38. Every harness checks this sum when it
is elaborated and stops with an error when it exceeds the budget.

Spans 2 and 5 are proved at the budget figures of the specification
(section 8.4). Runs made by hand proved them again with the bounds lowered to
7 and 13 cycles, and BMC found counterexamples at 6 and 12 cycles, so these
are the exact worst cases at this size and the worst latency is 22 cycles.

3. Assumptions
==============

Every harness asserts reset in its first cycle. The other assumptions are
listed in this table with their reasons.

.. list-table:: Assumptions of the harnesses
   :header-rows: 1
   :widths: 16 44 40

   * - Proof
     - Assumption
     - Reason
   * - fc_unique, fc_latency
     - a fault word offered and not taken stays offered and unchanged (the
       harness holds it)
     - valid/ready rule of every stream (microarchitecture, section 1)
   * - fc_unique, fc_latency
     - a word with two columns lists them in ascending order, each once
     - hb_cmp lists every failing column once, in ascending order
       (specification, section 5.1)
   * - cmp_latency
     - an operation held by the stall stays offered and unchanged
     - valid/ready rule, hb_bist holds its operation while stalled
   * - cmp_latency
     - operations are array reads and writes without spare access, no flush,
       not test-only
     - the span is defined for the array phase of a repair session
   * - cmp_latency
     - the memory index changes only while the stage is idle
     - hb_csr starts a phase only while ``cmp_idle`` is high
       (microarchitecture, section 2.2)
   * - cmp_latency
     - no operation follows the last one until its fault word is taken
     - the last operation ends the phase
   * - cmp_latency
     - ``m_fw_ready`` is high
     - fc_latency proves that hb_fc keeps ``s_fw_ready`` high during the
       collection at this size, because every fault word carries at most
       Sc = 2 columns
   * - csr_latency
     - not test-only, and no abort request from the array-phase
       ``bist_start`` to ``ra_start`` or to an aborted collection
     - the latency is specified for a memory whose analysis runs, and an
       abort ends the memory without one
   * - ra_latency
     - ``ra_start`` only while the analyzer is idle or in the cycle of
       ``ra_done``
     - hb_csr starts one analysis per memory and waits for ``ra_done``
   * - ra_latency
     - the slot and spill inputs are taken in the ``ra_start`` cycle and held
       until ``ra_done``
     - hb_fc holds its state from ``fc_collect_done`` to the next seed
       start, which hb_csr issues only after ``ra_done``

The covered-row inputs of hb_cmp, its read data, ``ra_abort``,
``m_res_ready`` and every input not named above are free. The read data
therefore include words with more failing bits than Sc.

To show that the collector proof depends on its column assumption, a BMC run
made by hand without it found a duplicate cell at step 20, where a word that
lists one column twice stores the cell both as a new pivot and as that
pivot's row spill.

Cover runs made by hand reached the start of spans 1, 3 and 4 (steps 20, 21
and 13), so those short proofs do not pass for want of a trigger. A cover of
a program pulse in fuse_window lies past the reload of 248 cycles and was not
reached by BMC within the three minutes tried. The fuse tests of the
testbench program and commit blocks with the same check bound in (section 5).

4. Limits
=========

The proofs hold for the formal build only. At Sc > 2 hb_fc can hold a word
for more than one cycle and words can wait in the skid buffer, so span 2 with
``m_fw_ready`` tied high does not carry over to the large and small builds.
There the latency rests on the simulation checker of section 5 and on the
latency_worst test.

The harness of hb_ra uses only the unit's ports (microarchitecture, section
2.4), so it can be rerun on a new analyzer without change. The fuse proof
reads four nets of hb_fuse and its lemmas name registers of its submodules,
so a change of those names needs the harness to follow.

5. Simulation checker
=====================

``dv/sva/hb_proof_checker.sv`` states the three properties as concurrent
assertions and is bound into ``hb_bisr``, so every top-level test of both
builds checks them. The assertions avoid ``or``, ``within`` and ``[->N]``,
which Verilator accepts without checking. The assertions are listed in this
table.

.. list-table:: Assertions of hb_proof_checker
   :header-rows: 1
   :widths: 24 76

   * - Assertion
     - Check
   * - ``a_cell_once``
     - no cell is held twice, as in fc_unique
   * - ``a_analysis_in_budget``
     - from the transfer of the last array operation to ``ra_done`` at most
       C(Sr+Sc, Sr) + 32 cycles pass (284 in the large build, 52 in the
       small); a flush or an aborted collection ends the count, and
       test-only runs are not counted
   * - ``a_pulse_in_window``
     - every pulse lies in the window copied when it was fixed, as in
       fuse_window

6. Access network
=================

Three properties of the access network are proved on a small network build,
``hb_tan_formal`` (``rtl/tan/top/hb_tan_formal.v``, file list
``rtl/hb_tan_formal.f``). It holds the root, one hub of two ports and two
leaves, with the parameters of this table. Its leaves address 256 fuse bits,
more than either window, so a controller can ask for bits that the root must
refuse.

.. list-table:: Formal network build
   :header-rows: 1
   :widths: 40 60

   * - Parameter
     - Value
   * - ``LEAVES``
     - 2, leaf 0 on hub port 0 and leaf 1 on hub port 1
   * - ``FUSE_BOX_BITS``
     - 256
   * - ``WIN_BASE``, ``WIN_SIZE``
     - leaf 0 at (64, 64), leaf 1 at (128, 128)
   * - ``READ_CYCLES_RESET``, ``PULSE_CYCLES_RESET``
     - 2, 3
   * - leaf ``FUSE_ADDR_BITS``
     - 8

6.1 Proofs
----------

The harness ``dv/formal/hb_tan_net_formal.sv`` instantiates the build, and
each proof selects its part of the harness with a define, as fc_unique and
fc_latency do. The host port, both leaves' APB slaves and fuse requesters,
both controller resets, the fuse box read data, the sidebands and the network
reset are free inputs, constrained only by the assumptions of section 6.2.
The proofs are listed in this table, with their run times from ``make
formal`` on the shared machine.

.. list-table:: Network proofs run by make formal
   :header-rows: 1
   :widths: 12 46 14 16 12

   * - Proof
     - Property
     - Engine
     - Reach
     - Time
   * - tan_window
     - every fuse box pulse, and every read, lies in the window of the leaf
       whose FUSE_REQ was last popped from the root's request buffer
     - abc pdr
     - unbounded
     - 8 s
   * - tan_answer
     - per leaf, a request is in flight from the cycle its link takes the
       FUSE_REQ to the cycle the last flit of a FUSE_RSP is captured at the
       leaf; no FUSE_REQ is taken while one is in flight, no FUSE_RSP
       arrives without one in flight, and every FUSE_RSP that arrives carries
       the leaf's identifier
     - smtbmc yices
     - unbounded, k-induction depth 12
     - 8 s
   * - tan_credit
     - on each of the three links and for each class, no flit of a packet is
       captured while the class buffer is full, the child end never holds two
       credits, and held credit, returned credit, credit pulse, packet in
       flight and buffered packet add up to one
     - abc pdr
     - unbounded
     - 32 s

The requester of an access in tan_window is tracked in the harness from the
identifier of the FUSE_REQ at the root's buffer when it is popped, not from
the server's own registers. A network reset clears the tracked requester and
every count, because it clears every node.

tan_answer is proved by k-induction with lemmas, each proved in the same run.
They state where a request of each leaf is (on the leaf's link, in the hub's
buffer, between hub and root, in the root's buffer, in an access, in the
response register or on its way down), that exactly as many of these places
are taken as the leaf has requests in flight, and that the leaf waits exactly
while one is in flight. Further lemmas carry the flit position of every
packet from its sender to each receiver, keep the hub's held grant on one
source that has a packet, keep the root's identifiers below LEAVES and hold
a register access to one place in the network. The lemmas read registers of
the root, hub, leaves and link ends by name.

The safety parts are proved unbounded. That every request is answered is a
liveness property and is not proved, and no bounded response time is checked
by formal.

6.2 Assumptions
---------------

The network reset is asserted in the first cycle and is free after it. The
controller resets are free in every cycle. The other assumptions are listed
in this table.

.. list-table:: Assumptions of the network harness
   :header-rows: 1
   :widths: 16 44 40

   * - Proof
     - Assumption
     - Reason
   * - all
     - an access phase (PENABLE high) follows a setup phase or an access
       phase without PREADY, and PSEL, PENABLE, PWRITE, PADDR, PWDATA and
       PSTRB are held from the setup phase to PREADY, also across a network
       reset
     - APB4 protocol of the host, which does not see the network reset
       (network specification, section 4.1)
   * - all
     - a requester whose request saw wait high keeps its read or program
       request and its address, unless its controller is in reset, and a
       request that saw wait low is low in the next cycle
     - the controller holds a fuse access until wait is low and drops both
       requests for at least a cycle between accesses (network
       specification, section 6.2)
   * - tan_answer
     - the host never addresses identifier 254
     - see section 6.4

The leaves' APB slaves are free, including PREADY, so a register access may
wait without bound. No bound on the slave's answer is assumed, because no
response time is checked. The fuse box read data, the host's PPROT and every
sideband are free. The host may write FUSE_TIMING at any time, so accesses of
up to 65,535 pulse cycles are covered.

6.3 Vacuity
-----------

A cover run made by hand with BMC on the tan_answer environment
(``HB_TAN_COVER``, depth 45) reached, from reset, a refused request at step
15, a pulse in each leaf's window at step 16, a FUSE_REQ and a REG_RSP both
buffered in the hub at step 18, a FUSE_RSP at each leaf at step 25 and a
host register access answered by a leaf at step 26.

Each proof was also run by hand on a scratch copy of one unit with one fault,
and none of them passed, as this table gives.

.. list-table:: Fault runs
   :header-rows: 1
   :widths: 14 52 34

   * - Proof
     - Fault
     - Result
   * - tan_window
     - the window check of a program accepts bit ``size`` (``<=``)
     - FAIL, a_pulse_in_window at step 16
   * - tan_credit
     - the child end does not spend the response-class credit
     - FAIL, a_conservation of leaf 0's link at step 11
   * - tan_answer
     - the server answers with the identifier in its check stage instead of
       the access's identifier
     - UNKNOWN (induction fails), and BMC with the lemmas turned into covers
       fails a_answer_expected at step 32

6.4 Limits
----------

The proofs hold for the formal build only: one hub level, two leaves and the
windows above. Deeper trees, more ports per hub and full-size windows rest on
the simulation checker of section 6.5.

tan_answer leaves out broadcast writes. Their merged responses would need
lemmas for the hub's pending bits and merge register, which were not written.
Broadcasts are covered by tan_window and tan_credit, which assume nothing
about the host's identifiers, and by the network tests with the simulation
checker.

The lemmas of tan_answer name internal registers and nets of every unit, so a
renamed register or a changed pipeline needs the harness to follow. The
proofs read the units through ``read_slang`` with partial buffer writes tied
to zero in the lanes that are never written (``setundef -zero`` after the
``$shiftx`` cells are mapped), because the AIGER back end refuses x bits.

6.5 Simulation checker
----------------------

``dv/tan/sva/hb_tan_net_checker.sv`` states the three properties as
concurrent assertions. It is bound into ``hb_tan_stress``, which the test
build ``hb_tan_test`` wraps, so every network test checks them on all six
links and four leaves of that tree. The assertions are listed in this table.

.. list-table:: Assertions of hb_tan_net_checker
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Check
   * - ``a_net_pulse_in_window``, ``a_net_read_in_window``
     - as tan_window, against the build's ``WIN_BASE`` and ``WIN_SIZE``
   * - ``a_net_one_request``, ``a_net_answer_expected``,
       ``a_net_answer_to_requester``
     - as tan_answer, for every leaf
   * - ``a_net_no_write_when_full``, ``a_net_credit_at_most_one``,
       ``a_net_conservation``
     - as tan_credit, for every link and class

The stress build with the checker passed the runs random:11, reset_program:1,
refusals:1 and broadcast:1. A copy of the checker with every window halved
failed a_net_pulse_in_window in random:11, so the checker is active.

6.6 Results
-----------

``make formal`` passed all ten proofs in 79 seconds of wall time, the three
network proofs at the run times of section 6.1. ``make tan-lint`` and ``make
tan-elab`` pass with the formal build in their list. No bug of the network
units was found.
