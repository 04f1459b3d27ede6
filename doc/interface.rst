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
     - low during reset and in the first cycle after it, high otherwise
   * - ``s_apb_pslverr``
     - out
     - 1
     - error response

A write takes effect at the clock edge that ends its setup phase, and a read
returns the register values of its setup phase, so the response of the access
phase leaves registers. A write whose access phase is cut by a reset has
already taken effect and is then cleared by the reset. An access phase that
the host holds across a reset is served as a new access. A write then takes
effect again, and the access completes in the second cycle after reset. A
write with PSTRB other than 4'b1111 is refused with PSLVERR and has no effect.
PPROT is ignored. An access to an address not listed in section 3 is refused
with PSLVERR, and a refused read returns zero.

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
headers and reads 32 x FUSE_BLOCKS when no header is valid. The fields of each
register follow. Bits not listed read zero and ignore writes.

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
       6 write, 7 fuse programming. It may read 0 for a few cycles after
       START. Between memories it keeps its last value while MEMORY already
       names the next memory, so PHASE 6 marks the write of memory m only
       when read after the analysis of memory m.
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

READ_CYCLES and PULSE_CYCLES read back as written. The clamp of both fields
is applied when an access starts.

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
     - enabled row entries after the session, 0 in test-only mode
   * - 14:12
     - COLS
     - RO
     - 0
     - enabled column entries after the session, 0 in test-only mode
   * - 19:16
     - UNFUSED
     - RO
     - 0
     - enabled entries not yet fused, taken after the memory's write and
       before fuse programming, 0 in test-only mode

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
     - cycles from the last array operation to the analysis result of the
       last timed memory (specification, section 8.4). It reads 0 until a
       memory has been timed after reset, and START does not clear it.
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

5. Access network
=================

The access network connects many controllers to one host port and one fuse
box (``doc/network.rst``). This section gives what is seen at its ports and
registers. Every port is synchronous to ``clk``, ``rst_n`` is the network's
synchronous, active-low reset, and every output is driven from a register.

5.1 Root ports
--------------

The root's ports are listed in this table. The host port follows the
controller's APB conventions of section 1.2 with a 20-bit address, except
that the root decodes bits 1:0 of its own register offsets (section 5.4).

.. list-table:: hb_tan_root ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``irq``
     - out
     - 1
     - high while any enabled IRQ_STATUS bit is set
   * - ``ready``
     - out
     - 1
     - AND of the ready outputs of every controller
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1 each
     - host APB4 control
   * - ``s_apb_paddr``
     - in
     - 20
     - bits 19:12 identifier, bits 11:0 register offset
   * - ``s_apb_pwdata``, ``s_apb_pstrb``, ``s_apb_pprot``
     - in
     - 32, 4, 3
     - write data, strobes, protection (ignored)
   * - ``s_apb_prdata``, ``s_apb_pready``, ``s_apb_pslverr``
     - out
     - 32, 1, 1
     - read data, ready (low in reset and while an access waits for the
       network), error
   * - ``m_dn_valid``, ``m_dn_flit``
     - out
     - 1, 8
     - down link to the first hub
   * - ``m_up_valid``, ``m_up_flit``
     - in
     - 1, 8
     - up link from the first hub
   * - ``m_up_credit``
     - out
     - 2
     - credit pulses, bit 0 request class, bit 1 response class
   * - ``m_irq``, ``m_ready``
     - in
     - 1, 1
     - sidebands from the first hub
   * - ``m_fuse_read``
     - out
     - 1
     - fuse box read, held READ_CYCLES cycles
   * - ``m_fuse_addr``
     - out
     - log2(FUSE_BOX_BITS)-5
     - word address, stable while ``m_fuse_read`` is high
   * - ``s_fuse_rdata``
     - in
     - 32
     - read data, sampled in the last cycle of a read
   * - ``m_fuse_prog``
     - out
     - 1
     - program pulse, held PULSE_CYCLES cycles
   * - ``m_fuse_prog_addr``
     - out
     - log2(FUSE_BOX_BITS)
     - bit address, stable while ``m_fuse_prog`` is high

The root's parameters are listed in this table.

.. list-table:: hb_tan_root parameters
   :header-rows: 1

   * - Parameter
     - Range
     - Description
   * - ``LEAVES``
     - 1 to 254
     - leaf count, leaves numbered 0 to LEAVES-1
   * - ``FUSE_BOX_BITS``
     - power of two, 64 to 65,536
     - fuse box size in bits
   * - ``WIN_BASE``, ``WIN_SIZE``
     - LEAVES x 32 bits each
     - window of leaf i at ``[i*32 +: 32]``, in bits, multiples of 32,
       inside the fuse box
   * - ``READ_CYCLES_RESET``
     - 1 to 16
     - reset value of FUSE_TIMING.READ_CYCLES
   * - ``PULSE_CYCLES_RESET``
     - 1 to 65,535
     - reset value of FUSE_TIMING.PULSE_CYCLES

5.2 Hub and link ports
----------------------

A hub has one parent port and PORTS child ports. Its ports are listed in
this table. Child port p occupies bits ``[p*W +: W]`` of a vector whose
element is W bits wide.

.. list-table:: hb_tan_hub ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_dn_valid``, ``s_dn_flit``
     - in
     - 1, 8
     - down link from the parent
   * - ``s_up_valid``, ``s_up_flit``
     - out
     - 1, 8
     - up link to the parent
   * - ``s_up_credit``
     - in
     - 2
     - credit pulses from the parent
   * - ``s_irq``, ``s_ready``
     - out
     - 1, 1
     - OR of the children's irq, AND of their ready
   * - ``m_dn_valid``, ``m_dn_flit``
     - out
     - PORTS, 8 PORTS
     - down links to the children
   * - ``m_up_valid``, ``m_up_flit``
     - in
     - PORTS, 8 PORTS
     - up links from the children
   * - ``m_up_credit``
     - out
     - 2 PORTS
     - credit pulses to the children
   * - ``m_irq``, ``m_ready``
     - in
     - PORTS each
     - sidebands from the children

The hub's parameters are ``PORTS`` (2 to 8) and ``PORT_LOW`` and
``PORT_HIGH`` (8 bits per port), the identifier range of each child port.
The link ends ``hb_tan_link_parent`` and ``hb_tan_link_child`` carry the
same link signals as the hub's child and parent ports.

5.3 Leaf ports
--------------

The leaf's ports are listed in this table. Its parameters are ``LEAF_ID``
(0 to 253) and ``FUSE_ADDR_BITS``, the width of its controller's fuse bit
address.

.. list-table:: hb_tan_leaf ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_dn_valid``, ``s_dn_flit``, ``s_up_valid``, ``s_up_flit``,
       ``s_up_credit``, ``s_irq``, ``s_ready``
     - 
     - 
     - link to the parent, as the hub's parent port
   * - ``ctrl_rst_n``
     - in
     - 1
     - the controller's reset, observed only
   * - ``ctrl_irq``, ``ctrl_ready``
     - in
     - 1, 1
     - the controller's irq and ready
   * - ``m_apb_psel``, ``m_apb_penable``, ``m_apb_pwrite``
     - out
     - 1 each
     - APB4 master to the controller
   * - ``m_apb_paddr``
     - out
     - 12
     - register offset
   * - ``m_apb_pwdata``, ``m_apb_pstrb``, ``m_apb_pprot``
     - out
     - 32, 4, 3
     - write data, strobes (zero for a read), protection (zero)
   * - ``m_apb_prdata``, ``m_apb_pready``, ``m_apb_pslverr``
     - in
     - 32, 1, 1
     - read data, ready, error
   * - ``s_fuse_read``
     - in
     - 1
     - the controller's ``m_fuse_read``
   * - ``s_fuse_addr``
     - in
     - FUSE_ADDR_BITS-5
     - word address
   * - ``s_fuse_rdata``
     - out
     - 32
     - read data, valid while ``s_fuse_wait`` is low
   * - ``s_fuse_prog``
     - in
     - 1
     - the controller's ``m_fuse_prog``
   * - ``s_fuse_prog_addr``
     - in
     - FUSE_ADDR_BITS
     - bit address
   * - ``s_fuse_wait``
     - out
     - 1
     - high except while a response is presented, high in reset

5.4 Root registers
------------------

The root's registers answer identifier 255. Their map is listed in this table,
and ``sw/hb_tan_regs.h`` carries the same offsets and fields. An offset whose
bits 1:0 are not zero is refused. A write needs PSTRB 4'b1111. A write with
other strobes, a write to a read-only register and an access to an offset not
listed are refused with PSLVERR and have no effect, and a refused read returns
zero.

.. list-table:: Root register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - LEAVES
     - RO
     - LEAVES
     - 7:0 leaf count
   * - 0x004
     - FUSE_BITS
     - RO
     - FUSE_BOX_BITS
     - 31:0 fuse box size in bits
   * - 0x008
     - FUSE_TIMING
     - RW
     - parameters
     - 4:0 READ_CYCLES, 1 to 16 (0 and values above 16 are taken as 16);
       31:16 PULSE_CYCLES (0 is taken as 1). A write takes effect at the next
       access.
   * - 0x00C
     - FUSE_READS
     - RO
     - 0
     - 31:0 reads performed, saturating
   * - 0x010
     - FUSE_PULSES
     - RO
     - 0
     - 31:0 pulses performed, saturating
   * - 0x014
     - REFUSED
     - RO
     - 0
     - 31:0 fuse requests refused, saturating
   * - 0x018
     - REFUSED_ID
     - RO
     - 0
     - 7:0 identifier of the last refused request
   * - 0x01C
     - IRQ_STATUS
     - W1C, RO
     - 0
     - 0 REFUSED (W1C, set by a refusal); 1 LEAF (RO, OR of the
       controllers' irq)
   * - 0x020
     - IRQ_ENABLE
     - RW
     - 0
     - 1:0 enables of the IRQ_STATUS bits
   * - 0x024
     - READY
     - RO
     - none
     - 0 AND of the controllers' ready

5.5 Meeting requests
--------------------

Where two requests meet on one resource of the network the outcome is fixed
as this table gives.

.. list-table:: Network outcomes
   :header-rows: 1

   * - Case
     - Outcome
   * - Fuse requests of two leaves
     - served one at a time in the order in which they reach the root, each
       hub choosing round robin at packet boundaries; each leaf gets exactly
       one FUSE_RSP
   * - Broadcast write while fuse traffic flows
     - the REG_REQ and FUSE_RSP packets alternate at the root's down sender,
       REG_RSP and FUSE_REQ packets alternate at every hub, and neither waits
       for the other to finish
   * - Controller reset with a fuse request in flight
     - the root completes the access, the leaf discards the response and
       starts no new request before it has arrived
   * - Controller reset with a register access in flight
     - the leaf ends the transfer, PSLVERR to the host
   * - Host access held across a network reset
     - completed with PSLVERR in the second cycle after reset and never
       resent; a write may have taken effect once
   * - Refusal in the same cycle as a W1C clear of IRQ_STATUS.REFUSED
     - the bit stays set
   * - Write to FUSE_TIMING during a fuse access
     - the access in progress keeps its timing, the next one uses the new
       values
   * - Network reset during a pulse
     - the pulse is cut; the leaf sends the held request again after reset

6. Scrub engine
===============

The scrub engine ``hb_scrub`` maintains a group of memories in mission mode
(``doc/scrub.rst``). This section gives what is seen at its ports and
registers. Every port is synchronous to ``clk``, and ``rst_n`` is the engine's
own synchronous, active-low reset.

6.1 Ports
---------

The clock, reset, interrupt and APB ports are listed in this table. The APB
port follows the controller's conventions of section 1.2 with two
differences: PSTRB is ignored and every write is a full-word write, and a
write to a read-only register is ignored without an error.

.. list-table:: hb_scrub clock, reset and APB ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, the controller's
   * - ``rst_n``
     - in
     - 1
     - synchronous reset of the engine, active low
   * - ``irq``
     - out
     - 1
     - high while any enabled IRQ_STATUS bit is set
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``s_apb_paddr``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``s_apb_pwdata``
     - in
     - 32
     - write data
   * - ``s_apb_pstrb``, ``s_apb_pprot``
     - in
     - 4, 3
     - ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - read data
   * - ``s_apb_pready``
     - out
     - 1
     - low during reset and in the first cycle after it, high otherwise
   * - ``s_apb_pslverr``
     - out
     - 1
     - error response

The functional and macro ports are listed in this table. Memory m's slice of
a vector port is ``[m*ADDR_BITS +: ADDR_BITS]`` for an address,
``[m*WORD_BITS +: WORD_BITS]`` for data and bit m for a one-bit signal. Data
uses the low W(m) bits of its slice. Unlike the controller's, the engine's
macro port has its own write enable, address, data and spare access modes for
every memory.

.. list-table:: hb_scrub functional and macro ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_fn_ce``
     - in
     - MEMORIES
     - functional chip enable
   * - ``s_fn_we``
     - in
     - MEMORIES
     - functional write enable
   * - ``s_fn_addr``
     - in
     - MEMORIES x ADDR_BITS
     - word address {row, mux select}
   * - ``s_fn_wdata``
     - in
     - MEMORIES x WORD_BITS
     - write data
   * - ``s_fn_ready``
     - out
     - MEMORIES
     - an access is taken in a cycle with ``s_fn_ce`` and ``s_fn_ready``
       high (from a flop, high in and after reset)
   * - ``s_fn_rdata``
     - out
     - MEMORIES x WORD_BITS
     - read data, wires from ``s_mem_rdata``, two cycles after the read
   * - ``m_mem_ce``, ``m_mem_we``
     - out
     - MEMORIES each
     - macro chip enable and write enable
   * - ``m_mem_addr``
     - out
     - MEMORIES x ADDR_BITS
     - macro word address
   * - ``m_mem_wdata``
     - out
     - MEMORIES x WORD_BITS
     - macro write data
   * - ``m_mem_spare_row``, ``m_mem_spare_col``
     - out
     - MEMORIES each
     - spare-row and spare-column access, low on a functional access
   * - ``s_mem_rdata``
     - in
     - MEMORIES x WORD_BITS
     - macro read data, two cycles after the read

The macro port is combinational. It carries the functional inputs through one
multiplexer level in a cycle with a functional access, and the engine's
access otherwise, and ``s_fn_rdata`` is wired from ``s_mem_rdata``. Every
other output of the engine leaves a flop, gated with ``rst_n`` where it must
be idle in the first cycle of a reset (``s_fn_ready`` is forced high, and
``s_apb_pready``, ``m_chain_shift``, ``m_chain_update`` and
``m_chain_request`` are forced low). ``m_chain_shift`` and
``m_chain_update`` are also gated with ``s_chain_grant``.

The event and chain ports are listed in this table. The chain signals are the
controller's (section 1.3) with the request and grant added.

.. list-table:: hb_scrub event and chain ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_event_valid``
     - in
     - 1
     - a functional decoder corrected an error, taken in every cycle
   * - ``s_event_memory``
     - in
     - MEM_BITS
     - memory of the event
   * - ``s_event_addr``
     - in
     - ADDR_BITS
     - word address of the event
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
   * - ``m_chain_request``
     - out
     - 1
     - the engine holds the chain, from a flop
   * - ``s_chain_grant``
     - in
     - 1
     - the engine may shift, tied high when the engine is alone

6.2 Parameters and builds
-------------------------

The parameters of ``hb_scrub`` are those of the controller, packed the same
way, and two queue depths. They are listed in this table.

.. list-table:: hb_scrub parameters
   :header-rows: 1

   * - Parameter
     - Width
     - Description
   * - ``SPARE_ROWS``, ``SPARE_COLS``
     - integer
     - build maximum Sr and Sc, 1 to 5
   * - ``MEMORIES``
     - integer
     - memories in the group, 1 to 16
   * - ``ROW_BITS``, ``COL_BITS``
     - integer
     - R and C, at most 10
   * - ``WORD_BITS``
     - integer
     - widest word, at most 128
   * - ``MEM_ROWS``
     - MEMORIES x 16
     - rows of memory m at ``[16m +: 16]``
   * - ``MEM_MUX_LOG2``
     - MEMORIES x 4
     - log2 CM(m) at ``[4m +: 4]``
   * - ``MEM_WIDTH``
     - MEMORIES x 8
     - W(m), the full codeword width, at ``[8m +: 8]``
   * - ``MEM_INTERLEAVE``
     - MEMORIES
     - bit m set for bit interleave
   * - ``MEM_SPARE_ROWS``, ``MEM_SPARE_COLS``
     - MEMORIES x 4
     - Sr(m) and Sc(m) at ``[4m +: 4]``
   * - ``EVENT_DEPTH``
     - integer
     - event queue entries, 4
   * - ``LOG_DEPTH``
     - integer
     - log entries, 8

MEM_BITS is clog2(MEMORIES), or 1 when MEMORIES is 1. ADDR_BITS is
ROW_BITS + 4. ``hb_scrub_large`` and ``hb_scrub_small`` fix the parameters
and default groups of ``hb_bisr_large`` and ``hb_bisr_small`` (section 2).
``hb_scrub_formal`` has one memory of 4 rows, CM 2 and W 4, not interleaved,
with Sr(0) = 1, Sc(0) = 2 and R = C = 3.

6.3 Registers
-------------

The register map is listed in this table. Offsets are byte offsets, and
``sw/hb_scr_regs.h`` carries the same offsets, masks, shifts and codes. Bits
not listed read zero and ignore writes. A write to a read-only register is
ignored without an error. An access to an offset not listed, including
BAD_SPARES of a memory at or above MEMORIES, is refused with PSLVERR, and a
refused read returns zero.

.. list-table:: Scrub engine register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ID
     - RO
     - 0x48425331
   * - 0x004
     - CTRL
     - RW, W1P
     - enables and commands
   * - 0x008
     - STATUS
     - RO
     - walk, repair and chain status
   * - 0x00C
     - RATE
     - RW
     - idle cycles after every scrub read
   * - 0x010
     - STEAL
     - RW
     - starvation guard threshold
   * - 0x014
     - MEM_ENABLE
     - RW
     - memories walked
   * - 0x018
     - IRQ_STATUS
     - W1C
     - interrupt status
   * - 0x01C
     - IRQ_ENABLE
     - RW
     - interrupt enable
   * - 0x020
     - LOG_DATA
     - RO
     - oldest log entry, removed by the read
   * - 0x024
     - LOG_COUNT
     - RO
     - log entries held
   * - 0x028
     - REPAIR_REQ
     - RW
     - software repair request
   * - 0x02C
     - REPAIR_RESULT
     - RO
     - result of the last repair
   * - 0x030 to 0x050
     - counters
     - RO
     - event counters, listed below
   * - 0x054
     - WALK_POSITION
     - RO
     - next walk read
   * - 0x080 + 4m
     - BAD_SPARES[m]
     - RO
     - spares of memory m marked bad

The fields of the control registers are listed in this table.

.. list-table:: CTRL (0x004), RATE (0x00C), STEAL (0x010), MEM_ENABLE (0x014)
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - CTRL
     - 0
     - SCRUB_EN
     - RW
     - 0
     - 1 walks the memories and serves events
   * - CTRL
     - 1
     - REPAIR_EN
     - RW
     - 0
     - 1 repairs hard cells and accepts software requests, 0 aborts a
       running repair
   * - CTRL
     - 2
     - INIT_CHAIN
     - W1P
     - 0
     - 1 runs a zero rotation and an update; reads 0
   * - CTRL
     - 3
     - CLEAR
     - W1P
     - 0
     - 1 zeroes every counter; reads 0
   * - RATE
     - 15:0
     - RATE
     - RW
     - 0
     - cycles without a scrub read after each one
   * - STEAL
     - 15:0
     - STEAL
     - RW
     - 64
     - unserved cycles before the guard lowers ready for one cycle; 0 off
   * - MEM_ENABLE
     - MEMORIES-1:0
     - ENABLE
     - RW
     - all ones
     - bit m lets the walk read memory m

The fields of STATUS are listed in this table. Every field resets to 0.

.. list-table:: STATUS (0x008)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - WALK_ACTIVE
     - SCRUB_EN is set and MEM_ENABLE is not zero
   * - 1
     - REPAIR_BUSY
     - a repair runs (INIT_CHAIN excluded)
   * - 2
     - CHAIN_REQUEST
     - ``m_chain_request``
   * - 3
     - CHAIN_GRANT
     - ``s_chain_grant``
   * - 4
     - INIT_BUSY
     - INIT_CHAIN was written and has not ended
   * - 5
     - SW_PENDING
     - a software request waits or runs
   * - 6
     - LOG_NONEMPTY
     - the log holds an entry
   * - 11:8
     - PHASE
     - 0 idle, 1 request, 2 capture, 3 decide, 4 test, 5 copy, 6 window,
       7 check, 8 restore, 9 init
   * - 15:12
     - REPAIR_MEMORY
     - memory of the running or last repair

The interrupt bits are listed in this table. IRQ_STATUS is W1C and
IRQ_ENABLE is RW, and both reset to 0. A bit is set by its event, and a
clear in the same cycle as a new event leaves it set. ``irq`` is a flop that
changes in the same cycle as the status and enable bits.

.. list-table:: IRQ_STATUS (0x018) and IRQ_ENABLE (0x01C)
   :header-rows: 1

   * - Bit
     - Field
     - Set by
   * - 0
     - UNCORR
     - an uncorrectable word, from a scrub, reread or copy read
   * - 1
     - HARD
     - a hard cell
   * - 2
     - REPAIRED
     - a repair ended REPAIRED
   * - 3
     - REPAIR_FAIL
     - a repair ended NO_SPARE, REFUSED or ABORTED
   * - 4
     - DROP
     - an event or a log entry was dropped
   * - 5
     - PASS
     - the walk ended a pass
   * - 6
     - INIT_DONE
     - INIT_CHAIN ended
   * - 7
     - SPARE_BAD
     - a spare failed its test

The fields of LOG_DATA, LOG_COUNT, REPAIR_REQ, REPAIR_RESULT, WALK_POSITION
and BAD_SPARES are listed in this table.

.. list-table:: Log, repair, walk position and bad-spare registers
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - LOG_DATA
     - 31:0
     - ENTRY
     - RO
     - 0
     - oldest entry (section 6.4), removed by the read, 0 when empty
   * - LOG_COUNT
     - 7:0
     - COUNT
     - RO
     - 0
     - entries held, 0 to LOG_DEPTH
   * - REPAIR_REQ
     - 3:0
     - MEMORY
     - RW
     - 0
     - memory of the request
   * - REPAIR_REQ
     - 4
     - COLUMN
     - RW
     - 0
     - 1 column, 0 row
   * - REPAIR_REQ
     - 25:16
     - LINE
     - RW
     - 0
     - row, or physical column
   * - REPAIR_REQ
     - 31
     - GO
     - W1P
     - 0
     - 1 requests the repair, reads 1 while it waits or runs. A write to
       REPAIR_REQ while GO reads 1 is ignored.
   * - REPAIR_RESULT
     - 3:0
     - RESULT
     - RO
     - 0
     - 0 none, 1 repaired, 2 no spare, 3 refused, 4 aborted. The other
       fields give the line of the repair. For a hard cell without a spare
       they give the line of the kind that step 2 or 3 of the last decision
       fixed or preferred (specification, section 6.2), not the fallback
       kind, and the row of a crossing cell.
   * - REPAIR_RESULT
     - 7:4
     - MEMORY
     - RO
     - 0
     - memory repaired
   * - REPAIR_RESULT
     - 8
     - COLUMN
     - RO
     - 0
     - 1 column kind
   * - REPAIR_RESULT
     - 11:9
     - ENTRY
     - RO
     - 0
     - entry of the last spare chosen, 0 when none was chosen. A repair that
       ended REPAIRED gives the entry it enabled, and one that ended NO_SPARE
       after a failed test gives the last spare that failed, whose kind can
       differ from COLUMN.
   * - REPAIR_RESULT
     - 25:16
     - LINE
     - RO
     - 0
     - line repaired
   * - REPAIR_RESULT
     - 31
     - CHECK_FAIL
     - RO
     - 0
     - the check read after the update was not CLEAN
   * - WALK_POSITION
     - 3:0
     - MEMORY
     - RO
     - 0
     - memory of the next walk read
   * - WALK_POSITION
     - 31:16
     - ADDRESS
     - RO
     - 0
     - word address {row, mux select} of the next walk read
   * - BAD_SPARES[m]
     - 4:0
     - ROWS
     - RO
     - 0
     - bit i: spare row i marked bad
   * - BAD_SPARES[m]
     - 12:8
     - COLUMNS
     - RO
     - 0
     - bit j: spare column j marked bad

The counters are listed in this table. Each is 16 bits in bits 15:0,
saturates at 65,535, resets to 0 and is zeroed by CTRL.CLEAR.

.. list-table:: Counters
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x030
     - SOFT_COUNT
     - soft errors
   * - 0x034
     - HARD_COUNT
     - hard cells
   * - 0x038
     - UNCORR_COUNT
     - uncorrectable words
   * - 0x03C
     - REPAIR_COUNT
     - repairs that ended REPAIRED
   * - 0x040
     - CANCEL_COUNT
     - fixes and classifications cancelled by functional writes
   * - 0x044
     - FIX_DROP_COUNT
     - corrected words dropped with both fix slots busy
   * - 0x048
     - EVENT_DROP_COUNT
     - events dropped
   * - 0x04C
     - LOG_DROP_COUNT
     - log entries dropped
   * - 0x050
     - PASS_COUNT
     - passes of the walk

6.4 Log entry
-------------

A log entry is 32 bits. Its fields are listed in this table.

.. list-table:: Log entry fields
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 31:28
     - TYPE
     - entry type
   * - 27:24
     - MEMORY
     - memory
   * - 23:14
     - ROW
     - row, zero-extended
   * - 13:4
     - COLUMN
     - physical column, zero-extended, or the mux select in bits 3:0
   * - 3:0
     - DETAIL
     - flags of the type

The entry types are listed in this table. The specification gives when each
is written (``doc/scrub.rst``, sections 4 to 6).

.. list-table:: Log entry types
   :header-rows: 1

   * - TYPE
     - Name
     - ROW and COLUMN
     - DETAIL
   * - 0
     - SOFT
     - row, physical column
     - [0] found by an event read
   * - 1
     - HARD
     - row, physical column
     - [0] found by an event read
   * - 2
     - UNCORR
     - row, mux select in COLUMN[3:0]
     - [0] found by an event read, [1] found by a copy read
   * - 3
     - REPAIR
     - the line in ROW for a row or in COLUMN for a column, the other zero
     - [3] column, [2:0] entry
   * - 4
     - NO_SPARE
     - row and column of the cell, or the line of a software request with
       the other field zero
     - [3] column wanted, as REPAIR_RESULT.COLUMN (section 6.3), [2]
       crossing cell, [1] software request
   * - 5
     - SPARE_BAD
     - the line being repaired
     - [3] column, [2:0] entry of the failed spare
   * - 6
     - REFUSED
     - the requested line
     - [3] column, [2:0] reason: 1 entry exists, 2 repair off, 3 out of
       range
   * - 7
     - ABORT
     - the line being repaired, or the row and column of the hard cell when
       the repair aborts before its kind is chosen
     - [3] column (0 before the kind is chosen), [2:0] reason: 1 copy read
       uncorrectable, 2 repair off, 3 grant lost
   * - 8
     - CHECK_FAIL
     - row of the target word, mux select in COLUMN[3:0]
     - [1:0] class of the check read

6.5 Meeting requests
--------------------

Where two requests meet on one word, line or resource of the engine, the
outcome is fixed as this table gives. A functional access is always taken
ahead of an engine access to the same memory.

.. list-table:: Scrub engine outcomes
   :header-rows: 1

   * - Case
     - Outcome
   * - Functional write to a word after its scrub read and before its
       write-back
     - the write-back is not made, CANCEL_COUNT counts it, the word holds
       the functional data
   * - Functional write to a word after its write-back and before its reread
     - the reread is not made and nothing is logged, CANCEL_COUNT counts it,
       the word is checked again on the next pass
   * - Functional write to the row that owns a spare-column
       read-modify-write, between its read and its write
     - the read-modify-write's write is not made and the sequence is retried
       at once with ``s_fn_ready`` held low, so the retry completes
   * - Fix write-back due while a read-modify-write is open
     - waits, because the engine keeps its access channel until the
       read-modify-write's write
   * - Functional write to a word being copied, after the copy read it and
       before the copy wrote it
     - the copy's write is not made, the mirror writes the functional data
       into the spare
   * - Functional write to the line being copied, before the update
     - mirrored into the spare in order, with ``s_fn_ready`` low while both
       mirror entries are full. After the update the line reads the last
       data written.
   * - Mirror entry and a copy step waiting together
     - While ``s_fn_ready`` is high they take turns, one mirror entry and
       then one step access. Under a hold the mirror entries go first. A
       full queue holds ``s_fn_ready`` low until it has drained and the copy
       has had one access, so the copy progresses under a line written in
       every cycle.
   * - Functional write to the line in the first cycle of the update window
     - taken and mirrored before the strobe
   * - Event and walk read due in the same cycle
     - the event's read goes first, the walk resumes where it stopped
   * - Event while SCRUB_EN is low
     - queued, served once SCRUB_EN is set, dropped when the queue is full
   * - Software request and a hard cell ready in the same cycle
     - the software request runs, the hard cell stays logged HARD
   * - Software request while a repair runs
     - waits and runs when the repair ends
   * - Hard cell while a repair runs, or a software request or INIT_CHAIN
       waits
     - logged HARD and not repaired now. It is found again on a later pass
       if its line is still not repaired.
   * - Two hard cells on one line
     - The repair of the first cell covers the line, and a cell found while
       it runs is logged HARD only. A second cell in a row whose first cell
       took a column sets the row flag, so a row is preferred for it.
   * - Engine request while a controller session runs (system build)
     - The grant is given only while the controller is ready. Software must
       clear REPAIR_EN and wait for STATUS.CHAIN_REQUEST low before a
       session. The outcome otherwise is given in the specification
       (``doc/scrub.rst``, section 10.4).
   * - REPAIR_EN cleared during a repair
     - The repair aborts with reason 2, at the end of the capture rotation
       when it falls during one. It completes instead when REPAIR_EN first
       reads 0 in or after the cycle in which the mirror queue is found
       drained (specification, section 10.1).
   * - Engine request while the controller is in reset or reloading
     - waits in PHASE 1 until the controller is ready
   * - W1C clear in the cycle of a new event on the same IRQ_STATUS bit
     - the bit stays set
   * - CTRL.CLEAR in the cycle of a new event
     - the counter is cleared and then counts the event
   * - INIT_CHAIN while a repair runs
     - waits for the repair to end, then runs ahead of any waiting software
       request or hard cell
   * - Write to REPAIR_REQ while GO reads 1
     - ignored, the pending request keeps its fields
   * - Event while the queue is full and its head leaves in the same cycle
     - dropped and counted
   * - Log entry while the log is full and LOG_DATA is read in the same cycle
     - dropped and counted
