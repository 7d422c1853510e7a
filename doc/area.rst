Gorget-RAT area
===============

The scalar build of the area revision synthesizes to 23,117 µm² of ASAP7 cells at the slow corner, in 196,979 cells with 12,854 flip-flop bits.
That is the hierarchical netlist of ``make synth SYNTH_BUILDS=scalar`` (``synth.scalar``), in which every module is kept.
The hierarchical netlist of release 1.0 (``make area``) was 29,144 µm² (259,344 cells, 12,049 bits), so the revision is 21% smaller.
The rename maps take about three eighths of the block and move elimination a quarter, followed by the free lists and the ready bits.
Steering, recovery and retirement together take 5.5%.

The flat synthesis that ``make synth`` ran before it kept the modules stopped at its 3,600 s limit on the revision, after the netlist was written, and that netlist has 20,241 µm² (171,948 cells, 12,477 bits).
Logic is not optimized across kept module boundaries, so the hierarchical netlist is 14% larger than the flat one.
Release 1.0 was 24,704 µm² flat (216,171 cells, 11,872 bits, ``make synth``).

Measuring area
--------------

Run

.. code-block:: sh

   make synth SYNTH_BUILDS=scalar
   make area

``make synth`` keeps every module (``SYNTH_HIERARCHICAL=1``, ``SYNTH_MINIMUM_KEEP_SIZE=0``), and ``make area`` reads its netlist without a synthesis of its own.
``scripts/grt_area.py`` reads the netlist through Yosys, which also gives the area of every cell from the flow's Liberty files, and writes ``build/area/hier.txt``.
The report gives the area, cells and flip-flop bits of every instance, and shares the cells of each module out to the registers and output ports they feed.
A combinational cell that feeds several of them is split evenly between them and shown as shared.
The check ``area.hier`` fails when the netlist is missing or older than any file under ``rtl/``, so you must run ``make synth`` again after every RTL change.

On the revision ``make area`` (``area.hier``) took 65 s, and ``make synth SYNTH_BUILDS=scalar`` took 399 s for the synthesis.

Area by unit
------------

Both domains are summed.
The release 1.0 columns come from ``make area`` on release 1.0, whose hierarchical netlist had the same flow settings.

.. list-table::
   :header-rows: 1

   * - Unit
     - Area (µm²)
     - Share
     - Cells
     - Flip-flop bits
     - Release 1.0 area (µm²)
     - Release 1.0 bits
   * - Rename maps (``grt_map_table`` in ``grt_imap`` and ``grt_fmap``)
     - 8,748
     - 37.8%
     - 72,830
     - 6,544
     - 11,433
     - 5,424
   * - Move elimination (``grt_mvelim``)
     - 5,723
     - 24.8%
     - 51,983
     - 873
     - 9,104
     - 1,188
   * - Free lists (``grt_free``)
     - 3,313
     - 14.3%
     - 25,239
     - 3,672
     - 3,313
     - 3,672
   * - Ready bits (``grt_busy``)
     - 2,540
     - 11.0%
     - 22,803
     - 428
     - 2,502
     - 428
   * - S2 and S3 registers (``grt_rename``)
     - 1,521
     - 6.6%
     - 12,430
     - 1,022
     - 1,521
     - 1,022
   * - Steering (``grt_steer``)
     - 857
     - 3.7%
     - 8,107
     - 0
     - 857
     - 0
   * - Retirement (``grt_retire``)
     - 293
     - 1.3%
     - 2,370
     - 272
     - 292
     - 272
   * - Checkpoint allocation and walk (``grt_recover``)
     - 122
     - 0.5%
     - 1,217
     - 43
     - 121
     - 43
   * - Block
     - 23,117
     - 100%
     - 196,979
     - 12,854
     - 29,144
     - 12,049

The rename maps shrink by 2,685 µm² and gain 1,120 bits, and move elimination shrinks by 3,381 µm² and loses 315 bits.
The other units are within 2% of release 1.0.

Area by structure
-----------------

Each structure is one or more register groups of ``build/area/hier.txt`` with the logic that feeds them, or a module's output ports with the logic behind them.
Both domains are summed, and the 44 µm² left over are the top level's logic into the instances and its handshake outputs.
A dash marks a structure that release 1.0 did not have or that its report grouped differently.

.. list-table::
   :header-rows: 1

   * - Structure
     - Unit
     - Area (µm²)
     - Share
     - Flip-flop bits
     - Release 1.0 area (µm²)
   * - Checkpoint maps (``checkpoint_map_q``), the map after the whole group
     - rename maps
     - 3,095
     - 13.4%
     - 4,032
     - 5,511, with a map built for each of three write ports
   * - Shared-tag table (``shared_q``, ``shared_valid_q``) and its update by eight retirements
     - move elimination
     - 3,012
     - 13.0%
     - 517
     - 5,626 for the per-tag sharer counts (``count_q``, 832 bits)
   * - Elimination decision, queue, tails and checkpointed tails
     - move elimination
     - 2,354
     - 10.2%
     - 356
     - 2,858
   * - Free-list arrays (``array_q``)
     - free lists
     - 2,063
     - 8.9%
     - 3,328
     - 2,063
   * - Ready reads, 12 ports per domain, root-ready reads and last-departed ready bits
     - ready bits
     - 1,855
     - 8.0%
     - 12
     - 1,822
   * - Speculative maps with 8 shared write ports, restore and flush copy
     - rename maps
     - 1,807
     - 7.8%
     - 504
     - 2,775, with 14 write ports
   * - Source reads in S1, 12 ports per domain
     - rename maps
     - 1,075
     - 4.6%
     - 192
     - 1,091
   * - S3 output register and operand select
     - S2 and S3 registers
     - 988
     - 4.3%
     - 403
     - 991
   * - Free-list windows and tag select
     - free lists
     - 919
     - 4.0%
     - 128
     - 919
   * - Committed maps and their eight retirement write ports
     - rename maps
     - 890
     - 3.9%
     - 504
     - 846
   * - Steering, split and bypass match in S1
     - steering
     - 857
     - 3.7%
     - 0
     - 857
   * - Checkpoint records (``checkpoint_record_q``), five old tags per checkpoint
     - rename maps
     - 759
     - 3.3%
     - 1,120
     - \-
   * - Ready-bit update by wakeups and allocations
     - ready bits
     - 685
     - 3.0%
     - 416
     - 680
   * - Old-tag reads in S1, 6 ports per domain
     - rename maps
     - 546
     - 2.4%
     - 96
     - 554
   * - Source and old-tag outputs of the maps in S2, with the in-group and last-departed bypass
     - rename maps
     - 518
     - 2.2%
     - 0
     - \-
   * - S2 register and root ports
     - S2 and S3 registers
     - 490
     - 2.1%
     - 619
     - 530
   * - Release decision of retiring old tags
     - move elimination
     - 357
     - 1.5%
     - 0
     - 621
   * - Free-list pointers, count and checkpointed heads
     - free lists
     - 331
     - 1.4%
     - 216
     - 331
   * - Retirement stages R1 and R2
     - retirement
     - 293
     - 1.3%
     - 272
     - 292
   * - Checkpoint allocation, age order and walk
     - checkpoint allocation and walk
     - 122
     - 0.5%
     - 43
     - 121
   * - Last-departed tags
     - rename maps
     - 57
     - 0.2%
     - 96
     - 65

Area revision
-------------

The revision changed the three structures below and kept every port, rule and target of the specification.

Each ``grt_mvelim`` keeps its committed sharer counts in a table of shared tags instead of a count for every tag.
An entry holds a valid bit, a tag and a 2-bit count, and the table has 23 entries in the integer domain and 24 in the FP domain (see the move-elimination section of the interface specification).
The S2 count read is a match of six root tags against the entries, and the retirement update is a match of the 16 tags of the group against them, in place of a 224:1 or 192:1 read and a decoder per retirement entry.
The table holds 517 bits against the 832 of the per-tag counts, and the structure shrank from 5,626 to 3,012 µm².

Every checkpoint of a group stores the map after the whole group, which the map write of S2 already builds, so the three per-port map builds are gone.
With the map, each checkpoint keeps one record (valid, register, old tag) for each of the five slots that can follow its branch, and a restore writes those old tags back over the copied map through the write ports.
Rename slots, walk entries and restore records never write in the same cycle, so they share eight write ports instead of the fourteen of release 1.0.
The checkpoint maps and records together shrank from 5,511 to 3,854 µm², and the speculative maps from 2,775 to 1,807 µm².

The flip-flop bits of the checkpoint storage, counted from the RTL, are the following.

.. list-table::
   :header-rows: 1

   * - Domain
     - Map per checkpoint
     - Records per checkpoint
     - Eight checkpoints
     - Release 1.0
   * - Integer
     - 248 (31 registers of 8 bits)
     - 70 (5 of 1 + 5 + 8 bits)
     - 2,544
     - 1,984
   * - Floating point
     - 256 (32 registers of 8 bits)
     - 70
     - 2,608
     - 2,048
   * - Vector (vector build)
     - 224 (32 registers of 7 bits)
     - 65 (5 of 1 + 5 + 7 bits)
     - 2,312
     - 1,792

The scalar build gains 1,120 bits of checkpoint storage and loses 315 bits of sharer counts, and the vector build gains 1,640 bits of checkpoint storage.

Reducing the area further
-------------------------

The breakdown shows the following further savings, largest first.
None of them is made in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 20 18 22 22 18

   * - Change
     - Saving
     - Timing
     - Behaviour
     - Risk
   * - Synthesize flat, with a time limit that the flat run of ABC can meet.
     - 2,876 µm² (12.4%), measured against the flat netlist of the same RTL.
     - The flat netlist of the revision had 520.9 ps of setup slack at WC, against 352.5 ps for the hierarchical one.
     - None.
     - The flat synthesis did not finish within 3,600 s, and ``make area`` would need a synthesis of its own again.
   * - Keep four checkpoints instead of eight.
     - About 2,300 µm² (10%), estimated as half of the checkpoint maps and records (1,927 µm²), the checkpointed free-list heads (97 µm²) and the checkpointed elimination tails (272 µm²).
     - None.
     - Branches beyond four in flight are renamed without a checkpoint and recover by a walk of up to 32 cycles. This is a change of the specification, and its effect on throughput has not been measured.
     - Low in the RTL, high for performance.
   * - Gate the clocks of the registers that load on an enable (checkpoint maps and records, free-list rows, speculative and committed maps, shared-tag table, S2 and S3 registers), so that no flip-flop needs a hold multiplexer.
     - About 1,700 to 2,200 µm² (7 to 9%), estimated at 0.17 µm² per bit, as measured on the checkpoint maps of release 1.0, for the 12,757 bits that load on an enable in registers of eight bits or more, less one clock gate of 0.26 µm² per enable.
     - Each enable must meet the clock gate's setup time. The latest enables come from the S2 advance, and S2 has 352.5 ps of setup slack.
     - None.
     - Medium. It needs a clock-gate wrapper, the platform's ICG cells are on its do-not-use list, and clock tree synthesis must balance the gated clocks.

The second and third changes both act on the checkpoint storage, so their savings do not add up.

Issue scheduler
---------------

The scalar build of the issue scheduler synthesizes to 27,490 µm² of ASAP7 cells at the slow corner, in 236,610 cells with 13,598 flip-flop bits.
That is the hierarchical netlist of ``make synth-sched``, read by ``make area-sched`` (``area.sched``), and the scheduler is 19% larger than the rename block.
The eight issue queues take two thirds of it and the dispatch unit a quarter, most of which is the skid buffer and its wakeup compares.
The source fields of the queue entries and their wakeup compares together take 46% of the block.

Measuring the scheduler's area
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run

.. code-block:: sh

   make synth-sched
   make area-sched

``make area-sched`` reads the netlist of ``make synth-sched`` (``build/orfs/results/asap7/grt_sched/sched/1_2_yosys.v``) without a synthesis of its own, and you can name another netlist with ``SCHED_AREA_NETLIST``.
The check ``area.sched`` writes ``build/area/sched.txt``.
It fails when the netlist is missing, when it is older than any file under ``rtl/``, or when the structure rows do not sum to the block's area.
On the netlist above it took 178 s.

The report sorts every cell of each module into one structure by the rules in ``scripts/grt_area.py``.
A register goes to the structure of its name, and a combinational cell goes to the first structure, in the order of the rules, whose registers or output ports it feeds.
Wakeup compares are found by their inputs instead.
They are the cells whose inputs come only from broadcast valid and tag bits and from the valid, domain, tag and ready bits of the held sources, with at least one broadcast bit among them.
The compares of the queues, of the skid buffer and of the arrival check are listed apart.

To compare a change before and after, synthesize the unit it changes alone:

.. code-block:: sh

   make area-unit UNIT=grt_sched_wake UNIT_NAME=wake_before
   make area-unit UNIT=grt_sched_wake UNIT_ROOT=/path/to/changed/copy UNIT_NAME=wake_after
   make area-unit UNIT=grt_iq UNIT_PARAMS="Port=grt_sched_pkg::GRT_PORT_M0" UNIT_NAME=m0_before

``make area-unit`` (``area_unit.<UNIT_NAME>``) runs ``syn/grt_unit_synth.tcl``, which repeats the synthesis steps of the flow with its Liberty files, don't-use cells and ABC area script.
It writes ``build/area/unit/<UNIT_NAME>/stat.txt`` and the unit's netlist, which you can give to ``scripts/grt_area.py`` with ``--top`` and ``--structures sched`` to see its structures.
``UNIT_ROOT`` names a copy of the repository that holds the change, ``UNIT_PARAMS`` sets module parameters, and ``UNIT_TIMEOUT`` (3,600 s) limits the run.
A unit synthesized alone is optimized without its neighbours, so its area differs by a few percent from the same unit in the block's netlist (1,305.6 against 1,350.4 µm² for ``grt_sched_wake``).

Scheduler area by unit
~~~~~~~~~~~~~~~~~~~~~~

Each queue contains its age matrix (``grt_iq_age``, 69.4 µm² and 120 bits).

.. list-table::
   :header-rows: 1

   * - Unit
     - Area (µm²)
     - Share
     - Cells
     - Flip-flop bits
   * - ALU queues I0 to I3 (``grt_iq``, two sources)
     - 8,371
     - 30.5%
     - 71,793
     - 4,877
   * - Dispatch and skid buffer (``grt_sched_dispatch``)
     - 7,338
     - 26.7%
     - 64,838
     - 1,796
   * - FP queues F0 and F1 (``grt_iq``, three sources)
     - 5,607
     - 20.4%
     - 47,990
     - 3,174
   * - Memory queues M0 and M1 (``grt_iq``, two sources and load state)
     - 4,950
     - 18.0%
     - 42,287
     - 2,626
   * - Wakeup timing and delay line (``grt_sched_wake``)
     - 950
     - 3.5%
     - 7,601
     - 937
   * - Load shadow (``grt_sched_load``)
     - 275
     - 1.0%
     - 2,101
     - 188
   * - Block
     - 27,490
     - 100%
     - 236,610
     - 13,598

Scheduler area by structure
~~~~~~~~~~~~~~~~~~~~~~~~~~~

All queues are summed.
The load shadow and fill records are those of the load unit and the memory queues' slot and fill fields.

.. list-table::
   :header-rows: 1

   * - Structure
     - Unit
     - Area (µm²)
     - Share
     - Flip-flop bits
   * - Queue entries, sources (tag, ready bit and 12-bit speculation vector per source)
     - queues
     - 8,559
     - 31.1%
     - 6,336
   * - Wakeup compares of the queue entries
     - queues
     - 4,155
     - 15.1%
     - 0
   * - Skid buffer, three groups of six micro-ops
     - dispatch
     - 3,736
     - 13.6%
     - 1,786
   * - Select and issue register
     - queues
     - 2,998
     - 10.9%
     - 429
   * - Queue entries, index, class, destination and domain bit
     - queues
     - 1,661
     - 6.0%
     - 2,496
   * - Wakeup compares of the arrival check (bus and three delay-line stages)
     - dispatch
     - 1,479
     - 5.4%
     - 0
   * - Wakeup compares of the skid buffer
     - dispatch
     - 1,465
     - 5.3%
     - 0
   * - Entry valid and issued bits, allocation and free count
     - queues
     - 827
     - 3.0%
     - 296
   * - Queue choice and queue writes
     - dispatch
     - 657
     - 2.4%
     - 10
   * - Age matrices
     - queues
     - 555
     - 2.0%
     - 960
   * - Delay line
     - wake
     - 537
     - 2.0%
     - 510
   * - Load shadow and fill records
     - load, memory queues
     - 447
     - 1.6%
     - 348
   * - Latency pipelines, load pipelines and broadcast buses
     - wake
     - 328
     - 1.2%
     - 372
   * - Reservation vectors and divider records
     - wake
     - 86
     - 0.3%
     - 55

The wakeup compares of all three kinds take 7,099 µm² (25.8%).
A held source compares its tag with all twelve broadcast buses, and the arrival check compares each presented source with 48 (the buses and three delay-line stages).

Scheduler savings
~~~~~~~~~~~~~~~~~

Each change below was synthesized with ``make area-unit`` on the unit it changes, before and after, and the table gives the difference.
The wakeup and load units start from their RTL before the savings, and each row of a unit starts from the row before it. The netlist above contains the made savings.
The queue figures are for the memory queue M0 (``UNIT_PARAMS="Port=grt_sched_pkg::GRT_PORT_M0"``, 2,525.1 µm² and 1,313 bits before), and for the FP queue F0 (2,797.5 µm² and 1,578 bits before) where it is named.

.. list-table::
   :header-rows: 1
   :widths: 30 16 10 8 36

   * - Change
     - Unit area before and after (µm²)
     - Saving (µm²)
     - Bits saved
     - Made
   * - The delay-line stages load every cycle instead of on their aged valid bit.
     - ``grt_sched_wake``, 1,305.6 to 1,063.3
     - 242.3
     - 96
     - Made. The enable was the cancel and squash match of each entry, so every payload bit had a multiplexer behind that logic, and an invalid stage is never read. The two load buses of a load port then hold the same tag and index in every stage, and synthesis merges those flops.
   * - The latency and load pipelines shift without an enable.
     - ``grt_sched_wake``, 1,063.3 to 954.1
     - 109.2
     - 0
     - Made, for the same reason.
   * - The divider records load every cycle, because their next value already holds the record.
     - ``grt_sched_wake``, 954.1 to 948.8
     - 5.3
     - 0
     - Made.
   * - The load unit takes the status slot and the mask slot from its slot counter instead of a four-stage pipeline of slots and valid bits.
     - ``grt_sched_load``, 281.2 to 259.5
     - 21.8
     - 38
     - Made. The counter steps every cycle, so the slot of the load selected four or five cycles before is a fixed offset from it. A record in the status slot can only belong to the load taken four cycles before, because every older owner of the slot was cleared by its own mask cycle.
   * - The load slot records and the registered statuses load without an enable.
     - ``grt_sched_load``, 259.5 to 255.6
     - 3.8
     - 0
     - Made.
   * - Each queue source keeps two bits per load port (the loads selected four and five cycles before) instead of the 12-bit vector, as the delay line does, and expands them with the slot counters for the select.
     - ``grt_iq`` M0, 2,525.1 to 2,282.1, and F0, 2,797.5 to 2,518.9
     - 243.0 (M0), 278.6 (F0)
     - 256 (M0), 384 (F0)
     - Candidate, not made in this release. Every queue must then receive the slot counters of both load ports, and the RTL that was measured has not been simulated. Over the eight queues the saving would be about 2,020 µm² and 2,304 bits, taking the ALU queues as M0, which is an estimate and was not measured.
   * - The queue source registers load every cycle instead of on write or valid.
     - ``grt_iq`` M0, 2,525.1 to 2,428.2
     - 96.9
     - 0
     - Candidate, not made in this release. The snoop of a free entry then writes its own register, which nothing reads.
   * - The queue issue register loads every cycle instead of on a select.
     - ``grt_iq`` M0, 2,525.1 to 2,509.6
     - 15.5
     - 0
     - Candidate, not made in this release. The issue output then shows the payload of the last cycle while its valid bit is low.

The made changes save 356.8 µm² (27%) of the wakeup unit with 96 bits and 25.6 µm² (9%) of the load unit with 38 bits, 382.4 µm² and 134 bits in all.
They keep every rule of the scheduler specification.
The load unit finds the same slots as before, and without the enables only registers whose valid bit is low, which are never read, take a new value.
Note that those registers now toggle in cycles in which they hold nothing, and the dynamic power of the changes has not been measured.
The vector-load records of the vector build keep their enable, and that change was not measured.

The skid buffer of the dispatch unit loads its groups on the same kind of enable, and its 18 micro-ops of 96 payload bits each are the next candidate.
Its saving was not measured, because the dispatch unit synthesized alone did not finish within 70 minutes on the shared machine.
