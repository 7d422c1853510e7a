Gorget-RAT formal proofs
========================

The formal proofs check the bookkeeping of physical registers in ``grt_rename``: that no tag is lost, shared wrongly or handed out twice, and that every recovery leaves the speculative map where the surviving micro-ops put it.
They run SymbiYosys on the small configuration (``GRT_SMALL``), which has registers 0 to 7 and 16 tags in every domain, with 4-bit tags.
Every other size is the full one: six micro-ops per group, eight retirements and walk entries per cycle, eight checkpoints and a 16-entry elimination queue.

Running the proofs
------------------

Run every proof and every deliberate test bug with

.. code-block:: sh

   make formal

The target prints one ``PASS`` or ``FAIL`` line per proof and per deliberate test bug and ends with a count, like the other targets.
It runs six SymbiYosys jobs in parallel, each limited to ``FORMAL_TIMEOUT`` (330 s).
Each job takes 2 to 3.5 minutes of processor time (elaboration, conversion to AIG, the check and, for a bug, the replay of its trace).
On 8 cores shared with other work (load average about 9 at the start) the target took 3.5 minutes.
On a machine loaded to about 22 runnable processes per 8 cores the jobs took up to 9 minutes, so you must raise ``FORMAL_TIMEOUT`` there, for example ``make formal FORMAL_TIMEOUT=1500``.
A proof passes only when SymbiYosys reports ``PASS`` for its full depth.
A time-out, an error or a counterexample is a failure.
A deliberate test bug passes only when its proof fails on an assertion of that proof.

To run one of them alone, for example while you debug a counterexample:

.. code-block:: sh

   dv/formal/grt_formal.sh proof tag_state
   dv/formal/grt_formal.sh bug tag_state

The SymbiYosys directory of each run is ``build/formal/<proof|bug>.<name>/sby``, with the trace of a counterexample in ``engine_0/trace.vcd``.
The console output of each check is in ``build/logs/formal.<name>.log``.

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
     - every tag is held exactly once among the free-list positions from the head up to the tail, the mapped tags and the tags awaiting release; the committed sharer count plus the queued eliminations of a tag equals its count minus one when it is mapped and zero otherwise; the speculative map names mapped tags only
   * - ``tag_alloc``
     - ``a_alloc_not_live``
     - every tag allocated when S2 advances has a count of zero, is not awaiting release, and is not allocated by an earlier slot of the same group
   * - ``map_recovery``
     - ``a_recovered_map``, ``a_committed_map``
     - in the cycle after a checkpoint restore, a walk's final beat and a flush copy, the speculative map equals the harness's committed map with the destinations of the first retirement stage, the buffer and the presented group applied in order; the unit's committed map always equals the harness's

Engines and depths
------------------

Every proof is a bounded model check with ``abc bmc3``, which was several times faster per step than ``smtbmc`` with yices on this harness.
No unbounded proof is run.
The lemmas of the simulation run (see below) are a start on an inductive invariant, but they do not yet cover S2 and the last-departed registers, and as extra assertions in the bounded check they made each step slower, so they run only in simulation.

.. list-table::
   :header-rows: 1

   * - Proof
     - Depth (cycles, the first in reset)
     - What the depth reaches
   * - ``tag_state``
     - 4
     - two groups renamed and the first one presented, so the state after the first allocations and eliminations. No retirement, restore, flush or walk
   * - ``tag_alloc``
     - 4
     - the allocations of the first two groups
   * - ``map_recovery``
     - 6
     - a redirect with a checkpoint of a branch of the first group, in the first cycle the buffer holds it, and the check after the restore. No flush copy, walk or committed-map write falls within the depth

These depths fall far short of the target in the README, which is a recovery with a walk after a full window.
Filling the nine entries with eight checkpointed branches and a branch without one, resolving and retiring the eight, refilling behind the branch and walking it takes about 15 cycles, and the solver time grows steeply with depth: the fifth cycle of ``tag_state`` and ``tag_alloc`` did not finish within 8 minutes on a loaded machine.
The ``walk_cover`` task of ``dv/formal/grt_formal.sby`` covers that scenario with a depth of 18 but is not part of ``make formal``, because it had not reached a trace after 10 minutes.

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
     - a checkpoint stores the map before its group instead of after its slot
