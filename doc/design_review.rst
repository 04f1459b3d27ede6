=====================================
Hamlet-BISR Design Review
=====================================

1. Findings
===========

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan, and a second review of the plan followed. The
analyzer's line-counting rule was reviewed again against a model written from
the specification alone, which gave finding 19. Each finding was shown with a
concrete failing case. The table gives the case, its severity, the fix that
the specification now carries, and the test or run that covers it.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 4 36 8 32 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Three columns are allocated early and cols_left drops to 0. A later
       march element rereads the same stuck cells, each one-bit word counts as
       a must-repair row, and rows run out on a repairable memory. A short
       across two columns of one word fails the same way.
     - High
     - The must-repair test counts only failing bits in uncovered columns, and
       words with n <= Sc carry all their columns (specification 7.3).
     - Top-level tests same_cell_every_element and two_column_short, both builds
   * - 2
     - An open word line and an open bit line cross the spares. Every spare
       row fails in the bad column and every spare column in the bad row, all
       spares are marked bad, and the memory aborts on its first fault.
     - High
     - Each spare logs its first failing line and a multi flag. A spare that
       failed on one line is kept, and the line is allocated or a WEAK slot is
       seeded (specification 6).
     - Top-level test crossing_lines, both builds
   * - 3
     - A repair made in a session without fuse programming is seen as in use
       by a later programming session, which adds nothing for it, so the
       repair is lost at the next power-on.
     - High
     - hb_rep keeps a fused bit per entry, set at reload and at commit, and
       programming writes every enabled entry that is not fused
       (specification 9.2, 10.3).
     - Top-level test program_later, both builds
   * - 4
     - A memory with no row spares sees three faults in one row. The spill
       collision allocates the row with rows_left = 0 and aborts, although
       columns would repair it.
     - High
     - Early allocations fall back to the other line when their kind is
       exhausted, and only forced allocations abort (specification 7.2).
     - Top-level tests no_row_spares and all_rows_used, both builds
   * - 5
     - A fused spare column fails only through a coupling fault in the array
       phase. Its faults are collected, the same column gets a second spare,
       and two enabled entries name one address.
     - High
     - FUSED slots keep the in-use line, a fault on an in-use line is covered
       by the other kind, and allocating an in-use line aborts (specification
       7.3 rule 2).
     - Top-level tests spare_rows_cols and fault_models, both builds
   * - 6
     - An abort during header programming leaves a damaged header, the reload
       stops there, and every later block is lost or overwritten.
     - High
     - Headers sit in a fixed directory with offset, length and a Berger code,
       and a damaged or uncommitted header loses only its own block
       (specification 10.1).
     - Top-level test fuse_abort_reset, both builds
   * - 7
     - START in the first cycle after reset begins a session while the reload
       is still rotating the chain, a fused spare looks free, and the OR of
       two blocks corrupts an address.
     - High
     - START is refused and ABORT has no effect until the reload has finished
       (specification 12).
     - Top-level tests reset_phases and meetings, both builds
   * - 8
     - The last reads of a memory are five-bit failing words, each taking
       three collector cycles, so an unrepairable search ends past 284 cycles.
     - High
     - No setup pass in the search, covered rows skip extraction, and the
       budget keeps 11 cycles for trailing words (specification 8.4).
     - Top-level test latency_worst, both builds (make test: 279 of 284 cycles in the large build, 40 of 52 in the small)
   * - 9
     - The reload rotates once per block, so its cycle count depends on the
       number of blocks and on the fuse read time.
     - Medium
     - One rotation per header slot and a fixed read time with prefetch at
       reload (specification 10.4).
     - Top-level test reload_cycles, both builds
   * - 10
     - Finding the second failing bit of 128 and adding s x W for a 72-bit
       word does not fit one 2.22 ns stage.
     - Medium
     - The compare result is packed into the failing bytes before the skid
       buffer, so extraction searches 40 bits, and the column base is a
       shift-add over each memory's constant width.
     - make synth and make pnr: no negative setup slack at 2.222 ns
   * - 11
     - An equality matrix or word-tracking flops in the collector make its
       flop count differ from the closed form.
     - Medium
     - Spill pointers replace the matrix, and the closed form covers exactly
       the named slot and spill registers (specification 13).
     - make synth: the named registers hold exactly 560 flops
   * - 12
     - hb_cmp needs about 9,600 cells against the 5,000 planned.
     - Medium
     - The expected word is rebuilt from address and background, and the
       budget is split again with the total under 30,000.
     - make synth: cells per unit (hb_cmp 5,733; total 26,167 against the 30,000 target)
   * - 13
     - Two chained collector updates in one cycle take about 2.8 ns.
     - Medium
     - The second fault of a cycle is evaluated in parallel against each
       outcome of the first (specification 7.3).
     - make synth: no negative setup slack at 2.222 ns before placement
   * - 14
     - Spare column 0 has one stuck cell in row 20 and array column 7 is bad.
       Row 20 is seeded as allocated, the result maps column 7 to spare
       column 0, and a read of row 20, column 7 returns the stuck cell because
       the spare column's cell served the crossing.
     - High
     - The crossing of a repaired row and a repaired column is served by the
       crossing cell of the two spares, and the crossing cells are tested in
       the spare-column phase (specification 2.2, 3.3, 6.2).
     - Top-level tests crossing_spare and crossing_cell, both builds
   * - 15
     - A committed block ends with an address of zeros. A new block starting
       just past the last programmed one bit overwrites those zeros, passes
       its own read-back and corrupts the older block.
     - High
     - New data starts at the largest of the end of every valid header and
       one past the last programmed bit (specification 10.3).
     - Top-level test fuse_append, both builds
   * - 16
     - An unused spare row with one bad cell in column 7 takes the only spare
       column, so a bad array column 9 makes the memory unrepairable. In the
       next session column 7 is in use and is seeded again, which aborts.
     - High
     - A line already covered or in use is not seeded again, and an unused
       spare that failed on one line becomes a WEAK slot whose assignment is
       left to the search (specification 6.2).
     - Top-level test weak_spare, both builds
   * - 17
     - An abort during the write rotation leaves an enabled entry in the
       chain for a memory reported as aborted.
     - High
     - The start of a write rotation is the commit point. It completes, the
       strobe is pulsed and the memory's normal result is reported before the
       abort is honoured (specification 11).
     - Top-level tests abort_write and abort_write_start, both builds
   * - 18
     - Two uncovered spills that lie on one column are counted as two lines,
       so a repairable memory with one free spare is rejected.
     - Medium
     - The analyzer counts lines. Spills on one line form a group that takes
       one free line while one of that kind is left: row spills are grouped
       by column, column spills by row, and a row spill meets a column spill
       through the pointers, which now name every pivot kind of the line
       (specification 7.4, 8.1, 8.2). The pair compares are made once per
       search and the walk takes one line per cycle.
     - Top-level tests spill_count (now repaired, as the optimal solver
       repairs it), shared_column, shared_row, shared_cross and
       shared_exhausted, both builds. Unit bench shared cases (column, row,
       cross column, cross row, exhausted) and compare runs, which check the
       closed form against the walk on every assignment, both builds.
   * - 19
     - Small build. The single faults (2,4) (5,0) (5,1) (1,2) (1,1) (1,5)
       (5,4) (3,3) (0,2) (2,5) (2,0) (0,4) leave slot 0 PIVOT_C(2,4) with row
       spill column 5, slot 1 PIVOT(5,0) with row spill column 1 and column
       spill row 2 pointing at slot 0, slot 2 PIVOT_R(1,2) with column spill
       row 0, slot 3 PIVOT(3,3) and two EMPTY slots. In assignments 010110
       and 100110 the row spill (2,5) takes the only free column, so the
       column spills (2,0) and (0,2) need a row and a second column, and the
       memory is reported NO_SOLUTION. Row 2 and column 2 would complete the
       assignment, and rows 1, 2, 5 with columns 2, 3, 4 repair the memory.
       The text also claimed that the walk does not depend on its order
       except through the counts, which a large-build case with row spills
       (10,50), (11,60) and (12,60) and one free line of each kind disproves.
     - Low
     - Not fixed. The completion stays greedy in slot order, the claim about
       the order is removed, and the loss is stated (specification 8.1). The
       review measured one such loss in 19,934 dense repairable patterns of
       a 6 x 6 array and none in clustered patterns.
     - Top-level test walk_loss, both builds: the design and the model
       report NO_SOLUTION and the optimal solver repairs the memory. Unit
       bench repair-rate runs, both builds, in which the loss is counted.

2. Access network findings
==========================

The access network plan was reviewed before design work by a reviewer who
had only the requirements, the plan and the controller's fuse port
documents. Each finding was shown with a concrete failing case, and the
network specification carries every fix. The table gives the case, its
severity, the fix and the test or run that covers it.

.. list-table:: Access network review findings
   :header-rows: 1
   :widths: 4 36 8 32 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - A controller counts a 64-cycle pulse while the refused FUSE_RSP
       arrives after 31 cycles. The leaf drops wait for one cycle, sees the
       request still high and sends it again, so the refusal is counted twice,
       and with a root pulse width shorter than the controller's every bit is
       pulsed twice.
     - High
     - Wait is high except while a response is presented. The leaf holds
       wait low and the data until the controller drops its request, and a
       new access starts only after a cycle with both requests low, which the
       controller guarantees after every access (network specification 6.2,
       controller specification 10).
     - Network stress tests counts and model_long_count (requester counts
       shorter and longer than the answer, one FUSE_REQ and one pulse per
       access). Test build test fuse_long (real controllers with a count
       longer than the answer). Net build tests wait_program, wait_abort,
       wait_reset, wait_reload, wait_latency, wait_program_latency and
       wait_insertions (random waits, one access per request)
   * - N2
     - The network resets while the REG_RSP of a START write travels up. The
       host still holds the access. Waiting for a new setup phase hangs the
       bus, and resending the write gives a refused START for a write that
       took effect.
     - High
     - The root completes an access held across a network reset with PSLVERR
       and never resends it, and the specification states that the write may
       have taken effect once (network specification 4.1, 7).
     - Network stress tests reset_access (network reset at every cycle of a
       unicast and a broadcast access), held_access and first_cycle
   * - N3
     - A network reset alone returns the root's pulse width to 64 cycles
       while a controller that needs 900 goes on programming. Re-issued and
       later pulses are too short, verify fails and a header is used up.
     - Medium
     - FUSE_TIMING resets to parameters set to the fuse box's required
       figures, so a network reset returns it to values that program
       correctly (network specification 4.2).
     - Network stress test reset_program (network reset during programming,
       FUSE_TIMING back at its reset values, later pulses at full width).
       Test build test net_reset_prog (network reset inside a pulse, then
       verify, commit and reload of real controllers)
   * - N4
     - Four leaves reload at once. The read of leaf 1 is buffered at hub A
       before leaf 0 asks at hub B, so leaf 0 waits four accesses against a
       bound of three, and the refill of the root's buffer adds about eight
       idle cycles per access.
     - Medium
     - The root returns its request credit when an access starts. The bound
       counts one extra access per buffering hub level and the refill gap,
       and the hub's cycle model checks it (network specification 9.3).
     - Network stress tests fuse_wait and model_worst_wait (all requesters at
       once with a register response swept against them, worst wait of every
       leaf against the bound of network specification 9.3). Test build test
       reload_wait (four controllers reloading at once). Protocol model runs
       tan_hub_up (make model)
   * - N5
     - A controller with 1,024 fuse bits behind a 512-bit window has a block
       cut at the window edge. The header stays valid, later blocks start
       outside the window, every later insertion burns a header on verify,
       and refused prefetches raise false interrupts.
     - Medium
     - Every window is at least its controller's fuse array, checked at
       elaboration of the build, and refusals are tested with testbench fuse
       requesters (network specification 1.2).
     - make elab: the test build with a short window must fail to elaborate.
       Network stress test refusals

3. Scrub engine findings
========================

The scrub engine plan was reviewed before design work by a reviewer who had
only the requirements, the plan and the controller's memory model and repair
chain sections. Each finding was shown with a concrete failing case, and the
engine specification (``doc/scrub.rst``) carries every fix. The table gives
the case, its severity, the fix and the test or run that covers it.

.. list-table:: Scrub engine review findings
   :header-rows: 1
   :widths: 4 36 8 32 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - The engine used a macro only while the functional chip enable was
       low. A stalled master keeps its chip enable high, so during a row copy
       with the mirror queue full and back-to-back writes to that row the
       queue never drains and ``ready`` never returns. The guard's stolen
       cycle could not be used for the same reason.
     - High
     - The engine uses every cycle in which no functional access is taken,
       whether the chip enable or ``ready`` is low (specification 2.1).
     - Tests mirror_full (back-to-back writes to the copied row with the
       queue full) and guard (saturated traffic, one engine access in every
       STEAL + 1 cycles)
   * - S2
     - The copy reads word (r, s) as D0 in cycle t, a functional write of D1
       to it in cycle t + 1 is mirrored into the spare in cycle t + 2, and
       the copy writes D0 in cycle t + 4. After the update the word reads
       D0. A column copy fails the same way.
     - High
     - A functional write to a word taken after the copy read it cancels the
       copy's write of that word, and the mirror carries the newer data
       (specification 7.5).
     - Test race_copy (row and column copies with writes in every cycle
       between the read and the write). Protocol model runs scr_row and
       scr_column, which check the spare against the line's last data at
       the update (make model)
   * - S3
     - The grant falls at shift 500 of a rotation and returns later, so the
       next capture is 500 bits off and the update loads shifted entries
       into every macro. An abort between the write rotation and the update
       leaves the new entry enabled in the ring, and the controller's next
       capture fuses it.
     - High
     - The grant falls only after the request, except at the controller's
       reset, whose reload rewrites the ring. An abort after the write
       rotation has started finishes it and restores the captured segment.
       The chain multiplexer counts the engine's shifts and, after a release
       in mid-rotation, refuses grants and raises reload-required until the
       controller's next reload (specification 8.4, 10.1).
     - Tests abort_restore (REPAIR_EN cleared after the write rotation
       started, ring restored, no update), sys_ctrl_reset (controller reset
       during the copy and the write rotation) and sys_reload_required
       (engine reset in mid-rotation)
   * - S4
     - Row 37 is fused to row entry 0, that spare row gets a weak cell, and
       software requests row 37. The engine enables entry 1 for row 37 as
       well, two entries for one line.
     - High
     - Software requests take the same checks after the capture, and a line
       that already has an enabled entry of its kind is refused and logged.
       An assertion checks the invariant (specification 6.3, 6.4).
     - Test sw_refused (request for a line with an enabled entry, REFUSED
       with reason 1, chain unchanged)
   * - S5
     - The write rotation followed the copy and ``ready`` was held from the
       end of the copy to the update, so every repair held the functional
       port for more than L + 1 cycles against the budget of 8.
     - High
     - The write rotation runs during the copy, the mirror runs until the
       update, and ``ready`` is held only to drain the two-entry queue and
       pulse the strobe (specification 7.6, 11.2).
     - Test update_window (window measured against the bound of
       specification 11.2 with the queue empty, one entry and two entries)
   * - S6
     - Under saturated traffic a spare-column read-modify-write gets one
       access every STEAL + 1 cycles, and any write to its row cancels it, so
       a row written at least once every STEAL cycles stops the repair with
       the chain held.
     - Medium
     - A retry after a cancel holds ``ready`` low from its first access to
       its last (specification 7.2).
     - Test race_rmw (writes to the owning row during every read-modify-write,
       the retry completes). Protocol model runs scr_stall_row and
       scr_stall_column, which bound the cycles without repair progress
       under any traffic (make model)
   * - S7
     - Every spare column is used or bad, the history holds (10, 7), and a
       hard cell at (20, 7) is logged NO_SPARE while spare rows are free. A
       failed spare test never tried the other kind either.
     - Medium
     - The other kind is used when the preferred kind has none, unless the
       cell's lines fixed the kind, and a failed spare test runs the
       decision again with the spare marked bad (specification 6.2).
     - Test fallback_kind (column preferred and exhausted, row taken; failed
       spare test falls back)
