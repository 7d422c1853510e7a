Gorget-RAT issue scheduler
==========================

The issue scheduler ``grt_sched`` takes renamed micro-ops from your dispatch stage, holds them in eight issue queues until their operands can be bypassed, and issues at most one micro-op per execution port per cycle.
Wakeups are timed by the latency of the producer, so a dependent is selected in the first cycle in which its operand can reach it.
Loads wake their dependents on the assumption that they hit.
A load that misses or must retry cancels every micro-op issued on that assumption, and the cancelled micro-ops and the load itself issue again from their queues.

Every broadcast is held in a short delay line until every load it depends on has resolved, and only then leaves on ``sched_rename_wakeup_dl``.
These confirmed wakeups feed the rename block's wakeup input, so the ready bits that dispatch presents never have to be taken back.

The block has its own package ``grt_sched_pkg`` and depends on no other RTL of the project.
All ports are synchronous to ``clk_i``.
The reset ``rst_ni`` is active low and asserted asynchronously, and it must be released synchronously to ``clk_i``.
Software sees no register of this block.

Cycle numbers in this document are absolute clock cycles.
A value "in cycle *c*" is on a wire during *c*, and state written "at the end of *c*" is visible from *c* + 1.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
     - Meaning
   * - ``DispatchWidth``
     - 6
     - micro-ops per dispatch group, slot 0 oldest
   * - ``NumSources``
     - 3
     - source operands per micro-op
   * - ``TagBits``
     - 8
     - physical tag width in both domains
   * - ``RobIndexBits``
     - 8
     - reorder-buffer index, with a lap bit above it (9 bits in all)
   * - ``NumPorts``, ``NumQueues``
     - 8
     - execution ports, one queue each
   * - ``QueueEntries``
     - 16
     - entries per queue
   * - ``QueueWrites``
     - 2
     - writes per queue per cycle
   * - ``WbPorts``
     - 6
     - writeback ports per domain
   * - ``ShadowSlots``
     - 6
     - shadow slots per load port (S)
   * - ``SpecBits``
     - 12
     - speculation vector width, bit *p* · 6 + *k* for load port *p* and slot *k*
   * - ``DelayStages``
     - 3
     - stages of the confirmation delay line (D)
   * - ``NumDividers``
     - 2
     - unpipelined dividers, 0 integer (on I3) and 1 floating point (on F1)
   * - ``WbNotice``
     - 3
     - cycles from a divider's notice to its writeback slot
   * - ``FillIds``, ``FillPorts``
     - 8, 2
     - miss fill identifiers and fill inputs per cycle

The scalar build has two domains, integer (``GRT_SCHED_INT``, 0) and floating point (``GRT_SCHED_FP``, 1).

Execution ports and classes
---------------------------

Each micro-op carries a class, which names its eligible queues, its latency and its writeback port.
The latency *L* is counted from select to the first cycle in which a dependent can be selected.

.. list-table::
   :header-rows: 1

   * - Class
     - Queues
     - Latency *L*
     - Sources
     - Writeback port
   * - ``GRT_CLASS_ALU``
     - ALU0, ALU1, ALU2, ALU3
     - 1
     - integer 0 and 1
     - int WB0 to WB3 by queue
   * - ``GRT_CLASS_BRANCH``
     - ALU0, ALU1
     - 1
     - integer 0 and 1
     - int WB0 or WB1 (jal and jalr)
   * - ``GRT_CLASS_MUL``
     - ALU2
     - 3
     - integer 0 and 1
     - int WB2
   * - ``GRT_CLASS_DIV``
     - ALU3
     - by notice
     - integer 0 and 1
     - int WB3
   * - ``GRT_CLASS_I2F``
     - ALU3
     - 2
     - integer 0
     - FP WB4
   * - ``GRT_CLASS_LOAD``
     - MEM0, MEM1
     - 4 on a hit
     - integer 0
     - int WB4 or WB5, FP WB2 or WB3, by queue and destination domain
   * - ``GRT_CLASS_STORE``
     - MEM0, MEM1
     - none
     - integer 0, integer or FP 1
     - none
   * - ``GRT_CLASS_FMA``
     - FP0, FP1
     - 4
     - FP 0 to 2
     - FP WB0 (FP0) or FP WB1 (FP1)
   * - ``GRT_CLASS_F2I``
     - FP0
     - 2
     - FP 0 and 1
     - int WB3
   * - ``GRT_CLASS_F2F``
     - FP1
     - 2
     - FP 0 and 1
     - FP WB1
   * - ``GRT_CLASS_FDIV``
     - FP1
     - by notice
     - FP 0 and 1
     - FP WB5

The package ``grt_sched_pkg`` holds these tables as named constants, and the wakeup unit builds its routing from them alone.

.. list-table::
   :header-rows: 1

   * - Table
     - Index
     - Content
   * - ``ClassLatency``
     - class
     - latency *L*, 0 for a class without a fixed latency
   * - ``ClassDomain``
     - class
     - domain number of the result (0 integer, 1 FP, 2 vector)
   * - ``ClassByDest``
     - class
     - the result domain follows the destination (loads, and V2S in the vector build)
   * - ``ClassDivider``
     - class
     - the divider of a divide class, ``NoDivider`` otherwise
   * - ``PortClassWb``
     - port, class
     - writeback port in the class's domain, ``NoWb`` when the port does not take the class or the class has no result
   * - ``PortFpWb``
     - port
     - writeback port of a ``ClassByDest`` result with an FP destination
   * - ``PortSingle``
     - port
     - every class of the port has *L* = 1
   * - ``DividerPort``, ``DividerClass``
     - divider
     - the port and class of each divider
   * - ``BusSinglePort``, ``BusLoadPort``, ``BusDepth``
     - domain, writeback port
     - the port whose single-cycle results drive the bus, the load port whose loads drive it, and the depth of its latency pipeline

The functions ``class_queues``, ``class_latency``, ``class_variable``, ``class_divider`` and ``result_wb_port`` read the same tables for the RTL and the testbench.
A source column lists the source positions that a class may use and their domain.
Dispatch must leave every other source invalid, because a queue keeps only the sources its classes use.

Each domain has six writeback ports, and each port takes at most one result per cycle.

.. list-table::
   :header-rows: 1

   * - Writeback port
     - Integer domain
     - FP domain
   * - WB0
     - I0 (alu, branch)
     - F0 (FMA, 4)
   * - WB1
     - I1 (alu, branch)
     - F1 (FMA 4, FP-to-FP 2)
   * - WB2
     - I2 (alu 1, multiply 3)
     - M0 FP loads
   * - WB3
     - I3 (alu 1, divide by notice), F0 (FP-to-int 2)
     - M1 FP loads
   * - WB4
     - M0 integer loads
     - I3 (int-to-FP 2)
   * - WB5
     - M1 integer loads
     - F1 (FP divide and square root by notice)

Pipeline
--------

A micro-op that arrives with ready sources and finds room moves through the block as shown below.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - *t* − 1
     - ``sched_dispatch_ready_dp`` is high
   * - *t*
     - the group is presented, its sources are matched against the broadcasts of *t* and the delay line, and it is registered in the skid buffer at the end of *t*
   * - *t* + 1
     - the earliest cycle in which it is written into a queue, at the end of the cycle
   * - *s* ≥ *t* + 2
     - select, with the masks of *s* applied to the selected vector
   * - *s* + 1
     - the micro-op is on ``sched_exec_issue_is`` of its port
   * - *s* + *L* − 1
     - broadcast of its destination (in *s* itself for *L* = 1)
   * - *s* + *L*
     - the earliest select of a dependent, and the writeback slot of the result
   * - *s* + *L* + 2
     - the confirmed wakeup on ``sched_rename_wakeup_dl``, that is, *B* + 3 for a broadcast in *B*

Single-cycle chains therefore issue back to back, and the dependent of a load that hits is selected four cycles after the load.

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
   * - ``dispatch_sched_valid_dp``
     - in
     - logic
     - a group is presented
   * - ``dispatch_sched_uop_dp``
     - in
     - ``grt_sched_uop_t [6]``
     - the group, slot 0 oldest, any subset of slots valid
   * - ``sched_dispatch_ready_dp``
     - out
     - logic
     - a group may be presented in the next cycle
   * - ``sched_exec_issue_is``
     - out
     - ``grt_sched_issue_t [8]``
     - the micro-op selected on each port in the previous cycle
   * - ``load_sched_status_ls``
     - in
     - ``grt_load_status_t [2]``
     - status of the load selected on each load port four cycles before
   * - ``mem_sched_fill_ls``
     - in
     - ``grt_fill_t [2]``
     - fill identifiers whose data is now available
   * - ``sched_exec_cancel_cm``
     - out
     - ``grt_spec_t``
     - shadow slots cancelled in this cycle (miss or retry)
   * - ``sched_exec_confirm_cm``
     - out
     - ``grt_spec_t``
     - shadow slots confirmed in this cycle (hit)
   * - ``exec_sched_notice_ex``
     - in
     - ``grt_rob_ref_t [2]``
     - result notice of each divider, with the divide's reorder-buffer index
   * - ``branch_sched_redirect_ex``
     - in
     - ``grt_rob_ref_t``
     - the oldest mispredicted branch
   * - ``rob_sched_flush_rt``
     - in
     - ``grt_rob_ref_t``
     - the excepting micro-op of a flush
   * - ``sched_rename_wakeup_dl``
     - out
     - ``grt_sched_wakeup_t [2][6]``
     - confirmed wakeups, one per writeback port of each domain, indexed [domain][port]
   * - ``sched_status_free_qw``
     - out
     - ``grt_entry_count_t [8]``
     - registered count of free entries of each queue, 16 after reset

Every output except ``sched_dispatch_ready_dp`` is driven from flops.
``sched_dispatch_ready_dp`` is formed from flops and ``dispatch_sched_valid_dp`` through a few gates.

Port types
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Type and field
     - Meaning
   * - ``grt_rob_t`` ``lap``, ``index``
     - reorder-buffer index (8 bits) and its lap bit
   * - ``grt_sched_uop_t`` ``valid``
     - the slot holds a micro-op
   * - ``grt_sched_uop_t`` ``rob``
     - its reorder-buffer index, which also names its payload in the payload store
   * - ``grt_sched_uop_t`` ``op_class``
     - one of the eleven classes above
   * - ``grt_sched_uop_t`` ``dest``
     - ``valid``, ``domain`` and ``tag`` of the result. Stores and branches without a link have none.
   * - ``grt_sched_uop_t`` ``src[k]``
     - ``valid``, ``domain``, ``tag`` and ``ready`` of source *k*
   * - ``grt_sched_issue_t``
     - ``valid``, ``rob``, ``op_class``, ``dest``, ``src[k]`` (``valid``, ``domain``, ``tag`` for the register-file read) and ``spec``, the speculation vector with the masks of the select cycle applied.
       The domain and tag of a destination or source whose ``valid`` is low carry no meaning, because the queues do not store them.
   * - ``grt_load_status_t``
     - ``valid``, ``kind`` (``GRT_LOAD_HIT``, ``GRT_LOAD_MISS`` or ``GRT_LOAD_RETRY``) and ``fill_id`` for a miss
   * - ``grt_fill_t``
     - ``valid`` and ``fill_id``
   * - ``grt_rob_ref_t``
     - ``valid`` and ``rob``
   * - ``grt_sched_wakeup_t``
     - ``valid`` and ``tag``. The domain and writeback port are the array position.

Dispatch
--------

Handshake
~~~~~~~~~

When ``sched_dispatch_ready_dp`` is high in cycle *t* − 1, you can present a group in cycle *t*, and the block takes every presented group.
You must not present a group in a cycle that follows a cycle with ready low.
Ready depends only on registered state and on ``dispatch_sched_valid_dp`` of the same cycle, so a group presented in *t* − 1 is already counted.
Back-to-back groups flow with no bubble while the queues have room.

A group may have any subset of slots valid, because eliminated moves are not sent.
A presented group with no valid slot takes nothing.

The skid buffer holds three registered groups.
Ready in cycle *t* − 1 is high when the groups held at the start of *t* − 1, plus one if a group is presented in *t* − 1, number at most two.
Three groups are needed because ready is formed from the registered occupancy alone and does not count the queue writes of *t* − 1.
This keeps the queue choice, which is the deepest logic of the unit, off the ready output, and dispatch receives ready early in the cycle.

Ready bits at arrival
~~~~~~~~~~~~~~~~~~~~~

A source's ``ready`` at presentation must include every confirmed wakeup that the block sent on ``sched_rename_wakeup_dl`` before cycle *t*.
This is what the rename block's ready bits give when its wakeup input is fed from ``sched_rename_wakeup_dl``.
A source written by an earlier slot of the same group must be presented not ready.

A wakeup broadcast in cycles *t* − 3 to *t* is not yet among those, so the block matches every presented source that is valid and not ready against the broadcasts of cycle *t* and the three delay-line stages (the broadcasts of *t* − 1, *t* − 2 and *t* − 3) of its own domain.
A match sets the source ready and takes the vector of the matching entry.
The masks of cycle *t* are applied to that vector, so a matched vector that holds a cancelled bit leaves the source not ready.
The group is registered at the end of *t*.

From registration on, every micro-op in the skid buffer snoops the broadcasts, the masks and the squashes of each cycle exactly as a queue entry does.
A micro-op that is written into a queue at the end of cycle *c* carries the broadcasts and masks of *c*.
The queue stores what dispatch writes and does not match it again.

Queue choice
~~~~~~~~~~~~

Each cycle the oldest group in the skid buffer writes its micro-ops into the queues in slot order.
Each micro-op goes to one of the queues of its class that has a free entry and a free write port.
A queue has a free entry when its registered free count is above the number of micro-ops already given to it in this cycle, and it has two write ports.
A micro-op that finds no such queue waits, and with it every younger micro-op of its group.
The rest of the group is written in the next cycle, and the next group starts only when the oldest one is empty.
On a queue's write ports, port 0 carries the older micro-op.

The choice among eligible queues is free, and tests check only that it is legal.
The design first prefers a queue that no older micro-op took in the same cycle, so that a group spreads over its queues.
Among those it takes the class's queue that had the most free entries in the previous cycle if that queue is one of them, and otherwise the lowest-numbered one.

Issue queues
------------

Entries and ready
~~~~~~~~~~~~~~~~~

An entry holds the micro-op's reorder-buffer index, class, destination and sources.
Each source holds its tag, a ready bit and a speculation vector, which names the unconfirmed loads that its value depends on.
A source that is not valid is treated as ready with an empty vector.

A broadcast carries tag, domain, vector and reorder-buffer index.
A broadcast of cycle *c* that matches the tag and domain of a source sets the source ready at the end of *c* and copies its vector, with the masks of *c* applied.
The broadcast vector of cycle *c* may still hold bits that the masks of *c* resolve, so every receiver applies the masks itself.

Select
~~~~~~

Each queue selects at most one entry per cycle: the oldest entry that is valid, not issued, not waiting for a fill, has every source ready, holds no bit of the cancel mask of this cycle in any source vector, and has a class that is eligible on its port in this cycle.
Age is the order of the writes, and two micro-ops written in one cycle are ordered by write port.
An entry written at the end of cycle *c* can be selected from *c* + 1.

The entry's vector is the union of its source vectors with the masks of the select cycle applied.
The selected micro-op is on the port's issue output in the next cycle with that vector.

An entry that meets every condition of the select in each cycle from *c* on is selected no later than *c* + ``QueueEntries`` − 1, as long as no older entry of its queue is selected twice in that time.
In each cycle in which it is not selected, an older entry of its queue is, and that entry is then issued.
Entries written later are younger, so only the at most ``QueueEntries`` − 1 older entries can win.
An issued entry competes again only after a cancel returns it to not issued, and its next select comes six cycles after its last one at the earliest.
A load returns after its mask cycle *s* + 5 and is eligible from *s* + 6, and any other entry loses the ready bit of the source that held the cancelled bit, which comes back only with the broadcast of the replayed load in *s* + 5 or later.
With at most six entries per queue no older entry can therefore be selected twice within the bound, and the bound of ``QueueEntries`` cycles holds without condition.
At 16 entries every such repeat selection can add one cycle.

Entry life
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Entry selected in *s*
     - Outcome
   * - not a load, vector empty after the masks of *s*
     - freed at the end of *s*
   * - not a load, vector not empty
     - stays, marked issued. It is freed at the end of the cycle in which a confirm clears its last bit, and returns to not issued at the end of a cycle whose cancel mask names one of its bits.
   * - load
     - stays, marked issued, until its status is applied in the mask cycle *s* + 5 (see load speculation) or a cancel names one of its bits

An entry that returns to not issued keeps its age and its place in the queue.
The free count of a queue counts the entries freed at the end of a cycle from the next cycle on.

Eligibility and writeback slots
-------------------------------

A class is eligible on a port in cycle *s* only if its writeback slot, cycle *s* + *L* on its writeback port, is not already reserved in the registered reservations of that writeback port.
The select of a fixed-latency class with *L* > 1 reserves its slot at the end of *s*, with or without a destination.
A latency of one needs no reservation, because no later select can reach the same slot.
Two ports that share a writeback port never reach it with the same latency (I3 alu 1 and F0 FP-to-int 2 on int WB3), so every conflict is visible in a registered reservation before it can occur.
Loads and stores neither reserve nor check a slot, because a load's writeback ports take results from its own port alone, and that port selects at most one micro-op per cycle.
A reservation is not taken back when its micro-op is cancelled or squashed.

A divide class is eligible only while its divider holds no divide.

Broadcast
---------

A fixed-latency micro-op selected in cycle *s* broadcasts its destination in cycle *s* + *L* − 1 on the bus of its writeback port, in *s* itself for *L* = 1.
Its broadcast vector is its select vector plus, for a load, its own shadow-slot bit.
A broadcast that is still pending keeps its vector current: confirmed bits are cleared, and it is dropped at the end of a cycle whose cancel mask names one of its bits or whose squash drops its micro-op.
A micro-op without a destination broadcasts nothing.

Variable latency
~~~~~~~~~~~~~~~~

A divide selected in *s* is recorded in its divider's record with its destination, vector and reorder-buffer index.
The divider raises a notice with the divide's reorder-buffer index in cycle *n*, no earlier than *s* + 2.
The block broadcasts the saved destination in *n* + 2 (*n* + ``WbNotice`` − 1) and the writeback slot is *n* + 3 on the divider's writeback port.
``WbNotice`` is above every fixed latency of those writeback ports, so the slot is never already reserved.
The notice reserves slot *n* + 3 on the divider's writeback port, also when a cancel or squash in cycle *n* drops the record.
The record is cleared at the end of the notice cycle, so the next divide on that divider can be selected in *n* + 1.
It is also cleared at the end of a cycle whose cancel mask names one of its bits or whose squash drops it.
A notice whose index does not match a valid record is ignored.

Load speculation
----------------

Shadow slots
~~~~~~~~~~~~

A load selected on load port *p* (M0 is 0, M1 is 1) in cycle *X* takes shadow slot *k* = *X* mod 6, counted by a free-running counter per port that resets to 0.
Its broadcast in *X* + 3 carries bit *p* · 6 + *k* in addition to its sources' bits, so every micro-op that uses the loaded value holds the bit.
The status of the load arrives in *X* + 4 and is registered, and its masks are driven and applied in *X* + 5.
The slot is next used by the load selected in *X* + 6, after every trace of the previous owner has been cleared, so S = 4 + 1 + 1 = 6 slots cover every load whose status is not yet applied.

Status
~~~~~~

The load status on ``load_sched_status_ls[p]`` in cycle *X* + 4 belongs to the load selected on *p* in *X*.

.. list-table::
   :header-rows: 1

   * - Status
     - Mask in *X* + 5
     - Load entry at the end of *X* + 5
   * - hit
     - bit set in ``sched_exec_confirm_cm``
     - freed
   * - miss with ``fill_id``
     - bit set in ``sched_exec_cancel_cm``
     - not issued, waiting for the fill, or ready again if the fill came in *X* + 4 or *X* + 5
   * - retry
     - bit set in ``sched_exec_cancel_cm``
     - not issued

The load pipe sends no status for a load that was cancelled, because the load's own sources are resolved by *X* + 2.
A status for a load that was squashed in cycles *X* to *X* + 4 is ignored, and so is a status without a selected load.

Masks
~~~~~

The cancel and confirm masks of cycle *X* + 5 come from flops and are applied to every vector that is stored or written in that cycle: queue entries, the skid buffer, the arrival match, bus captures, pending broadcasts, the delay line, divider records, load slot records and the issue output register.

* A confirmed bit is cleared.
* Select skips every entry that holds a cancelled bit.
* Every source that holds a cancelled bit loses its ready bit and its vector.
* Every issued entry that holds a cancelled bit returns to not issued.
* Every pending broadcast, delay-line entry, divider record and load slot record that holds a cancelled bit is dropped.

Execution must apply the masks of each cycle to its own in-flight micro-ops, including the one on the issue output.
It clears the confirmed bits and drops every micro-op that holds a cancelled bit, so such a micro-op does not write back, resolve a branch or raise a notice.
Clearing confirmed bits matters for long divides, which must never hold a bit after its slot is reused.

Misses and fills
~~~~~~~~~~~~~~~~

A missed load waits in its queue for its fill identifier.
``mem_sched_fill_ls`` carries up to two fills per cycle, and a fill of an identifier wakes every load waiting for it.
A fill in the status cycle *X* + 4 or later counts for the load, and the load is eligible again from max(*X* + 6, *F* + 1) for a fill in cycle *F*.
A retried load is eligible again from *X* + 6.
A missed or retried load and every dependent issue again once the load's replay broadcasts, and each keeps its queue age.

Delay line and confirmed wakeups
--------------------------------

Every broadcast of cycle *B* enters the delay line, D = 3 stages deep, with the masks of *B* applied.
Stage *k* holds in cycle *c* the broadcasts of *c* − 1 − *k*, so stage 2 holds those of *c* − 3 and drives ``sched_rename_wakeup_dl`` in *c*.
An entry is dropped at the end of a cycle whose cancel mask names one of its bits or whose squash drops its micro-op, and the survivors leave in *B* + 3 with valid and tag only.

Three stages are enough.
After the masks of *B*, every bit left in a broadcast of *B* belongs to a load selected in *B* − 4 or *B* − 3, whose masks apply in *B* + 1 or *B* + 2.
By *B* + 3 every bit is therefore confirmed or the entry is dropped, and a confirmed wakeup is never taken back.

A wakeup that leaves in the cycle of a redirect or flush that drops its micro-op is still sent, which the rename block allows.
From the next cycle on, no tag of a dropped micro-op is sent.

Redirect and flush
------------------

``branch_sched_redirect_ex`` names the reorder-buffer index of the oldest mispredicted branch.
At the end of that cycle every queue entry, skid-buffer micro-op, pending broadcast, delay-line entry, divider record and load slot record that is strictly younger than the branch is dropped, and the group presented in that cycle is dropped whole.

``rob_sched_flush_rt`` names the index of the excepting micro-op and drops that micro-op and every younger one in the same way.
Delay-line entries of older micro-ops still leave, because those micro-ops may already have retired and their tags are in the committed map that the rename block restores.
When both come in one cycle, the union is dropped.

A micro-op selected in the cycle of a squash that drops it does not appear on the issue output, reserves its writeback slot but makes no pending broadcast, divider record or load slot record.
Its broadcast for *L* = 1 is on the bus in that cycle, and every receiver of it is dropped too.
Execution must drop its own in-flight micro-ops on a redirect or flush.

*a* is younger than *b* when ``(a.lap == b.lap) ? a.index > b.index : a.index < b.index``.
The comparison is exact because the window holds at most 256 micro-ops.

Reset
-----

While ``rst_ni`` is low and in the first cycle after it rises, ``sched_dispatch_ready_dp`` is low, and no issue output, wakeup output or mask bit is valid.
No input port takes a transfer in those cycles: statuses, fills, notices, redirects and flushes are ignored.
The earliest group can therefore be presented in the third cycle with ``rst_ni`` high.

After reset every queue, the skid buffer, the reservations, the pending broadcasts, the delay line, the divider records and the load slot records are empty, the shadow-slot counters are 0 and every free count is 16.
The neighbours are reset together with the block.
A reset of the scheduler alone drops every micro-op in it without a wakeup, so the reorder buffer must then flush everything it holds and the rename block must recover as for a flush.

Same-cycle events
-----------------

.. list-table::
   :header-rows: 1

   * - Events in cycle *c* on one source, entry, tag, slot or port
     - Outcome
   * - broadcast that matches a source, and a cancel that names a bit of the broadcast
     - the source stays not ready
   * - broadcast that matches a source, and a confirm
     - the source is ready with the confirmed bits cleared
   * - arrival of a source, and a broadcast or delay-line entry of its tag
     - the source is registered ready with the entry's vector after the masks of *c*
   * - select, and a cancel that names a bit of the entry
     - the entry is not selected
   * - select, and a confirm that clears the entry's last bit
     - the entry is selected with an empty vector and, unless a load, freed at the end of *c*
   * - confirm of one bit and cancel of another bit of one issued entry
     - the entry returns to not issued
   * - cancel and confirm of the same bit
     - cannot happen, one slot has one status
   * - status of a load and a squash that drops it
     - the status is ignored
   * - status of a miss and a fill of its identifier
     - the load is filled and eligible from *X* + 6
   * - two fills of one identifier
     - same as one fill
   * - notice of a divide and a cancel or squash that drops its record
     - nothing is broadcast, but slot *n* + 3 stays reserved
   * - notice of a divide and select of the next divide on that divider
     - cannot happen, the class is not eligible until *n* + 1
   * - select of a micro-op and a squash that drops it
     - no issue output, see redirect and flush
   * - queue write of a micro-op and a squash that drops it
     - the micro-op is not written
   * - presented group and a squash
     - the group is dropped whole, even its older slots
   * - redirect and flush
     - the union is dropped
   * - delay-line entry leaving and a squash that drops its micro-op
     - the wakeup is sent
   * - entry freed and a write into the queue
     - the freed entry counts from the next cycle
   * - queue write of a micro-op and select in that queue
     - the micro-op can be selected from the next cycle
   * - two selects that would reach one writeback port in one cycle
     - cannot happen, eligibility reads the registered reservations
   * - queue choice between eligible queues
     - free
   * - two broadcasts of one tag in one cycle, or a broadcast of a ready source's tag
     - cannot happen under the neighbours' rules

Vector build
------------

The vector build adds a third domain, vector (``GRT_SCHED_VEC``, 2), and two ports with a queue each: V0 (port and queue 8, queue kind VEC) for vector arithmetic and VM0 (port and queue 9, queue kind VMEM) for vector loads and stores.
You select it with the file list ``rtl/sched/grt_sched_vector.f``, which sets ``GRT_VECTOR``, the define that the rename block's vector build also uses.
Everything in the sections above holds in the vector build, with the sizes and additions given here, and the scalar build is unchanged.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Scalar
     - Vector
   * - ``NumDomains``
     - 2
     - 3
   * - ``NumSources``
     - 3
     - 5
   * - ``NumPorts``, ``NumQueues``
     - 8
     - 10
   * - ``NumClasses``
     - 11
     - 16
   * - ``VecLoadRecords``
     - not used
     - 4, vector loads in flight on VM0

``TagBits`` stays 8 in every domain, and the rename block's 128 vector tags use the lower half of the vector tag space.
Both new queues have 16 entries and two write ports, like every other queue.
Vector micro-ops take no shadow slot, so ``NumLoadPorts``, ``SpecBits`` and the load unit are the same as in the scalar build.

Vector classes
~~~~~~~~~~~~~~

The five new classes use the free codes of the 4-bit class.

.. list-table::
   :header-rows: 1

   * - Class
     - Queue
     - Latency *L*
     - Writeback port
     - Used for
   * - ``GRT_CLASS_VALU`` (11)
     - VEC
     - 2
     - vector WB0
     - vector integer, logic, permute and mask arithmetic
   * - ``GRT_CLASS_VFMA`` (12)
     - VEC
     - 4
     - vector WB1
     - vector multiply, FP arithmetic, FMA and convert
   * - ``GRT_CLASS_V2S`` (13)
     - VEC
     - 3
     - int WB0 for an integer destination, FP WB0 for an FP destination
     - vector operations with a scalar result (vmv.x.s, vcpop.m, vfirst.m, vfmv.f.s)
   * - ``GRT_CLASS_VLOAD`` (14)
     - VMEM
     - by notice
     - vector WB2
     - vector loads of every addressing mode
   * - ``GRT_CLASS_VSTORE`` (15)
     - VMEM
     - none
     - none
     - vector stores of every addressing mode

A micro-op's destination must be in the domain of its class: vector for VALU, VFMA and VLOAD, integer or FP for V2S, none for VSTORE.
Vector loads are not load-hit speculative. They complete by notice, take no shadow slot, add no bit to any vector and receive no load status.

Sources
~~~~~~~

Each queue keeps only the sources its classes use, and dispatch must leave every other source position invalid.

.. list-table::
   :header-rows: 1

   * - Queue
     - Source 0
     - Source 1
     - Source 2
     - Source 3
     - Source 4
   * - ALU, MEM, FP
     - as in the scalar build
     - as in the scalar build
     - as in the scalar build
     - invalid
     - invalid
   * - VEC
     - vector (vs1)
     - vector (vs2)
     - vector (vd, the accumulator)
     - vector (v0, the mask)
     - integer or FP scalar (rs1 or fs1)
   * - VMEM
     - integer (base)
     - integer stride or vector index
     - vector (store data)
     - vector (v0, the mask)
     - invalid

The domain of a source follows from its position, except for source 4 of a VEC micro-op, which is integer or FP as presented, and source 1 of a VMEM micro-op, which is the integer stride of a strided access or the vector index of an indexed access.
An indexed store reads its index in source 1 and its data in source 2, so it waits for both.
A VMEM entry keeps one domain bit for source 1, because no access has both a stride and an index.
A V2S micro-op must leave source 4 invalid, because the queue keeps one domain bit per entry, which holds the destination's domain for V2S and the scalar source's domain for the other VEC classes.
On the issue output, every valid source carries its domain, and the destination of a V2S micro-op carries its own domain.

A micro-op with vector sources can still hold speculation bits through a scalar source that a load produced, so vector broadcasts carry vectors and pass through the delay line like every other broadcast.

Writeback ports and eligibility
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The vector domain has six writeback ports and six confirmed wakeups, so ``sched_rename_wakeup_dl`` is indexed [3][6].

.. list-table::
   :header-rows: 1

   * - Writeback port
     - Integer domain
     - FP domain
     - Vector domain
   * - WB0
     - I0 (alu, branch 1), V0 (V2S 3)
     - F0 (FMA 4), V0 (V2S 3)
     - V0 (VALU 2)
   * - WB1 to WB5
     - as in the scalar build
     - as in the scalar build
     - WB1: V0 (VFMA 4). WB2: VM0 (vector loads by notice). WB3 to WB5: none.

Vector WB3 to WB5 have no producer in this build.
Their buses and confirmed wakeups are never valid, and they are kept so that the vector wakeups match the six vector wakeup ports of the rename block.

V2S shares int WB0 and FP WB0 with ports whose latency to them differs (1 on I0, 4 on F0), so every conflict is visible in the registered reservations.
The class-readiness rules of the scalar build apply to the new classes, with these results:

* V2S is eligible in cycle *s* when cycle *s* + 3 is free on both int WB0 and FP WB0, because the class readiness does not depend on an entry's destination.
  Its select reserves that cycle on the writeback port of its destination's domain, int WB0 when it has no destination.
* Alu and branch micro-ops on I0 are eligible only when cycle *s* + 1 is free on int WB0, which a V2S select of *s* − 2 may have reserved.
* FMA on F0 stays eligible without a check and reserves cycle *s* + 4 on FP WB0, which blocks a V2S select in *s* + 1.
* VALU checks and reserves vector WB0 like any class with *L* = 2, and VFMA needs no check.
* VLOAD is eligible in cycle *s* when at least one of the four vector-load records is free in the registered state.
* VSTORE is always eligible.

A VEC or VMEM entry lives like a scalar micro-op that is not a load: it is freed at the end of its select cycle when its vector is empty after the masks, and otherwise stays issued until a confirm clears its vector or a cancel returns it to not issued.

Vector-load notices
~~~~~~~~~~~~~~~~~~~

A vector load selected in cycle *s* and not squashed in *s* takes a free vector-load record at the end of *s* with its destination, its vector and its reorder-buffer index.
The vector load unit raises a notice on ``vmem_sched_notice_ex`` in cycle *n* with the reorder-buffer index of one vector load in flight, no earlier than *s* + 2.
The block broadcasts the saved destination on vector WB2 in *n* + 2 (*n* + ``WbNotice`` − 1), and the writeback slot is *n* + 3.
The notice reserves that slot, which no other result uses.
The record is cleared at the end of *n*, so a vector load selected in *n* + 1 can take it.

The records follow the divider rules.
A confirm clears a record's bits, and a record is dropped at the end of a cycle whose cancel mask names one of its bits or whose squash drops its micro-op.
A notice whose index matches no valid record is ignored, so notices for dropped vector loads have no effect.
A vector load without a destination takes a record and broadcasts nothing.
Up to four vector loads can be in flight, and the notices of different loads can come in any order.

The notice has a port of its own rather than a third entry of ``exec_sched_notice_ex``.
A divider notice names the single record of its divider, while a vector-load notice is matched by index against four records, and a separate port leaves the divider ports and their logic the same in both builds.

Ports of the vector build
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``sched_exec_issue_is``
     - out
     - ``grt_sched_issue_t [10]``
     - as in the scalar build, with V0 and VM0 as ports 8 and 9 and five sources per micro-op
   * - ``vmem_sched_notice_ex``
     - in
     - ``grt_rob_ref_t``
     - notice of a vector load whose result is written back three cycles later, at most one per cycle
   * - ``sched_rename_wakeup_dl``
     - out
     - ``grt_sched_wakeup_t [3][6]``
     - confirmed wakeups, indexed [domain][port], vector WB3 to WB5 never valid
   * - ``sched_status_free_qw``
     - out
     - ``grt_entry_count_t [10]``
     - free entries of each queue, 16 after reset

``dispatch_sched_uop_dp`` carries five sources per slot, and every other port has the type and width of the scalar build.
The neighbours' rules of the scalar build apply, and the vector load unit must also raise exactly one notice for every vector load that was neither cancelled nor squashed, no earlier than two cycles after its select, and none for a vector load dropped before the notice cycle.

Arrival, delay line and timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The arrival check, the bus snoop and the delay line cover all three domains.
A presented source is matched against the six broadcasts and 18 delay-line entries of its own domain, as in the scalar build, so the depth of the match is that of the scalar build plus the choice of domain.
The vector buses are driven from flops alone, because no vector class has a latency of one.
No stage is added to the arrival path or to the wakeup-select loop in the vector build.

Vector-build reset and same-cycle events
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After reset the vector-load records are empty, the free counts of VEC and VMEM are 16, and no vector wakeup is valid.
A notice in the reset cycles is ignored.

.. list-table::
   :header-rows: 1

   * - Events in cycle *c*
     - Outcome
   * - notice of a vector load and a cancel or squash that drops its record
     - nothing is broadcast, but slot *c* + 3 stays reserved
   * - notice of a vector load and select of another vector load while every record is held
     - cannot happen, VLOAD is not eligible until *c* + 1
   * - notice for a record taken in *c* or *c* − 1
     - cannot happen under the notice rule
   * - V2S select and an alu or branch select on I0 that reach int WB0 in one cycle
     - cannot happen, eligibility reads the registered reservations
   * - V2S select and an FMA select on F0 that reach FP WB0 in one cycle
     - cannot happen, for the same reason

Unit boundaries
---------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Job
   * - ``grt_sched``
     - top
     - wiring, the squash of each cycle, status outputs
   * - ``grt_sched_dispatch``
     - 1
     - skid buffer, arrival readiness check, queue choice, in-order queue writes, dispatch ready
   * - ``grt_iq``
     - 8, one per port (parameter ``Port``)
     - entries, wakeup match, cancel, age matrix, oldest-ready select with per-class eligibility, issue register, hold until confirmed, fill wait, squash, free count
   * - ``grt_sched_wake``
     - 1
     - writeback reservations and class-ready masks, latency pipelines that time each broadcast, divider records and notices, delay line and confirmed wakeups
   * - ``grt_sched_load``
     - 1
     - shadow-slot counters, load slot records, status registration, cancel and confirm masks, the result for each load's own entry

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Meaning
   * - ``dispatch_iq_write_qw[q][w]``
     - dispatch, queue *q*
     - the two write ports of a queue, port 0 older, written at the end of the cycle, with the broadcasts and masks of the cycle already applied
   * - ``iq_dispatch_free_qw[q]``
     - queue, dispatch
     - registered count of free entries
   * - ``wake_all_bcast_bc[d][w]``
     - wake, all
     - the broadcast of this cycle on writeback port *w* of domain *d*, before the masks of this cycle
   * - ``wake_dispatch_delay_dl[k]``
     - wake, dispatch
     - delay-line stage *k*, the broadcasts of *c* − 1 − *k* with the masks up to *c* − 1 applied
   * - ``wake_iq_class_ready_sl[port]``
     - wake, queue
     - a bit per class that is eligible on that port in this cycle (writeback slot free in the registered reservations, divider free)
   * - ``iq_wake_select_sl[port]``
     - queue, wake and load
     - the select of this cycle, combinational, with the vector after the masks of the cycle and without the load's own bit
   * - ``load_all_slot_sl[p]``
     - load, wake and memory queue
     - the shadow slot that a load selected on port *p* in this cycle takes
   * - ``load_all_cancel_cm``, ``load_all_confirm_cm``
     - load, all
     - the masks of this cycle, from flops
   * - ``load_iq_result_cm[p]``
     - load, memory queue
     - in *X* + 5, the status of the load that took the slot: ``slot``, ``kind``, ``fill_id``, and ``filled`` when a fill of that identifier came in *X* + 4 or comes in *X* + 5.
       The memory queue applies it to the load's own entry.
   * - ``sched_all_squash_ex``
     - top, all
     - the redirect and flush of this cycle

The wake unit adds a load's own bit to its broadcast from ``load_all_slot_sl``.
The load unit keeps a record of each load in its slot (its sources' vector, destination and index), so that it can ignore the status of a load that was cancelled or squashed.

Rules for the neighbours
------------------------

The block relies on these rules, which the testbench checks.

* Ready bits at dispatch are formed from ``sched_rename_wakeup_dl``, the input of the rename block's wakeup port.
* Classes, sources and destinations follow the class table, and a valid micro-op has a valid class.
* A micro-op retires no earlier than its writeback slot.
* A freed tag is allocated again no earlier than three cycles after the retirement that frees it.
* A fill is never named before the status that names its identifier.
* A load status comes for every selected load that was neither cancelled nor squashed, in *X* + 4 exactly.
* A divider raises exactly one notice per divide that was neither cancelled nor squashed, no earlier than two cycles after its select.
* After the cycle of a redirect or flush, no status, notice or redirect is sent for a micro-op that it dropped, except a load status, which the block ignores.
* Execution applies the masks and squashes of each cycle to its in-flight micro-ops.

Pairing with the rename block
-----------------------------

The two blocks connect through your dispatch stage and your reorder buffer.
Neither specification fixes every part of that connection, and the pairing testbench in ``dv/pair`` uses the rules below.

.. list-table::
   :header-rows: 1

   * - Topic
     - Rule
   * - Presentation
     - The dispatch stage passes the group on ``rename_dispatch_uop_s3`` to ``dispatch_sched_uop_dp`` in the same cycle, slot for slot, with no register between them.
       ``dispatch_sched_valid_dp`` is ``rename_dispatch_valid_s3``.
   * - Dispatch ready
     - ``dispatch_rename_ready_s2`` is ``sched_dispatch_ready_dp`` and'ed with room for six more micro-ops in the reorder buffer.
       Rename presents a group only in the cycle after an advance, so the scheduler never sees a group after a cycle with ready low.
   * - Payload
     - The dispatch stage captures each slot's payload on ``rename_decode_take_s1`` and holds it by reorder-buffer index, which is the only reference that the scheduler carries.
       It gives the class from the payload, and it places the sources where the class table puts them: the address of a load or store in source 0, then the other sources in decode order.
       A load or store without an integer source leaves source 0 invalid, and a source beyond the class's count must name a register that is already placed.
       An FP compare or move into x0 has no destination after renaming and is sent as ``GRT_CLASS_F2I``.
   * - Vector payload
     - In the vector build, a micro-op with a vector operand goes to V0 or VM0.
       A load or store is sent as ``GRT_CLASS_VLOAD`` or ``GRT_CLASS_VSTORE`` by its destination, a micro-op with a scalar destination as ``GRT_CLASS_V2S``, and every other one as ``GRT_CLASS_VFMA`` or ``GRT_CLASS_VALU`` by its mnemonic, as in the scheduler testbench's trace reader.
       The v0 mask in ``src[3]`` of the rename block goes to source 3.
       A load or store places its integer base and stride in sources 0 and 1, the index of an indexed access in source 1, and its store data or kept destination in source 2.
       Any other micro-op places its vector sources in sources 0 to 2 in decode order and its scalar source in source 4.
   * - Reorder-buffer index
     - Every presented micro-op takes the next index, eliminated moves and wrong-path micro-ops included.
       The buffer holds at most 256 entries, so the age comparison stays exact.
   * - Eliminated moves
     - An eliminated move keeps its index and its reorder-buffer entry, but its slot is sent to the scheduler invalid.
       A group of eliminated moves alone is presented with no valid slot and takes nothing.
       Consumers of the move carry the tag of its source and wait for that tag's producer.
   * - Wakeups
     - ``sched_rename_wakeup_dl[d][w]`` drives ``exec_rename_wakeup_wb[d][w]`` for every domain and all six ports.
       The ready bits that rename presents are then exactly those that the scheduler requires at arrival.
   * - Redirect
     - The branch unit sends one redirect to both blocks in the same cycle, with the checkpoint to rename and the reorder-buffer index to the scheduler.
       The scheduler drops the group presented in that cycle whole, and the reorder buffer squashes it as younger than the branch.
   * - Flush
     - The reorder buffer raises ``rob_rename_flush_rt`` and ``rob_sched_flush_rt`` in the same cycle, the latter with the index of the oldest micro-op that does not retire.
   * - Resolution
     - A correctly predicted branch that holds a checkpoint is resolved to rename once its scheduler micro-op has completed.
       The scheduler takes no resolution.
   * - Retirement
     - A micro-op retires no earlier than its writeback slot, after its branch resolution, and only once its confirmed wakeup has reached rename.
       The last condition delays retirement by up to two cycles past the writeback slot.
       It is needed because the rename block takes the wakeup of a tag only until the cycle in which its micro-op retires (``doc/interface.rst``), and its checker ``a_wakeup_inflight`` enforces that rule.
       An eliminated move retires once the wakeup of its tag has reached rename.

The pairing tests run the rename testbench's decoder, reference model and reorder buffer and the scheduler testbench's load pipe, dividers, execution model and reference model around both blocks.
``pair.random`` runs a random stream with wrong paths, walks, exception flushes, load misses, retries and divides.
``pair.random_full`` adds long divides with dependents, which fill the queues, and it requires that S2 wait for ``sched_dispatch_ready_dp`` in at least 200 cycles.
``pair.<case>`` replays the Spike trace of each integer and FP program of ``CASES_INT`` and ``CASES_FP``.
These ``pair.*`` tests use the scalar builds.
Every retired value is compared with the trace or with the architectural model of the random stream.
You run them with ``make JOBS=2 test-pair.random`` or, for one program, ``make JOBS=2 test-pair.sort``.

The ``pairv.*`` tests run the same testbench around the vector builds of both blocks (build ``pair_tb_vector``).
In ``pairv.random`` and ``pairv.random_full`` three in ten micro-ops of the random stream are vector micro-ops, among them masked, indexed and strided loads and stores, vector-scalar operations and moves to a scalar register.
Each of the two must send at least 100 micro-ops of every vector class and reach at least 200 vector-load notices, 100 vector micro-ops dropped by a redirect or flush and 50 scalar micro-ops that read a V2S result.
``pairv.random`` also holds the checkpoint of each correct branch for 10 to 60 cycles after its completion, so that the thinner branch stream still runs out of checkpoints and walks.
``pairv.<case>`` replays every program of ``CASES_INT``, ``CASES_FP`` and ``CASES_VEC``.
The scheduler testbench carries 64-bit register values, so the pairing passes it a 64-bit hash of each vector value and looks the full value up again on the rename side.
A vector-load notice comes from the scheduler testbench's vector load unit.

Checks
------

``rtl/sched/checkers/grt_sched_checker.sv`` is bound to ``grt_sched`` and checks the dispatch handshake, that no writeback port takes two results in one cycle, that no wakeup leaves for a dropped micro-op, and that every vector names only slots of loads that are still unresolved.
``rtl/sched/checkers/grt_sched_dispatch_checker.sv`` is bound to ``grt_sched_dispatch`` and checks the skid-buffer occupancy, the order and legality of queue writes and the write-port limits.
The file list ``rtl/sched/grt_sched_checkers.f`` adds both to a build, together with the bound checkers of ``grt_iq``, ``grt_sched_wake`` and ``grt_sched_load``.

In the vector build the same checkers also cover the vector classes and the vector-load records.
The top-level checker keeps its own copy of the records, takes the writeback slot of every accepted notice, and checks that a vector load is selected only while fewer than four are in flight.
The wakeup checker counts the vector-load notices among the results of each writeback port and checks that every record holds a live micro-op (not squashed or cancelled in the previous cycle), that no two records hold the same micro-op, and that a notice matches at most one record.
The queue checker checks the source and destination domains of the VEC and VMEM queues.

Build
-----

The file list ``rtl/sched/grt_sched.f`` holds the block, and ``rtl/sched/grt_sched_vector.f`` holds its vector build.
``make lint`` and ``make elab`` include the ``sched`` and ``sched_vector`` builds with the top ``grt_sched``, and the lint also covers each with its checkers (``sched_checkers``, ``sched_vector_checkers``).
The lint also checks ``grt_iq`` alone for every port of the scalar build and, in the vector build, for V0 and VM0.
The unit tests ``iq.random_vec`` and ``iq.random_vmem`` run the queue testbench on V0 and VM0 of the vector build, and ``wakev.random`` and ``wakev.vector`` run the testbench of the wakeup and load units in the vector build.

``make synth-sched`` synthesizes the block through the OpenROAD flow scripts as the flow variant ``sched``, with the port budgets of ``syn/grt_sched.sdc``, and times the netlist at the slow corner with ``syn/grt_sched_sta.tcl``.
The timing summary gives the worst setup slack of each stage: the select loop (queue, wake and load state into the queues), the queue write (skid buffer into the queues), the arrival path (into the skid buffer), the delay line, the other wake and load state, and the outputs.
It also gives the worst setup slack at WC and hold slack at BC of ``sched_rename_wakeup_dl``, whose budget is the rename block's input budget for a flop.
The run fails past 14,400 flip-flop bits or on negative setup slack.
It is a release check outside ``make ci``.

Model checking
~~~~~~~~~~~~~~

The shadow, cancel and fill rules are model-checked at a small size before and alongside the RTL.
See ``doc/scheduler_model.rst``.
