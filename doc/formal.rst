Gorget-RAT formal proofs
========================

The formal proofs check the bookkeeping of physical registers in ``grt_rename``: that no tag is lost, shared wrongly or handed out twice, and that every recovery leaves the speculative map where the surviving micro-ops put it.
They run SymbiYosys on the narrow configuration, which combines ``GRT_SMALL`` (registers 0 to 7 and 16 tags in every domain, with 4-bit tags) with ``GRT_NARROW``.
``GRT_NARROW`` changes only package parameters in ``rtl/grt_pkg.sv``, so the RTL is the one parameterized design of every other build.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full size
     - Narrow
   * - ``DecodeWidth``, ``MapReadPorts``
     - 6, 12
     - 3, 6
   * - ``RetireWidth``, ``WalkWidth``, ``WakeupWidth``
     - 8, 8, 6
     - 2, 2, 2
   * - ``NumCheckpoints``, ``CheckpointsPerGroup``
     - 8, 3
     - 3, 2
   * - ``ElimQueueDepth``, ``NumBanks``
     - 16, 8
     - 4, 4
   * - reorder buffer of the harness (``RobDepth``)
     - 9
     - 5

Every rule of the design still applies at these sizes.
A group splits on read ports (three slots with three FP sources each need nine reads) and on checkpoints (three branches with three free checkpoints), moves chain across all three slots, the elimination queue fills, and a walk after a full window takes two beats.
The harness window is one entry longer than a walk needs, so that a full window with both retirement stages busy can leave the FP free list short of a group.
The slot and read-port counts are not powers of two, which keeps the range checks of the bound checkers meaningful in the random simulation of the harness.

Running the proofs
------------------

Run the proofs of ``make ci`` with

.. code-block:: sh

   make formal

The target runs the bounded proofs of the three invariants, their three deliberate test bugs, the walk witness and the check that no earlier walk exists (see below), prints one ``PASS`` or ``FAIL`` line for each and ends with a count, like the other targets.
It runs ``FORMAL_JOBS`` (6) SymbiYosys jobs in parallel, each limited to ``FORMAL_TIMEOUT`` (1,200 s).
On a loaded machine you must raise the time-out, for example ``make formal FORMAL_TIMEOUT=1500``.

The unbounded proof and the deep checks run outside ``make ci`` with

.. code-block:: sh

   make formal-deep

Each of its jobs is limited to ``FORMAL_DEEP_TIMEOUT`` (3600 s).

A proof passes only when SymbiYosys reports ``PASS``, for a bounded proof at its full depth and for an induction proof in both the base case and the induction step.
A time-out, an error, an undecided induction step or a counterexample is a failure.
A deliberate test bug passes only when its proof fails on an assertion of that proof.

To run one check alone, for example while you debug a counterexample:

.. code-block:: sh

   dv/formal/grt_formal.sh proof tag_state
   dv/formal/grt_formal.sh proof free_list
   dv/formal/grt_formal.sh bug tag_state
   dv/formal/grt_formal.sh reach walk_reach

The SymbiYosys directory of each run is ``build/formal/<mode>.<check>/sby``, with the trace of a counterexample in ``engine_0/trace.vcd`` and that of a failed induction step in ``engine_0/trace_induct.vcd``.
The console output of each check is in ``build/logs/formal.<check>.log``.

The same harness also runs in Verilator with random stimulus as ``formal_sim.random``, one of the checks of ``make test`` (see below).

Harness
-------

``dv/formal/grt_formal_harness.sv`` instantiates ``grt_rename`` and drives every one of its inputs.
Its only inputs are the clock, the reset and a packed structure of free choices (``grt_formal_choice_t`` in ``grt_formal_pkg``).
SymbiYosys leaves the choices unconstrained in every cycle, and the harness turns them into legal stimulus, so the interface rules are built into the stimulus rather than assumed afterwards.
The only assumption of a proof from reset is the reset itself: ``rst_ni`` is low in the first cycle and high afterwards.
Flops without a reset in the unit start from arbitrary values.

The harness holds a reorder buffer of ``RobDepth`` entries.
Each presented slot is appended in the cycle it is presented, including a group presented in a recovery cycle, so retirement and walk entries are exactly the renamed micro-ops in order.

.. list-table::
   :header-rows: 1

   * - Input
     - Rule built into the stimulus
   * - ``decode_rename_valid_s1``, ``decode_rename_uop_s1``
     - valid slots form a prefix of at least one slot, operands lie in the integer or FP domain and name registers 0 to 7, at most two sources are integer, and a group is held unchanged until ``rename_decode_ready_s1`` or a redirect or flush withdraws it
   * - ``dispatch_rename_ready_s2``
     - high only when the buffer has room for the presented group and the group in S2 (dispatch knows S2 from ``rename_decode_take_s1``)
   * - ``rob_rename_retire_rt``
     - the oldest live entries, up to ``RetireWidth``, stopping at a branch that holds a checkpoint and is not resolved
   * - ``rob_rename_flush_rt``
     - only on a live entry that does not retire in that cycle, never during the two cycles before the flush copy
   * - ``branch_rename_resolve_ex``
     - a live branch that holds a checkpoint and is not resolved, each branch once, never the redirecting branch, two different branches on the two ports
   * - ``branch_rename_redirect_ex``
     - a live conditional branch or jalr that is not resolved and does not retire in that cycle, so it is the oldest mispredicted branch at that time. The checkpoint comes from the branch, or is arbitrary when the branch has none. Younger entries are dropped on a restore or flush and walked otherwise
   * - ``rob_rename_walk_wk``, ``rob_rename_walk_done_wk``
     - from the cycle after the redirect, zero to ``WalkWidth`` of the squashed entries per cycle, youngest first, each once, with done on the beat that empties them (alone when nothing was squashed). A further redirect without a checkpoint extends the walk down to the older branch
   * - ``exec_rename_wakeup_wb``
     - destinations of live entries that allocated a tag, each tag at most once per cycle

Flushed entries stay in the buffer until the flush copy two cycles later, because the unit holds their tags until then.
The proofs use every choice the rules allow.
Only the walk witness narrows them (``GRT_FORMAL_WALK_GUIDE``).

Reference counts
~~~~~~~~~~~~~~~~

The harness counts the references to each tag of each domain from its own state, not from the unit.
A tag is referenced once for every register of the committed map that names it, and once for every micro-op in flight whose destination is that tag.
The micro-ops in flight are those presented in this cycle, those in the buffer (including squashed entries not yet walked or copied over) and those in the first retirement stage.
The committed map of the harness is written from the first retirement stage, in the same cycle as the unit's.
A tag is mapped when its count is not zero.
A tag is awaiting release when it was the old tag of an entry in the first retirement stage one cycle earlier and its count is now zero.

Invariants
----------

Each invariant is asserted for both domains.
Yosys takes the immediate assertion form, and the Verilator run checks the same expression as concurrent SVA (macro ``GRT_FORMAL_CHECK``).

.. list-table::
   :header-rows: 1

   * - Invariant
     - Assertions
     - Checked
   * - ``tag_state``
     - ``a_tag_state``, ``a_tag_sharers``, ``a_speculative_mapped``
     - every tag is held exactly once among the free-list positions from the head up to the tail, the mapped tags and the tags awaiting release. The committed sharer count of a tag (the sum of the counts of the shared-tag table entries that hold it) plus its queued eliminations equals its count minus one when it is mapped and zero otherwise. The speculative map names mapped tags only
   * - ``tag_alloc``
     - ``a_alloc_not_live``
     - every tag allocated when S2 advances has a count of zero, is not awaiting release, and is not allocated by an earlier slot of the same group
   * - ``map_recovery``
     - ``a_recovered_map``, ``a_committed_map``
     - in the cycle after a checkpoint restore, a walk's final beat and a flush copy, the speculative map equals the harness's committed map with the destinations of the first retirement stage, the buffer and the presented group applied in order. The unit's committed map always equals the harness's

Unbounded proof by k-induction
------------------------------

The three invariants are not inductive alone, because an unreachable state can satisfy them and break them one cycle later.
The harness therefore adds strengthening invariants (``GRT_FORMAL_LEMMAS``) that tie every piece of state that the invariants depend on to the micro-ops in flight.
Together with the three invariants they form one set of checks that is meant to be inductive: when all of them hold in one cycle, they hold in the next.

The set is proved in seven groups, one SymbiYosys task each.
A run asserts the checks of its own group, assumes the checks of the earlier groups in the same cycle, and assumes the checks of the later groups in the cycle before (through one flop per check).
Each check at a cycle then rests only on checks at earlier cycles or of earlier groups, so the seven runs together prove every check at every cycle from reset.
Groups 1 to 6 are proved by k-induction of depth 1 (``mode prove``, ``smtbmc yices``), that is a base case from reset and an induction step from any state in which the checks hold.
Group 7 holds the three invariants, which follow within one cycle from groups 1 to 6.
Its run starts from an unconstrained state with reset released (``GRT_FORMAL_ANY_STATE``) and checks one cycle.

.. list-table::
   :header-rows: 1

   * - Group
     - Task
     - Strengthening invariants
   * - 1
     - ``pipeline``
     - the buffer's bounds and room, empty entries past the count, squashed entries only during a walk or flush, the destinations in flight name renamed registers, the held decode group keeps its shape, taken slots are a prefix of the held group, S2 holds one run of slots that matches the harness's shadows, S2 and S3 are empty during a walk or flush and S2 while a free list reloads, the walk and flush flops and the first retirement stage match the harness
   * - 2
     - ``checkpoints``
     - the held checkpoints are exactly those of the unresolved branches in flight, the free count, the age order of every pair, checkpoint numbers in range, and no younger micro-op carries a checkpoint that an older branch holds
   * - 3
     - ``maps``
     - the speculative map is the committed map with every micro-op in flight applied, every old tag in flight is the map before its micro-op, every held checkpoint (its group map with the old tags of the group's later slots applied) is the map after its branch, and the unit's committed map equals the harness's
   * - 4
     - ``stage2``
     - every S2 lookup either names an earlier slot that writes its register or resolves to the speculative map, old tags are the map before their slot, the destination bypass names the youngest earlier writer, only the last writer of a register writes the map, and the root of every move candidate is a register that no earlier slot rewrites, or the root of an earlier candidate whose destination, another register than its own, stays in place
   * - 5
     - ``free_list``
     - the head is the committed head plus the allocations in flight, the count is the span to the tail, the window holds the array from the head, the allocated positions hold the allocated tags in order, every held checkpoint stores the head after its branch, free positions hold distinct tags that are neither mapped nor awaiting release, every other tag is mapped or awaiting release, and the second retirement stage pushes exactly the tags awaiting release, each once
   * - 6
     - ``sharers``
     - the queue holds the tags of the eliminated moves in flight in order and no more than its depth, every held checkpoint stores the tail after its branch, the shared-tag table holds distinct tags with nonzero counts, each tag's committed count is the number of committed registers naming it minus one, no tag holds more than three sharers, an eliminated move shares a tag that another register names before it, and an allocated tag is named by no committed register and by no other allocation in flight
   * - 7
     - ``invariants``
     - none, the three invariants themselves

Results
~~~~~~~

The unbounded proof is not complete.
``pipeline``, ``checkpoints`` and ``stage2`` pass, and ``sharers`` has no result, because its rerun after the change described below was stopped after 30 minutes.
The induction steps of ``maps`` and ``free_list`` and the one-cycle check of ``invariants`` did not finish within 45 minutes each.
The wall times were measured with ``FORMAL_DEEP_TIMEOUT=2700`` (2280 for the reruns) and four to six jobs in parallel, at low priority, on 8 cores shared with other work (load average about 30).

.. list-table::
   :header-rows: 1

   * - Group
     - Result
     - Wall time
     - Measured by
   * - ``pipeline``
     - pass
     - 353 s
     - ``make formal-deep-proof.pipeline``
   * - ``checkpoints``
     - pass
     - 386 s
     - ``make formal-deep-proof.checkpoints``
   * - ``stage2``
     - pass
     - 433 s
     - ``make formal-deep-proof.stage2``
   * - ``maps``
     - undecided, time-out
     - 2,700 s
     - ``make formal-deep-proof.maps``
   * - ``free_list``
     - undecided, time-out
     - 2,700 s
     - ``make formal-deep-proof.free_list``
   * - ``sharers``
     - undecided, stopped
     - 1,780 s
     - ``make formal-deep-proof.sharers``
   * - ``invariants``
     - undecided, time-out
     - 2,700 s
     - ``make formal-deep-proof.invariants``

The first run of ``sharers`` failed its induction step on ``l_shared_root`` after 1,226 s.
It started from an S2 group in which a move candidate was chained to an earlier candidate with the same destination, which the steering never produces, because a candidate's source and destination differ.
``l_root_value`` now excludes that case, and ``stage2`` and ``sharers`` were run again with it (``stage2`` had passed before in 1,535 s).
The runs of ``pipeline`` and ``checkpoints`` still hold, because they only assume ``l_root_value``, and the stronger form implies the weaker one.
Every other failed induction step met while the strengthening invariants were written also started from an unreachable state, and every invariant added for one holds in ``formal_sim.random``.
An undecided group is therefore not known to be false, but it is not proved either.
Before the split into groups, a single run of all checks at induction depth 2 did not finish its induction step in 20 minutes.

What is and is not proved
~~~~~~~~~~~~~~~~~~~~~~~~~

What the passing groups show is conditional on the undecided ones, so nothing about the three invariants is proved beyond the bounded depths of the next section.
The proofs cover only the narrow configuration.
Behaviour that needs more than three slots, two retirements, three checkpoints or four queue entries, such as the longer move chains and wider split decisions of the full size, is covered by the simulation tests only.
The ready bits (``grt_busy``) and the renamed source tags other than move roots are outside the invariants.

Bounded proofs
--------------

``make formal`` proves each invariant by bounded model checking from reset, with ``abc bmc3`` and without the strengthening invariants.
A depth of N cycles covers the reset cycle and N-1 cycles after it.
The wall times were measured with ``make formal FORMAL_JOBS=4`` on 8 cores shared with other work (load average about 30), and each includes elaboration and conversion, which take about half a minute.
The whole target took under four minutes.

.. list-table::
   :header-rows: 1

   * - Check
     - Depth
     - What the depth reaches
     - Wall time
   * - ``tag_state``
     - 5
     - three groups renamed and the first one in the buffer, so the state after the first allocations and eliminations. No retirement, restore, flush or walk takes effect
     - 130 s
   * - ``tag_alloc``
     - 6
     - the allocations of the first four groups. No released tag reaches the free list, and no restore, flush copy or walk beat takes effect before the last allocation
     - 192 s
   * - ``map_recovery``
     - 6
     - a redirect with a checkpoint of a branch of the first group, in the first cycle the buffer holds it, and the check after the restore. No flush copy, walk or committed-map write
     - 54 s

None of the bounded proofs reaches a walk.
``make formal-deep`` also runs ``bounded``, the three invariants together to a depth of 13, which contains the walk after a full window and the cycle after it.
The solver time grows steeply with depth, and in trial runs of the same tasks the next cycle of ``tag_state`` and of ``map_recovery`` did not finish in 7 minutes.

Walk after a full window
------------------------

A walk after a full window is a redirect without a checkpoint of a branch at the head of a full buffer, so that the walk returns all four entries behind it, followed by the check of ``map_recovery`` in the cycle after the walk ends.
``walk_reach`` (in ``make formal``) finds such a trace ending in cycle 12, as the counterexample to ``a_full_walk_late``, which claims that no such walk ever ends.
It checks only cycle 12 (SymbiYosys option ``skip``) and runs on a narrowed stimulus without flushes, wakeups, moves, sources or destinations, none of which the scenario needs.
It takes 51 s (``make formal FORMAL_JOBS=4``).
``walk_late`` (also in ``make formal``) proves ``a_full_walk_late`` with every choice open to a depth of 12, so no such walk ends before cycle 12.
It takes 44 s (``make formal FORMAL_JOBS=4``).

Random simulation
-----------------

``dv/formal/grt_formal_sim.sv`` drives the harness with random choices in Verilator and is run by ``make test`` as ``formal_sim.random`` (20,000 cycles), in the narrow configuration.
It checks the three invariants and every strengthening invariant as concurrent assertions, and the bound checkers of ``rtl/grt_checkers.f`` run too.
The stimulus cycles through four phases of 200 cycles: ordinary traffic, draining the buffer, filling it with branches until checkpoints run out, and resolving the oldest checkpoints until the branch without one reaches the head of a full buffer, which is then redirected.
The run fails if it sees fewer than 100 eliminations, 20 restores, 10 walks, one walk of a full window, 20 flushes or 60 completed recoveries.
It also prints the cycles in which S2 stalled on free tags, which were none in the default run.

Deliberate test bugs
--------------------

``dv/formal/grt_formal.sh bug <invariant>`` plants one bug in a copy of the RTL under ``build/formal`` and runs the bounded proof of that invariant, which must fail on one of its own assertions.
The wall times were measured with ``make formal FORMAL_JOBS=4``, like those of the bounded proofs.

.. list-table::
   :header-rows: 1

   * - Invariant
     - File
     - Bug
     - Caught by
     - Wall time
   * - ``tag_state``
     - ``rtl/grt_mvelim.sv``
     - the elimination queue records the slot's free-list tag instead of the root tag
     - ``a_tag_sharers`` in cycle 3
     - 126 s
   * - ``tag_alloc``
     - ``rtl/grt_free.sv``
     - every slot of a group takes the tag at the head
     - ``a_alloc_not_live`` in cycle 2
     - 91 s
   * - ``map_recovery``
     - ``rtl/grt_map_table.sv``
     - a restore copies the checkpoint's map over the old tags of the slots after its branch instead of under them
     - ``a_recovered_map`` in cycle 5
     - 70 s

Issue scheduler
---------------

The scheduler proofs check that ``grt_sched`` keeps every micro-op it takes in exactly one place, orders each queue by age, never gives a writeback port two results in one cycle, sends exactly the confirmed wakeups it owes, and selects a waiting micro-op within a fixed number of cycles.
They run SymbiYosys on the small configuration ``GRT_SCHED_SMALL``, which changes only two package parameters in ``rtl/sched/grt_sched_pkg.sv``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full size
     - Small
   * - ``QueueEntries``
     - 16
     - 4
   * - ``FillIds``
     - 8
     - 2

Every other size is that of the scalar build: six-wide dispatch with a three-group skid buffer, eight queues with two write ports each, six writeback ports per domain, 12 shadow slots, two dividers, and 8-bit tags and reorder-buffer indices.
With four entries a queue fills after two cycles of writes, so full queues, a blocked head group and the free-count path of dispatch are reached early in every trace.

Running the scheduler proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run the proofs that take at most about three minutes, and their deliberate test bugs, with

.. code-block:: sh

   make formal-sched

These are the bounded proofs of ``track``, ``wb``, ``wakeup`` and ``progress`` and the induction proof ``age_induction``, under the names ``formal_sched.<check>`` and ``formal_sched.<check>.test_bug``, and they are also part of ``make formal``.
``make formal-sched`` runs ``SCHED_FORMAL_JOBS`` (2) jobs at a time, and ``make formal`` runs them in the same pool of ``FORMAL_JOBS`` as the proofs of the rename block, the slowest first.
Each is limited to ``FORMAL_TIMEOUT``.
``make formal-deep`` runs the bounded proof of ``age`` (284 s) with its test bug, the deeper bounded proofs (``formal_sched.<property>_deep``) and the induction runs of the other properties (``formal_sched.<property>_induction``) with the test bug of ``wb_induction``, each limited to ``FORMAL_DEEP_TIMEOUT``.
These induction runs take 15 minutes or more each, too long for the ten minutes that ``make formal-sched`` may take in CI.

To run one check alone:

.. code-block:: sh

   dv/sched_formal/grt_sched_formal.sh proof track
   dv/sched_formal/grt_sched_formal.sh proof age_induction
   dv/sched_formal/grt_sched_formal.sh bug wakeup

The SymbiYosys directory of each run is ``build/sched_formal/<mode>.<check>/sby``, and the console output of a make check is in ``build/logs/formal_sched.<check>.log``.

Scheduler harness
~~~~~~~~~~~~~~~~~

``dv/sched_formal/grt_sched_formal_harness.sv`` instantiates ``grt_sched`` and forms every input from a free choice (``grt_sched_choice_t``) and the harness's own state.
A choice that would break a neighbour's rule of ``doc/scheduler.rst`` is turned into a legal one (a source or destination is left invalid, a status or fill is not sent), so the harness needs no assumption beyond reset, which is held in the first cycle only.
The random simulation drives the same harness, so the rules are checked there by the bound checkers of ``rtl/sched/grt_sched_checkers.f``.

.. list-table::
   :header-rows: 1

   * - Neighbour
     - How the harness keeps its rules
   * - dispatch
     - A group is presented only in a cycle after ``sched_dispatch_ready_dp`` was high. Its valid slots take consecutive reorder-buffer indices, legal classes, and sources only at the positions and in the domains of the class table.
   * - rename ready bits and tags
     - Each domain has eight tags, each free, pending (allocated, no confirmed wakeup yet), ready, or cooling. A destination takes a free tag that no earlier slot of the group takes. A source names a pending or ready tag, and it is presented ready exactly when the tag's confirmed wakeup has left before the presentation cycle and no earlier slot of the group writes it.
   * - retirement and tag reuse
     - A ready tag can be retired at any time. A retired tag, and every tag of a micro-op that a redirect or flush drops, cools for three cycles before it is free.
   * - load pipe
     - Every load on a load port's issue output that no mask drops gets a status four cycles after its select, hit, miss or retry by choice. A load that a squash dropped may get one too, which the block must ignore.
   * - memory fills
     - A fill names only an identifier that a miss status has named in that cycle or earlier and that has not been filled since.
   * - dividers
     - A divide on the issue output that no mask or squash drops is held, and its one notice may come from the cycle after the issue output on.
   * - branch unit and reorder buffer
     - A redirect or flush names one of the last eight micro-ops handed over that no squash has dropped, and the next group continues after the redirect point or at the flushed micro-op. Both can come in one cycle. A group is held back while a micro-op in the skid buffer or a queue, or the watched micro-op before its watch ends, lies more than 122 indices (``RobWindow`` − ``DispatchWidth``) behind the next index, as a full reorder buffer would hold it.

The window rule keeps every index that the block holds within 128 indices of the next one, half the 256 over which the block compares reorder-buffer age, so no index can come round again while its micro-op waits.

The harness follows one watched micro-op, which the choice picks in the cycle its group is taken.
It counts the skid-buffer slots and queue entries that hold the watched index and the queue entries that free it, and it follows the watched micro-op from the issue output through its execution: the masks and squashes of each cycle, the notice of a divide and the status of a load, up to its writeback slot.

Scheduler properties
~~~~~~~~~~~~~~~~~~~~

Each assertion is an immediate assertion for Yosys and a concurrent assertion in the random simulation, written once through the macro ``GRT_SCHED_CHECK``.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
     - Statement
   * - ``track``
     - ``a_track_one_place``, ``a_track_gone``, ``a_track_once``
     - From the cycle after its group is taken until it is freed or squashed, the watched micro-op is in exactly one skid-buffer slot or queue entry. After it is freed it is in none, and it is freed at most once.
   * - ``age``
     - ``a_age_order``, ``a_age_grant``, ``a_age_program``
     - Over the valid entries of every queue the age matrix is antisymmetric and transitive, so it is a strict order. The grant is the one request that no older request blocks, and there is a grant whenever there is a request. The matrix agrees with reorder-buffer order, and so the grant is the oldest request in program order.
   * - ``wb``
     - ``a_wb_single``
     - Counting every micro-op on an issue output with a destination and a fixed latency in its writeback slot, and every divider notice in its slot three cycles later, no writeback port of either domain has two results in one cycle. Results that a mask or squash drops later are still counted.
   * - ``wakeup``
     - ``a_wakeup_pending``, ``a_wakeup_exact``
     - A confirmed wakeup names only a pending tag, so never a tag whose owner was squashed in an earlier cycle or whose wakeup has already left, and no two wakeups of one cycle name the same tag. The watched micro-op's wakeup leaves exactly in the cycle two after a writeback slot that no mask, squash or load status dropped, and in no other cycle.
   * - ``progress``
     - ``a_progress``
     - No queue entry requests select for ``QueueEntries`` (4) cycles in a row without being selected. The bound and its reasoning are in ``doc/scheduler.rst`` (Select).

A cancelled micro-op is covered by ``a_wakeup_exact``: its writeback is dropped by the mask, so a wakeup for it fails the check, and the wakeup of its replay must still come.

Scheduler proof depths
~~~~~~~~~~~~~~~~~~~~~~

Reset is held in cycle 0, so a trace reaches these events at the earliest:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - 3
     - the first group is presented
   * - 5
     - the first select, and the broadcast of a single-cycle micro-op
   * - 8
     - the first confirmed wakeup, and the broadcast of a load selected in 5
   * - 9
     - the status of that load (hit, miss or retry)
   * - 10
     - its cancel or confirm mask, which also returns its issued dependents to not issued
   * - 11
     - the replay select of the load after a retry, or after a miss whose fill came in cycle 10 or earlier, and the cycle in which the load's own wakeup would have left had the mask not dropped it
   * - 17
     - the confirmed wakeup of the replayed load

A bounded proof to depth *d* covers cycles 0 to *d* − 1.
The solver time grows steeply once selects start in cycle 5.

.. list-table::
   :header-rows: 1

   * - Check
     - Mode, engine
     - Depth
     - Reaches
     - Result
     - Wall time
   * - ``formal_sched.track``
     - bounded, bitwuzla
     - 6
     - the first select, and the group written behind it
     - pass
     - 204 s
   * - ``formal_sched.age``
     - bounded, yices
     - 7
     - the first issue output and the frees of the first select
     - pass
     - 284 s
   * - ``formal_sched.wb``
     - bounded, yices
     - 10
     - the writeback slots of every fixed latency after the first selects, and the first load statuses
     - pass
     - 116 s
   * - ``formal_sched.wakeup``
     - bounded, yices
     - 8
     - no confirmed wakeup can leave yet, so only the absence of an early wakeup is checked
     - pass
     - 70 s
   * - ``formal_sched.progress``
     - bounded, yices
     - 12
     - a load's status in cycle 9, its cancel mask in cycle 10 with the cancel of its issued dependents, and the replay select in cycle 11
     - pass
     - 108 s
   * - ``formal_sched.age_induction``
     - k-induction, yices
     - 2
     - every reachable state (``a_age_order``, ``a_age_grant``)
     - pass
     - 160 s
   * - ``formal_sched.wakeup_deep``
     - bounded, yices
     - 11
     - the first confirmed wakeups of every fixed latency
     - no result, stopped while checking cycle 8
     - 1,170 s
   * - ``formal_sched.wb_deep``
     - bounded, yices
     - 14
     - a load's cancel mask in cycle 10 and its replay select in cycle 11
     - pass
     - 388 s
   * - ``formal_sched.wb_induction``
     - k-induction, yices
     - 4
     - every reachable state (``a_wb_single`` and its three invariants)
     - pass
     - 989 s
   * - ``formal_sched.progress_deep``
     - bounded, yices
     - 14
     - the broadcast of the replayed load in cycle 14 falls just outside
     - no result, stopped while checking cycle 13
     - 876 s
   * - ``formal_sched.age_deep``
     - bounded, yices
     - 9
     - two cycles more than ``age``
     - no result, stopped while checking cycle 7
     - 876 s
   * - ``formal_sched.track_deep``
     - bounded, bitwuzla
     - 8
     - two cycles more than ``track``
     - not run
     -
   * - ``formal_sched.track_induction``
     - k-induction, yices
     - 2
     - see below
     - base case passes, induction step has no result
     - stopped by the time-out of 2,400 s
   * - ``formal_sched.wakeup_induction``
     - k-induction, yices
     - 4
     - see below
     - base case passes, induction step has no result
     - stopped by the time-out of 3,000 s
   * - ``formal_sched.progress_induction``
     - k-induction, yices
     - 4
     - see below
     - induction step fails
     - 1,610 s

The times are wall times of the make target of each check, with at most two solver jobs at a time on a machine shared with other builds, and that of ``age_induction`` was measured with ``grt_sched_formal.sh`` alone.
The four other induction runs were measured with ``grt_sched_formal.sh`` (the SymbiYosys elapsed time), three at a time at a load average of 25 to 37 on eight cores, where the Yosys front end alone takes three to six minutes of each run.
At that load ``make formal-sched FORMAL_TIMEOUT=1500`` passed every check, with wall times of 471 s (``track``), 595 s (``wb``), 320 s (``wakeup``), 638 s (``progress``), 284 s (``age_induction``) and 571 s to 653 s for the four bounded test bugs, and 398 s for that of ``age_induction``. Every bug was caught by the assertion and in the cycle of the table below.
With the earlier default ``FORMAL_TIMEOUT`` of 540 s, ``formal_sched.track`` ran into the time-out there, after 282 s in the Yosys front end alone.

Scheduler induction proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~

``age_induction`` proves ``a_age_order`` and ``a_age_grant`` by k-induction with a depth of two, from any state of the block, so the age matrix is a strict order of the valid entries and the grant is the oldest request in every reachable state, at any depth.
No strengthening invariant is needed, because a pair flop changes only when one of its two entries is written, and a written entry is ordered after every entry that was valid.
``a_age_program`` is left out of the induction.

The induction tasks of the other four properties add strengthening invariants, assertions named ``l_<property>_*`` that tie the harness's own state to the block's.
They are compiled in with ``GRT_SCHED_FORMAL_LEMMAS``, and the producer and consumer invariants with ``GRT_SCHED_FORMAL_PRODUCERS``.
Every one of them also runs as a concurrent assertion in ``sched_formal_sim.random``, where they hold, so each is true on long runs from reset and not only in the states that the solver reaches.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Statement
   * - ``l_track_class``
     - Every skid-buffer micro-op has a class of the class table.
   * - ``l_track_window``, ``l_track_watch_window``
     - Every index in the skid buffer or a queue, and that of the watched micro-op until its watch ends, lies 1 to 128 indices behind the harness's next index.
   * - ``l_track_skid_count``, ``l_track_ready``, ``l_track_room``
     - The skid count is the number of skid groups that hold a micro-op, the harness's registered ready is that of dispatch, and after a cycle with ready high at least one group is empty.
   * - ``l_track_distinct``
     - No index is held in two places of the skid buffer and the queues.
   * - ``l_track_free``
     - The free count of every queue is its number of invalid entries.
   * - ``l_wb_divide_record``
     - A divide that the harness's divider holds is in the divider record of ``grt_sched_wake`` with the same index.
   * - ``l_wb_reserve``
     - Every result counted on an issue output or in a later slot of a writeback port that is not a load's holds its reservation bit.
   * - ``l_wb_future``
     - No counted slot of the next three cycles holds two results.
   * - ``l_wakeup_line``, ``l_wakeup_unique``
     - Every delay-line entry names a pending tag of the harness, owned by the entry's index in the first two stages, and no two entries of one domain name one tag.
   * - ``l_wakeup_watch``, ``l_wakeup_first``, ``l_wakeup_pipe``, ``l_wakeup_load``, ``l_wakeup_record``
     - While the watched micro-op owns its tag, the block holds a copy of it exactly where the harness's execution countdown expects one: in the latency pipeline, load pipeline or divider record, in the first delay stage in its writeback slot, and in the second delay stage after this cycle's cancel exactly when its writeback was counted.
   * - ``l_wakeup_alone``
     - The producer of a delay-line entry is issued and has no copy in flight, and it has left the block when its wakeup leaves.
   * - ``l_producer_owner``, ``l_producer_once``
     - Every copy of a micro-op with a destination names a pending tag that its index owns, and at most one skid or queue copy names a tag.
   * - ``l_source_slots``
     - Every vector in the skid buffer, a queue entry or an issue output holds only bits of the loads selected four and five cycles back, whose masks come in the next cycle and in this one.
   * - ``l_source_clean``, ``l_consumer_seen``
     - A source that is not ready holds no vector. A ready source with a vector has seen its producer's broadcast, so the producer is issued, has no copy in flight, and holds no vector bit, and for a load no own bit, that the source lacks.
   * - ``l_progress_slot``
     - The slot counters of ``grt_sched_load``, from which it names the slots whose status and masks are due, stay below ``ShadowSlots``.
   * - ``l_progress_regrant``, ``l_progress_wait``
     - An entry is granted again at the earliest four cycles after its last grant, and an entry that has waited *w* cycles has at most 3 − *w* older entries left that were not granted in those cycles.

Every task builds the ROMs that Yosys makes of the class tables (``class_queues``) out of logic (``memory_map -rom-only`` in the ``.sby`` script).
Without that, the tables are memories whose contents are set only at the initial state, so in an induction step the solver may choose them freely, and the first run of ``track_induction`` failed on a skid slot that the free table sent to three queues at once.

.. list-table::
   :header-rows: 1

   * - Property
     - Attempt
     - Depth
     - Outcome
   * - ``wb``
     - ``l_wb_divide_record``, ``l_wb_reserve``, ``l_wb_future``
     - 4
     - pass
   * - ``track``
     - every ``l_track_*`` invariant, class tables left as memories
     - 4
     - the induction step fails on ``l_track_distinct`` after 15 minutes of solver time, on the free class table
   * - ``track``
     - the same invariants, class tables built out of logic
     - 2
     - the base case passes, and the induction step has no result within the time-out of 40 minutes
   * - ``wakeup``
     - every ``l_wakeup_*``, ``l_producer_*``, ``l_source_clean`` and ``l_consumer_seen`` invariant but ``l_wakeup_alone``
     - 4
     - the induction step fails on ``l_producer_owner`` after 27 minutes of solver time
   * - ``wakeup``
     - the same with ``l_wakeup_alone``
     - 4
     - the base case passes, and the induction step has no result within the time-out of 50 minutes
   * - ``progress``
     - every ``l_progress_*``, ``l_producer_*``, ``l_source_clean`` and ``l_consumer_seen`` invariant, with the age properties
     - 4
     - the base case passes, and the induction step has no result after 51 minutes
   * - ``progress``
     - the same with ``l_source_slots``
     - 4
     - the induction step fails on ``l_producer_owner`` after 18 minutes of solver time

``wb_induction`` proves ``a_wb_single`` from any state that satisfies its three invariants, so no writeback port gets two results in one cycle at any depth.
The earlier form of ``l_wb_divide_record`` also required the harness's divide to hold no load bit, which fails in an induction step whose start state holds an unresolved bit in a queue entry.
The divider record drops its load bits after the mask cycle of its select while the harness keeps them, so only the harness can drop the divide first, and the weaker statement that the record holds every divide of the harness is enough.
The measured run predates the ``memory_map -rom-only`` line of the script.
That line only narrows the start states of the induction step to those with the real class tables, so the pass carries over.

The counterexample of the first ``wakeup`` attempt was not kept, because a second run of the script removed its directory.
``l_producer_owner`` needs the producer of a confirmed wakeup to have left the block when the wakeup leaves, which no invariant of that attempt stated, so the second attempt adds ``l_wakeup_alone``.
A producer's queue entry leaves only after the masks have cleared its vector. ``l_source_slots`` bounds the age of every held bit, but no invariant yet ties a held bit to a load whose status is still to come and whose record in ``grt_sched_load`` is live, so that its mask does come.
Nothing therefore rules out a start state that holds an issued entry with a bit whose mask never comes.
``l_progress_regrant`` rests on the same fact, because an issued entry requests again only after the mask of one of its bits, and the second ``progress`` attempt fails on ``l_producer_owner`` like the first ``wakeup`` attempt. Its counterexample is in ``build/sched_formal/proof.progress_induction/sby/engine_0`` of the run and was not analysed further.
``l_source_slots`` came after the second ``wakeup`` attempt, so the ``wakeup_induction`` task as committed, which compiles it in, has not been run.

What the scheduler proofs do not cover
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``formal_sched.wakeup`` ends before the first confirmed wakeup can leave in cycle 8, so it checks only that none leaves early, and the deeper run did not get past cycle 8 in 19 minutes. The wakeup properties are checked on real wakeups only by the random simulation.
* Only ``progress`` and ``wb_deep`` reach a load's cancel mask (cycle 10) and the replay select (cycle 11), and ``wb`` reaches the miss status (cycle 9) but not its cancel. For ``track`` and ``wakeup`` a miss, the cancel of its dependents and their replay are covered only by the random simulation, and no bounded proof reaches a confirmed wakeup that a cancel drops or the wakeup of a replayed load. ``wb_induction`` covers misses, cancels and replays at any depth for ``a_wb_single``.
* ``a_age_program`` and the properties ``track``, ``wakeup`` and ``progress`` are bounded.
* The queues have four entries. The progress bound of four cycles holds at this size without condition, while at 16 entries a repeated select of an older entry can lengthen it (see ``doc/scheduler.rst``).
* The harness never raises a notice for a divide that a mask or squash has dropped, never sends a status for a load that no select issued, and holds dispatch back before any held index is more than 122 indices old.
* Payload values are not checked: a tag, class or vector on the issue output is compared with the watched micro-op only through its reorder-buffer index.

Scheduler random simulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/sched_formal/grt_sched_formal_sim.sv`` drives the scheduler harness with random choices in Verilator, in the small configuration, and runs as ``sched_formal_sim.random`` in ``make test`` (20,000 cycles).
It checks every property of the five proofs and every strengthening invariant of the induction tasks as concurrent assertions, and the bound checkers of ``rtl/sched/grt_sched_checkers.f`` check the neighbours' rules and the block's own invariants.
The stimulus cycles through three phases of 300 cycles: ordinary traffic, few fills and notices so that the queues fill, and frequent redirects and flushes.
The run fails if it sees fewer than 10,000 micro-ops handed over, 200 cycles with a cancel, 100 misses, 100 fills, 100 notices, 200 squashes, 100 cycles with a full queue, or fewer than 100 watched micro-ops that complete and 100 watched wakeups.
With the default seed the run hands over 30,041 micro-ops, issues 27,055, sees 1,019 cycles with a cancel, 506 misses, 1,410 squashes and 9,507 cycles with a full queue, and follows 519 watched micro-ops, 428 of which complete.
Seeds 1 to 20 pass with the invariants, run from a build without coverage.
The simulation showed that the first form of ``l_wakeup_watch`` was wrong: a load that misses is in the second delay stage in its mask cycle although its writeback was not counted, so the stage is now compared after the cancel of that cycle.
The simulation found a fault of the harness itself, which a bounded proof could not reach: the watch could be handed to a new micro-op in the cycle in which the previous one was on the issue output, so the new one inherited its execution.

Scheduler deliberate test bugs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/sched_formal/grt_sched_formal.sh bug <property>`` plants one bug in a copy of ``rtl/sched`` under ``build/sched_formal`` and runs the bounded task ``<property>_bug`` (depth 12), which must fail on an assertion of that property.
``age_induction`` runs with the bug of ``age`` in induction mode, and ``wb_induction`` with the bug of ``wb`` in ``make formal-deep``.
In induction mode a failure of one of the property's strengthening invariants (``l_<property>_*``) also counts as caught.
The ``wb_induction`` bug has not been run yet.

.. list-table::
   :header-rows: 1

   * - Property
     - File
     - Bug
     - Caught by
     - Wall time
   * - ``track``
     - ``rtl/sched/grt_sched_dispatch.sv``
     - the head group of the skid buffer keeps the micro-ops it has written into the queues
     - ``a_track_one_place`` in cycle 5
     - 72 s
   * - ``age``, ``age_induction``
     - ``rtl/sched/grt_iq_age.sv``
     - a pair's age bit is written only when its row entry is free, not when its column entry is
     - ``a_age_order`` in the induction step of ``age_induction`` (the bounded ``age`` proof of ``make formal-deep`` was not run with this bug)
     - 130 s for ``age_induction`` (``make formal-sched-bug.age_induction``)
   * - ``wb``
     - ``rtl/sched/grt_sched_wake.sv``
     - the writeback reservations are not shifted into the next cycle
     - ``a_wb_single`` in cycle 8
     - 85 s
   * - ``wakeup``
     - ``rtl/sched/grt_sched_wake.sv``
     - the delay-line stages after the first ignore the squash
     - ``a_wakeup_pending`` in cycle 8
     - 68 s
   * - ``progress``
     - ``rtl/sched/grt_iq.sv``
     - the grant goes to the youngest request
     - ``a_progress`` in cycle 9
     - 104 s

The ``wakeup`` bug is caught in cycle 8, one cycle beyond the depth of ``formal_sched.wakeup``, which therefore cannot catch it. The bug task runs to depth 12.
