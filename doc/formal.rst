Gorget-RAT formal proofs
========================

The formal proofs check the bookkeeping of physical registers in ``grt_rename``: that no tag is lost, shared wrongly or handed out twice, and that every recovery leaves the speculative map where the surviving micro-ops put it.
They run SymbiYosys on the small configuration (``GRT_SMALL``), which has registers 0 to 7 and 16 tags in every domain, with 4-bit tags.
Every other size is the full one: six micro-ops per group, eight retirements and walk entries per cycle, eight checkpoints and a 16-entry elimination queue.

Running the proofs
------------------

Run the proofs of ``make ci`` with

.. code-block:: sh

   make formal

The target runs the three proofs, their three deliberate test bugs and the walk witness (see below), prints one ``PASS`` or ``FAIL`` line for each and ends with a count, like the other targets.
It runs ``FORMAL_JOBS`` (6) SymbiYosys jobs in parallel, each limited to ``FORMAL_TIMEOUT`` (540 s).
On a loaded machine you must raise the time-out, for example ``make formal FORMAL_TIMEOUT=1500``.

The deep proofs run outside ``make ci`` with

.. code-block:: sh

   make formal-deep

Each of its jobs is limited to ``FORMAL_DEEP_TIMEOUT`` (3600 s).

A proof passes only when SymbiYosys reports ``PASS`` for its full depth.
A time-out, an error or a counterexample is a failure.
A deliberate test bug passes only when its proof fails on an assertion of that proof.

To run one check alone, for example while you debug a counterexample:

.. code-block:: sh

   dv/formal/grt_formal.sh proof tag_state
   dv/formal/grt_formal.sh bug tag_state
   dv/formal/grt_formal.sh reach walk_reach

The SymbiYosys directory of each run is ``build/formal/<mode>.<check>/sby``, with the trace of a counterexample in ``engine_0/trace.vcd``.
The console output of each check is in ``build/logs/formal.<check>.log``.

The same harness also runs in Verilator with random stimulus as ``formal_sim.random``, one of the checks of ``make test`` (see below).

Harness
-------

``dv/formal/grt_formal_harness.sv`` instantiates ``grt_rename`` and drives every one of its inputs.
Its only inputs are the clock, the reset and a packed structure of free choices (``grt_formal_choice_t`` in ``grt_formal_pkg``).
SymbiYosys leaves the choices unconstrained in every cycle, and the harness turns them into legal stimulus, so the interface rules are built into the stimulus rather than assumed afterwards.
The only assumption is the reset: ``rst_ni`` is low in the first cycle and high afterwards.
Flops without a reset in the unit start from arbitrary values.

The harness holds a reorder buffer of nine entries.
Nine is the fewest that can hold eight branches with checkpoints and one branch renamed without a checkpoint, which is what a walk needs.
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
     - the oldest live entries, up to eight, stopping at a branch that holds a checkpoint and is not resolved
   * - ``rob_rename_flush_rt``
     - only on a live entry that does not retire in that cycle, never during the two cycles before the flush copy
   * - ``branch_rename_resolve_ex``
     - a live branch that holds a checkpoint and is not resolved, each branch once, never the redirecting branch, two different branches on the two ports
   * - ``branch_rename_redirect_ex``
     - a live conditional branch or jalr that is not resolved and does not retire in that cycle, so it is the oldest mispredicted branch at that time. The checkpoint comes from the branch, or is arbitrary when the branch has none. Younger entries are dropped on a restore or flush and walked otherwise
   * - ``rob_rename_walk_wk``, ``rob_rename_walk_done_wk``
     - from the cycle after the redirect, zero to eight of the squashed entries per cycle, youngest first, each once, with done on the beat that empties them (alone when nothing was squashed). A further redirect without a checkpoint extends the walk down to the older branch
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

Properties
----------

Each property is asserted for both domains.
Yosys takes the immediate assertion form, and the Verilator run checks the same expression as concurrent SVA (macro ``GRT_FORMAL_CHECK``).

.. list-table::
   :header-rows: 1

   * - Proof
     - Assertions
     - Checked
   * - ``tag_state``
     - ``a_tag_state``, ``a_tag_sharers``, ``a_speculative_mapped``
     - every tag is held exactly once among the free-list positions from the head up to the tail, the mapped tags and the tags awaiting release; the committed sharer count of a tag (the sum of the counts of the table entries that hold it) plus its queued eliminations equals its count minus one when it is mapped and zero otherwise; the speculative map names mapped tags only
   * - ``tag_alloc``
     - ``a_alloc_not_live``
     - every tag allocated when S2 advances has a count of zero, is not awaiting release, and is not allocated by an earlier slot of the same group
   * - ``map_recovery``
     - ``a_recovered_map``, ``a_committed_map``
     - in the cycle after a checkpoint restore, a walk's final beat and a flush copy, the speculative map equals the harness's committed map with the destinations of the first retirement stage, the buffer and the presented group applied in order; the unit's committed map always equals the harness's

The deep proofs ``tag_state_deep``, ``tag_alloc_deep`` and ``map_recovery_deep`` check the same assertions to a greater depth.

Depth of a recovery after a full window
---------------------------------------

The specification asks for an unbounded proof, or else a bounded one that reaches a recovery with a walk after a full window.
In the harness this is a redirect without a checkpoint of a branch at the head of a full buffer, so that the walk returns all eight entries behind it, followed by the check of ``map_recovery`` in the cycle after the walk ends.
The earliest such trace ends in cycle 13 (the reset is cycle 0), so a bounded proof needs a depth of 14 cycles to contain it.

The depth follows from the checkpoints and from the buffer.
A conditional branch or jalr goes without a checkpoint only when all eight are held as its group leaves S2, and a group takes at most three, so at least eight branches in three groups go before it.
They must all resolve, at most two per cycle and at the earliest in the cycle after they are presented, and then retire before the branch reaches the head.
The buffer takes a group in S2 only when the buffer, the presented group and that group fit in nine entries, so it can be full again only three cycles after its last retirement.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Events of the earliest trace
   * - 0
     - reset
   * - 1 to 3
     - groups of three branches are taken (cycles 1, 2 and 3) and leave S2 with checkpoints 0 to 7 (cycles 2, 3 and 4), the third branch of the third group without one
   * - 4 to 7
     - two branches resolve in every cycle
   * - 5 to 8
     - the resolved branches retire, two per cycle, while groups of two are presented behind the branch without a checkpoint (cycles 7 to 10)
   * - 11
     - the buffer holds that branch at its head and eight entries behind it, and the branch redirects
   * - 12
     - the walk returns the eight entries in one beat with done
   * - 13
     - ``a_recovered_map`` checks the map

Two checks confirm the depth.
``walk_reach`` (in ``make formal``) finds such a trace ending in cycle 13, as the counterexample to ``a_full_walk_late``, which claims that no such walk ever ends.
It checks only cycle 13 (SymbiYosys option ``skip``), because proving the earlier cycles clean is the task of ``walk_late``.
It runs on a narrowed stimulus without flushes, wakeups, moves, sources or destinations, none of which the scenario needs.
``walk_late`` (in ``make formal-deep``) proves ``a_full_walk_late`` with every choice open to a depth of 13, so no such walk ends before cycle 13.

Engines and depths
------------------

The proofs are bounded model checks.
No unbounded proof completes on this harness, see below.

.. list-table::
   :header-rows: 1

   * - Check
     - Target
     - Engine
     - Depth (cycles, the first in reset)
     - What the depth reaches
   * - ``tag_state``
     - ``make formal``
     - ``abc bmc3``
     - 4
     - two groups renamed and the first one presented, so the state after the first allocations and eliminations. No retirement, restore, flush or walk
   * - ``tag_alloc``
     - ``make formal``
     - ``abc bmc3``
     - 4
     - the allocations of the first two groups
   * - ``map_recovery``
     - ``make formal``
     - ``abc bmc3``
     - 6
     - a redirect with a checkpoint of a branch of the first group, in the first cycle the buffer holds it, and the check after the restore. No flush copy, walk or committed-map write
   * - ``walk_reach``
     - ``make formal``
     - ``smtbmc yices``
     - 14, checked in the last cycle only
     - the walk after a full window and the cycle after it
   * - ``tag_state_deep``, ``tag_alloc_deep``, ``map_recovery_deep``
     - ``make formal-deep``
     - ``abc bmc3``
     - 14
     - the walk after a full window and the cycle after it
   * - ``walk_late``
     - ``make formal-deep``
     - ``smtbmc yices``
     - 13
     - every cycle before the walk after a full window can end

The wall times below were measured with two or three jobs in parallel on 8 cores shared with other work (load average about 13).
Each includes elaboration and conversion, which take about a minute, and for a deliberate test bug the replay of its trace.

.. list-table::
   :header-rows: 1

   * - Check
     - Wall time
     - Measured by
   * - ``tag_state``, its deliberate test bug
     - 129 s, 206 s
     - ``make formal FORMAL_JOBS=2``
   * - ``tag_alloc``, its deliberate test bug
     - 107 s, 167 s
     - ``make formal FORMAL_JOBS=2``
   * - ``map_recovery``, its deliberate test bug
     - 113 s, 145 s
     - ``make formal FORMAL_JOBS=2``
   * - ``walk_reach``
     - 217 s
     - ``make formal-reach.walk_reach``
   * - ``walk_late``
     - 1,869 s
     - ``dv/formal/grt_formal.sh proof walk_late``
   * - deliberate test bugs of ``tag_state_deep``, ``tag_alloc_deep``, ``map_recovery_deep``
     - 171 s, 140 s, 110 s
     - ``make formal-deep-bug.<proof>``

The deep proofs do not finish.
The time of ``abc bmc3`` grows steeply with every cycle once the groups reach the buffer.
``tag_alloc`` takes 40 s for its fourth cycle and did not finish its fifth in 5 minutes, and ``tag_state`` took more than 8 minutes for its fifth on a loaded machine.
``map_recovery`` takes 85 s for its sixth cycle and did not finish its seventh in 7 minutes.
The three deep proofs are therefore known issues in the ``Makefile``, and ``make formal-deep`` reports them as such after ``FORMAL_DEEP_TIMEOUT``.
None of the following brought the required depth within reach:

* ``smtbmc`` with bitwuzla, which took 3 minutes for the fifth cycle of ``tag_alloc`` and did not finish the sixth in 6 minutes;
* ``smtbmc`` with yices and the simulation lemmas added as assertions, because it assumes each proven cycle in the next, which took more than a minute for the fourth cycle of ``tag_state``;
* ABC's ``scorr`` and ``dc2`` ahead of ``bmc3``, which halved the fourth cycle of ``tag_alloc`` (19 s) but did not finish the fifth in 12 minutes;
* groups of at most three micro-ops, with sources on moves only and no wakeups, which cut the fifth cycle of ``tag_alloc`` to 12 s but did not finish the sixth in 7 minutes.

``abc pdr`` did not finish any of the three proofs within a 15-minute limit.
Temporal induction (``smtbmc yices``, two steps) with the simulation lemmas added fails on all three, because the lemmas are not inductive.
Its induction step starts from states that cannot be reached from reset and breaks the free-list and queue lemmas (``l_head``, ``l_queue``, ``l_allocated``) or the speculative-map lemma (``l_speculative``).

Random simulation
-----------------

``dv/formal/grt_formal_sim.sv`` drives the harness with random choices in Verilator and is run by ``make test`` as ``formal_sim.random`` (20,000 cycles).
It checks the three properties as concurrent assertions, together with lemmas (``GRT_FORMAL_LEMMAS``) that tie the unit's state to the micro-ops in flight: the speculative map at every cycle, the free-list order from the committed head, the window, the queue order, the contents of every held checkpoint, the checkpoint valid bits and ages, the walk and flush sequencing and the first retirement stage.
The bound checkers of ``rtl/grt_checkers.f`` run too.
The stimulus cycles through four phases of 200 cycles: ordinary traffic, draining the buffer, filling it with branches until checkpoints run out, and resolving the oldest checkpoints until the branch without one reaches the head of a full buffer, which is then redirected.
The run fails if it sees fewer than 100 eliminations, 20 restores, 10 walks, one walk of a full window, 20 flushes or 60 completed recoveries.

Deliberate test bugs
--------------------

``dv/formal/grt_formal.sh bug <proof>`` plants one bug in a copy of the RTL under ``build/formal`` and runs that proof, which must fail on one of its own assertions.
A deep proof has the bug of its shallow proof.

.. list-table::
   :header-rows: 1

   * - Proof
     - File
     - Bug
   * - ``tag_state``
     - ``rtl/grt_mvelim.sv``
     - the elimination queue records the slot's free-list tag instead of the root tag
   * - ``tag_alloc``
     - ``rtl/grt_free.sv``
     - every slot of a group takes the tag at the head
   * - ``map_recovery``
     - ``rtl/grt_map_table.sv``
     - a restore copies the checkpoint's map over the old tags of the slots after its branch instead of under them
