=====================================
Hamlet-BISR Microarchitecture
=====================================

1. Structure
============

The top level ``hb_bisr`` instantiates the seven units and connects them by
name. It holds no logic of its own. Each unit is a directory under ``rtl/``
with one module per file, and ``rtl/include/hb_defs.vh`` holds the codes that
more than one unit uses (slot kinds, phases, result states, reasons, ring
modes, fuse header fields).

Every unit port is registered at its source unless this document says
otherwise. The exceptions are listed here.

- ``s_ring_bit`` passes ``s_chain_so`` straight through, because the leaving
  bit exists only in its shift cycle.
- ``m_ring_in`` is formed in the shift cycle from the position that hb_rep
  shows on the ring port, because the reload decoder follows that position
  instead of keeping a copy of its own.
- ``m_chain_shift``, ``m_chain_update``, ``m_mem_ce``, ``m_fuse_read``,
  ``m_fuse_prog`` and ``s_apb_pready`` are gated with ``rst_n``, so that no
  shift, strobe, memory operation, fuse access or APB transfer happens in the
  first cycle of a reset, while their registers still hold the value from
  before it. Nothing crosses from a register of one unit through the logic of a
second unit into a register of a third. A unit starts on a one-cycle
``*_start`` pulse and answers with a one-cycle ``*_done`` pulse. Streams are
valid/ready: a transfer happens in a cycle where both are high, and a source
never withdraws or changes a valid beat before it is taken.

1.1 Build parameters
--------------------

Every unit takes the build parameters that it needs, with these names and the
large build's values as defaults.

.. list-table:: Build parameters
   :header-rows: 1

   * - Parameter
     - Large
     - Small
     - Formal
     - Meaning
   * - ``SPARE_ROWS``
     - 5
     - 3
     - 2
     - Sr, row entries per memory at most
   * - ``SPARE_COLS``
     - 5
     - 3
     - 2
     - Sc, column entries per memory at most
   * - ``MEMORIES``
     - 16
     - 4
     - 2
     - memories in the group
   * - ``ROW_BITS``
     - 10
     - 9
     - 3
     - R, row address bits
   * - ``COL_BITS``
     - 10
     - 9
     - 3
     - C, physical column address bits
   * - ``WORD_BITS``
     - 128
     - 64
     - 4
     - widest data word
   * - ``FUSE_BITS``
     - 4096
     - 1024
     - 128
     - fuse array size in bits
   * - ``FUSE_BLOCKS``
     - 4
     - 4
     - 2
     - header words in the fuse directory

The per-memory geometry is passed as packed vectors with fixed field widths,
memory m in field m.

.. list-table:: Geometry vectors
   :header-rows: 1

   * - Parameter
     - Field bits
     - Meaning
   * - ``MEM_ROWS``
     - 16
     - main rows (a power of two is not required)
   * - ``MEM_MUX_LOG2``
     - 4
     - log2 of the column-mux factor CM, 1 to 4
   * - ``MEM_WIDTH``
     - 8
     - word width W, 1 to ``WORD_BITS``
   * - ``MEM_INTERLEAVE``
     - 1
     - 1 for bit interleave
   * - ``MEM_SPARE_ROWS``
     - 4
     - Sr(m), 0 to ``SPARE_ROWS``
   * - ``MEM_SPARE_COLS``
     - 4
     - Sc(m), 0 to ``SPARE_COLS``

Derived widths used below: ``MEM_BITS`` = max(1, clog2(``MEMORIES``)),
``SLOTS`` = Sr+Sc, ``SLOT_BITS`` = clog2(``SLOTS``), ``COUNT_BITS`` =
clog2(Sc+2), ``LINE_BITS`` = max(R, C), ``ADDR_BITS`` = R + 4,
``FUSE_ADDR_BITS`` = clog2(``FUSE_BITS``), ``FUSE_WORD_BITS`` =
``FUSE_ADDR_BITS`` - 5. Vectors of per-slot or per-entry fields place item k
at ``[k*WIDTH +: WIDTH]``.

2. Unit ports
=============

The tables below list every port between units. Clock ``clk`` and the
synchronous active-low reset ``rst_n`` go to every unit and are not repeated.

2.1 hb_bist
-----------

The sequencer runs either the two spare phases (spare rows, then spare columns
with the crossing rows) or the array phase of one memory, as chosen at
``bist_start``. It issues one operation per cycle while ``m_op_stall`` is low.
An operation is transferred in a cycle where ``m_op_valid`` is high and
``m_op_stall`` is low, and the sequencer holds its outputs otherwise.

.. list-table:: hb_bist ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``bist_start``
     - in
     - 1
     - start pulse
   * - ``bist_array``
     - in
     - 1
     - 0 spare phases, 1 array phase (sampled at start)
   * - ``bist_memory``
     - in
     - MEM_BITS
     - memory index (sampled at start)
   * - ``bist_order``
     - in
     - 1
     - 0 row-fast, 1 column-fast
   * - ``bist_background``
     - in
     - 2
     - ``BG_*`` code
   * - ``bist_mcode``
     - in
     - 16 x 16
     - march elements, element e at ``[16e +: 16]``
   * - ``bist_abort``
     - in
     - 1
     - stop at once; ``bist_done`` follows
   * - ``bist_done``
     - out
     - 1
     - pulse after the last operation is transferred, or after abort
   * - ``bist_last_issue``
     - out
     - 1
     - pulse in the cycle after the last array operation is transferred
   * - ``m_op_valid``
     - out
     - 1
     - operation valid
   * - ``m_op_stall``
     - in
     - 1
     - registered stall from hb_cmp
   * - ``m_op_write``
     - out
     - 1
     - write (else read)
   * - ``m_op_invert``
     - out
     - 1
     - inverted background data
   * - ``m_op_row``
     - out
     - R
     - main row, or spare row index when ``m_op_spare_row``
   * - ``m_op_mux``
     - out
     - 4
     - mux select s (0 in the spare-column phase)
   * - ``m_op_spare_row``
     - out
     - 1
     - spare-row access
   * - ``m_op_spare_col``
     - out
     - 1
     - spare-column access
   * - ``m_op_phase``
     - out
     - 2
     - ``PHASE_*`` code
   * - ``m_op_background``
     - out
     - 2
     - background of the session
   * - ``m_op_memory``
     - out
     - MEM_BITS
     - memory index
   * - ``m_op_last``
     - out
     - 1
     - last operation of the phase

Only ``m_op_valid``, ``bist_done``, ``bist_last_issue`` and the launch flag
are reset. The operation fields and the session settings are loaded before
``m_op_valid`` rises and have no meaning while it is low, which hb_cmp
respects by qualifying every macro control with the transfer.

2.2 hb_cmp
----------

.. list-table:: hb_cmp ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_op_*``
     - in
     - as hb_bist
     - operation stream from hb_bist (``s_op_stall`` is an output)
   * - ``m_mem_ce``
     - out
     - MEMORIES
     - chip enable per memory (registered)
   * - ``m_mem_we``
     - out
     - 1
     - write enable (registered)
   * - ``m_mem_addr``
     - out
     - R+4
     - word address {row, s} (registered)
   * - ``m_mem_wdata``
     - out
     - WORD_BITS
     - write data (registered)
   * - ``m_mem_spare_row``
     - out
     - 1
     - spare-row access (registered)
   * - ``m_mem_spare_col``
     - out
     - 1
     - spare-column access (registered)
   * - ``s_mem_rdata``
     - in
     - MEMORIES x WORD_BITS
     - read data, valid in the second cycle after the cycle in which the read
       is on the port
   * - ``m_fw_valid``
     - out
     - 1
     - fault word valid
   * - ``m_fw_ready``
     - in
     - 1
     - hb_fc takes the word
   * - ``m_fw_row``
     - out
     - R
     - row of the word
   * - ``m_fw_count``
     - out
     - COUNT_BITS
     - failing bits n, saturated at Sc+1; 0 on a bare end marker
   * - ``m_fw_cols``
     - out
     - Sc x C
     - failing columns ascending, column k valid for k < n when n <= Sc
   * - ``m_fw_last``
     - out
     - 1
     - final transfer of the array phase
   * - ``cov_row``
     - in
     - SLOTS x R
     - rows held by hb_fc slots
   * - ``cov_valid``
     - in
     - SLOTS
     - slot k covers ``cov_row[k]`` (PIVOT_R or LINE_R)
   * - ``cmp_test_only``
     - in
     - 1
     - count failing words only, send no fault words
   * - ``cmp_log_clear``
     - in
     - 1
     - clear the spare-phase log
   * - ``cmp_flush``
     - in
     - 1
     - discard every operation and word in flight
   * - ``cmp_idle``
     - out
     - 1
     - no operation or word in flight
   * - ``cmp_fail_word``
     - out
     - 1
     - pulse per failing array word
   * - ``cmp_stall_cycle``
     - out
     - 1
     - registered pulse, one cycle after each cycle with a valid operation
       held by the stall
   * - ``log_row_fail``
     - out
     - Sr
     - spare row i failed at least once
   * - ``log_row_multi``
     - out
     - Sr
     - spare row i failed on two or more columns
   * - ``log_row_line``
     - out
     - Sr x C
     - first failing column of spare row i, valid while its fail bit is set
   * - ``log_col_fail``
     - out
     - Sc
     - spare column j failed at least once in a main row
   * - ``log_col_multi``
     - out
     - Sc
     - spare column j failed in two or more main rows
   * - ``log_col_line``
     - out
     - Sc x R
     - first failing main row of spare column j, valid while its fail bit is
       set
   * - ``log_cross``
     - out
     - Sr x Sc
     - crossing cell (i, j) failed, bit ``i*Sc + j``

hb_cmp clears the log on ``cmp_log_clear``, which hb_csr pulses before the
spare phases of every memory.

An operation transferred in cycle t is on the macro port in t+1, and its data
is taken in t+3 and registered in t+4. The difference is formed from the read
register in t+4 and packed. The packed word holds the first Sc bytes of the
word that contain a failing bit, each with its byte index, and a flag that is
set when more bytes fail. A word with at most Sc failing bits has every one of
them in the kept bytes, and a word with the flag set has more than Sc failing
bits. The packed word goes straight into the skid buffer, or to extraction
when the buffer is empty, and the fault word is offered in t+7 when it does
not wait.

The skid buffer holds five words, because when the stall is raised up to four
reads are still in the port, macro and read stages, and one more is
transferred in that cycle. A claim counter raises the stall at five, so a
stream of words that each need one extraction cycle stays at four and never
stalls. The failing-bit count is formed from the kept bytes in the first
extraction cycle of a word, which keeps the count off the compare path, and
is held for its later steps. Every extraction step gives two positions, which
are mapped to physical columns in the same cycle and placed in the slots of
the fault word being assembled, and the assembled word moves to the
fault-word register in the next cycle.

The buffer keeps neither the memory nor the phase of a word. hb_csr starts a
phase only while ``cmp_idle`` is high, so every word in flight belongs to one
memory and one phase, and the memory is held once at the port.

The storage of hb_cmp in the large build, 1,042 flops, is listed in this
table.

.. list-table:: hb_cmp storage, large build
   :header-rows: 1

   * - Registers
     - Bits
     - Contents
   * - port stage
     - 43
     - macro enables, address, write data, tags and the memory of the phase
   * - macro and read stages
     - 69
     - valid bit and tags (row, mux, expected data, kind) of three stages
   * - read select
     - 16
     - one-hot memory select of the read data mux
   * - read data
     - 128
     - selected read word
   * - skid entries
     - 5 x 76
     - kept bytes (40), byte indices (20), flag, row, mux, end marker
   * - skid control
     - 33
     - pointers, enables and holds, head selects, count, claims, stall
   * - extraction
     - 83
     - bytes being cleared, byte indices, flag, count, pair, row, mux, end
       marker, valid bit
   * - assembly
     - 66
     - mapped columns, count, row, end marker, log flag, valid bit
   * - fault word
     - 65
     - fault-word register
   * - spare log
     - 155
     - fail, open, multi and line bits of every spare line, crossing cells
   * - status
     - 4
     - idle, failing word, stall cycle, phase of the words in flight

2.3 hb_fc
---------

.. list-table:: hb_fc ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``fc_seed_start``
     - in
     - 1
     - clear the slots and seed them for ``fc_memory``
   * - ``fc_memory``
     - in
     - MEM_BITS
     - memory index (sampled at start)
   * - ``fc_seed_done``
     - out
     - 1
     - seeding finished (``fc_aborted`` valid)
   * - ``fc_collect_done``
     - out
     - 1
     - pulse when the ``m_fw_last`` word has been handled, or in the
       cycle the collection aborts
   * - ``fc_aborted``
     - out
     - 1
     - the memory is unrepairable; held until the next seed start
   * - ``fc_reason``
     - out
     - 3
     - ``WHY_*`` code
   * - ``inuse_row_en``, ``inuse_row_addr``
     - in
     - Sr, Sr x R
     - row entries of the captured segment
   * - ``inuse_col_en``, ``inuse_col_addr``
     - in
     - Sc, Sc x C
     - column entries of the captured segment
   * - ``log_*``
     - in
     - as hb_cmp
     - spare-phase log
   * - ``s_fw_*``
     - in
     - as hb_cmp
     - fault words (``s_fw_ready`` is an output)
   * - ``cov_row``, ``cov_valid``
     - out
     - SLOTS x R, SLOTS
     - covered rows for hb_cmp
   * - ``slot_kind``
     - out
     - SLOTS x 4
     - slot kinds
   * - ``slot_row``, ``slot_col``
     - out
     - SLOTS x R, SLOTS x C
     - slot addresses
   * - ``rspill_valid``, ``rspill_col``
     - out
     - SLOTS, SLOTS x C
     - row spill of each slot (column of the second fault in its row)
   * - ``rspill_ptr_valid``, ``rspill_ptr``
     - out
     - SLOTS, SLOTS x SLOT_BITS
     - slot whose column equals the row spill's column
   * - ``cspill_valid``, ``cspill_row``
     - out
     - SLOTS, SLOTS x R
     - column spill of each slot
   * - ``cspill_ptr_valid``, ``cspill_ptr``
     - out
     - SLOTS, SLOTS x SLOT_BITS
     - slot whose row equals the column spill's row

The slot and spill state is held unchanged from ``fc_collect_done`` until the
next ``fc_seed_start``, and hb_ra reads it in place. The storage registers are
named ``slot_kind_reg``, ``slot_row_reg``, ``slot_col_reg``,
``rspill_valid_reg``, ``rspill_col_reg``, ``rspill_ptr_valid_reg``,
``rspill_ptr_reg``, ``cspill_valid_reg``, ``cspill_row_reg``,
``cspill_ptr_valid_reg`` and ``cspill_ptr_reg``, because make synth counts
their flops against the closed form.

After an abort hb_fc keeps ``s_fw_ready`` high and drops every word until the
next seed start.

2.4 hb_ra
---------

.. list-table:: hb_ra ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``ra_start``
     - in
     - 1
     - start the search on the held collector state
   * - ``ra_abort``
     - in
     - 1
     - stop; ``ra_done`` follows with ``ra_repairable`` low
   * - ``ra_done``
     - out
     - 1
     - pulse in the cycle the result is registered
   * - ``ra_repairable``
     - out
     - 1
     - a feasible assignment was found
   * - ``ra_has_new``
     - out
     - 1
     - the result holds at least one new line
   * - ``ra_unusable_row``, ``ra_unusable_col``
     - out
     - Sr, Sc
     - entries that must not take a new line (bad, absent or discarded)
   * - ``slot_*``, ``rspill_*``, ``cspill_*``
     - in
     - as hb_fc
     - collector state
   * - ``m_res_valid``, ``m_res_ready``
     - out, in
     - 1, 1
     - result stream, one new line per beat, in slot order
   * - ``m_res_row``
     - out
     - 1
     - 1 for a row line, 0 for a column line
   * - ``m_res_addr``
     - out
     - LINE_BITS
     - line address
   * - ``m_res_last``
     - out
     - 1
     - last line of the result

The outputs after ``ra_done`` stay valid until the next ``ra_start``. The
stream is offered from ``ra_done`` on and is taken by hb_rep during a write
command. A result that no write takes (the memory was aborted) is withdrawn at
the next ``ra_start``, which is the one exception to the stream rule of
section 1.

The assignments enter a four-stage pipeline, one per cycle, and the verdict of
the last stage is used in the cycle it is formed, so a search without a
feasible assignment ends C(Sr+Sc, Sr) + 3 cycles after ``ra_start``. The
stages are listed in the following table.

.. list-table:: hb_ra search stages
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - kind check, covered spills through the pointers, free rows FR and free
       columns FC
   * - 2
     - row step: first uncovered row spill of each column, the first FC of
       them take a column, the rest of their column groups take rows
   * - 3
     - RU against FR, column spills settled by the row step, first unsettled
       column spill of each row, the first FR - RU of them take a row
   * - 4
     - the other column spills take columns, column count against FC,
       verdict

The two address compares (the columns of the row spills among themselves and
the rows of the column spills among themselves) are made by one bank of
SLOTS(SLOTS-1)/2 comparators. It compares the row-spill columns in the start
cycle, whose results are held for the search, and the column-spill rows in
every later cycle, whose results are first read by stage 3 two cycles after
the start. The collector state does not change during the search, so both
results stay valid for all of it.

When an assignment is feasible, stage 4 gives every spill that takes a line
and the kind of that line. These two vectors are held, and the walk takes the
lowest remaining spill in each cycle and writes its line into the lowest free
EMPTY slot of that kind, so it takes exactly one line per cycle.

2.5 hb_rep
----------

.. list-table:: hb_rep ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rep_start``
     - in
     - 1
     - start a command
   * - ``rep_cmd``
     - in
     - 1
     - ``CMD_CAPTURE`` or ``CMD_WRITE``
   * - ``rep_memory``
     - in
     - MEM_BITS
     - memory index
   * - ``rep_done``
     - out
     - 1
     - command finished (after the update strobe for a write)
   * - ``inuse_row_en``, ``inuse_row_addr``, ``inuse_col_en``,
       ``inuse_col_addr``
     - out
     - as hb_fc
     - the captured segment
   * - ``rep_rows_used``, ``rep_cols_used``, ``rep_unfused``
     - out
     - 4 each
     - enabled row entries, enabled column entries and enabled entries not
       fused, of the captured or written segment
   * - ``s_res_*``
     - in
     - as hb_ra
     - new lines (``s_res_ready`` is an output)
   * - ``ra_unusable_row``, ``ra_unusable_col``
     - in
     - Sr, Sc
     - entries that must not take a new line
   * - ``m_chain_shift``, ``m_chain_si``, ``m_chain_update``
     - out
     - 1 each
     - chain port (registered)
   * - ``s_chain_so``
     - in
     - 1
     - serial output of the last macro
   * - ``s_ring_*``
     - in/out
     - see 2.7
     - ring port for hb_fuse

hb_rep holds the captured segment as one shift register per entry. A capture
shifts the chain bits of the command's memory into the entry they belong to,
and a write turns each address once around while its bits go back into the
chain, so the table is the same after the write. The enables are not turned,
so the counts stay put during a write. The fused bits of all entries are held
in chain order and turned by one entry at the end of every shifted entry.
Every rotation shifts the whole chain, so the fused bit of the entry at the
chain output is always at the head and drives ``s_ring_fused`` without a
selector. A copy of the fused bits of the command's memory is taken whenever a
rotation passes its segment and gives ``rep_unfused``.

2.6 hb_fuse
-----------

.. list-table:: hb_fuse ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``fuse_prog_start``
     - in
     - 1
     - append a block of the unfused entries
   * - ``fuse_abort``
     - in
     - 1
     - stop after the pulse in progress, leave the block uncommitted
   * - ``fuse_read_cycles``
     - in
     - 5
     - read access time for programming and verify, 1 to 16
   * - ``fuse_pulse_cycles``
     - in
     - 16
     - program pulse width, at least 1
   * - ``fuse_prog_done``
     - out
     - 1
     - programming finished
   * - ``fuse_status``
     - out
     - 3
     - ``FST_*`` code of the last programming
   * - ``fuse_headers_used``
     - out
     - 4
     - header words that read non-zero (directory scan)
   * - ``fuse_bits_used``
     - out
     - 13
     - first free data bit address
   * - ``fuse_ready``
     - out
     - 1
     - the reload after reset has finished (level)
   * - ``m_fuse_read``, ``m_fuse_addr``
     - out
     - 1, FUSE_WORD_BITS
     - read request and word address, held for the access time
   * - ``s_fuse_rdata``
     - in
     - 32
     - read data, sampled in the last cycle of the read
   * - ``s_fuse_wait``
     - in
     - 1
     - holds the read or pulse in progress past its count
   * - ``m_fuse_prog``, ``m_fuse_prog_addr``
     - out
     - 1, FUSE_ADDR_BITS
     - program pulse and bit address
   * - ``m_ring_*``
     - in/out
     - see 2.7
     - ring port to hb_rep

hb_fuse is built from the modules in the following table.

.. list-table:: hb_fuse modules
   :header-rows: 1

   * - Module
     - Function
   * - ``hb_fuse``
     - read and window requests, rotation control, ports
   * - ``hb_fuse_reload``
     - directory read and one rotation per header slot after reset
   * - ``hb_fuse_program``
     - scan, measure, header and data pulses, verify, commit
   * - ``hb_fuse_read``
     - read timer with wait, keeps the address of the last word read
   * - ``hb_fuse_pulse``
     - program pulse timer with wait
   * - ``hb_fuse_window``
     - bit position, window end, two-word prefetch and the reload stall
   * - ``hb_fuse_scan``
     - directory and data area scan, published results
   * - ``hb_fuse_header``, ``hb_fuse_berger``
     - header fields and their check
   * - ``hb_fuse_decoder``
     - block decoder for the reload
   * - ``hb_fuse_encoder``
     - entries to add, block length and the bit stream to program

One bit position in ``hb_fuse_window`` serves every phase. It follows the
decoded block during the reload, runs over the new header word and then the
data span while programming, runs over the data span again in the verify, and
finally names the commit bit. Every pulse is issued at that position, and only
while the program window is open and the position is below the window end, so
no pulse can leave the window. The read timer keeps the address of the last
word it read, which is the word counter of the directory scan at reload and of
the full scan before programming. The reload decoder forms each fuse bit in
the shift cycle from the position shown on the ring port.

The read and pulse timers load their count when the access starts and count
down to the last value, where the count stops. The access ends in the first
cycle at the last value with ``s_fuse_wait`` low. The read timer raises
``sample`` in that cycle, which stores the word in the window, and ``done`` one
cycle later. Because the request register is cleared when the access ends and
is set only from a new request, both requests are low for at least one cycle
after every access. The wait comes from a register at the network leaf and
passes one gate before the request registers and the sample enable.

Every sequencer waits for the done or ready of the timer it uses, so a long
access holds it without further logic. Programming is paced, and each data
pulse holds its rotation until the pulse timer is ready again. The verify
rotation is paced too, and it compares a token only while the window holds
the bit at the position. A prefetch read can outlast the verify rotation, so
the verify leaves its data state once the rotation has ended, in the end cycle
or later, and no read is pending.

The reload rotation is not paced and steps in every cycle while the fuse data
keep up. A step requested in cycle t shifts the chain in cycle t+2, so when a
step is requested the decoder can still take the bits of the shift in
progress and of the step already requested, at most two bits each. The window
therefore raises ``stream_ready`` only while six bits from the position are
loaded (the position is at most bit 26 of a loaded word, or both words are
loaded) or the position has reached the window end, and hb_fuse requests a
reload step only with it. A late word stops the steps until it arrives, and
the drain after the rotation waits for the last read. With 16-cycle reads the
prefetch stays far enough ahead that the reload never stalls, which keeps its
length fixed when the wait is low.

2.7 Ring port between hb_fuse and hb_rep
----------------------------------------

hb_fuse moves the chain through hb_rep one bit at a time. It pulses
``ring_start`` with ``ring_mode``, ``ring_set_fused`` and ``ring_update``, then
requests shifts with ``ring_step``. A step requested in cycle t is performed in
cycle t+1, when hb_rep raises ``ring_valid`` and shows the bit leaving the
chain with its position. In that same cycle hb_fuse drives ``ring_in``, which
hb_rep uses as the mode says. hb_fuse may hold ``ring_step`` high in every
cycle, so a rotation runs at one bit per cycle. After the last chain bit hb_rep
performs its own realignment shift and pulses ``ring_done``, and it pulses
``m_chain_update`` first when ``ring_update`` was set.

.. list-table:: Ring port (names as seen at hb_rep, which is the slave)
   :header-rows: 1

   * - Port
     - Dir at hb_rep
     - Width
     - Meaning
   * - ``s_ring_start``
     - in
     - 1
     - start a rotation
   * - ``s_ring_mode``
     - in
     - 2
     - ``RING_READ``, ``RING_LOAD`` or ``RING_MERGE``
   * - ``s_ring_set_fused``
     - in
     - 1
     - set each entry's fused bit from its enable as written back
   * - ``s_ring_update``
     - in
     - 1
     - pulse the update strobe at the end
   * - ``s_ring_step``
     - in
     - 1
     - shift once in the next cycle
   * - ``s_ring_valid``
     - out
     - 1
     - a chain bit is shown this cycle
   * - ``s_ring_bit``
     - out
     - 1
     - the bit leaving the chain
   * - ``s_ring_memory``
     - out
     - MEM_BITS
     - its memory
   * - ``s_ring_entry_row``
     - out
     - 1
     - it belongs to a row entry
   * - ``s_ring_entry``
     - out
     - 3
     - entry index
   * - ``s_ring_enable``
     - out
     - 1
     - it is the entry's enable bit
   * - ``s_ring_fused``
     - out
     - 1
     - the entry's fused bit
   * - ``s_ring_last``
     - out
     - 1
     - last chain bit of the rotation
   * - ``s_ring_in``
     - in
     - 1
     - fuse bit for this position (LOAD and MERGE)
   * - ``s_ring_done``
     - out
     - 1
     - rotation finished and the ring is aligned

hb_fuse names the same ports ``m_ring_*``. A rotation from hb_fuse and a
command from hb_csr never overlap, because hb_csr starts no command before
``fuse_ready`` and starts programming only after the last memory.

2.8 hb_csr
----------

hb_csr drives every ``*_start``, ``*_abort``, ``bist_*`` option,
``cmp_test_only``, ``cmp_log_clear``, ``cmp_flush``, ``fuse_read_cycles`` and
``fuse_pulse_cycles`` and reads every ``*_done`` and status output listed
above. Its sequencer is described in the specification, section 4.

``fuse_read_cycles`` and ``fuse_pulse_cycles`` are the FUSE_TIMING fields as
written, and hb_fuse maps zero and out-of-range values itself. The sequencer
keeps one result entry per memory, laid out as in the following table. STATE
and REASON share one code, which the register file decodes when RESULT is
read.

.. list-table:: Result entry of memory m
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - CODE
     - STATE (0, 1, 2, 4 or 5) with REASON 0, or 8 + REASON for UNREPAIRABLE
   * - 6:4
     - ROWS
     - enabled row entries
   * - 9:7
     - COLS
     - enabled column entries
   * - 13:10
     - UNFUSED
     - enabled entries not yet fused

Only CODE is reset and cleared by START. RESULT reads ROWS, COLS and UNFUSED
as zero while CODE is NOT_RUN, so these bits are written only when the memory
finishes and carry no reset. The test-only verdict of a memory comes from a
flag that is cleared when the memory starts, because the FAILS count of the
session may already have saturated.

The FAILS count and the analysis latency count share one 24-bit counter,
because a test-only session runs no analysis. START clears it and records
TEST_ONLY, and FAILS reads the counter only when that session was test-only.
In other sessions ``bist_last_issue`` loads it with two and it counts to
``ra_done``, saturating at 16 bits, and LATENCY takes its value at
``ra_done``.

Registers whose value is always written before it is read carry no reset.
These are PRDATA, which every setup phase loads, the result line counts, and
the sequencer's flags that are set when a memory or phase begins.
