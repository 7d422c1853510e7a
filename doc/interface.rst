Gorget-RAT interface specification
==================================

Gorget-RAT renames up to six micro-ops per cycle for an RV64GCV out-of-order core.
It sits between your decoder and your dispatch stage and maps architectural registers onto physical tags in independent domains.
The scalar build has an integer and a floating-point domain.
The vector build adds a vector domain.
Software sees no register of this block, so the block has no register map and no register header.

All ports are synchronous to ``clk_i``.
The reset ``rst_ni`` is active low and asserted asynchronously.
It must be released synchronously to ``clk_i`` by the reset synchronizer of the clock domain that contains the block.

Domains and sizes
-----------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Index
     - Registers
     - Physical tags
     - Tags mapped at reset
     - Build
   * - Integer
     - 0
     - x1 to x31 (x0 is never renamed)
     - 224
     - x\ *r* maps to tag *r* − 1
     - scalar and vector
   * - Floating point
     - 1
     - f0 to f31
     - 192
     - f\ *r* maps to tag *r*
     - scalar and vector
   * - Vector
     - 2
     - v0 to v31
     - 128
     - v\ *r* maps to tag *r*
     - vector

Every tag port is ``TagBits`` = 8 bits wide.
Vector tags use the low seven bits and drive the top bit low.
The build is selected by the ``GRT_VECTOR`` define, which the file list ``rtl/grt_vector.f`` sets.
The small configuration used by the formal proofs is selected by ``GRT_SMALL``.
It has registers 0 to 7 in every domain (x1 to x7 in the integer domain), 16 tags per domain and 4-bit tags.

The sizes that verification needs are parameters of ``grt_pkg``:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
     - Meaning
   * - ``DecodeWidth``
     - 6
     - micro-ops per decode group
   * - ``NumSources``
     - 3 (scalar), 4 (vector)
     - source operands per micro-op
   * - ``MapReadPorts``
     - 12
     - source lookups per domain per cycle
   * - ``NumCheckpoints``
     - 8
     - branch checkpoints, shared index across domains
   * - ``CheckpointsPerGroup``
     - 3
     - checkpoints allocated per cycle
   * - ``RetireWidth``
     - 8
     - retirements per cycle
   * - ``WalkWidth``
     - 8
     - walk entries per cycle
   * - ``WakeupWidth``
     - 6
     - writeback wakeups per domain per cycle
   * - ``ResolveWidth``
     - 2
     - correct branch resolutions per cycle

Pipeline
--------

A group is accepted from the decoder in stage S1 in cycle *t*.
The maps are read in S1 and the in-group dependencies are found there.
In S2 (cycle *t* + 1) tags are allocated, the maps and checkpoints are written and ready bits are read.
The renamed group is held in an output register and presented to dispatch in cycle *t* + 2, for exactly one cycle.
Back-to-back groups flow with no bubble.

S2 advances into the output register when dispatch drives ``dispatch_rename_ready_s2`` high, when every domain has as many free tags as the group has destinations in that domain (eliminated moves included), and when no recovery happens in that cycle.
Dispatch has no way to refuse a presented group, because its ready was already given when the group left S2.
The block sets no limit on the number of micro-ops in flight, because S2 waits only for dispatch, free tags and recovery.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - core clock
   * - ``rst_ni``
     - in
     - logic
     - asynchronous reset, active low
   * - ``decode_rename_valid_s1``
     - in
     - logic
     - a decode group is offered
   * - ``decode_rename_uop_s1``
     - in
     - ``grt_decode_uop_t [6]``
     - the group, slot 0 oldest
   * - ``rename_decode_ready_s1``
     - out
     - logic
     - the last untaken slots of the group are taken in this cycle
   * - ``rename_decode_take_s1``
     - out
     - ``logic [6]``
     - slots taken in this cycle, which enter S2 at the next edge
   * - ``dispatch_rename_ready_s2``
     - in
     - logic
     - dispatch can take a group in the next cycle
   * - ``rename_dispatch_advance_s2``
     - out
     - logic
     - the group in S2 moves to the output register at the next edge
   * - ``rename_dispatch_kill_s2``
     - out
     - logic
     - a redirect or flush drops the group in S2 and takes nothing from decode.
       The output is high in every cycle with a redirect or flush, whether or not S2 holds a group
   * - ``rename_dispatch_valid_s3``
     - out
     - logic
     - a renamed group is presented
   * - ``rename_dispatch_uop_s3``
     - out
     - ``grt_rename_uop_t [6]``
     - the renamed group, in the decode slot positions
   * - ``exec_rename_wakeup_wb``
     - in
     - ``grt_wakeup_t [domains][6]``
     - physical registers written back in this cycle, each tag on at most one port of its domain
   * - ``branch_rename_resolve_ex``
     - in
     - ``grt_checkpoint_ref_t [2]``
     - branches resolved as correctly predicted
   * - ``branch_rename_redirect_ex``
     - in
     - ``grt_redirect_t``
     - the oldest branch known to be mispredicted
   * - ``rob_rename_retire_rt``
     - in
     - ``grt_rob_entry_t [8]``
     - retiring micro-ops, slot 0 oldest
   * - ``rob_rename_flush_rt``
     - in
     - logic
     - exception flush
   * - ``rob_rename_walk_wk``
     - in
     - ``grt_rob_entry_t [8]``
     - squashed micro-ops walked back, slot 0 youngest
   * - ``rob_rename_walk_done_wk``
     - in
     - logic
     - the walk ends with this cycle
   * - ``rename_status_stall_s2``
     - out
     - ``logic [domains]``
     - S2 holds a group that is waiting for free tags of this domain, also in the cycle of a redirect or flush that drops that group

Decode micro-op
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``valid``
     - the slot holds a micro-op. Valid slots form a prefix of the group (slots 0 to *n* − 1, *n* ≥ 1).
   * - ``branch``
     - ``GRT_BRANCH_COND`` for a conditional branch, ``GRT_BRANCH_JALR`` for jalr, ``GRT_BRANCH_JAL`` for jal, else ``GRT_BRANCH_NONE``.
       Conditional branches and jalr take a checkpoint when one is free. jal never takes one.
   * - ``move``
     - the micro-op is a register copy in the form addi rd, rs, 0 (also c.mv) or fsgnj.d rd, rs, rs, with rs in ``src[0]``.
       The block decides whether it is eliminated.
   * - ``memory``
     - load, store or atomic. A memory op is never flagged for the crossing path.
   * - ``dest``
     - destination operand (``valid``, ``domain``, ``index``). An integer destination with index 0 allocates nothing.
   * - ``src``
     - source operands, each with ``valid``, ``domain`` and ``index``.
       An integer source with index 0 is not renamed.
       At most two sources of a micro-op are integer.
       In the vector build ``src[3]`` carries the v0 mask.

Renamed micro-op
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``valid``
     - the slot holds a renamed micro-op
   * - ``eliminated``
     - the move was eliminated. It allocated nothing and must not be executed.
   * - ``crossing``
     - the micro-op is not a memory op, it has a renamed destination, and at least one renamed source lies in another domain
   * - ``checkpoint_valid``, ``checkpoint``
     - the branch holds this checkpoint. Branches without one recover by a walk.
   * - ``dest.valid``
     - the destination was renamed (present and not x0)
   * - ``dest.domain``, ``dest.index``
     - copied from decode
   * - ``dest.tag``
     - the new tag. For an eliminated move it is the tag of its source.
   * - ``dest.old_tag``
     - the tag the register held before this micro-op, released when it retires
   * - ``src[k].valid``
     - source *k* was renamed (present and not x0)
   * - ``src[k].domain``, ``src[k].tag``
     - the domain and tag that hold the value
   * - ``src[k].ready``
     - the value was written back by any wakeup that arrived before the cycle in which the group is presented.
       The issue queues must snoop wakeups from the presentation cycle on.

The reorder buffer records ``dest``, ``eliminated``, ``checkpoint_valid`` and ``checkpoint`` as a ``grt_rob_entry_t`` and returns them at retirement and on a walk.

Renaming rules
--------------

A source takes its tag from the youngest earlier slot of the same group part that writes the same register in the same domain.
Otherwise it takes the tag from the map as it stands after every group that has left S2.
The old tag of a destination is found the same way from the slots before it.
A destination allocates the next tag from the free list of its own domain.
A micro-op whose sources lie in another domain than its destination carries those sources' tags from their own domains and is flagged ``crossing``.

Ready bits follow the wakeup port.
A tag allocated in S2 is marked busy at the edge where its group leaves S2, and a wakeup in that same cycle for the same tag loses to the allocation.
A source produced by an earlier slot of its own group part is reported not ready.

An eliminated move reports its source's tag as ``dest.tag``, and its ``src[0]`` carries the same tag.
A source produced by an eliminated move of its own group part is ready exactly when that move's source is ready.

Decode handshake and group splits
---------------------------------

The decoder holds a group stable until ``rename_decode_ready_s1`` is high with ``decode_rename_valid_s1``.
Rename may take a group in parts.
In each cycle ``rename_decode_take_s1`` shows the slots that enter S2 at the next edge, and ready is high in the cycle in which the last untaken slots are taken.
Dispatch captures micro-op payload on ``rename_decode_take_s1``, moves it with ``rename_dispatch_advance_s2``, and drops it on ``rename_dispatch_kill_s2``.
It must not use the decode transfer for this, because the earlier parts of a split group leave S2 before the transfer completes.

A group is split before the first slot that would take a domain past 12 source lookups.
Integer sources use two fixed lookups per slot and never cause a split.
A group is also split before its fourth branch that needs a checkpoint, when at least four checkpoints are free at the start of the cycle.
When fewer checkpoints are free, the branches beyond them are renamed without a checkpoint.

Decode ready and take are low in a cycle with a redirect or a flush, and in every cycle in which rename waits for restored state.
On a redirect or flush the decoder withdraws its group without a transfer and rename forgets the slots it had taken.
The decoder can offer the correct-path group at any time after the recovery cycle.

Dispatch port
-------------

``rename_dispatch_valid_s3`` is high for exactly one cycle per group part.
Slots keep their decode positions, so the second part of a split group presents only its own slots.
``rename_dispatch_advance_s2`` in cycle *t* means ``rename_dispatch_valid_s3`` in cycle *t* + 1.

Branch resolution and recovery
------------------------------

Checkpoints are allocated in S2 to the branches of a group in slot order, up to three per group and up to the number free, each taking the lowest-numbered checkpoint that is free at the start of the cycle and not taken by an earlier branch of the group.
A checkpoint holds, for every domain, the map and the free-list head as they stand after its branch's slot.

.. list-table::
   :header-rows: 1

   * - Event in cycle *r*
     - Outcome
   * - correct resolution of checkpoint *k*
     - *k* is released at the end of the cycle
   * - redirect with checkpoint *k*
     - the decode group is not taken, the group in S2 is dropped, every domain's map and free-list head are restored from *k* at the end of the cycle, *k* and every younger checkpoint are released.
       Decode ready can be high in cycle *r* + 1.
   * - redirect without checkpoint
     - the decode group is not taken, the group in S2 is dropped, and the block walks the reorder buffer (see the walk section)
   * - exception flush
     - the decode group is not taken and the group in S2 is dropped.
       Every retirement presented in cycle *r* or before is applied first.
       Every map is copied from its committed map and every free-list head from its committed head at the end of cycle *r* + 2, and every checkpoint is released at the end of cycle *r*.
       Decode ready can be high in cycle *r* + 3.

The first correct-path group can therefore be taken one cycle after a redirect with a checkpoint and three cycles after a flush.
A group presented to dispatch in cycle *r* is younger than the redirecting branch or the excepting micro-op and must be squashed by its receiver.

The branch unit must resolve every branch that holds a checkpoint, correctly or by a redirect, before the branch retires.
A redirect is always for the oldest branch known to be mispredicted among the live micro-ops when it is sent.
An older branch can redirect later, also during a walk started by a younger one.
After cycle *r* of a redirect or flush, the branch unit sends no resolution or redirect for a squashed micro-op, and execution sends no wakeup for a squashed micro-op.
The wakeup of a tag must arrive no later than the cycle in which its micro-op retires.
A wakeup in the retirement cycle is still taken, but a later one is not, because the tag may be freed by a younger writer of the same register and allocated again.
The reorder buffer presents no retirement between a flush and the retirement of a micro-op renamed after it.

Walk recovery
~~~~~~~~~~~~~

A redirect without a checkpoint is recovered by a walk.
From the cycle after the redirect the reorder buffer presents the squashed micro-ops on ``rob_rename_walk_wk``, youngest first and up to eight per cycle, every squashed entry exactly once.
It raises ``rob_rename_walk_done_wk`` in the cycle of the final beat, or in the cycle after the redirect with no entry when nothing was squashed.
Each beat is applied in the cycle it arrives: the old tags are written back into the maps (the oldest entry wins where one beat writes a register twice), each free-list head moves back by the beat's allocations in its domain, and the checkpoints of walked branches are released.
A walked branch that resolved before the redirect may name a checkpoint that is already free or that a younger walked branch holds, and releasing it again is harmless because every branch renamed since is walked too.
A redirect without a checkpoint for an older branch during a walk does not restart it. The beat of that cycle is applied, its done is ignored, and the reorder buffer continues from the next unwalked entry.
A redirect with a checkpoint or a flush ends a walk, and the beat that arrives with it is dropped, because the restore or the flush sets the maps and heads outright.
Decode ready stays low from the redirect through the cycle with ``rob_rename_walk_done_wk``, and it can be high in the cycle after it.
A walk of the 255 micro-ops behind a branch at the head of a full window therefore ends 32 cycles after the redirect.

Retirement
----------

Up to eight micro-ops retire per cycle on ``rob_rename_retire_rt``, slot 0 oldest, with valid slots forming a prefix.
For each one with a renamed destination, the committed map of its domain is written one cycle later and the old tag is pushed onto the free list of its domain two cycles later.
A pushed tag can be allocated from the third cycle after its retirement.

Move elimination
----------------

A move is a candidate for elimination when ``move`` is set, ``dest`` and ``src[0]`` lie in the same domain, are not x0 and name different registers.
li rd, 0, the hint addi x0, rs, 0 and mv a0, a0 are therefore ordinary micro-ops.
Cross-domain moves and conversions are never eliminated.

An eliminated move maps its destination to the tag of its source and allocates nothing.
Every physical tag has a committed sharer count of 0 to 3, and every domain keeps a queue of the source tags of eliminated moves that have not yet retired.
The committed count of a tag is the number of committed registers that map it, less one, so it is nonzero only while at least two committed registers share the tag.
A candidate is eliminated only while the committed count of its source tag, plus its entries in the queue, plus earlier eliminations of the same tag in the group, stays below 3 and the queue has room.
It must also find room in the queue for itself and for every earlier candidate of its group.
Otherwise it is renamed as an ordinary move that allocates and executes.
Two moves whose sources read the same tag count against each other even when they name different registers, because the count belongs to the tag.
A move whose source is written by an earlier move of its group counts against the tag that the earlier move reads, so a chain of moves shares one count.

When an eliminated move retires, its queue entry is removed and the committed count of its tag rises by one.
A retirement in cycle *r* changes the committed counts and the queue at the end of cycle *r* + 1, so S2 sees it from cycle *r* + 2.
When any micro-op retires, its old tag is freed only if the committed count of that tag, plus the increments of earlier eliminated moves of the same retirement group on that tag, minus the earlier releases of that tag in the group, is zero.
Otherwise the count falls by one and the tag stays mapped.
A checkpoint restore, a walk and a flush leave the counts exact: the queue returns to its length at the checkpoint, loses the walked eliminated moves, or is emptied.
A retiring eliminated move advances no free-list head, because it popped no tag.

Reset
-----

While ``rst_ni`` is low every valid, ready, take, advance, kill and status output is low and no input is sampled.
The fields of a slot of ``rename_dispatch_uop_s3`` other than ``valid`` are defined only while that slot's ``valid`` is high, in reset and out of it.
Reset empties the pipeline, maps every register to its reset tag in the speculative and committed maps, fills every free list with the remaining tags in ascending order, marks every tag ready and releases every checkpoint.
The group offered in the first cycle after ``rst_ni`` rises is taken in that cycle, whole unless it must be split.

Same-cycle events
-----------------

.. list-table::
   :header-rows: 1

   * - Events in one cycle
     - Outcome
   * - redirect, eight retirements and a decode group
     - the retirements update the committed maps and push their freed tags, the restore sets the heads, and the decode group is not taken
   * - redirect and a group in S2 that would allocate checkpoints
     - the group is dropped and allocates nothing
   * - redirect or flush and a group that is held or partly taken
     - the decoder withdraws the group and rename forgets the slots it took
   * - correct resolution of *j* and a redirect to an older *k*
     - *j* is released either way
   * - flush and redirect
     - the flush wins and the redirect is ignored
   * - flush and correct resolution
     - every checkpoint is released
   * - allocation of a tag and a wakeup of the same tag
     - the tag is busy afterwards
   * - push and pop in one domain
     - the pushed tag can be popped from the next cycle on, so the stall check in this cycle does not count it
   * - retirement and S2 write of one register's map entry
     - independent, because the committed map and the speculative map are separate
   * - free-list stall in two domains
     - both status bits are high

Unit boundaries
---------------

The block is built from these units, each a module of its own.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Job
   * - ``grt_rename``
     - top
     - pipeline registers S2 and output, taken-slot record, valid, stall and kill, output assembly
   * - ``grt_steer``
     - 1
     - S1: domain of every operand, x0 removal, map read-port assignment, in-group and last-departed bypass selection, group split
   * - ``grt_imap``, ``grt_fmap``, ``grt_vmap``
     - 1 per domain
     - wrappers of ``grt_map_table``: speculative map, S1 reads, S2 tag resolution, last-departed tags, checkpoints, committed map
   * - ``grt_free``
     - 1 per domain
     - free list, tag pops, stall status, checkpointed heads, committed head, pushes
   * - ``grt_mvelim``
     - integer and FP
     - elimination decisions, elimination queue with checkpointed tails, shared-tag table of committed sharer counts, release decisions
   * - ``grt_busy``
     - 1 per domain
     - ready bits, wakeups, allocation clears, last-departed ready bits
   * - ``grt_recover``
     - 1
     - checkpoint allocation, age and release, redirect and flush sequencing
   * - ``grt_retire``
     - 1
     - two retirement stages, committed-map writes, committed head advance, tag release and compaction

Steering
~~~~~~~~

``grt_steer`` is combinational.
It takes the decode group with the taken-slot record and returns the slots of the next part (``steer_rename_take_s1``) and a ``grt_steer_group_t``.
Only slots of the part carry ``valid``.
A lookup port without ``valid`` can hold the index and bypass of a slot outside the part, and a slot without ``dest_valid`` carries the decoder's ``dest_index``, so you must ignore both.
They are left ungated so that the map reads in S1 do not wait for the split decision.
For each domain, ``lookup[d][p]`` names the register read on port *p*.
Integer source *n* (0 or 1, in operand order) of slot *i* reads port 2\ *i* + *n*.
Floating-point and vector sources take ports 0, 1, 2 and onward in slot and operand order.
``slot[i].src[k]`` gives the domain and port of source *k*.
For an elimination candidate, ``root_port`` names the lookup port of the first source in its chain of candidates: the port of its own ``src[0]`` unless that source has a group hit on another candidate, whose ``root_port`` it then takes.
``grt_bypass_t`` says whether a lookup or an old-destination read must take its tag from an earlier slot of this part (``group_hit``, youngest such slot) or, failing that, from the group that now sits in S2 (``departed_hit``, youngest slot that writes the register).
``map_write`` marks the youngest writer of each register in the part.

Maps
~~~~

Each map has 12 source read ports and six further ports that read the old destination of every slot.
The old tags are needed because retirement releases them and the walk restores them, and sharing the 12 source ports with these reads would split an average integer group (about 8.4 source and 3.4 destination lookups) often enough to miss 5.7 micro-ops per cycle.
Each map reads ``lookup`` and the old destinations in S1 and registers the tags when ``rename_map_load_s1`` is high.
In S2 it resolves every source and old tag from the bypass selects, using ``rename_map_dest_tag_s2`` for group hits and its last-departed register for departed hits.
When ``rename_map_commit_s2`` is high it writes the youngest writers, loads the last-departed register with the group's tags in its domain, and writes each checkpoint in ``recover_map_checkpoint_s2``.
Every checkpoint of a group part stores the map after the whole part, together with one record (valid, register, old tag) for each slot of the part after the checkpoint's slot that has a destination in the map's domain.
``recover_map_restore_ex`` copies the checkpoint's map into the speculative map and writes its records over the copy, both at the end of the redirect cycle, so the map ends as it stood after the checkpoint's slot.
Where two records name one register, the older slot wins.
``recover_map_flush_r2`` copies the committed map and wins over a restore.
``retire_map_write_r1`` writes the committed map, a later port winning over an earlier one.
``recover_map_walk_wk`` writes the old tag of every valid entry with a renamed destination in the map's domain into the speculative map, a later (older) entry winning.

The speculative map has eight write ports, which the rename slots, the walk entries and the records of a restore share, because no two of them write in the same cycle.
``grt_recover`` drops the walk beat of a cycle with a restore or a flush, and the map's checker asserts that no walk entry is valid in a restore cycle.
The restore reads the records from flip-flops through one 8:1 select by the redirect's checkpoint index, so the path from the redirect input to the map is short.

``grt_vmap`` stores seven-bit tags and widens its tag outputs with the top bit low, and the vector free list stores seven-bit tags as well.
Because the top bit is not stored, a vector tag returned on the retirement or walk port must have it low.

Free lists
~~~~~~~~~~

``grt_free`` holds as many positions as its domain has tags, in eight banks interleaved by position.
It keeps the next eight tags in a registered window, so S2 never reads the array.
``free_rename_tag_s2[i]`` is the tag popped for slot *i* when ``rename_free_alloc_s2[i]`` is set, counting only set slots before it.
``free_status_count`` is the number of free tags (from the head to the tail) at the start of the cycle, and ``free_rename_stall_s2`` is high when it is smaller than the number of bits set in ``rename_free_need_s2``, in every cycle including the reload cycle.
Tag outputs are meaningful only for set alloc bits and never in the reload cycle.
Pops happen on ``rename_free_commit_s2``.
Checkpoint writes store the head after the slot (the head plus the allocating slots up to and including it).
A restore or flush copy sets the head at the end of its cycle *r*, the window is reloaded in cycle *r* + 1, and the first pop after it can come in cycle *r* + 2.
A flush copy takes the committed head as registered at the start of its cycle.
``recover_free_rewind_wk`` moves the head back by that many positions at the end of the cycle and reloads the window in the next cycle, like a restore.
``retire_free_advance_r1`` advances the committed head, and ``retire_free_push_r2`` writes its tags at the tail, the first tag first.
A push that lands in the window is written into the window too.

Ready bits
~~~~~~~~~~

``grt_busy`` returns the ready bit of every lookup in S2: not ready for a group hit, the last-departed ready bit for a departed hit, and the ready bit of the registered map tag otherwise, each including this cycle's wakeups.
A group hit reads ``rename_busy_slot_ready_s2`` of the producing slot, which is the ready bit of an eliminated move's source and low for every other slot.
The top forms it from ``busy_mvelim_root_ready_s2``, the ready bit of each lookup's map or last-departed source (low for a group hit), so that no combinational path runs from a port's result back into it.
On ``rename_busy_commit_s2`` it clears the allocated tags and loads its last-departed ready bits from ``rename_busy_slot_ready_s2``.
Its checker requires what the top guarantees: no tag on two wakeup ports in one cycle and no tag allocated to two slots of one commit.

Recovery
~~~~~~~~

``grt_recover`` keeps a valid bit and an age matrix for the checkpoints.
In S2 it assigns free checkpoints to the requesting slots in slot order and drives the write ports, gated by ``rename_recover_commit_s2``.
It drives the restore in the redirect cycle, the flush copy two cycles after the flush, the kill in the redirect or flush cycle, and the hold over the cycles in which decode must wait.
``recover_steer_free_s1`` is the registered number of free checkpoints.
A redirect without a checkpoint starts a walk unless a flush comes with it.
While the walk lasts, ``recover_rename_hold_ex`` is high and each beat is passed on in its own cycle: the entries to the maps, the count of walked allocations of each domain to its free list, the count of walked eliminated moves of each domain to its ``grt_mvelim``, and the checkpoints of walked branches are released.
A further redirect without a checkpoint during the walk keeps it going and its beat is applied, a redirect with a checkpoint or a flush ends it and drops its beat, and otherwise it ends with the beat that carries done.

Retirement
~~~~~~~~~~

``grt_retire`` registers the retirement port.
In the first stage it drives the committed-map writes and the committed head advance of each domain and registers the released old tags.
It hands every released entry of the integer and FP domains to ``grt_mvelim`` in ``retire_mvelim_release_r1`` and registers the old tag for a push only where ``mvelim_retire_free_r1`` says it is freed.
Vector old tags are always freed.
In the second stage it compacts them and drives the pushes.

Move elimination
~~~~~~~~~~~~~~~~

``grt_mvelim`` keeps a table of shared tags, a queue of ``ElimQueueDepth`` source tags with a head and a tail, and the tail of every checkpoint.
Each table entry holds a valid bit, a tag and its 2-bit committed count, and reset clears every valid bit.
The committed count of a tag is the count of the valid entry that holds it, or zero when no valid entry holds it.
The table holds exactly the tags with a nonzero count, one entry each.

No more than (``ArchRegs`` − first register) / 2 tags of a domain can be shared by committed registers, which is 15 in the integer domain and 16 in the FP domain.
The table has that many entries plus ``RetireWidth``, so at least ``RetireWidth`` entries are free at the start of every cycle.

.. list-table::
   :header-rows: 1

   * - Domain
     - Shared tags at most
     - Table entries
     - Small configuration (shared tags, entries)
   * - Integer
     - 15
     - 23
     - 3 and 11
   * - Floating point
     - 16
     - 24
     - 4 and 12

A slot is a candidate when it is valid with ``move`` set and its destination lies in the unit's domain.
The root of candidate *i* is the lookup ``rename_mvelim_lookup_s2[root_port]``.
A root with a group hit is fresh: its tag is ``free_mvelim_tag_s2`` of the hit slot and its count is zero.
Otherwise the root tag is the last-departed tag of a departed hit or the registered map tag of that port, and its count is the committed count plus the queue entries equal to it.
Two candidates share a root when both roots are fresh with the same slot, or neither is fresh and their tags are equal.
Candidate *i* is eliminated when its root count plus the number of earlier candidates that share its root is below 3, and the queue length plus the number of earlier candidates is below ``ElimQueueDepth``.
``mvelim_rename_tag_s2`` is the root tag of each eliminated slot.
On commit the tags of the eliminated slots are written at the tail in slot order.
A checkpoint write stores the tail after its slot, a restore sets the tail from a checkpoint, ``recover_mvelim_rewind_wk`` moves it back, and a flush copy sets it to the head.
Flush wins over restore, restore over rewind, and rewind over commit.
For each valid entry of ``retire_mvelim_release_r1``, an eliminated entry removes the queue head (which must hold its tag) and adds one to the count of its tag, and every entry releases its old tag by the rule in the move-elimination section, driving ``mvelim_retire_free_r1`` high when the tag is freed.
A released tag that is not freed is kept, and its count falls by one.

The table is written once per distinct tag of the retirement group, on the same edge as the queue pops.
The final count of a tag is its count at the start of the cycle plus the increments of the group on that tag minus its kept releases, modulo four, and it is never above 3.
A valid entry takes its final count, and its valid bit is cleared when that count is zero.
The first eliminated entry of the group whose tag has no valid entry takes a free entry, which becomes valid only when the final count of its tag is nonzero.
Retirement entry *k* takes the free entry of rank *k*, counting only the entries that are free at the start of the cycle in index order, so an entry freed in the cycle is not taken again before the next one.
