Design review
=============

The plan was reviewed before design work by working concrete cases through it.
Every fault below was shown with its failing case, and the plan was fixed.
The last column names the test or run that covers the fix.
A row whose run does not exist yet names the run planned for it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 10 26 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - x5 maps to P7. Group A writes x5 and group B, right behind it, writes x5 again. B reads its old tag from the map in S1 before A has written it, so A and B both release P7 and A's new tag leaks. Two parts of a split group behave the same way.
     - High
     - Old-destination reads take the last-departed group's tag, like source reads.
     - ``dir_back_to_back`` and the old-tag check of every random test
   * - DR-2
     - A writes x5 and leaves S2. B reads x5 and stalls in S2 on a free list or on dispatch. When B finally advances no group left at the previous edge, so B would use the stale map tag.
     - High
     - A last-departed register holds the departing group's destinations until the next group leaves S2, and wakeups keep its ready bits current.
     - ``dir_stall_departed``
   * - DR-3
     - The integer list is empty with head and tail at the same position. A retirement pushes a tag into that position, and the next pop reads the window, which still holds the tag popped from there one lap earlier.
     - High
     - A push that lands in the window is written into the window as well.
     - ``grt_free_tb`` test ``dry`` and ``dir_int_dry``
   * - DR-4
     - li a0, 0 matches the move pattern although x0 has no tag. The hint addi x0, a1, 0 raises a1's count with no mapping behind it, and mv a0, a0 both raises and releases one tag.
     - High
     - Only moves with rd and rs other than x0 and rd different from rs are candidates.
     - ``dir_move_forms``
   * - DR-5
     - A wrong-path group of six FMAs is split. A redirect arrives while slots 4 and 5 wait. A decoder that holds the group lets them in as correct-path work, and one that drops it leaves a stale taken-slot record that drops slots of the next group.
     - High
     - The decoder withdraws the group on a redirect or flush without a transfer, rename clears its taken-slot record, and decode ready stays low until recovery has landed.
     - ``dir_split_withdraw``, assertions ``a_kill_forgets`` and ``a_decode_hold``
   * - DR-6
     - A flush passes through retirement, so the committed-map copy lands a cycle late. A handler micro-op taken right after the flush reads a squashed tag, and a group leaving S2 in the flush cycle enters the window as live work.
     - High
     - A flush drops S1 and stops S2 in its own cycle, and decode ready stays low until the copy has landed (three cycles).
     - ``dir_flush_resume``, ``perf_redirect``
   * - DR-7
     - A redirect releases a younger checkpoint, which is reallocated. A late correct resolution of the squashed branch then releases the new owner's checkpoint, and its recovery later restores the wrong state.
     - High
     - The branch unit sends no resolution or redirect for a squashed micro-op after the recovery cycle, and a bound assertion checks it at the port.
     - assertions ``a_resolve_held`` and ``a_redirect_held`` in every top-level test
   * - DR-8
     - A walk is under way when an older branch without a checkpoint redirects. Restarting from the youngest entry walks entries twice, and ignoring the beat of that cycle never walks eight of them.
     - High
     - The beat of that cycle is applied and the reorder buffer carries on from the next unwalked entry. A checkpoint restore or a flush ends a walk.
     - ``dir_walk_nested``, ``dir_walk_checkpoint``, ``dir_walk_flush``, ``random_nested`` and the other random tests with wrong-path mispredicts
   * - DR-9
     - Chained elimination decisions (mv a1, a0 behind addi a0, a0, 1 and so on) put a count read, an add and a compare per slot on the pop-index path, about 5.9 ns.
     - High
     - No decision waits on a tag computed in S2. Fresh roots count zero, map and last-departed roots are looked up from registered tags, and the group decides as one prefix.
     - decisions checked by ``mvelim.random``; timing by ``make sta SYNTH_BUILDS=scalar`` (``sta.scalar``), S2 worst setup slack 352.5 ps at WC in the hierarchical netlist, on the FP elimination decision
   * - DR-10
     - With two checkpoints per group, throughput is 5.45 micro-ops per cycle at 20% branch density, and a search loop with three branches per group renames 3.0 per cycle.
     - High
     - Three checkpoint allocations per group, a split only before a fourth checkpointed branch, and none for jal.
     - ``dir_branch_dense``, ``perf_int``
   * - DR-11
     - The maps have 18 read ports per domain against the 12 of the requirements.
     - Medium
     - No change. The 12 source ports match the requirements. Six further ports read old destinations, which the walk restores and retirement releases. Sharing the 12 ports would split an average integer group (8.4 source and 3.4 destination lookups) often enough to miss 5.7 micro-ops per cycle.
     - ``perf_int``
   * - DR-12
     - One-cycle retirement chains eight count updates of one tag after a count read, then compaction and the bank write, about 5.3 ns. Popping the elimination queue one edge before the count rises lets S2 see a count one too low.
     - High
     - Registered inputs, a closed-form release decision and two stages. The first writes committed maps and counts and pops the queue on one edge, the second pushes.
     - ``mvelim.retire_mix``, ``dir_elim_retire_release``; timing by ``make sta SYNTH_BUILDS=scalar`` (``sta.scalar``), retirement worst setup slack 1,395.6 ps at WC
   * - DR-13
     - In the FP domain S1 holds classification, an 18-operand prefix count, the 18-to-12 crossbar, the map read and a 192:1 ready read, about 3.2 ns.
     - Medium
     - Ready bits are read in S2 from the registered map tags, and the integer domain uses fixed ports.
     - ``make sta SYNTH_BUILDS=scalar`` (``sta.scalar``), S1 worst setup slack 1,351.6 ps at WC, and 584.4 ps from the split decision to ``rename_decode_ready_s1``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 10 26 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-14
     - x1, x4 and x7 map to one tag with a committed count of 2. One group holds mv x5, x1 and mv x6, x4. Roots identified by register see two roots with a count of 2 each, so both moves are eliminated and the 2-bit count wraps to 0.
     - High
     - Roots read from the map or from the last-departed group are the same root when their registered tags are equal, whatever their registers.
     - ``dir_shared_root``, ``mvelim.shared_root``
   * - DR-15
     - The reorder buffer is full and its youngest entry is a branch without a checkpoint. It mispredicts, so nothing is squashed and no walk beat ever comes. A walk that ends on a marked beat hangs, and one that ends on the first empty cycle resumes on a half-restored map when the reorder buffer pauses.
     - High
     - A walk-done input independent of the entry valid bits, raised with the final beat or in the cycle after the redirect when nothing is squashed. A new redirect in the same cycle overrides it.
     - port ``rob_rename_walk_done_wk``, ``dir_walk_empty``
   * - DR-16
     - A group of six FMAs is split. Slots 0 to 3 leave S2 before the decode transfer of slots 4 and 5 completes, so a dispatch stage that captures payload on the transfer pairs the early tags with the wrong payload.
     - High
     - The block reports the slots it takes in each cycle, the S2 advance and the kill, and dispatch captures payload on these.
     - ``dir_split_payload``, and the dispatch model of every top-level test

Found during verification
-------------------------

These faults were found while the vector build, the random recovery tests, the synthesis flow and the unit test of the ready bits were added.

.. list-table::
   :header-rows: 1
   :widths: 6 40 10 26 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-17
     - A correct-path branch A mispredicts, and a younger branch B on A's wrong path mispredicts and resolves first. The rule that a redirect is always for the oldest mispredicted branch in the window forbids B's redirect, while the walk rules expect an older redirect to arrive during B's walk, so the two rules disagree and the random tests never produced a nested walk.
     - Medium
     - A redirect is for the oldest branch known to be mispredicted among the live micro-ops when it is sent, and an older branch can redirect later, also during the walk of a younger one.
     - ``random_nested``, ``random_walk`` and ``random_moves`` with wrong-path mispredicts
   * - DR-18
     - The vector build stores every vector tag with eight bits, although the domain has 128 tags, which spends about 480 flip-flop bits on a bit that is always low.
     - Low
     - ``grt_vmap`` and the vector free list store seven bits and widen the tags at their ports with the top bit low. A bound assertion checks every tag at the ports against its domain's tag count.
     - ``synth.vector`` (15,706 bits), ``tbv.random_vector``
   * - DR-19
     - The ready-bit checker rejects a tag on two wakeup ports in one cycle and a tag allocated to two slots of one commit, but the specification gave neither rule, so a unit testbench written from it could drive stimulus that the checker fails.
     - Low
     - The wakeup port row of the specification allows each tag on at most one port of its domain, and the ready-bit section states both input rules of ``grt_busy``.
     - ``busy.random``, ``busy.wakeup_alloc``

Area revision
-------------

The changes of the area revision were reviewed in the same way before they were built.

.. list-table::
   :header-rows: 1
   :widths: 6 40 10 26 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-20
     - mv a1, a0 and addi a0, a0, 1 retire in one group while the tag T of a0 has no table entry. If the move takes an entry (T, 1) and the release of T looks for an entry only at the start of the cycle, T ends with a count of 1 instead of 0 and leaks when a1 is overwritten. Two moves of one tag in one group would take two entries that each read back a count of 1, so T is freed while a third register still maps it.
     - High
     - The table is written once per distinct tag of the group, with the start count plus the group's increments minus its kept releases. Only the first increment of a tag without an entry takes one, and the entry is valid only when that final count is nonzero.
     - ``dir_elim_move_release``, ``dir_elim_double_move``, ``mvelim.table_takes``, and the table assertion of the move-elimination checker in every test
   * - DR-21
     - 15 shared pairs fill a table of 16 entries. One retirement group releases four shared tags to zero and eliminates four moves onto new tags, so every take must land in an entry that only the closed form of the same cycle frees. That serial path (match, closed form, net count, n-th free entry, write select) is about 3.5 ns.
     - High
     - The table has the bound of shared tags plus ``RetireWidth`` entries (23 integer, 24 FP). Retirement entry *k* takes the free entry of rank *k* among the registered valid bits, in parallel with the closed form, and a free only clears a valid bit.
     - ``dir_elim_table_full``, ``dir_elim_table_recover``, ``mvelim.table_full``, the occupancy assertion of the move-elimination checker, and ``make sta SYNTH_BUILDS=scalar`` (``sta.scalar``), which gives the retirement stage 1,395.6 ps of setup slack at WC with the table
   * - DR-22
     - beq holds checkpoint k in slot 1 and add x5 in slot 2 maps x5 from tag A to the new tag C. The checkpoint stores the group's map (x5 is C) and the record (x5, A). If the restore copy won over the port writes, as it wins over a walk beat, x5 would stay C after a redirect on k while the free-list head moves back over C, so C would be allocated again while x5 still maps to it. A walk beat in the restore cycle would also compete for the ports.
     - High
     - In a restore cycle the write ports carry the checkpoint's records and the walk beat of that cycle is dropped. The records win over the copy, the oldest slot wins among them and a flush copy wins over both. An assertion checks that no walk entry is valid in a restore cycle.
     - ``dir_restore_repeat``, ``dir_restore_walk``, ``dir_split_checkpoint``, assertions ``a_restore_copy`` and ``a_restore_no_walk``, and ``make sta SYNTH_BUILDS=scalar`` (``sta.scalar``) for the redirect-to-port path, recovery stage at 965.4 ps of setup slack at WC

Issue scheduler
---------------

The scheduler's architecture was reviewed in the same way before its RTL was written.
The replay models of ``make model`` (``doc/scheduler_model.rst``) were written at the same time as the RTL, and each of their deliberate faults reproduces one of these cases.

.. list-table::
   :header-rows: 1
   :widths: 6 40 10 26 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - addi x5 broadcasts I100 in cycle 10 and retires at writeback in cycle 11, when the next micro-op raises an exception flush. If the flush dropped every delay-line entry, I100's confirmed wakeup would never leave. The rename block restores x5 to I100 from its committed map with the ready bit low, and the handler's use of x5 never issues.
     - Critical
     - The flush names the excepting micro-op and drops only it and younger micro-ops. Delay-line entries of older micro-ops still leave.
     - ``sched.dir_flush_delay``, ``sched.random_squash``, ``wake.delay_squash``, model fault ``flush_older``
   * - SR-2
     - Load A broadcasts I50 with vector {a} in cycle 103 and misses, and the cancel is applied in 105. A group presented in 105 matches A's delay-line entry, and if only stored vectors saw the cancel it would register I50 ready with {a}. Its consumer issues on the missed value and is later confirmed when slot a is reused by a hit. A consumer capturing a bus in the cancel cycle escapes the same way.
     - Critical
     - The masks of a cycle apply to every vector written in that cycle (arrival match, bus capture, skid-buffer and queue writes, issue register) as well as to stored ones.
     - ``sched.dir_arrival_cancel``, ``sched.random_load``, model faults ``arrival_cancel``, ``skid_cancel`` and ``bus_cancel``
   * - SR-3
     - A divide issued in the shadow of load A keeps {a}. A hits and its entry is freed. Two cycles later load A2 takes the same slot and misses, and the cancel {a} drops the still-running divide, which no entry will issue again, so its record waits for a notice forever.
     - High
     - The confirm mask is an output, and execution and the divider records clear confirmed bits.
     - ``sched.dir_div_notice``, ``sched.random_mix``, ``wake.divider``, model fault ``divider_confirm``
   * - SR-4
     - In the vector build, vmv.x.s, vcpop.m, vfirst.m and vfmv.f.s issue on V0 with a scalar result while every integer and FP writeback port is taken.
     - Medium
     - V0 shares one integer and one FP writeback port through the reservation vectors, at a latency that no other user of the port has.
     - ``schedv.random_vector``, ``pairv.random``, ``wakev.vector``, the wakeup checker's writeback-port assertions
   * - SR-5
     - The flip-flop estimate of 11,800 bits left out the age matrices, undersized the skid buffer and the delay line with its squash indices.
     - Medium
     - The budget is restated at about 14,400 bits, and stored vectors keep only the bits that can still be live.
     - ``make synth-sched`` (``synth.sched``), 13,598 flip-flop bits in the hierarchical netlist
