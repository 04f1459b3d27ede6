=====================================
Hamlet-BISR Specification
=====================================

1. Function
===========

Hamlet-BISR tests, analyzes and repairs a group of up to 16 SRAM macros with
spare rows and spare columns. One controller serves the whole group and
handles the memories one at a time. For each memory it runs a march test over
the spares and then over the main array, reduces the failing cells to a few
pivot faults while the test runs, searches the row and column assignments of
those pivots for a repair, writes the repair into the macro's repair register
through a shift chain, and at the end of a session appends every repair that
is not yet fused to the on-chip fuse array. After each reset the fuse contents
are replayed into the chain in a fixed number of cycles.

The method follows "Near Optimal Repair Rate Built-in Redundancy Analysis with
Very Small Hardware Overhead" (Lee, Cho, Kim and Kang), sections 3.1 to 3.3:
only pivot faults are stored, each pivot row and column has one spill
register, a spare is allocated early when a spill collides, and the search
tries every row and column assignment of the stored pivots.

One clock and one synchronous, active-low reset drive the whole block. Every
unit is in the same reset domain.

1.1 Builds
----------

The design is one parameterized RTL. Three builds are defined.

.. list-table:: Builds
   :header-rows: 1

   * - Build
     - Sr, Sc
     - Memories
     - Largest macro
     - R, C
     - Widest word
     - Fuse bits
     - Headers
   * - large
     - 5, 5
     - 16
     - 1,024 x 1,024
     - 10, 10
     - 128
     - 4,096
     - 4
   * - small
     - 3, 3
     - 4
     - 512 x 512
     - 9, 9
     - 64
     - 1,024
     - 4
   * - formal
     - 2, 2
     - 2
     - 8 x 8
     - 3, 3
     - 4
     - 128
     - 2

The small build is also wrapped as ``hb_bisr_net``, which brings out the fuse
wait input for use behind an access network leaf (section 10.3).

Memory m has its own row count, column-mux factor CM(m) of 2, 4, 8 or 16,
word width W(m) with W(m) x CM(m) physical columns, interleave mode and spare
counts Sr(m) <= Sr and Sc(m) <= Sc. The default group of each build is listed
in doc/interface.rst, section 2.

2. Memory model seen by the block
=================================

2.1 Access
----------

The block expects the usual synchronous macro port. Chip enable is one per
memory, and write enable, word address, write data, spare-row access and
spare-column access are shared. Read data is returned two cycles after the
read is issued, on one bus per memory.

The word address is {row, s}, with the mux select s in the low four bits, of
which the macro uses log2 CM(m). Bit b of the word at mux select s lies in
physical column b x CM + s with bit interleave, and in column s x W + b
without. W need not be a power of two.

In spare-row access the row field selects a spare row (0 to Sr(m)-1) and the
word is read or written in that spare row's cells of the main columns. In
spare-column access the mux field is ignored and the low Sc(m) data bits are
the spare-column cells of the addressed main row, bit j for spare column j.
With both access modes asserted the row field selects spare row i and the low
Sc(m) bits are the crossing cells of spare row i with the spare columns. Both
access modes bypass the repair remap.

2.2 Repair
----------

A column repair applies to every main row and a row repair to every main
column. Where a repaired row meets a repaired column, the bit is served by the
crossing cell of the spare row and the spare column. A spare row's cell in a
repaired column and a spare column's cell in a repaired row are therefore
never used. The crossing cells are tested in the spare-column phase.

The repair register of each macro is loaded through a shift chain (shift
enable, serial in, serial out) and takes effect on the update strobe, so
shifting never disturbs the active repair. Section 9 gives its layout.

3. March test
=============

3.1 Program
-----------

A program is up to 16 march elements. An element holds a direction, an
operation count of 1 to 6 and up to six operations, each a read or a write
with the background or the inverted background. An element with count 0 ends
the program. An element visits every address of the phase in the direction
given and performs all of its operations at each address before moving on.
March C- is loaded at reset: {up(w0); up(r0,w1); up(r1,w0); down(r0,w1);
down(r1,w0); up(r0)}.

3.2 Address order and background
--------------------------------

The address order of a session is row-fast (the row changes fastest, then the
mux select) or column-fast (the mux select changes fastest). Descending
elements visit the same sequence in reverse.

The background is computed on physical coordinates. For a data bit at row r
and physical column c it is 0 for solid, r[0] xor c[0] for checkerboard, r[0]
for row stripe and c[0] for column stripe. In spare-row access r is the spare
row index, in spare-column access c is the spare column index j, and a
crossing cell uses the spare row index and j. A write stores the background
(or its inverse), and a read expects it. The expected word is rebuilt at the
compare stage from the row, the mux select and the background code that travel
with each read.

3.3 Phases
----------

Each memory is tested in three phases, each running the whole program.

.. list-table:: Phases
   :header-rows: 1

   * - Phase
     - Addresses, in row-fast order
     - Skipped when
   * - spare rows
     - spare rows 0 to Sr(m)-1, mux selects 0 to CM(m)-1
     - Sr(m) = 0
   * - spare columns
     - main rows 0 to rows(m)-1, then crossing rows 0 to Sr(m)-1, mux 0
     - Sc(m) = 0
   * - array
     - main rows 0 to rows(m)-1, mux selects 0 to CM(m)-1
     - never

hb_bist issues one operation every cycle, within an element and across
element and phase boundaries, unless the compare stage stalls it. A session
that runs the spare phases issues the first spare-column operation in the
cycle after the last spare-row operation.

4. Session
==========

4.1 Sequence
------------

Software writes the options and sets START. The session walks the enabled
memories in ascending order. For memory m the sequencer performs these steps.

1. Capture. The chain is rotated once and memory m's segment is captured:
   which entries are enabled and the line each one replaces.
2. Spare test. The log is cleared and the two spare phases run. Their
   failures go to the spare log (section 6.1), never to the collector.
3. Seeding. The collector is cleared and seeded (section 6.2). If seeding
   aborts, memory m is unrepairable and steps 4 to 6 are skipped.
4. Array test. The array phase runs while the collector takes the fault words.
   If the collector aborts, the BIST stops, the words in flight are discarded
   and memory m is unrepairable.
5. Analysis. The analyzer searches and walks (section 8). If no assignment is
   feasible, memory m is unrepairable.
6. Write. If the result holds at least one new line, the chain is rotated
   once more, the new lines are written into memory m's free, usable entries
   and the update strobe is pulsed. The repair is active from then on.

The memory's result is REPAIRED when step 6 wrote a line, PASS when the
analysis found nothing new to write, UNREPAIRABLE with its reason otherwise.
After the last memory, if fuse programming is enabled, every enabled entry that
is not fused, whichever session created it, is appended to the fuse array as
one block (section 10.3). The session then ends with DONE.

4.2 Test-only mode
------------------

In test-only mode steps 1, 2, 3, 5 and 6 are skipped. The array phase runs,
and the compare stage counts the failing words of each memory. The result is
PASS when no word failed and FAILED otherwise. Fuse programming is not done in
test-only mode.

5. Compare stage and fault words
================================

5.1 Pipeline
------------

hb_cmp registers the operation onto the macro port, registers the selected
read data two cycles later, compares it with the rebuilt expected word masked
to the memory's width, and then extracts the failing bit positions and maps
them to physical columns. Extraction takes two failing bit positions per
cycle.

A failing word of the array phase becomes one fault word: the row, the
failing-bit count n saturated at Sc+1, and for n <= Sc every failing column in
ascending order. A word with n > Sc carries no columns.

A failing word whose row is covered in the collector at the time it reaches
extraction (a PIVOT_R or LINE_R slot holds the row) is dropped there without
extraction. The collector drops such words too, so the bypass changes timing
only.

5.2 Stall
---------

A word with 2 < n <= Sc needs more than one extraction cycle, and a fault word
with more than two uncovered columns needs more than one collector cycle. The
compare stage holds every word in flight in a skid buffer and raises the
registered stall to hb_bist early enough that no word is ever lost. A word
with at most two failing bits never raises the stall, and the collector takes
one fault word every cycle when it carries at most two columns, so a test
whose failing words have at most two failing bits runs with zero stall cycles.
Every cycle in which an operation is held by the stall is counted.

6. Spare test results and seeding
=================================

6.1 Spare log
-------------

During the spare phases each spare keeps a log.

- Spare row i records the first physical column in which it failed, and a
  multi flag when it later fails in another column or in two columns of one
  word.
- Spare column j records the first main row in which it failed, and a multi
  flag when it later fails in another main row.
- A failing crossing cell (i, j) sets cross(i, j).

A cell that fails again in a later element or operation on the same line is
not a second line. When one word of a spare row fails in two columns, the
lower column is recorded and the multi flag is set. Read bits at or above
W(m), or at or above Sc(m) in spare-column access, are never compared.

6.2 Seeding
-----------

The collector is cleared (every slot EMPTY, every spill invalid) and then
seeded in four passes, one spare per cycle. A new slot is always the lowest
EMPTY slot. rows_left, cols_left, covered and in use are as defined in
section 7.1.

1. In use. Row entries 0 to Sr-1 in order: an enabled entry becomes a
   FUSED_R slot with its row. Then column entries likewise as FUSED_C.
2. Absent. Row entries Sr(m) to Sr-1 become NONE_R slots, then column
   entries Sc(m) to Sc-1 become NONE_C slots. The row field of a NONE_R slot
   (column field of NONE_C) holds the entry index.
3. Bad. Spare row i is bad when its multi flag is set, or when cross(i, j) is
   set for some j and row entry i is not enabled. Spare column j is bad when
   its multi flag is set, or when cross(i, j) is set for some i whose row entry
   is enabled. Rows 0 to Sr(m)-1 in order, then columns 0 to Sc(m)-1: a bad
   spare whose entry is enabled aborts with reason BAD_IN_USE. A bad spare
   that is not enabled becomes a NONE slot holding its index.
4. One line. Rows 0 to Sr(m)-1 in order, then columns 0 to Sc(m)-1, for each
   spare that failed, is not bad, and so failed on exactly one line. For spare
   row i that failed in column c (columns are symmetric, with rows and columns
   exchanged):

   a. If column c is covered or in use, nothing is done. The spare row's cell
      in column c is never used.
   b. Otherwise, if row entry i is enabled, column c is allocated as a forced
      allocation (section 7.2). With cols_left = 0 the spare is bad and in
      use, and seeding aborts with reason BAD_IN_USE. With no EMPTY slot
      seeding aborts with reason EXHAUSTED.
   c. Otherwise, if a WEAK_R slot holds column c, column c is allocated. With
      cols_left = 0 the spare becomes a NONE_R slot instead, and with no EMPTY
      slot for that NONE_R slot seeding aborts with reason OVERFLOW.
   d. Otherwise a WEAK_R slot is created with the spare's index in its row
      field and column c in its column field. With no EMPTY slot seeding
      aborts with reason OVERFLOW.

A WEAK slot is a pivot of a single known failing cell that lies in a spare.
The cell must be covered either by giving up the spare (the slot takes its own
kind) or by repairing its line (the slot takes the other kind). Like a pivot,
every WEAK slot needs a spare that no other slot can share, so the overflow
abort stays sound.

7. Fault collector
==================

7.1 Slots
---------

The collector holds Sr+Sc slots. Each slot has a kind, a row address and a
column address, one row spill (a column address, a valid bit and a pointer
with its valid bit) and one column spill (a row address, a valid bit and a
pointer with its valid bit).

.. list-table:: Slot kinds
   :header-rows: 1

   * - Kind
     - Code
     - Meaning
     - Assignment
     - Addresses used
   * - EMPTY
     - 0
     - free spare
     - free
     - none
   * - PIVOT
     - 1
     - pivot fault
     - free
     - row, column
   * - PIVOT_R
     - 2
     - pivot whose row is allocated
     - row
     - row, column
   * - PIVOT_C
     - 3
     - pivot whose column is allocated
     - column
     - row, column
   * - LINE_R
     - 4
     - row allocated without a pivot
     - row
     - row
   * - LINE_C
     - 5
     - column allocated without a pivot
     - column
     - column
   * - FUSED_R
     - 6
     - row entry in use from an earlier session
     - row
     - row
   * - FUSED_C
     - 7
     - column entry in use from an earlier session
     - column
     - column
   * - NONE_R
     - 8
     - row spare bad or absent
     - row
     - row field holds the entry index
   * - NONE_C
     - 9
     - column spare bad or absent
     - column
     - column field holds the entry index
   * - WEAK_R
     - 10
     - unused spare row that failed in one column
     - free
     - row field holds the entry index, column
   * - WEAK_C
     - 11
     - unused spare column that failed in one row
     - free
     - row, column field holds the entry index

rows_left is Sr minus the number of slots whose kind fixes the assignment to
row, and cols_left is Sc minus those fixed to column. A row is covered when a
PIVOT_R or LINE_R slot holds it, and in use when a FUSED_R slot holds it.
Columns are symmetric (PIVOT_C or LINE_C, FUSED_C).

A row-pivot slot is a slot whose row takes part in row matching: PIVOT,
PIVOT_C or WEAK_C. A column-pivot slot is a PIVOT, PIVOT_R or WEAK_R slot.
The row of a WEAK_R slot and the column of a WEAK_C slot never match a fault.

7.2 Allocation
--------------

To allocate row r: if a PIVOT slot has row r it becomes PIVOT_R; otherwise,
if a WEAK_C slot has row r it becomes LINE_R with row r; otherwise the lowest
EMPTY slot becomes LINE_R with row r. Column allocation is symmetric (PIVOT
becomes PIVOT_C, WEAK_R becomes LINE_C). When a line is allocated, every spill
whose fault lies on that line is released. The fault of a row spill of slot i
lies at (row of slot i, spill column). The fault of a column spill of slot j
lies at (spill row, column of slot j).

An allocation is forced or early. A forced allocation aborts the collection
when its kind is exhausted (rows_left = 0 for a row, reason EXHAUSTED), else
when the line is in use (reason IN_USE), else when it needs an EMPTY slot and
none is left (reason EXHAUSTED). The checks are made in that order. An early
allocation is one made by rules 6 and 7 below. It falls back to the other line
of the fault when its own kind is exhausted, and that fallback is then forced.
An early allocation that has spares of its kind left but needs an EMPTY slot
when none is left aborts with reason EXHAUSTED.

7.3 Fault words
---------------

A fault word is handled as a whole.

1. If its row is covered, it is dropped.
2. Its uncovered count is n when n > Sc, and otherwise the number of its
   columns that are not covered (a column in use counts as uncovered).
3. If the uncovered count exceeds cols_left, its row is allocated as a forced
   allocation and the word is done.
4. Otherwise each failing column that is not covered is handled as a single
   fault, in ascending column order, two per cycle. The second fault of a
   cycle sees every effect of the first.

A single fault (r, c) is handled by the first rule that applies.

1. Row r or column c is covered: drop.
2. Row r and column c are both in use: abort with reason IN_USE. Row r is in
   use: allocate column c (forced). Column c is in use: allocate row r
   (forced).
3. (r, c) equals the fault of a pivot, of a valid row spill or of a valid
   column spill: drop. The fault of a pivot is (row, column) of a PIVOT
   slot, and no fault equals a WEAK slot's cell.
4. Row r equals the row of a row-pivot slot i whose row spill is empty: store
   c in that row spill.
5. Column c equals the column of a column-pivot slot j whose column spill is
   empty: store r in that column spill.
6. Row r equals the row of a row-pivot slot i (its row spill is full):
   allocate row r, or column c if rows_left is zero (early).
7. Column c equals the column of a column-pivot slot j (its column spill is
   full): allocate column c, or row r if cols_left is zero (early).
8. Otherwise (r, c) is a new pivot: it goes into the lowest EMPTY slot as
   PIVOT. With no EMPTY slot the collection aborts with reason OVERFLOW.

Pivots never share a row or a column with another row-pivot or column-pivot
slot, so there is at most one slot that matches in rules 4 to 7.

7.4 Spill pointers
------------------

A row spill's pointer names the column-pivot slot (PIVOT, PIVOT_R or WEAK_R)
whose column equals the spill's column, if there is one, and a column spill's
pointer names the row-pivot slot (PIVOT, PIVOT_C or WEAK_C) whose row equals
the spill's row. The pointer is set when the spill is written (from the
comparators of the fault being stored) or when such a pivot is created later,
in which case every valid spill whose column (row) equals the new pivot's
column (row) takes the new slot as its pointer. A pointer is left unchanged
when the slot it names changes kind.

Because pivots never share a line, the pointer is the only place where a
spill meets a pivot line. A row spill of slot i and a column spill of slot j
lie on one column exactly when the row spill's pointer is valid and names j,
and they lie on one row exactly when the column spill's pointer is valid and
names i. Two row spills can still share a column, and two column spills a
row, with no pivot on that line.

7.5 Abort
---------

An abort ends the array phase of the memory at once. hb_cmp discards every
word in flight, the memory is reported UNREPAIRABLE with the abort reason, and
the analysis is skipped.

8. Redundancy analyzer
======================

8.1 Search
----------

The analyzer reads the collector state in place once the collection is done.
An assignment A has one bit per slot, 1 for row, with exactly Sr bits set. The
C(Sr+Sc, Sr) assignments are visited in ascending numeric order, one per cycle,
slot 0 being the least significant bit. An assignment is rejected when a slot
whose kind fixes the assignment has the other value.

For an assignment that is not rejected, free rows are EMPTY slots with A = 1
(FR of them) and free columns are EMPTY slots with A = 0 (FC of them). A valid
row spill of slot i is covered when A[i] = 1 or its pointer is valid and names
a slot with A = 0. A valid column spill of slot j is covered when A[j] = 0 or
its pointer is valid and names a slot with A = 1. The assignment is feasible
when the walk of section 8.2 completes it without needing a free line of a
kind that has none left. The first feasible assignment is taken and the search
stops. When none is feasible the memory is unrepairable with reason
NO_SOLUTION.

The walk can be evaluated for every assignment in closed form by the steps
below. Uncovered spills that share a line count once, as long as a free line
of that kind is left for them. The steps rank the groups of spills by their
lowest slot, which is the order of the walk, and the ranking decides which
groups get the free lines, so the verdict depends on that order and not only
on the counts. The completion is greedy: a row spill takes a column first even
when its row also holds an uncovered column spill, so an assignment that one
row would complete can be rejected (Hamlet-BISR Design Review, finding 19).

1. Row step. The uncovered row spills are grouped by their column. A group is
   ranked by its lowest slot. The FC lowest-ranked groups take one free column
   each. Every row spill of the remaining groups takes a free row at its own
   row, and these rows are all different. Let RU be the number of such rows.
2. Column step. An uncovered column spill is settled by the row step when its
   column is a column taken in step 1 or its row is a row taken in step 1. The
   other uncovered column spills are grouped by their row and ranked by their
   lowest slot. The FR - RU lowest-ranked groups take one free row each. Every
   column spill of the remaining groups takes a free column at its own column.
3. The assignment is feasible when RU <= FR and the columns taken in steps 1
   and 2 together are at most FC.

A spill shares a line with another spill only in these ways. Two row spills
share a column when their column addresses are equal, and two column spills
share a row when their row addresses are equal. A row spill of slot i and a
column spill of slot j share a column when the row spill's pointer names j,
and a row when the column spill's pointer names i (section 7.4). Rows of two
row spills, and columns of two column spills, always differ. The two
address compares do not change during the search, so they are not repeated
for each assignment.

8.2 Walk
--------

The winning assignment is completed by a walk over the uncovered spills: row
spills of slots 0 to Sr+Sc-1, then column spills of slots 0 to Sr+Sc-1. A spill
whose fault lies on a line already taken by the walk is skipped. A row spill
takes a free column at its column if one is left, otherwise a free row at its
row. A column spill takes a free row at its row if one is left, otherwise a
free column at its column. A free row or column is taken from the lowest EMPTY
slot with that assignment, and that slot then holds the line. The walk takes
exactly the lines that the row and column steps of section 8.1 count, one line
per cycle, so it never runs out of spares and takes at most FR + FC cycles.

8.3 Result
----------

After the walk every slot holds its final line, if it has one.

.. list-table:: Final line of a slot
   :header-rows: 1

   * - Kind
     - A = 1
     - A = 0
   * - PIVOT
     - row of the slot
     - column of the slot
   * - PIVOT_R, LINE_R
     - row of the slot
     - (rejected)
   * - PIVOT_C, LINE_C
     - (rejected)
     - column of the slot
   * - WEAK_R
     - none, row entry of its index is discarded
     - column of the slot
   * - WEAK_C
     - row of the slot
     - none, column entry of its index is discarded
   * - EMPTY
     - the row taken by the walk, if any
     - the column taken by the walk, if any
   * - FUSED_R, FUSED_C, NONE_R, NONE_C
     - none
     - none

The new lines are the final lines in slot order. The unusable entries are the
entries named by NONE slots and by discarded WEAK slots. The result never
repeats a line, never names a line in use, and never needs more entries than
are free and usable.

8.4 Latency
-----------

The analysis latency of a memory is counted from the cycle in which the last
array operation is transferred from hb_bist to the cycle in which the
analyzer's result is registered (``ra_done``). It must not exceed
C(Sr+Sc, Sr) + 32 cycles: 284 in the large build and 52 in the small build.
The budget is split as follows: at most 8 cycles from the last operation to
the collector for a word that does not wait, C(Sr+Sc, Sr) + 3 for the search
(the assignments enter a four-stage pipeline one per cycle), at most Sr+Sc for
the walk, one for the result, and the rest (10 in the large build, 14 in the
small) for words still waiting in the skid buffer. The worst case is a
program whose last reads return words with Sc failing bits in rows that are
not covered, none of which is dropped, followed by a search that takes the last
assignment and a walk of Sr rows. A search that finds no feasible assignment
ends Sr+1 cycles earlier. The LATENCY register holds the value of the last
timed memory, one whose analysis followed an array operation and ended without
an abort. A memory whose program has no array operation is analyzed without
being timed, so LATENCY keeps the value it had before that memory.

9. Repair chain
===============

9.1 Layout
-----------

The chain is a ring. hb_rep drives the serial input of memory 0's macro and
receives the serial output of memory MEMORIES-1, with the macros chained in
ascending order, and its own output register is one more stage of the ring.
The ring therefore holds L+1 bits, where L is the sum of the segment lengths,
and a rotation is L+1 shifts.

The segment of memory m holds Sr(m) row entries and then Sc(m) column
entries. A row entry is an enable bit followed by R address bits, a column
entry an enable bit followed by C address bits, both most significant bit
first. The first bit out of a macro's serial output is the enable of its row
entry 0. During a rotation the bits leave the ring in the order memory
MEMORIES-1 first, each segment in the order just given.

9.2 Commands
-------------

A capture rotation copies memory m's segment into hb_rep and leaves the chain
unchanged. A write rotation replaces memory m's segment with the captured
entries plus the new lines: row lines, in the order of the result, go into the
free usable row entries in ascending index order, and column lines likewise.
A free usable entry is one that is not enabled and is not unusable. Every
other bit is written back unchanged. The update strobe is pulsed after a write
rotation.

hb_rep keeps a fused bit per entry of every memory. The bits are set from the
chain at the end of the reload and set again from the chain when a fuse block
commits, so an enabled entry that is not fused is known until it has been
programmed.

10. Fuse array
==============

10.1 Organization
-----------------

The fuse array is read 32 bits at a time and programmed one bit per pulse.
Bit address a is bit a mod 32 of word a / 32. Only ones are programmed. Word k,
for k below FUSE_BLOCKS, is header k. The data area starts at bit
32 x FUSE_BLOCKS.

.. list-table:: Header word
   :header-rows: 1

   * - Bits
     - Field
   * - 11:0
     - offset, first data bit address of the block
   * - 23:12
     - length in bits
   * - 28:24
     - Berger code, the number of zeros in bits 23:0
   * - 30:29
     - zero
   * - 31
     - commit

A header is unused when its word reads zero. It is valid when its Berger code
matches, bits 30:29 are zero, the offset is at least 32 x FUSE_BLOCKS and
offset plus length is at most FUSE_BITS. A header that is not valid, or has
no commit bit, loses only its own block.

10.2 Block format
-----------------

A block lists the entries to add in chain order, memory MEMORIES-1 first.
Memories with no spares at all do not appear. Each memory is described by one
of two codes.

- Run: a 0, then MEM_BITS bits holding k-1, most significant bit first. The
  run covers the next k memories, which add nothing. Consecutive memories
  that add nothing form one run.
- Record: a 1, then for each entry of the segment in segment order one enable
  bit and, when that bit is 1, the entry's address most significant bit first.

A record lists only the entries that the block adds. Unused bits after the
last code of the block are zero. Decoding never reads past the block's length,
and bits past it read as zero.

10.3 Programming
----------------

Programming runs after the last memory of a session with fuse programming
enabled.

1. The directory and the data area are read. The next header is the lowest
   unused header. The data start is the largest of 32 x FUSE_BLOCKS, the end
   (offset plus length) of every valid header, and one past the highest
   programmed bit of the data area.
2. A read rotation finds the entries that are enabled and not fused, and the
   block's length. If there are none, nothing is programmed (status NOTHING).
3. If no header is unused, or the block does not fit below FUSE_BITS, nothing
   is programmed (status FULL).
4. The program window is fixed: header k's 32 bits and the data span from the
   data start for the block's length. No pulse is ever issued outside it.
5. The header's offset, length and Berger code are programmed, then the data
   in a paced read rotation.
6. The header and the data are read back and compared. On a mismatch the block
   is left uncommitted (status VERIFY).
7. The commit bit is programmed, and a rotation sets the fused bits from the
   chain (status COMMITTED).

A pulse holds ``m_fuse_prog`` high for the programmed pulse width and a read
holds ``m_fuse_read`` high for the programmed read access time, each with its
address stable. An access is extended while the input ``s_fuse_wait`` is high,
and it ends in the first cycle in which its own count has expired and the wait
is low. A read samples the data in that cycle. ``m_fuse_read`` and
``m_fuse_prog`` are low for at least one cycle after every access and are
never high together. The large and small builds tie the wait low, so their
accesses last exactly the programmed times.

Every step of programming waits for the access it needs. A pulse that is
extended holds the paced rotation, and a verify read that is late holds the
comparison, so the result of programming does not depend on the read latency
or the pulse length.

10.4 Reload
-----------

At the end of every reset hb_fuse reads the directory, then performs exactly
one rotation per header slot. Rotation k writes header k's decoded block into
the chain when header k is valid and committed, and otherwise writes zeros
(rotation 0) or the chain unchanged (later rotations). Rotation 0 loads the
chain and later rotations OR into it. The merge is an OR because every entry
is programmed by one block only. Each read at reload counts 16 cycles, whatever
the read register holds, and each rotation starts after a two-word prefetch,
which keeps the stream ahead of the chain while every read lasts 16 cycles.
The last rotation sets the fused bits, the update strobe is pulsed, and
``ready`` is asserted.

With the wait low the reload takes the same number of cycles whatever the
fuse contents: empty, one block, all headers used, a damaged header or an
uncommitted block. From the first cycle with ``rst_n`` high to the first cycle
with ``ready`` high it takes FUSE_BLOCKS x (L + 92) cycles, where L is the sum
of the segment lengths: 6,264 cycles for the large default group and 1,088
for the small one.

A read that the wait extends delays the reload. A rotation never runs ahead of
the fuse data. It stalls until the late word has arrived and then continues,
so the chain contents are the same for every read latency, and the reload
length then depends on the load of the network behind the leaf. The reload
makes these reads:

- FUSE_BLOCKS directory reads,
- for each slot k, one header read, two prefetch reads and one read for every
  word boundary that the bit position crosses, at most ceil(n(k) / 32), where
  n(k) is the length of block k when it is loaded and 0 otherwise.

If read i holds ``m_fuse_read`` high for R(i) cycles, with R(i) = 16 when the
wait is low in its sixteenth cycle, the reload takes at most

   FUSE_BLOCKS x (L + 92) + sum of (R(i) - 14) over the reads with R(i) > 16

cycles. A read longer than the 16 cycles that the prefetch covers therefore
costs at most its excess and two cycles to restart the rotation. When no read
lasts more than R cycles (R > 16), slot k takes at most
L + 92 + (4 + ceil(n(k) / 32)) x (R - 14) cycles, one directory read
included, and the reload is the sum over the slots.

11. Abort
=========

ABORT is honoured at the next safe point. Until the reload has finished it has
no effect.

- BIST (either phase): hb_bist stops and hb_cmp discards the operations and
  words in flight. The last operation on the memory port comes at most three
  cycles after the setup phase of the ABORT write.
- Seeding and analysis stop.
- A capture rotation completes so that the ring stays aligned.
- The write step is the commit point of a memory. It starts when the
  analysis ends with new lines and no ABORT is pending, and once started it
  completes, the update strobe is pulsed and the memory's normal result is
  reported. The abort is then honoured before the next memory.
- Fuse programming: the pulse in progress completes and the block is left
  uncommitted (status ABORTED). A rotation in progress completes. hb_fuse
  sees the abort up to four cycles after the ABORT write takes effect, and a
  pulse started before then counts as in progress. Once the commit pulse has
  started the block is committed, and the session reports COMMITTED with
  STATUS.ERROR set.
- An abort before fuse programming has started ends the session, and nothing
  is programmed.

The memory in progress is reported ABORTED and no repair is written for it.
The memories after it keep the result NOT_RUN. The session ends with DONE and
the ERROR flag.

12. Reset
=========

Reset clears every control register of every unit: the sequencer, the
session state, every unit's state machine, the collector, the counters, the
result registers, the interrupt status and enable, and the fused bits. The
microcode returns to March C-, and the options and fuse timing return to
their reset values. Reset does not touch the macros or the fuse array.

While ``rst_n`` is low the block issues no memory operation, no chain shift,
no fuse read or program pulse, and the APB port does not complete a transfer
(PREADY is low). The APB port completes an access that starts in the first
cycle after reset. After reset the block reloads the repair from the fuses
(section 10.4). During the reload register reads and writes complete
normally, START is refused and reported, and ABORT has no effect.

13. Collector storage
=====================

The slot and spill registers hold (Sr+Sc)(2R + 2C + 6 + 2P + 2) bits, with
P = clog2(Sr+Sc): the slot row and column, the row spill's column and the
column spill's row, four kind bits, two spill valid bits, and two pointers of
P bits with their valid bits. That is 560 bits in the large build and 300 in
the small build.
