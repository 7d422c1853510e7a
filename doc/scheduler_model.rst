Scheduler replay models
=======================

The load shadow, cancel, confirm, fill and squash rules of the issue scheduler are checked in two Murphi models, written from the architecture at the same time as the RTL.
Each model is a cycle-accurate description of the scheduler at the smallest size at which the rules collide, placed between a nondeterministic dispatch, load pipe, memory and reorder buffer.
Rumur explores every state the model can reach and checks in each of them that no completed micro-op consumed a cancelled value, that every micro-op completes once, that no confirmed wakeup is wrong or taken back, and that every micro-op can still complete.

``dv/model/grt_sched_replay.m`` holds a load port (M0) and the ALU port I0 with alu and branch micro-ops, and it is the model for redirects.
``dv/model/grt_sched_pipe.m`` holds the same load port and the ALU port I3 with alu, int-to-FP and divide micro-ops, so it adds a two-cycle broadcast, the divider with its record and notice, and the reservation of int WB3.
Both models have the arrival match, the skid buffer, the delay line, flushes and the rename block's ready bits.

Running the models
------------------

The models need Rumur and a C compiler.
Rumur is in the Debian archive:

.. code-block:: sh

   apt-get update
   apt-get install -y rumur

Run every model and every deliberate fault with

.. code-block:: sh

   make model

The target is outside ``make ci``.
For each model it generates the verifier into ``build/model``, compiles it with ``cc -O2 -mcx16`` and runs it, then does the same for a copy of the model with one deliberate fault switched on.
It prints one ``PASS`` or ``FAIL`` line per run with the state count, the first failure of a fault copy, and ends with the count of passed and failed runs.
A model passes when its verifier reports no error.
A fault copy passes only when its verifier fails with the message named for it in the ``Makefile`` (``<model>_<fault>_EXPECT``), so a copy that fails to build or fails for another reason counts as a failure.
Every run is limited to ``MODEL_TIMEOUT`` (300 s) and uses ``MODEL_THREADS`` (2) threads.

The log of each run is ``build/logs/model.<model>.log`` or ``build/logs/model.<model>.<fault>.fault.log``.
A failing run prints its counterexample there, one rule firing per step with the variables that changed.
Each clock cycle is two steps, the ``memory`` rule that chooses the load status and the fills of the cycle, and the ``cycle`` rule that chooses the dispatch group, the redirect or notice and the flush and then clocks the model.
To rerun one model by hand:

.. code-block:: sh

   rumur --threads 2 --output build/model/replay.c dv/model/grt_sched_replay.m
   cc -O2 -mcx16 -o build/model/replay build/model/replay.c -lpthread
   build/model/replay

The fault copies are ``build/model/<model>_<fault>.m``, made by setting the constant ``Fault`` at the top of the model.
The RTL has no such switch.

Model contents
--------------

Each model runs one of a few fixed programs of four micro-ops, chosen at the start.
A micro-op's reorder-buffer index is its position in the program, and its destination tag is its own number, so a refetched micro-op takes the same index and tag again at once.
This is the earliest reuse that a squash allows.

.. list-table::
   :header-rows: 1

   * - Model
     - Program (producers in parentheses)
     - Purpose
   * - ``replay``
     - load, alu (0), load (1), alu (2, 1)
     - load chain through an ALU op
   * - ``replay``
     - load, load, branch (0), alu (1, 0)
     - two loads, a branch in the shadow of the first
   * - ``replay``
     - alu, load (0), alu (1), alu (0)
     - an older result read again after a flush
   * - ``replay``
     - load, load (0), alu (1), branch (1, 0)
     - pointer chase, a load selected in the shadow of its address load
   * - ``pipe``
     - load, divide (0), load, alu
     - divide in the shadow of a load whose slot is reused
   * - ``pipe``
     - load, int-to-FP (0), alu (1), divide (2)
     - two-cycle broadcast in the cancel cycle
   * - ``pipe``
     - alu, load (0), divide (1), alu (2, 0)
     - divide result read after a flush
   * - ``pipe``
     - divide, load, divide (1), alu (0)
     - two divides, the second in the shadow of a load

The state of the scheduler is kept as the RTL will keep it.

.. list-table::
   :header-rows: 1

   * - Structure
     - Size in the model
   * - MEM0 and the ALU queue
     - two entries each, two writes per queue per cycle, oldest-ready select
   * - Skid buffer
     - every presented micro-op not yet written, written in order
   * - Source state
     - ready bit and 6-bit speculation vector per source, two sources per micro-op
   * - Load slots
     - the load selected in each of the last five cycles, with its registered status and whether its fill has come
   * - Delay line
     - three stages per writeback port (two ports in ``replay``, three in ``pipe``)
   * - Divider
     - the record, the divider's own copy of the divide, the notice stages and the reservation of int WB3 (``pipe`` only)
   * - Rename ready bits
     - one per tag, set by ``sched_rename_wakeup`` and cleared when the tag is presented again
   * - Fill identifiers
     - two, each outstanding from the miss that names it until its fill

The environment may do in each cycle whatever the neighbours' rules allow:

* present a group of up to three micro-ops, the next ones in program order, in any cycle (four micro-ops never fill a skid buffer of three groups, so ``sched_dispatch_ready`` is always high)
* send a hit, a miss with either fill identifier or a retry for every load in its status cycle that was not cancelled
* deliver either or both outstanding fills, from the cycle of the miss that names them
* raise a divider notice in any cycle after the divide has entered the divider (``pipe``)
* redirect on a branch in its writeback cycle, dropping the younger micro-ops (``replay``)
* flush on any micro-op whose writeback slot has come and whose older micro-ops have all written back, up to two recoveries per program

A flush and a redirect can come in the same cycle, and the group presented in that cycle is dropped whole.
After a squash the dropped micro-ops are presented again from the oldest one, so every program can always finish.
When every micro-op has completed and every pipe is empty, the model starts the program again.

Checks
------

.. list-table::
   :header-rows: 1

   * - Message
     - Meaning
   * - ``completed micro-op consumed a cancelled value``
     - A micro-op wrote back (or a load hit) although one of its producers had no real result when it was selected. A result is real once its micro-op has completed with real sources, and it stops being real only when the micro-op is squashed.
   * - ``micro-op completed twice``
     - A micro-op completed again without having been squashed.
   * - ``confirmed wakeup for a value that is not real``
     - A wakeup left the delay line for a micro-op that had not completed, was cancelled or was squashed.
   * - ``wakeup sent with an unresolved bit``
     - A wakeup left the delay line with a bit that was never confirmed or cancelled.
   * - ``wakeup for a tag that is already ready``
     - The rename block's ready bit was already set, so a confirmed wakeup would have been sent twice.
   * - ``broadcast for a source that is already ready``
     - A broadcast matched a source that was still ready, which means an earlier wakeup of the same value was taken back without a cancel.
   * - ``vector bit held past its mask cycle``
     - A vector still held a slot's bit after the cycle in which that slot's mask was applied, so the bit would name the next load of the slot.
   * - ``two results on one writeback port``, ``two broadcasts on one writeback port``
     - Two micro-ops used int WB3 or its broadcast bus in one cycle.
   * - ``notice without a matching divider record``, ``divide issued to a busy divider``
     - The divider took a notice or a divide that its state does not expect.
   * - ``divider record and divider agree``
     - Invariant. A valid divider record has its divide on the issue output or in the divider.
   * - ``every micro-op completes or is squashed``
     - Liveness. From every state the model reaches, a state in which every micro-op of the program has completed must still be reachable, which fails on any hang.

A broadcast, wakeup, notice or divide that the receiving state does not expect stops the run with one of these errors.
A fill that no load waits for is ignored, as stated below.
Each model also has cover points for the cases it must reach, for example a group presented in a cancel cycle, a load dropped from its slot by a cancel, a fill in the status cycle, two loads waiting for one fill, a full queue that holds a micro-op in the skid buffer, a flush that keeps an older delay-line entry, a two-cycle broadcast dropped in its own bus cycle and a divide held back by the busy divider.
Rumur reports a cover point that is never hit as an error, so the model passes only when all of them are reached.

Scaling and omissions
---------------------

The models keep every timing of the scheduler.
A load selected in cycle X broadcasts in X+3, gets its status in X+4 and its masks in X+5, and its slot is taken again by the load selected in X+6.
The shadow slots are therefore not scaled (S = 6 for the one load port).
To keep the state count down, a vector bit is named by the age of its load in cycles rather than by the free-running slot counter, and every vector is rotated by one position per cycle.
Because every vector is rotated together, this is the same as the counter, and it puts the mask of every cycle on one position.

The models leave out:

* the second load port, the other ALU ports, the FP queues and the register domains (an ALU op that reads an int-to-FP result stands for an FP consumer)
* stores, multiplies and FP arithmetic, since a pending broadcast of any fixed latency is masked like the two-cycle convert's
* six of the eight fill identifiers (the two fill inputs per cycle are kept)
* the handshake of ``sched_dispatch_ready`` and groups of more than three micro-ops
* reset, which starts every run from an empty scheduler
* the lap bit of the reorder-buffer index, since four micro-ops never wrap
* writeback ports other than int WB3 (alu and divide on I3), FP WB4 (int-to-FP), the load port and, in ``replay``, I0's port
* redirects in ``pipe``, because I3 takes no branches (its squashes come from flushes)
* the vector build

Decisions the specification must state
--------------------------------------

Writing the models needed the following choices, which the timing rules leave open.
The specification must state them, and the RTL must follow them.

* A load's queue entry changes state at the end of its mask cycle (X+5), not at the end of its status cycle. A hit frees the entry and a miss or retry returns it to not issued then, so the load cannot be selected in X+5 and is eligible again from X+6.
* A fill in the status cycle or the mask cycle is held with the registered status, because the entry does not wait for it yet. The entry then starts X+6 without waiting for the fill.
* A fill that names no waiting load is ignored. It comes when the load that missed was squashed.
* Queue writes use the free entries of the registered state. An entry freed at the end of a cycle is not written at the end of that same cycle.
* A wakeup that leaves the delay line in the cycle of a redirect or flush that squashes its micro-op is still sent, because the drop takes effect at the end of the cycle. The rename block must clear a tag's ready bit when it allocates the tag again, so the wakeup does no harm.
* A micro-op selected in the cycle of a squash that drops it does not appear on the issue output. The models drop it in that cycle.
* A squashed divide must leave the divider by the end of the squash cycle. The refetched divide takes the same reorder-buffer index, so a late notice of the squashed divide would match the new record and would not be ignored.
* After a divide is cancelled its record is cleared at the end of the cancel cycle. Divide eligibility comes from the registered record, so the next divide can be selected in the cycle after the cancel.
* One broadcast per writeback port per cycle follows from the reservation vector, because every user of a port broadcasts exactly one cycle before its writeback slot. The specification should say so, since the bus conflict comes a cycle before the writeback conflict.

Results
-------

The real models found no counterexample in the timing rules.
The table gives the figures of ``make model`` with Rumur 2025.02.02, on the shared eight-core build machine with two threads.
Most of each run's time goes into the liveness check, and the compile of each verifier takes another 10 to 20 s.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time
     - Result
   * - ``replay``
     - 76,171
     - 185,113
     - 18 s
     - no error
   * - ``replay`` fault ``arrival_cancel``
     - 1,180
     - 1,580
     - under 1 s
     - vector bit held past its mask cycle
   * - ``replay`` fault ``skid_cancel``
     - 2,238
     - 3,615
     - under 1 s
     - completed micro-op consumed a cancelled value
   * - ``replay`` fault ``flush_older``
     - 78,182
     - 189,247
     - 19 s
     - liveness violated
   * - ``replay`` fault ``redirect_line``
     - 9,173
     - 20,290
     - 1 s
     - confirmed wakeup for a value that is not real
   * - ``pipe``
     - 107,777
     - 260,164
     - 24 s
     - no error
   * - ``pipe`` fault ``bus_cancel``
     - 2,558
     - 3,457
     - under 1 s
     - vector bit held past its mask cycle
   * - ``pipe`` fault ``divider_confirm``
     - 2,052
     - 2,683
     - under 1 s
     - vector bit held past its mask cycle
   * - ``pipe`` fault ``divide_reservation``
     - 6,428
     - 11,112
     - under 1 s
     - two broadcasts on one writeback port
   * - ``pipe`` fault ``flush_record``
     - 675
     - 860
     - under 1 s
     - invariant divider record and divider agree

The state counts of the fault copies change from run to run, because the two threads reach the first error in a different order.
The whole of ``make model`` took 3 min 33 s.

Counterexamples and directed tests
----------------------------------

Each deliberate fault breaks one rule, and the counterexample Rumur gives for it is written below as a directed test for the RTL testbench.
In every test cycle 0 is the first cycle in which dispatch presents a group, L0 is a load whose address is ready, and the queues are empty at the start.
With these stimuli L0 is written into MEM0 at the end of cycle 1, selected on M0 in cycle 2 (slot 2), broadcasts in cycle 5 and has its status in cycle 6.

Arrival match in the cancel cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Fault ``arrival_cancel`` applies the cancel mask to stored vectors but not to the arrival match.

Stimulus
   1. Cycle 0: present L0.
   2. Cycle 6: the status of L0 is a miss with fill identifier 0.
   3. Cycle 7: present a branch B2 whose source is L0's destination. The cancel mask of this cycle holds slot 2, and L0's broadcast of cycle 5 is still in the delay line. Fill identifier 0 comes in the same cycle.

Expected outcome
   B2 is registered with its source not ready. L0 is selected again in cycle 8 (slot 2 again), broadcasts in 11 and hits in 12. B2 is selected in 12 at the earliest and is on I0's issue output in 13, and L0's tag leaves on ``sched_rename_wakeup`` in 14 only.

   With the fault, B2 is registered ready with slot 2's bit, is selected in 9 and resolves in 10 on the missed value, and the hit of the replayed load in slot 2 later confirms it.

Skid buffer in the cancel cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Fault ``skid_cancel`` leaves a buffered micro-op ready when a cancel names its bit.

Stimulus
   1. Cycle 0: present L0.
   2. Cycle 6: present A1, an alu op that reads L0. The status of L0 is a miss with fill identifier 0.
   3. Cycle 9: fill identifier 0.

Expected outcome
   A1 matches L0's delay-line entry in cycle 6 and is registered ready with slot 2's bit, which is correct because the cancel comes one cycle later. In cycle 7 it is in the skid buffer, where the cancel takes its ready bit, and it is written into the queue not ready at the end of 7. L0 is selected again in 10, broadcasts in 13, and A1 is selected in 14 at the earliest.

   With the fault, A1 is selected in 8 and writes back in 9 with the missed value, which the model reports as a completed micro-op that consumed a cancelled value.

Flush with an older delay-line entry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Fault ``flush_older`` drops every delay-line entry on a flush, including those of micro-ops older than the excepting one.
Rumur's counterexample took a flush of L0 and then the flush below. With one recovery per program the model gives the test below directly.

Stimulus
   1. Cycle 0: present L0. Cycle 1: present L1, a second load, which is selected in 3 and broadcasts in 6.
   2. Cycle 6: L0 hits. Cycle 7: L1 hits.
   3. Cycle 7: ``rob_sched_flush`` names L1.
   4. Cycle 8: present L1 again. Cycle 9: present B2, a branch that reads L0, and A3, an alu op that reads L1 and L0.

Expected outcome
   L0's broadcast of cycle 5 is older than the flush, so it leaves on ``sched_rename_wakeup`` in cycle 8, and B2 is presented in 9 with that source ready. L1's broadcast of cycle 6 is dropped and its tag is not sent. Every micro-op completes.

   With the fault, L0's wakeup is dropped in cycle 7, its ready bit in the rename block stays low, and B2 and A3 never issue.

Two-cycle broadcast in the cancel cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Fault ``bus_cancel`` puts a pending broadcast on its bus in the cancel cycle without the cancel mask.

Stimulus
   1. Cycle 0: present L0.
   2. Cycle 4: present C1, an int-to-FP op that reads L0, and a consumer of C1. C1 takes L0's broadcast in 5 and is selected on I3 in 6 with slot 2's bit.
   3. Cycle 6: the status of L0 is a miss with fill identifier 0.

Expected outcome
   C1's broadcast is due on FP WB4's bus in cycle 7, the cancel cycle, and it is dropped. The bus carries nothing in 7, C1 leaves execution without a writeback in 8 and returns to not issued, the consumer stays not ready, and no wakeup for C1's tag leaves in 10.

   With the fault, the bus carries C1's tag with the cancelled bit in 7, so a consumer that captures it issues on the missed value.

Confirmed bit in the divider
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Fault ``divider_confirm`` lets execution keep a divide's confirmed bits.

Stimulus
   1. Cycle 0: present L0. Cycle 4: present D1, a divide that reads L0. D1 takes L0's broadcast in 5 and is selected on I3 in 6 with slot 2's bit.
   2. Cycle 6: L0 hits.
   3. Cycle 6: present L2, an independent load, which is selected in 8 and takes slot 2 again. Its status in 12 is a miss.
   4. Cycle 16: the divider raises its notice for D1.

Expected outcome
   The confirm of cycle 7 frees D1's entry and clears slot 2's bit from the divide in execution, so the cancel of cycle 13 does not touch it. The notice in 16 is taken, D1 broadcasts in 18, writes back on int WB3 in 19 and its wakeup leaves in 21.

   With the fault, the divide still holds slot 2's bit after cycle 7. The model stops there, and in the RTL the cancel of cycle 13 would drop the divide, which no entry issues again, so the divider record would wait for a notice forever.

Reservation of int WB3
~~~~~~~~~~~~~~~~~~~~~~

Fault ``divide_reservation`` lets an alu op on I3 ignore the reservation vector of int WB3.

Stimulus
   1. Cycle 0: present L0. Cycle 4: present D1, a divide that reads L0. L0 hits in 6, and D1 is selected on I3 in 6.
   2. Cycle 8: the divider raises its notice for D1, which reserves int WB3 in cycle 11. Present L2, an independent load, and A3, an alu op whose sources are ready.

Expected outcome
   A3 is written into the queue at the end of 9 and could be selected in 10, but its writeback slot 11 is reserved, so it is selected in 11 and writes back in 12. D1 broadcasts in 10 and writes back in 11.

   With the fault, A3 is selected in 10, and it broadcasts on int WB3's bus in the same cycle as D1, a cycle before both would write back in 11.

Wakeup of a micro-op squashed by a redirect
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Fault ``redirect_line`` keeps the delay-line entries of the micro-ops that a redirect drops.

Stimulus
   1. Cycle 0: present L0. Cycle 1: present L1, a second load, which is selected in 3 and broadcasts in 6.
   2. Cycle 4: present B2, a branch that reads L0. Cycle 5: present A3, an alu op that reads L1 and L0.
   3. Cycle 6: L0 hits, and B2 is selected. Cycle 7: L1 hits, A3 is selected and broadcasts, and ``branch_sched_redirect`` names B2.

Expected outcome
   A3 is younger than B2, so its entry and its broadcast of cycle 7 are dropped at the end of 7 and no wakeup for A3's tag leaves in 10. A3 is presented again from cycle 8 and completes once.

   With the fault, the wakeup for A3's tag leaves in 10 although A3 was squashed, and the tag may already belong to a new micro-op.

Divider record after a flush
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Fault ``flush_record`` keeps the divider record of a divide that a flush drops.

Stimulus
   1. Cycle 0: present L0. Cycle 4: present D1, a divide that reads L0. D1 takes L0's broadcast in 5.
   2. Cycle 6: L0 hits and D1 is selected on I3. ``rob_sched_flush`` names L0 in the same cycle, its writeback slot.
   3. Cycle 7: present L0 and D1 again.

Expected outcome
   The flush drops D1's entry, its issue and its divider record at the end of 6, so the divider is free in 7. The refetched D1 is selected after the refetched L0 broadcasts and completes.

   With the fault, the record of the squashed D1 stays valid with no divide behind it, no notice ever clears it, and no divide is eligible again, so the refetched D1 never issues.
