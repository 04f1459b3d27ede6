=====================================
Hamlet-BISR Interface
=====================================

1. Ports
========

All ports are synchronous to ``clk``. Outputs are driven from registers.
``rst_n`` is a synchronous, active-low reset.

1.1 Clock, reset and status
---------------------------

.. list-table:: Clock, reset and status ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, 450 MHz target
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``ready``
     - out
     - 1
     - the reload after reset has finished
   * - ``irq``
     - out
     - 1
     - interrupt, high while any enabled status bit is set

1.2 APB
-------

The register port is an APB4 slave with 32-bit data and a 12-bit address.

.. list-table:: APB ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_apb_psel``
     - in
     - 1
     - select
   * - ``s_apb_penable``
     - in
     - 1
     - access phase
   * - ``s_apb_pwrite``
     - in
     - 1
     - write
   * - ``s_apb_paddr``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``s_apb_pwdata``
     - in
     - 32
     - write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - write strobes
   * - ``s_apb_pprot``
     - in
     - 3
     - protection, ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - read data
   * - ``s_apb_pready``
     - out
     - 1
     - low during reset, high otherwise (no wait states)
   * - ``s_apb_pslverr``
     - out
     - 1
     - error response

A write takes effect at the clock edge that ends its setup phase, and a read
returns the register values of its setup phase, so the response of the access
phase leaves registers. A write whose access phase is cut by a reset has
already taken effect and is then cleared by the reset. A write with PSTRB
other than 4'b1111 is refused with PSLVERR and has no effect. PPROT is
ignored. An access to an address not listed in section 3 is refused with
PSLVERR, and a refused read returns zero.

1.3 Memory port
---------------

.. list-table:: Memory ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_mem_ce``
     - out
     - MEMORIES
     - chip enable, one per memory
   * - ``m_mem_we``
     - out
     - 1
     - write enable
   * - ``m_mem_addr``
     - out
     - ROW_BITS+4
     - word address {row, mux select}
   * - ``m_mem_wdata``
     - out
     - WORD_BITS
     - write data, low W(m) bits used
   * - ``m_mem_spare_row``
     - out
     - 1
     - spare-row access
   * - ``m_mem_spare_col``
     - out
     - 1
     - spare-column access
   * - ``s_mem_rdata``
     - in
     - MEMORIES x WORD_BITS
     - read data of memory m at ``[m*WORD_BITS +: WORD_BITS]``, two cycles
       after the read
   * - ``m_chain_shift``
     - out
     - 1
     - repair chain shift enable
   * - ``m_chain_si``
     - out
     - 1
     - serial input of memory 0
   * - ``s_chain_so``
     - in
     - 1
     - serial output of memory MEMORIES-1
   * - ``m_chain_update``
     - out
     - 1
     - one-cycle strobe that applies the shifted repair

A macro reads when its chip enable is high and write enable is low, and writes
when both are high. The macro behaviour, including the spare access modes and
the repair, is given in the specification, section 2. Each macro's repair
register shifts on every clock edge with ``m_chain_shift`` high, taking its
serial input into its last bit and presenting its first bit on its serial
output. Section 9.1 of the specification gives the entry layout.

1.4 Fuse port
-------------

.. list-table:: Fuse ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_fuse_read``
     - out
     - 1
     - read request, held for the read access time
   * - ``m_fuse_addr``
     - out
     - FUSE_ADDR_BITS-5
     - word address, stable while ``m_fuse_read`` is high
   * - ``s_fuse_rdata``
     - in
     - 32
     - read data, sampled in the last cycle of the read
   * - ``s_fuse_wait``
     - in
     - 1
     - holds the access in progress while high (``hb_bisr_net`` only)
   * - ``m_fuse_prog``
     - out
     - 1
     - program pulse
   * - ``m_fuse_prog_addr``
     - out
     - FUSE_ADDR_BITS
     - bit address, stable while ``m_fuse_prog`` is high

A read or a pulse ends in the first cycle in which its own count has expired
and ``s_fuse_wait`` is low, and the read data is sampled in that cycle. The
count is READ_CYCLES of FUSE_TIMING for a read (16 during the reload) and
PULSE_CYCLES for a pulse, so an access lasts at least that many cycles and
longer while the wait is high. The address is stable for the whole access.
``m_fuse_read`` and ``m_fuse_prog`` are low for at least one cycle after every
access, reads included, and are never high together. The wait is ignored
while no access is in progress.

A program pulse sets the addressed bit to one when it lasts at least the
array's required pulse width.

``hb_bisr_net`` brings ``s_fuse_wait`` out as a port, placed after
``s_fuse_rdata``, for a controller behind an access network leaf. There the
root times the fuse array, so FUSE_TIMING can be set to its minimum.
``hb_bisr_large`` and ``hb_bisr_small`` tie the wait low and have no such port.

2. Parameters
=============

The build parameters and geometry vectors are listed in
doc/microarchitecture.rst, section 1.1. The two shipped builds are the
wrappers ``hb_bisr_large`` and ``hb_bisr_small``, which fix these default
groups. ``hb_bisr_net`` has the parameters and default group of
``hb_bisr_small`` and differs from it only in the ``s_fuse_wait`` port. The formal build ``hb_bisr_formal`` has two memories of 8 rows, CM 2,
W 4, two spare rows and two spare columns, with memory 0 interleaved.

.. list-table:: Default group of the large build
   :header-rows: 1

   * - Memory
     - Rows
     - CM
     - W
     - Interleave
     - Sr(m)
     - Sc(m)
   * - 0
     - 1024
     - 16
     - 64
     - yes
     - 5
     - 5
   * - 1
     - 512
     - 8
     - 72
     - no
     - 5
     - 5
   * - 2
     - 256
     - 4
     - 128
     - yes
     - 4
     - 3
   * - 3
     - 1024
     - 2
     - 32
     - no
     - 0
     - 5
   * - 4 to 15
     - 64 x (m mod 4 + 1)
     - 2, 4, 8, 16 by m mod 4
     - 8 x (m mod 3 + 1)
     - m odd
     - 5 - (m mod 2)
     - 5 - (m mod 3)

.. list-table:: Default group of the small build
   :header-rows: 1

   * - Memory
     - Rows
     - CM
     - W
     - Interleave
     - Sr(m)
     - Sc(m)
   * - 0
     - 512
     - 8
     - 64
     - yes
     - 3
     - 3
   * - 1
     - 256
     - 4
     - 40
     - no
     - 2
     - 3
   * - 2
     - 128
     - 2
     - 16
     - yes
     - 3
     - 1
   * - 3
     - 64
     - 16
     - 8
     - no
     - 0
     - 3

3. Registers
============

The register map is listed below. Offsets are byte offsets. The C header
``sw/hb_bisr_regs.h`` carries the same offsets, masks and shifts.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - CTRL
     - RW, W1P
     - session control
   * - 0x004
     - MEM_MASK
     - RW
     - enabled memories
   * - 0x008
     - OPTIONS
     - RW
     - address order and background
   * - 0x00C
     - STATUS
     - RO
     - session status
   * - 0x010
     - IRQ_STATUS
     - W1C
     - interrupt status
   * - 0x014
     - IRQ_ENABLE
     - RW
     - interrupt enable
   * - 0x018
     - FUSE_TIMING
     - RW
     - fuse read access time and pulse width
   * - 0x01C
     - FUSE_STATUS
     - RO
     - fuse directory and programming status
   * - 0x020
     - LATENCY
     - RO
     - analysis latency of the last analyzed memory
   * - 0x024
     - STALLS
     - RO
     - stall cycles of the session
   * - 0x028
     - FAILS
     - RO
     - failing array words of the session in test-only mode
   * - 0x040 + 4m
     - RESULT[m]
     - RO
     - result of memory m
   * - 0x100 + 4e
     - MCODE[e]
     - RW
     - march element e, e = 0 to 15

RESULT exists for m below MEMORIES. START returns every RESULT to NOT_RUN,
including those of memories that are not enabled. HEADERS and BITS_USED of
FUSE_STATUS come from the last directory read: the one at the start of fuse
programming, or the reload's, which takes BITS_USED from the ends of the valid
headers. The fields of each register follow. Bits not listed read zero and
ignore writes.

.. list-table:: CTRL (0x000)
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - START
     - W1P
     - 0
     - start a session; reads 0
   * - 1
     - ABORT
     - W1P
     - 0
     - abort the session; reads 0
   * - 2
     - TEST_ONLY
     - RW
     - 0
     - 1 count failing words only
   * - 3
     - FUSE_PROG
     - RW
     - 0
     - 1 program the fuses at the end of the session

.. list-table:: MEM_MASK (0x004)
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - MEMORIES-1:0
     - MASK
     - RW
     - all ones
     - bit m enables memory m

.. list-table:: OPTIONS (0x008)
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - ORDER
     - RW
     - 0
     - 0 row-fast, 1 column-fast
   * - 2:1
     - BACKGROUND
     - RW
     - 0
     - 0 solid, 1 checkerboard, 2 row stripe, 3 column stripe

.. list-table:: STATUS (0x00C)
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - BUSY
     - RO
     - 0
     - a session is running
   * - 1
     - DONE
     - RO
     - 0
     - the last session has ended; cleared by START
   * - 2
     - ERROR
     - RO
     - 0
     - the last session had an unrepairable memory, was aborted, or ended
       with a fuse verify or full status; cleared by START (a FAILED memory
       in test-only mode does not set it)
   * - 3
     - READY
     - RO
     - 0
     - the reload has finished
   * - 6:4
     - PHASE
     - RO
     - 0
     - 0 idle, 1 capture, 2 spare test, 3 seeding, 4 array test, 5 analysis,
       6 write, 7 fuse programming (it may read 0 for a few cycles after
       START and keeps its last value between memories)
   * - 11:8
     - MEMORY
     - RO
     - 0
     - memory in progress

.. list-table:: IRQ_STATUS (0x010) and IRQ_ENABLE (0x014)
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Description
   * - 0
     - DONE
     - 0
     - a session ended
   * - 1
     - ERROR
     - 0
     - a session ended with ERROR
   * - 2
     - REFUSED
     - 0
     - a START was refused (busy or reload not finished)
   * - 3
     - READY
     - 0
     - the reload finished

.. list-table:: FUSE_TIMING (0x018)
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 4:0
     - READ_CYCLES
     - RW
     - 16
     - read access time in cycles for programming and verify, 1 to 16
       (0 and values above 16 are taken as 16)
   * - 31:16
     - PULSE_CYCLES
     - RW
     - 64
     - program pulse width in cycles (0 is taken as 1)

.. list-table:: FUSE_STATUS (0x01C)
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 2:0
     - PROG
     - RO
     - 0
     - 0 none, 1 committed, 2 nothing to add, 3 verify error, 4 full,
       5 aborted
   * - 7:4
     - HEADERS
     - RO
     - 0
     - header words in use, from the last directory scan
   * - 20:8
     - BITS_USED
     - RO
     - 0
     - first free data bit, from the last directory scan

.. list-table:: RESULT[m] (0x040 + 4m)
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 2:0
     - STATE
     - RO
     - 0
     - 0 not run, 1 pass, 2 repaired, 3 unrepairable, 4 aborted, 5 failed
   * - 6:4
     - REASON
     - RO
     - 0
     - 1 overflow, 2 exhausted, 3 in use, 4 bad spare in use, 5 no solution
   * - 10:8
     - ROWS
     - RO
     - 0
     - enabled row entries after the session
   * - 14:12
     - COLS
     - RO
     - 0
     - enabled column entries after the session
   * - 19:16
     - UNFUSED
     - RO
     - 0
     - enabled entries not yet fused, taken after the memory's write and
       before fuse programming

.. list-table:: FAILS (0x028), LATENCY (0x020), STALLS (0x024)
   :header-rows: 1

   * - Register
     - Bits
     - Reset
     - Description
   * - FAILS
     - 23:0
     - 0
     - failing array words of every enabled memory in test-only mode,
       saturating at 2^24 - 1 and cleared by START
   * - LATENCY
     - 15:0
     - 0
     - cycles from the last array operation to the analysis result
   * - STALLS
     - 31:0
     - 0
     - cycles an operation was held by the stall, saturating; cleared by
       START

.. list-table:: MCODE[e] (0x100 + 4e)
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - DOWN
     - RW
     - March C-
     - 1 descending addresses
   * - 3:1
     - COUNT
     - RW
     - March C-
     - operations, 1 to 6 (0 ends the program, 7 is taken as 6)
   * - 4 + 2k
     - WRITE_k
     - RW
     - March C-
     - operation k writes (else reads)
   * - 5 + 2k
     - INVERT_k
     - RW
     - March C-
     - operation k uses the inverted background

The reset values of MCODE[0] to MCODE[5] are 0x0012, 0x00C4, 0x0064,
0x00C5, 0x0065 and 0x0002, and MCODE[6] to MCODE[15] reset to zero.

4. Meeting requests
===================

Where two requests meet on one register or resource the outcome is fixed as
follows.

.. list-table:: Outcomes
   :header-rows: 1

   * - Case
     - Outcome
   * - START while BUSY
     - refused, IRQ_STATUS.REFUSED set, the running session continues
   * - START before READY
     - refused, IRQ_STATUS.REFUSED set
   * - ABORT before READY, or while idle
     - no effect
   * - START and ABORT in one write
     - ABORT is ignored and START is handled as above
   * - ABORT whose access phase falls in the last busy cycle
     - the session ends normally, ABORT has no effect
   * - ABORT during the write step (PHASE 6) or fuse programming
     - the write completes with its normal result, programming stops after
       the pulse in progress, and STATUS.ERROR is set
   * - W1C clear whose setup phase is the cycle of a new event on the same
       IRQ_STATUS bit
     - the bit stays set
   * - Write to MCODE, OPTIONS or MEM_MASK while BUSY
     - refused with PSLVERR, no effect
   * - Write to CTRL while BUSY that changes TEST_ONLY or FUSE_PROG
     - refused with PSLVERR, no effect
   * - Write to CTRL while BUSY that keeps TEST_ONLY and FUSE_PROG
     - accepted, so ABORT can be sent
   * - Write to FUSE_TIMING while BUSY
     - refused with PSLVERR, no effect
   * - Write to a read-only register
     - refused with PSLVERR, no effect
   * - Read of any register while BUSY
     - completes, returns the current value
