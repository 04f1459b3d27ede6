=====================================
Hamlet-BISR Scrub Engine
=====================================

1. Function
===========

The scrub engine looks after a group of up to 16 SRAM macros in mission mode,
while they hold live data. It reads every word of the enabled memories in the
cycles that the functional logic leaves free. A word with a single-bit error
is corrected, written back and read again, which tells a soft error (gone
after the write-back) from a hard cell (still wrong). Corrected-error events
reported by the decoders of the functional path are checked ahead of the walk.
Every finding is entered in a log that software reads over APB4.

A hard cell is repaired with a spare row or a spare column. The engine chooses
the spare, tests it through the macro's spare access modes, copies the line's
live data into it while functional traffic goes on, and applies the repair
through the repair chain. The repair is soft and lives only in the macros'
repair registers. When a Hamlet-BISR controller shares the group, its next
fuse programming finds the new entries enabled and not fused and programs them
(controller specification, section 10.3).

The engine uses the controller's group geometry, macro model, spare access
modes and chain layout (controller specification, sections 2 and 9). It works
without a controller and without the access network, and neither of them
changes. It runs on the controller's clock and has its own synchronous,
active-low reset ``rst_n``.

1.1 Units
---------

The units are listed in this table. Each is a directory under ``rtl/scr/``
with one module per file, and ``rtl/include/hb_scr_defs.vh`` holds the codes
that they share.

.. list-table:: Units
   :header-rows: 1
   :widths: 12 30 58

   * - Unit
     - Modules
     - Job
   * - port
     - ``hb_scr_port``, ``hb_scr_snoop``
     - one port per memory that puts the functional or the engine access on
       the macro port and drives ``s_fn_ready``, and the snoop of functional
       writes
   * - walk
     - ``hb_scr_walk``, ``hb_scr_event``, ``hb_scr_issue``
     - address walk, event queue, choice among the engine's requesters and
       the starvation guard
   * - ecc
     - ``hb_scr_ecc``, ``hb_scr_ecc_syndrome``, ``hb_scr_ecc_locate``,
       ``hb_scr_encode``
     - syndrome, class, bit and physical column of every engine read, and
       the encoder shipped for the functional path
   * - fix
     - ``hb_scr_fix``, ``hb_scr_history``
     - write-back, reread, classification, hard-cell history
   * - alloc
     - ``hb_scr_alloc``, ``hb_scr_policy``
     - repair sequence, allocation policy, bad-spare bits
   * - mig
     - ``hb_scr_mig``, ``hb_scr_mig_seq``, ``hb_scr_mig_track``,
       ``hb_scr_mig_place``, ``hb_scr_mirror``
     - spare tests, copy, mirror queue, update window, check read
   * - chain
     - ``hb_scr_chain``, ``hb_scr_chain_mux``
     - chain master (placed inside ``hb_scr_alloc``), and the multiplexer
       that shares the chain with a controller
   * - log
     - ``hb_scr_log``, ``hb_scr_log_ram``, ``hb_scr_counters``
     - log FIFO behind a register-file wrapper, counters
   * - csr
     - ``hb_scr_csr``
     - APB4 slave, registers, interrupt, software repair request

1.2 Builds
----------

The engine is one parameterized RTL. Its builds are listed in this table, and
their tops are in ``rtl/scr/top/``. The large and small builds take the
default groups of the controller's large and small builds (interface,
section 2).

.. list-table:: Builds
   :header-rows: 1
   :widths: 20 80

   * - Top
     - Contents
   * - ``hb_scrub``
     - the engine with every parameter
   * - ``hb_scrub_large``
     - 16 memories, Sr = Sc = 5, R = C = 10, WORD_BITS 128, the large
       default group
   * - ``hb_scrub_small``
     - 4 memories, Sr = Sc = 3, R = C = 9, WORD_BITS 64, the small default
       group
   * - ``hb_scrub_formal``
     - one memory of 4 rows, CM 2, W 4 (1 data and 3 check bits), Sr = 1,
       Sc = 2, R = C = 3, WORD_BITS 4
   * - ``hb_scrub_system``
     - test build: the small controller and the small engine sharing four
       macros and one repair chain (section 12)

1.3 Parameters
--------------

The parameters are those of the controller, packed the same way, and the
depths of the event queue and the log (interface, section 6.2). A word address
is {row, s} with the mux select s in the low four bits, as at the controller.
L is the chain length, the sum over the memories of Sr(m) (1 + R) +
Sc(m) (1 + C). It is 1,474 in the large default group and 180 in the small
one.

2. Functional path
==================

2.1 Access
----------

Every memory has its own functional port and its own macro port. A functional
access to memory m is *taken* in a cycle in which ``s_fn_ce[m]`` and
``s_fn_ready[m]`` are both high, and it is a write when ``s_fn_we[m]`` is also
high. A taken access is placed on the macro port in the same cycle, unchanged
and with both spare access modes low. In every other cycle the macro port
carries the engine's access to that memory, if there is one, and its chip
enable is low otherwise. The engine therefore uses every cycle in which no
functional access is taken, whether the chip enable is low or ``s_fn_ready``
is low.

The functional address, write enable and data reach the macro through one
2:1 multiplexer level. Read data is the macro's ``s_mem_rdata`` slice, passed
to ``s_fn_rdata`` by wires, so a read taken in cycle t returns its data in
cycle t + 2. The engine adds nothing else to the functional path.

``s_fn_ready[m]`` is driven from a flop, ORed with the inverted reset so that
it is also high in the first cycle of a reset. It is high in reset and after
it, and it is low in a cycle only for these reasons, each bounded in section
11.2:

- the update window of a repair of memory m,
- a full mirror queue during a copy into memory m,
- the held retry of a cancelled read-modify-write on memory m,
- one cycle stolen by the starvation guard.

The functional port itself has no reset. It is a path to the macro, which is
never reset, so it carries functional accesses while the engine is in reset.

2.2 Macro timing
----------------

An access on the macro port in cycle t is sampled at the edge that ends cycle
t, and its read data is on ``s_mem_rdata`` during cycle t + 2. A write in
cycle t is seen by a read in cycle t + 1. An update strobe in cycle u takes
effect at the edge that ends u, so an access in cycle u uses the old repair
and an access in cycle u + 1 the new one.

2.3 Engine accesses
-------------------

Three requesters share the engine's side of the ports: the migration unit,
the fix unit and the walk, in that fixed priority. One engine access is
offered per cycle, to one memory. It is performed in a cycle in which no
functional access is taken at that memory, and the requester learns it in the
same cycle. A requester may withdraw or change its request in any cycle, which
is how the cancel rules of sections 4.5 and 7 act.

2.4 Starvation guard
--------------------

The guard counts the consecutive cycles in which the engine offers an access
that is not performed. A performed engine access clears the count, and so
does a cycle in which the engine offers nothing. When the count reaches
STEAL, the guard lowers ``s_fn_ready`` of the memory that the offered access
addresses for the next cycle only, and the count starts again. The engine
therefore gets at least one access in every STEAL + 1 cycles under saturated
traffic. STEAL is a register (reset 64), and 0 turns the guard off.

3. SEC-DED code
===============

3.1 Code
--------

Every memory holds codewords of a Hsiao SEC-DED code over its full width
W = W(m). The code has r(m) check bits, the smallest r with 2^(r-1) >= W, and
k = W - r data bits. Word bits 0 to k-1 are data and bits k to W-1 are check
bits.

Each word bit b has an r-bit column of the parity-check matrix. Check bit i
(word bit k + i) has the column with only bit i set. Data bit d has the d-th
value of the list of all r-bit values of odd weight 3 or more, sorted by
weight and then by value, both ascending. Check bit i of a codeword is the XOR
of the data bits whose column has bit i set.

Syndrome bit i is the XOR of all word bits whose column has bit i set. The
classes are given in this table.

.. list-table:: Syndrome classes
   :header-rows: 1
   :widths: 35 20 45

   * - Syndrome
     - Class (code)
     - Result
   * - zero
     - CLEAN (0)
     - word unchanged
   * - equal to the column of word bit b, b < W
     - CORRECTED (1)
     - bit b is flipped
   * - any other value
     - UNCORR (2)
     - no correction

Every column has odd weight, so an even-weight syndrome that is not zero is
always uncorrectable, and so is an odd-weight syndrome that no data bit of the
memory uses.

3.2 Code of the default groups
------------------------------

The code of every word width of the default groups is listed in this table.

.. list-table:: Check and data bits
   :header-rows: 1
   :widths: 10 10 14 36 30

   * - W
     - r
     - Data bits
     - Large build memories
     - Small build memories
   * - 4
     - 3
     - 1
     - formal build only
     - 
   * - 8
     - 4
     - 4
     - 6, 9, 12, 15
     - 3
   * - 16
     - 5
     - 11
     - 4, 7, 10, 13
     - 2
   * - 24
     - 6
     - 18
     - 5, 8, 11, 14
     - 
   * - 32
     - 6
     - 26
     - 3
     - 
   * - 40
     - 7
     - 33
     - 
     - 1
   * - 64
     - 7
     - 57
     - 0
     - 0
   * - 72
     - 8
     - 64
     - 1
     - 
   * - 128
     - 8
     - 120
     - 2
     - 

At W = 8 the data columns are 4'b0111, 4'b1011, 4'b1101 and 4'b1110. Data
4'h1 encodes to 8'h71 and data 4'hF to 8'hFF. At W = 4 the one data bit has
the column 3'b111, and data 1 encodes to 4'hF.

3.3 Encoder
-----------

``hb_scr_encode`` is shipped for the functional path. Its parameter WIDTH is
W, its input ``data`` is WIDTH bits of which the low k are used, and its
output ``codeword`` is WIDTH bits. It is purely combinational. The constant
functions of the code are in ``rtl/include/hb_scr_code.vh``.

3.4 Physical column
-------------------

Bit b of the word at mux select s lies in physical column b x CM(m) + s with
bit interleave and in column s x W(m) + b without, as at the controller. The
engine reports and repairs physical columns.

4. Scrubbing
============

4.1 Walk
--------

The walk reads the enabled memories in ascending order. In each memory it
reads rows 0 to rows(m) - 1, and in each row mux selects 0 to CM(m) - 1.
After the last word of the last enabled memory it counts a pass, sets
IRQ_STATUS.PASS and starts again at the first enabled memory. With no memory
enabled, or SCRUB_EN low, it offers nothing. A scrub read uses normal access.

After a walk or event read has been performed, the next scrub read is not
offered for RATE cycles. At RATE 0 a scrub read can be offered in every cycle.

All scrub reads in flight and all fix slots belong to one memory, the scrub
memory. Before it offers a read of another memory the walk waits until no
scrub read is in flight and no fix slot is busy, then changes the scrub memory
and offers the read one cycle later. The walk offers no read while both fix
slots are busy.

WALK_POSITION shows the memory and word address of the next walk read.

4.2 Event queue
---------------

The event port takes one corrected-error report per cycle with
``s_event_valid``. It has no backpressure. The queue holds EVENT_DEPTH events.
An event is dropped, counted in EVENT_DROP_COUNT and sets IRQ_STATUS.DROP when
the queue holds EVENT_DEPTH events at the start of the cycle (an event leaving
in the same cycle makes no room), when its memory is MEMORIES or above, or when
its row is rows(m) or above or its mux select is CM(m) or above. Events are
queued while SCRUB_EN is low and served once it is set.

While the queue is not empty and SCRUB_EN is high, the next scrub read is the
head event's word, with the same rate and the same change of scrub memory as
a walk read. The walk then goes on where it stopped. A finding of an event
read carries the event bit in its log entry.

4.3 ECC pipeline
----------------

Every engine read passes through one ECC pipeline, in order. For a read
performed in cycle t the raw word is registered at the end of cycle t + 2 and
is available in cycle t + 3, and the class, the bit, the corrected word and the
physical column are available in cycle t + 6. The class is computed with the
code of the read's memory on the low W(m) bits, and the bits above W(m) are
ignored. Reads in a spare access mode also flow through, and their class is
not used.

4.4 Fix
-------

The result of a scrub read is handled as this table gives. The fix unit has
two slots, served oldest first.

.. list-table:: Result of a scrub read
   :header-rows: 1
   :widths: 30 70

   * - Result
     - Action
   * - CLEAN
     - none
   * - UNCORR
     - UNCORR entry, UNCORR_COUNT, IRQ_STATUS.UNCORR, no write-back
   * - CORRECTED, cancelled by section 4.5
     - CANCEL_COUNT, nothing else
   * - CORRECTED, a free slot
     - the slot takes the address, corrected word, bit, column and source,
       and writes the word back
   * - CORRECTED, both slots busy
     - FIX_DROP_COUNT, the word is found again on the next pass

A slot offers the write-back of the corrected word from the cycle after the
result. Once the write-back has been performed it offers a reread of the word,
and the reread's result classifies the error as this table gives. On an idle
port a read performed in cycle t has its write-back in t + 7 and its reread in
t + 8. The first LOG_COUNT or LOG_DATA read that sees the entry of the reread
has its setup phase in t + 16, and for an UNCORR entry of the scrub read
itself in t + 8. A slot is busy from the result of its scrub read to the
result of its reread.

.. list-table:: Classification by the reread
   :header-rows: 1
   :widths: 35 65

   * - Reread
     - Outcome
   * - CLEAN
     - SOFT entry, SOFT_COUNT
   * - CORRECTED at the same bit
     - HARD entry, HARD_COUNT, IRQ_STATUS.HARD, the cell goes to the
       allocation (section 6)
   * - CORRECTED at another bit
     - SOFT entry for the first bit, the new error is found on the next pass
   * - UNCORR
     - UNCORR entry, UNCORR_COUNT, IRQ_STATUS.UNCORR

4.5 Cancel rules
----------------

A write-back must never undo a functional write. Let the scrub read of a word
be performed in cycle t, its write-back in cycle w and its reread in cycle v.

- A functional write to the same word taken in any cycle after t and before
  w cancels the fix. No write-back is made, and CANCEL_COUNT counts it.
- A functional write to the same word taken in any cycle after w and before v
  cancels the classification. No reread is made, nothing is logged, the word
  is left for the next pass, and CANCEL_COUNT counts it.

The first interval includes the cycle of the read's ECC result (t + 6), in
which the slot is filled. A functional write cannot be taken at that memory
in cycle t, w or v, because the engine access is performed only in a cycle
without one. A functional write after v does not change the classification.
The rules are cycle exact and the protocol model checks them.

4.6 Hard-cell history
---------------------

The history keeps the last eight hard cells of the group as {memory, row,
physical column}. A new hard cell is compared with the history before it is
entered. Its row flag is set when the history holds a cell of the same memory
and row in another column, and its column flag when it holds a cell of the
same memory and column in another row. Every hard cell enters the history,
whether or not it is repaired. The flags steer the allocation (section 6.2).
Reset empties the history.

5. Log and counters
===================

5.1 Log
-------

The log is a FIFO of LOG_DEPTH 32-bit entries whose format is given in the
interface document, section 6.4. The fix unit and the allocation can both
write an entry in one cycle, and the allocation's entry then follows one cycle
later. With LOG_DEPTH entries held at the start of a cycle, a new entry is
dropped, counted in LOG_DROP_COUNT and sets IRQ_STATUS.DROP, even if a read of
LOG_DATA removes an entry in that cycle. A read of LOG_DATA returns the oldest
entry and removes it, and reads 0 when the log is empty.

5.2 Counters
------------

Every counter is 16 bits and saturates. CTRL.CLEAR zeroes them all, and the
events of the clearing cycle are counted after the clear. SOFT, HARD and
UNCORR count every such finding, also when its log entry is dropped, and
UNCORR counts an uncorrectable copy read as well. REPAIR counts
repairs that end REPAIRED. CANCEL counts the cancels of section 4.5, FIX_DROP
the corrected words dropped with both slots busy, EVENT_DROP and LOG_DROP the
dropped events and entries, and PASS the completed passes of the walk.

A finding is counted at the clock edge at which its entry is written to the
log or dropped, so a kept entry and its count change LOG_COUNT and the
counter at the same edge. REPAIR and LOG_DROP count at that edge as well.
EVENT_DROP counts at the edge that ends the cycle after the one in which the
dropped event is on ``s_event_valid``.

5.3 Interrupt
-------------

``irq`` is high while any IRQ_STATUS bit is set with its IRQ_ENABLE bit. The
status bits and their events are listed in the interface document, section
6.3, and a bit is cleared by writing 1. PASS is set at the edge at which
PASS_COUNT counts the pass. The other bits are set one edge after the log
entry or the count that raises them.

6. Allocation
=============

6.1 Sequence
------------

One repair runs at a time. A repair starts from a hard cell reported while
REPAIR_EN is high, no repair or INIT_CHAIN runs and no software request
waits, or from a pending software request. When both are ready the software
request goes first. A software request that arrives while a repair runs waits
and runs next. A hard cell reported while a
repair runs, or while a software request waits, has been logged HARD and is
not repaired now. It is found again on a later pass if its line is still not
repaired.

A software request with REPAIR_EN low, or with its memory or line out of
range, is refused at once (section 6.3) and does not request the chain.
Otherwise a repair of memory m runs these steps, and STATUS.PHASE shows the
step.

1. Request (PHASE 1). ``m_chain_request`` is raised in the cycle after the
   repair starts, and the engine waits for ``s_chain_grant``.
2. Capture (PHASE 2). A capture rotation reads memory m's segment and leaves
   the ring unchanged. It always completes, so REPAIR_EN cleared during it
   aborts the repair at its end.
3. Decide (PHASE 3). A spare is chosen (section 6.2), or the repair ends with
   NO_SPARE or REFUSED.
4. Test (PHASE 4). The chosen spare is tested (section 7). A spare that fails
   is marked bad and logged SPARE_BAD, and step 3 runs again.
5. Copy (PHASE 5). The copy of the line into the spare and the write rotation
   that enables the chosen entry start in the same cycle and run together.
6. Window (PHASE 6). When both are done, the mirror queue is drained and the
   update strobe is pulsed inside the update window (section 7.6).
7. Check (PHASE 7). The target word is read once through ECC. A class other
   than CLEAN logs CHECK_FAIL.
8. In the cycle of the check read's result the REPAIR entry is logged,
   followed by CHECK_FAIL when needed, REPAIR_RESULT reads REPAIRED,
   REPAIR_COUNT counts it and IRQ_STATUS.REPAIRED is set. The request falls
   in the next cycle.

A repair that ends with NO_SPARE, REFUSED or an abort logs the entry of that
name, sets IRQ_STATUS.REPAIR_FAIL and drops the request. REPAIR_RESULT holds
the result of the last repair.

The target word of the check read is the hard cell's word. For a software row
request it is word (line, 0), and for a software column request it is the
word of row 0 that holds column ``line``.

6.2 Decision
------------

For a hard cell at row r and physical column c of memory m, the captured
segment gives ``row_done`` (row r has an enabled row entry) and ``col_done``
(column c has an enabled column entry). Only entries below Sr(m) and Sc(m)
count. The decision takes these steps.

1. If ``row_done`` and ``col_done`` are both set, the cell is a crossing cell.
   It is logged NO_SPARE with the crossing bit, and the repair ends.
2. If only ``row_done`` is set, the kind is fixed to column. If only
   ``col_done`` is set, the kind is fixed to row.
3. Otherwise the preferred kind is column when the cell's column flag is set
   and row when its row flag is set, column when both are set. With neither
   flag the preferred kind is the one with more free usable spares, and row
   on a tie.
4. A free usable spare has an index below Sr(m) or Sc(m), is not enabled and
   is not marked bad. The lowest free usable spare of the preferred kind is
   taken. When the preferred kind has none and step 2 did not fix the kind,
   the lowest free usable spare of the other kind is taken. When there is
   none, the cell is logged NO_SPARE and the repair ends.

When the chosen spare fails its test, the decision runs again from step 1
with that spare marked bad and the same flags. Step 3 then compares the free
counts again when no flag is set, and step 4 falls back to the other kind when
the kind is not fixed.

6.3 Software requests
---------------------

Software requests a repair of one line with REPAIR_REQ (memory, kind, line,
GO). The kind is fixed and there is no fallback. The request takes the same
sequence and is refused, logged REFUSED with its reason and reported in
REPAIR_RESULT, in these cases:

- REPAIR_EN is low (reason 2, which takes precedence),
- the memory is MEMORIES or above, or the line is out of range, which is a
  row of rows(m) or above or a column of W(m) x CM(m) or above (reason 3),
- after the capture, the line already has an enabled entry of its kind
  (reason 1).

LINE is 10 bits and MEMORY 4 bits wide, so a line out of range can only be
requested in a memory with fewer than 1,024 lines of that kind, and a memory
out of range only in a group of fewer than 16 memories. REPAIR_REQ.GO reads 1 from the write that requests until the
request's result is in REPAIR_RESULT. A software request with no free usable spare of
its kind is logged NO_SPARE with the software bit.

6.4 Bad spares and invariants
-----------------------------

Each memory has Sr(m) + Sc(m) bad-spare bits. A failed spare test sets its
bit, only reset clears them, and BAD_SPARES shows them.

The engine never enables an entry that is already enabled, at or above Sr(m)
or Sc(m), marked bad, or of another memory, never one for a line that already
has an enabled entry of that kind, and never more than one entry per repair.
It never disables an entry. A fused entry returns at the next reload, and two
entries for one line would be undefined. Each of these rules is a bound
assertion, checked on the bit stream of the write rotation against the
captured segment.

7. Spare test and live copy
===========================

7.1 Spare row test
------------------

Spare row e is unused, so its test writes it directly. For every mux select
s below CM(m) it runs, with spare-row access on the low W(m) bits: write 0,
read, write all ones, read, write the checkerboard whose bit b is
(b + s) mod 2, read, write its inverse, read. When a spare column is in use,
it then tests the crossing cells of spare row e with both access modes and
row field e: write 0, read, write all ones, read, comparing only the bits of
the spare columns in use. Any mismatch fails the test.

7.2 Spare column test
---------------------

Spare-column access writes all Sc(m) spare cells of a row at once, and the
cells of spare columns in use hold live data. Every write of the test is
therefore a read-modify-write that changes bit j only.

For every main row r below rows(m) that is not repaired, the test runs on the
spare-column cells of row r: read, write with bit j = 0, read and check bit
j = 0, write with bit j = 1, read and check bit j = 1. The other bits are
written back as first read. For every spare row i in use, the same runs on
the crossing cells of spare row i with both access modes and row field i.

A functional write taken to the row that owns the cells (main row r, or the
row that spare row i repairs) after the first read and before the last write
of that row's sequence cancels the sequence. A fix write-back to that row in
the same interval would have the same effect, because the read-modify-write
would write a corrected spare-column cell back with its old value. The engine
therefore keeps the access channel while a read-modify-write is open (section
7.5), so no fix write-back is performed then. A cancelled sequence is retried
at once. The hold is raised in the cycle of the
cancel and kept until the retry's last write is offered, so ``s_fn_ready`` of
the memory is low from the cycle after the cancel to that write, and a retry
is never cancelled by a functional write.

For a read-modify-write whose read is performed in cycle t, the read data is
in the raw register in cycle t + 3. The spare column test offers its first
write in that cycle, a mirror entry offers its write from t + 4, and the
copy's write also waits for the ECC result of its copy read. Mirror entries
may use the cycles in between.

7.3 Row copy
------------

A row copy of row r into spare row e reads each word (r, s), s from 0 to
CM(m) - 1, with normal access. When the read's result arrives, an
uncorrectable word aborts the repair, and otherwise the corrected word is
written into word s of spare row e with spare-row access, unless the copy
write is cancelled (section 7.5).

The bits of row r in columns repaired by spare columns in use belong in the
crossing cells of spare row e. The engine keeps a shadow of Sc(m) bits, bit k
holding row r's bit in the column that spare column k repairs. It is built
from the corrected words and kept current by the mirror entries. A corrected
word whose copy write is cancelled does not update the shadow, because a
mirror entry has already written newer data. After the last word the shadow
is written to the crossing cells with both access modes, and again by every
mirror entry whose word holds a column repaired by a spare column in use.

7.4 Column copy
---------------

A column copy of column c into spare column j reads, for every row r' below
rows(m), the word of row r' that holds column c, with normal access. When the
read's result arrives, an uncorrectable word aborts the repair. Otherwise the
corrected bit of column c is written into bit j of the spare-column cells of
row r' by a read-modify-write, or into the crossing cells of spare row i when
spare row i repairs row r'. The read-modify-write is cancelled and retried as
in section 7.2.

7.5 Mirror queue and copy-write cancel
--------------------------------------

From the start of the copy until the update strobe, every functional write to
the line is mirrored into the spare. For a row copy that is a write to any
word of row r, and the entry holds the word. For a column copy it is a write
to the word that holds column c in any row, and the entry holds the bit of
column c. The mirror queue has two entries, served oldest first. A write
to a word that already has an entry (row copy), or to a row that already has
an entry (column copy), updates that entry and takes no new one. A row entry
writes the word into the spare row, and the crossing cells are written after
it when the word holds a column repaired by a spare column in use. A column
entry is a read-modify-write as in section 7.4, and a functional write to
its row after its read restarts it.

While ``s_fn_ready`` is high, a mirror entry and a waiting copy step take
turns. After a mirror access (a spare-row write with its crossing write, or a
whole read-modify-write) the waiting step goes first, and a mirror entry goes
first otherwise, so stolen and free cycles cannot all go to the mirror. While
a hold is raised the mirror entries go first, which keeps the hold short.

The hold on ``s_fn_ready`` is raised in the cycle in which the queue becomes
full, so ``s_fn_ready`` is low from the first cycle that starts with both
entries full and a write is never offered to a full queue. Once raised, the
hold stays until the queue and any pending crossing write have drained and
the copy has had one access, or has none waiting. With both rules a line
written in every cycle cannot stop the copy.

While a read-modify-write of the test, the copy or the mirror is open, while
a hold is raised, during a held retry and in the update window, the engine
keeps the access channel for itself. When it has no other access to offer it
reads the target word and discards the result, so no fix write-back is
performed then. A cancel of a read-modify-write therefore starts only with a
functional write taken while ``s_fn_ready`` is high.

A functional write to a word, taken after the copy's read of that word and
before the copy's write of it, cancels the copy's write. The mirror carries
the newer data. A functional write taken before the copy's read is seen by
the read.

7.6 Update window
-----------------

When the copy and the write rotation are both done, the engine holds
``s_fn_ready`` of the memory low from the next cycle, drains the mirror queue,
and pulses the update strobe. A write taken in the window's first cycle, while
``s_fn_ready`` is still high, is queued and drained like any other, so the
queue is checked empty only from the first cycle with ``s_fn_ready`` low, with
no mirror access or crossing write outstanding. The strobe follows in the next
cycle. ``s_fn_ready`` is low in the strobe cycle and high again in the cycle
after it. Every functional access after the window is served by the spare,
which holds the last data written to the line. Section 11.2 gives the
window's length.

7.7 Check read
--------------

After the update the engine reads the target word once with normal access.
A class other than CLEAN logs CHECK_FAIL with the class and sets
REPAIR_RESULT.CHECK_FAIL. The repair stays in place.

8. Repair chain
===============

8.1 Request and grant
---------------------

``m_chain_request`` is driven from a flop and gated with ``rst_n``, so it is
low from the first cycle of an engine reset. The engine raises it at the
start of a repair or of INIT_CHAIN and holds it until the repair or
INIT_CHAIN ends. The engine shifts only while ``s_chain_grant`` is high.
When the engine is alone the grant is tied high.

8.2 Rotations
-------------

The ring is the controller's (controller specification, section 9.1). The
engine's serial output register is one more stage, so the ring holds L + 1
bits and a rotation is L + 1 shifts. Bits leave in the order memory
MEMORIES - 1 first, and each segment holds Sr(m) row entries {enable, R
address bits MSB first} and then Sc(m) column entries {enable, C address
bits}. The rotations are listed in this table.

.. list-table:: Rotations
   :header-rows: 1
   :widths: 20 80

   * - Rotation
     - Effect
   * - capture
     - copies memory m's segment into the engine, entries at or above Sr(m)
       and Sc(m) read as zero, and leaves the ring unchanged
   * - write
     - sets one entry of memory m to {1, line} and writes every other bit
       back unchanged
   * - restore
     - writes the captured segment of memory m back
   * - zero
     - writes zeros into the whole ring (INIT_CHAIN)

The update strobe is a one-cycle pulse of ``m_chain_update``. A repair pulses
it once, in the cycle after the mirror queue has drained.

8.3 INIT_CHAIN
--------------

INIT_CHAIN is meant for a group without a controller, whose repair registers
are never loaded otherwise. Writing CTRL.INIT_CHAIN runs a zero rotation and
an update, holding the request and the grant like a repair, and sets
IRQ_STATUS.INIT_DONE at the end. The update strobe follows the last shift.
Every entry is disabled, so the data of every repaired line is lost and the
memories must be written again before use.

The command waits while a repair runs and then goes ahead of any waiting
software request or hard cell. REPAIR_EN does not affect it. A grant lost
during it ends it with no INIT_DONE and no log entry. STATUS.INIT_BUSY reads 1
from the write to the end, STATUS.PHASE reads 9 while it runs, and
STATUS.REPAIR_BUSY stays 0.

8.4 Chain multiplexer
---------------------

``hb_scr_chain_mux`` shares one chain between a controller and the engine. It
is in the controller's reset domain and takes the controller's ``ready``
output. Its grant rules are:

- the grant rises in the cycle after one in which the engine requests, the
  controller is ready and reload-required is low,
- the grant stays high while the request stays high,
- the grant falls in the cycle after the request falls, or after the
  controller's ready falls, which only the controller's reset does.

The registered grant adds one cycle to every repair compared with a grant
tied high.

While the engine holds the grant the controller's serial input reads 0 and
its shifts and update are dropped. Otherwise the engine's serial input reads
0 and the controller drives the chain.

The multiplexer counts the engine's shifts modulo L + 1 while the grant is
high. If the request falls while the count is not zero, which only the
engine's reset causes, it sets ``reload_required``, and no grant is given
while the flag is set. The flag is cleared by the controller's reset, which
resets the whole multiplexer. Every controller reset starts a reload, and no
grant is given while the controller's ready is low, so the next grant comes
only after that reload has ended.

9. Resets
=========

The engine reset ``rst_n`` clears every control register of the engine: the
walk, the event queue, the fix slots, the history, the allocation and its
bad-spare bits, the migration state, the chain master, the log, the counters
and every register. CTRL resets with SCRUB_EN and REPAIR_EN low. The reset
touches neither the macros nor the repair registers.

While ``rst_n`` is low the engine makes no macro access, no shift and no
update, takes no event, and its APB port completes no transfer (PREADY is
low). The functional ports keep working with ``s_fn_ready`` high, and read
data keeps flowing.

An engine reset can fall after a write rotation and before its update, and
then the ring holds an enabled entry that the macros do not use. A later
update by any repair would apply it to a spare whose data is stale, and the
multiplexer cannot see this case because the rotation was complete. After an
engine reset the ring must therefore be reloaded before REPAIR_EN is set
again, by the controller's reload or by INIT_CHAIN with the memories written
again, unless the reset is known to have fallen outside a repair.

The outcomes of a reset of the engine alone are listed in this table.

.. list-table:: Engine reset cases
   :header-rows: 1
   :widths: 30 70

   * - Engine reset
     - Outcome
   * - during a fix
     - The slot is dropped. A write-back not yet made is never made, and one
       already made wrote the corrected word before any functional write to
       it. The word is found again on a later pass.
   * - during a spare test
     - The spare keeps test data and stays unused. A read-modify-write whose
       write was not made leaves the spare-column cells unchanged, and one
       whose write was made wrote them back as read. The bad-spare bits are
       cleared.
   * - during a copy
     - The spare holds part of the line and stays unused. No update was
       pulsed, so every access still goes to the line.
   * - during a rotation
     - The ring is left rotated by the shifts made, and the active repair is
       unchanged. In the system build the multiplexer sets
       ``reload_required``.
   * - in the update window
     - If the reset falls in or before the strobe cycle, no update is made,
       because the strobe is gated with ``rst_n``. The repair is not applied
       and the line keeps every functional write. After the strobe the
       repair is in place and only its check read and log entry are lost.
   * - functional access in the first cycle after the reset
     - Taken normally with ``s_fn_ready`` high.
   * - APB access in the first cycle after the reset
     - A setup phase in that cycle starts a normal access.
   * - event in the first cycle after the reset
     - Queued normally.

In the system build the controller's reset does not reach the engine. Its
outcomes are listed in this table.

.. list-table:: Controller reset cases
   :header-rows: 1
   :widths: 30 70

   * - Controller reset
     - Outcome
   * - during a fix or a scrub read
     - No effect on the engine.
   * - during a spare test, a copy or a rotation
     - The multiplexer drops the grant in the next cycle. The engine then
       stops every rotation, test and copy, logs ABORT with reason 3 and
       drops its request, with no restore and no update. The spare stays
       unused.
   * - in the update window
     - As above when the strobe has not been pulsed, and the hold on
       ``s_fn_ready`` is released.
   * - at or after the strobe
     - A reset sampled at the edge that ends the strobe cycle, or later,
       does not abort the repair. The update reaches the macros, the check
       read is made and the repair ends REPAIRED with its REPAIR entry.
   * - after any of these
     - The controller's reload rewrites the ring from the fuses. Every soft
       repair that was not fused is dropped with the data in its spare, so
       the memories must be written again. A repair that requests during the
       reset or the reload waits in PHASE 1 until the reload has ended.
   * - functional access in the first cycle after the reset
     - Taken when ``s_fn_ready`` is high. The grant falls only in the cycle
       after the reset (section 8.4), so a hold on ``s_fn_ready`` for the
       update window or a full mirror queue can still be in force in that
       cycle. It ends within the bounds of section 11.2. The controller
       makes no macro access during its reload.

10. Special cases
=================

10.1 Grant loss and aborts
--------------------------

A repair aborts when REPAIR_EN falls, when the grant falls, or when a copy
read is uncorrectable. The outcome depends on the point it reached, as this
table gives.

.. list-table:: Abort outcomes
   :header-rows: 1
   :widths: 35 65

   * - Point
     - Outcome
   * - before the write rotation has started (request, decide, test)
     - the engine stops at once, logs ABORT and drops its request
   * - during the capture rotation
     - REPAIR_EN cleared lets the capture complete, then as above
   * - after the write rotation has started (copy, window until the queue is
       found drained)
     - the write rotation completes, a restore rotation writes the captured
       segment back, ABORT is logged and the request falls, with no update
       (PHASE 8 during the restore and during the rest of the write
       rotation)
   * - REPAIR_EN first reads 0 in or after the cycle in which the queue is
       found drained, which holds for a CTRL write whose setup phase is the
       cycle before that one or later
     - no abort, the strobe follows and the repair ends REPAIRED
   * - grant low in any cycle up to and including the strobe cycle
     - no update (the strobe is gated with the grant) and no restore, ABORT
       reason 3, because the controller's reload rewrites the ring. The
       rotation stops at once. The spare test, the copy, the mirror queue and
       the check read stop within two cycles, so in the cycle in which the
       grant falls and the two after it the engine can still access the
       macro, with the results discarded, and hold ``s_fn_ready`` low within
       the bounds of section 11.2.
   * - grant lost after the strobe cycle
     - no abort, the check read is made and the repair ends REPAIRED

The request stays high through the restore rotation, so the grant cannot
fall then except at the controller's reset. The ring is therefore never
released out of step with the active repair, except by the engine's reset.

10.2 Uncorrectable word met by a copy
-------------------------------------

A copy read whose result is uncorrectable logs UNCORR with the copy bit,
counts it, sets IRQ_STATUS.UNCORR, and aborts the repair with reason 1 as in
section 10.1. The line keeps its data and the spare stays unused.

10.3 Full queues
----------------

A full event queue drops the event (section 4.2). A full log drops the entry
(section 5.1). With both fix slots busy the walk waits, and a corrected word
that arrives then is dropped and found again on the next pass. A full mirror
queue holds ``s_fn_ready`` low until an entry drains (section 11.2).

10.4 Controller session while the engine holds the chain
--------------------------------------------------------

Software must clear REPAIR_EN and wait for STATUS.CHAIN_REQUEST to read 0
before it starts a controller session. If a session starts while the engine
holds the grant, the controller's shifts and updates are dropped and its
serial input reads 0, so its capture sees no enabled entry and its write is
lost. When the engine's request falls during the controller's rotation, the
rest of that rotation and its update reach the ring, which is then out of
step and loads misplaced entries into the macros. The repair registers are
undefined until the controller's next reload, and the memories must be
written again after it.

11. Performance
===============

11.1 Scrub throughput
---------------------

With an idle functional port and no errors, a scrub read is performed every
RATE + 1 cycles. A change of scrub memory waits until the last read of the
previous memory has its ECC result, so the first read of the next memory
follows the last read of the previous one after max(RATE, 7) + 1 cycles. A
pass over E enabled memories with N(m) words each therefore takes

   P = (RATE + 1) x sum of N(m) + E x max(0, 7 - RATE)

cycles when E is 2 or more, and N (RATE + 1) cycles for a single memory. At
RATE 0 a memory of N words takes N + 7 cycles, and a pass over the small
default group (6,400 words) takes 6,428 cycles. A corrected word costs two
engine accesses (write-back and reread) and holds a fix slot for 14 cycles.

11.2 Windows with ``s_fn_ready`` low
------------------------------------

The bounds of every window are listed in this table. A window is counted from
the first cycle with ``s_fn_ready`` low to the last. In the update window n
is the number of mirror entries queued when the window starts (0 to 2), and x
is 1 when a crossing write is also pending.

.. list-table:: Windows with ready low
   :header-rows: 1
   :widths: 34 22 44

   * - Cause
     - Cycles
     - Worst case
   * - starvation guard
     - 1
     - at most once in every STEAL + 1 cycles
   * - update window, row copy
     - 2 + n + x
     - 5
   * - update window, column copy
     - 2 with n = 0, 6 + n otherwise
     - 8
   * - full mirror queue, row copy
     - at most 4
     - two writes, a crossing write and one copy access
   * - full mirror queue, column copy
     - at most 6
     - two read-modify-writes
   * - retry, spare column test
     - 6
     - read, two cycles to its data, write, read, write
   * - retry, column copy
     - 5
     - read, three cycles to its data, write

The update window ends with the strobe cycle, and ``s_fn_ready`` is high in
the cycle after it. When causes overlap or follow each other without a cycle
with ``s_fn_ready`` high, the run is at most the sum of their bounds. Mirror
entries are served first while a hold is raised, so a retry that meets queued
entries is longer by their drain. The budget of 8 cycles for the update
window holds for both kinds.

11.3 Repair latency
-------------------

The repair latency H is the number of cycles with ``m_chain_request`` high for
one repair on an idle functional port, with the grant tied high, no mirror
entry and a spare that passes its test:

   H = 2 (L + 1) + 19 + T_test + max(0, T_copy - (L + 2))

The two rotations of L + 1 shifts are the capture and the write rotation, and
the copy runs during the write rotation. T_test runs from the start of the
spare test to its result and T_copy from the start of the copy to its end.
Their values are listed in this table, in which X is 1 when memory m has a
spare column in use. Q is 0 when memory m is interleaved, and otherwise the
sum over the SPARE_COLS captured column entries, enabled or not, of the mux
select of the column address that each holds. k is the number of spare-row
indices above the highest spare row in use (SPARE_ROWS when none is in use).

.. list-table:: Spare test and copy times
   :header-rows: 1
   :widths: 20 80

   * - Term
     - Cycles
   * - T_test, row
     - 8 CM(m) + 4 + 4 X
   * - T_test, column
     - 8 rows(m) + SPARE_ROWS + 2 + max(0, 2 - k)
   * - T_copy, row
     - 8 CM(m) + 1 when X = 0, 8 CM(m) + 2 SPARE_COLS + Q + 3 when X = 1
   * - T_copy, column
     - 9 rows(m) + 1

A spare that fails its test adds its own T_test + 4 cycles before the next
test starts. The chain multiplexer adds one cycle. A row repair of memory 2
with no spare column in use takes 401 cycles in the small default group and
3,005 cycles in the large one. A column copy takes longer than the write
rotation in every memory of the small default group and in the memories of
192 rows or more of the large one.

12. System build
================

``hb_scrub_system`` is a test build. The small controller ``hb_bisr`` and the
small engine share four macros and one repair chain, and the controller keeps
its fuse port. The chain passes through ``hb_scr_chain_mux`` with the
controller's ``ready`` as ``ctrl_ready``. Each macro port passes through
``hb_scr_macro_mux``, which gives the controller's access to a memory priority
whenever the controller's chip enable for that memory is high and passes the
engine's port, functional accesses included, otherwise. An engine access in
a cycle in which the controller drives the memory is lost without notice, so
SCRUB_EN and REPAIR_EN must be low and functional traffic stopped during a
controller session.

A soft repair made by the engine is fused by the controller's next session
with fuse programming and is loaded again at every reload after it. A soft
repair that was not fused is lost at the controller's reset.
