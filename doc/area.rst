Gorget-RAT area
===============

The scalar build synthesizes to 24,704 µm² of ASAP7 cells at the slow corner (216,171 cells and 11,872 flip-flop bits) when the flow flattens it, as ``make synth`` does.
Most of that area is in two structures that exist once per domain.
The sharer counts of move elimination (two bits per tag, updated by eight retirements per cycle) and the eight checkpoint maps each take about a fifth of the block.
The rest of the rename maps, the free lists and the ready bits follow, and steering, recovery and retirement together take less than a twentieth.
These figures were measured on release 1.0.
The sharer counts have since been replaced by the shared-tag table, and the checkpoints by group checkpoints, both described below.
The flat scalar netlist of the revised block is 20,241 µm² (171,948 cells, 12,477 flip-flop bits), 18% less than release 1.0, as measured by ``make synth`` (``synth.scalar``).
Its breakdown by unit has not been measured with ``make area``, so the tables below describe release 1.0.

Checkpoint storage and write ports
----------------------------------

The figures in the tables below were measured on release 1.0, before the checkpoint storage and the write ports of the speculative maps were changed.
Every checkpoint of a group now stores the map after the whole group, which the map write of S2 already builds, so the three per-port map builds are gone.
With the map, each checkpoint keeps one record (valid, register, old tag) for each of the five slots that can follow its branch, and a restore writes those old tags back over the copied map through the write ports.
Rename slots, walk entries and restore records never write in the same cycle, so they share eight write ports instead of the fourteen of release 1.0.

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

The scalar build gains 1,120 bits (4,032 to 5,152) and the vector build 1,640.
Added to the synthesized counts of release 1.0 (11,872 and 15,706 bits), that gives 12,992 and 17,346 bits, below the limits of 14,000 and 18,000.

Measuring area
--------------

Run

.. code-block:: sh

   make synth SYNTH_BUILDS=scalar
   make area

``make area`` synthesizes the scalar build again with every module kept (the flow's ``hier`` variant, ``SYNTH_HIERARCHICAL=1`` and ``SYNTH_MINIMUM_KEEP_SIZE=0``), which takes about 10 minutes on one core.
``scripts/grt_area.py`` then reads that netlist and the flat netlist of ``make synth`` through Yosys, which also gives the area of every cell from the flow's Liberty files, and writes ``build/area/hier.txt`` and ``build/area/flat.txt``.
Each report gives the area, cells and flip-flop bits of every instance, and shares the cells of each module out to the registers and output ports they feed.
A combinational cell that feeds several of them is split evenly between them and shown as shared.
The check ``area.flat`` fails when there is no flat netlist, so you must run ``make synth`` first and again after every RTL change.

The hierarchical netlist is 29,144 µm² (259,344 cells, 12,049 bits), 18% more than the flat one, because the flow cannot optimize across module boundaries.
Use its shares to compare units and structures, and the flat figure as the area of the block.
In the flat netlist the units exist only as register names, so its logic is counted with the registers it feeds and steering, for example, is counted with the S2 register.

Area by unit
------------

Both domains are summed.
The last column is the flat netlist shared out by register, as described above.

.. list-table::
   :header-rows: 1

   * - Unit
     - Area (µm², hierarchical)
     - Share
     - Cells
     - Flip-flop bits
     - Area (µm², flat, by register)
   * - Rename maps (``grt_map_table`` in ``grt_imap`` and ``grt_fmap``)
     - 11,433
     - 39.2%
     - 100,275
     - 5,424
     - 9,516
   * - Move elimination (``grt_mvelim``)
     - 9,104
     - 31.2%
     - 87,200
     - 1,188
     - 6,192
   * - Free lists (``grt_free``)
     - 3,313
     - 11.4%
     - 25,239
     - 3,672
     - 3,839
   * - Ready bits (``grt_busy``)
     - 2,502
     - 8.6%
     - 22,516
     - 428
     - 1,535
   * - S2 and S3 registers (``grt_rename``)
     - 1,521
     - 5.2%
     - 12,430
     - 1,022
     - 2,797 (with steering)
   * - Steering (``grt_steer``)
     - 857
     - 2.9%
     - 8,092
     - 0
     - counted with the S2 register
   * - Retirement (``grt_retire``)
     - 292
     - 1.0%
     - 2,370
     - 272
     - 773
   * - Checkpoint allocation and walk (``grt_recover``)
     - 121
     - 0.4%
     - 1,222
     - 43
     - 53
   * - Block
     - 29,144
     - 100%
     - 259,344
     - 12,049
     - 24,704

Area by structure
-----------------

The figures come from the hierarchical report, with both domains summed.
Each structure is one register group of ``build/area/hier.txt`` with the logic that feeds it, or a module's output ports with the logic behind them.

.. list-table::
   :header-rows: 1

   * - Structure
     - Unit
     - Area (µm²)
     - Share
     - Flip-flop bits
   * - Sharer counts (``count_q``) and their update by eight retirements
     - move elimination
     - 5,626
     - 19.3%
     - 832
   * - Checkpoint maps (``checkpoint_map_q``) and the map built for each of the three write ports
     - rename maps
     - 5,511
     - 18.9%
     - 4,032
   * - Elimination decision, queue, tails and checkpointed tails
     - move elimination
     - 2,858
     - 9.8%
     - 356
   * - Speculative maps with 14 write ports, restore and flush copy
     - rename maps
     - 2,775
     - 9.5%
     - 504
   * - Free-list arrays (``array_q``)
     - free lists
     - 2,063
     - 7.1%
     - 3,328
   * - Ready reads, 12 ports per domain, and last-departed ready bits
     - ready bits
     - 1,822
     - 6.2%
     - 12
   * - Source reads in S1, 12 ports per domain
     - rename maps
     - 1,091
     - 3.7%
     - 192
   * - S3 output register and operand select
     - S2 and S3 registers
     - 991
     - 3.4%
     - 403
   * - Free-list windows and tag select
     - free lists
     - 919
     - 3.2%
     - 128
   * - Steering, split and bypass match in S1
     - steering
     - 857
     - 2.9%
     - 0
   * - Committed maps and their eight retirement write ports
     - rename maps
     - 846
     - 2.9%
     - 504
   * - Ready-bit update by wakeups and allocations
     - ready bits
     - 680
     - 2.3%
     - 416
   * - Release decision of retiring old tags
     - move elimination
     - 621
     - 2.1%
     - 0
   * - In-group and last-departed bypass in S2
     - rename maps
     - 592
     - 2.0%
     - 0
   * - Old-tag reads in S1, 6 ports per domain
     - rename maps
     - 554
     - 1.9%
     - 96
   * - S2 register
     - S2 and S3 registers
     - 530
     - 1.8%
     - 619
   * - Free-list pointers, count and checkpointed heads
     - free lists
     - 331
     - 1.1%
     - 216
   * - Retirement stages R1 and R2
     - retirement
     - 292
     - 1.0%
     - 272
   * - Checkpoint allocation, age order and walk
     - checkpoint allocation and walk
     - 121
     - 0.4%
     - 43
   * - Last-departed tags
     - rename maps
     - 65
     - 0.2%
     - 96

The flat report ranks the same two structures first, the sharer counts at 5,190 µm² (21.0%) and the checkpoint maps at 4,743 µm² (19.2%).

Shared-tag table
----------------

Each ``grt_mvelim`` now keeps its committed sharer counts in a table of shared tags instead of a count for every tag.
An entry holds a valid bit, a tag and a 2-bit count, and the table has 23 entries in the integer domain and 24 in the FP domain (see the move-elimination section of the interface specification).
The S2 count read is a match of six root tags against the entries, and the retirement update is a match of the 16 tags of the group against them, in place of a 224:1 or 192:1 read and a decoder per retirement entry.

.. list-table::
   :header-rows: 1

   * - Storage
     - Integer
     - FP
     - Both domains
   * - Per-tag counts (release 1.0), 2 bits per tag
     - 448
     - 384
     - 832
   * - Shared-tag table, 11 bits per entry
     - 253
     - 264
     - 517

The table saves 315 flip-flop bits, counted from the RTL, which brings the estimate for the scalar build from 11,872 to about 11,557 bits.
With the records of the group checkpoints added, the synthesized scalar build has 12,477 bits (``make synth``, ``synth.scalar``).
Its cell area by unit has not been measured with ``make area``, so the tables above still describe release 1.0.

The integer unit alone was mapped onto the ASAP7 RVT cells of the slow corner with plain Yosys (``synth -flatten``, ``dfflibmap``, ``abc``) outside the flow, before and after the change.
It shrank from 2,596 µm² (25,528 cells, 626 flip-flop bits) to 1,850 µm² (18,523 cells, 431 bits), by 29%.
This mapping does not use the flow's settings, so its areas are lower than those of the tables above and must not be added to them.

Reducing the area
-----------------

The table lists the largest savings found, largest first.
A figure marked as measured compares a synthesis of a modified copy of one module with a synthesis of the unmodified module, both by the flow's synthesis steps and area script on the module alone.
The unmodified integer map gives 5,693 µm² and the unmodified integer move-elimination unit 5,224 µm² in that setting.
The copies are not part of the repository.
The shared-tag table (with 23 and 24 entries instead of 16, so that the entries taken by a retirement group never wait for the entries it frees), the group checkpoints and the shared write ports are now made in the RTL, as described above, and the other changes are not.
The savings are hierarchical areas, and a flat synthesis will save somewhat less.
The timing figures are the stage slacks of ``make synth`` (``sta.scalar``) at 320 MHz: S1 1,103 ps, S2 1,203 ps, retirement 1,292 ps, recovery 1,015 ps and the decode handshake 546 ps.

.. list-table::
   :header-rows: 1
   :widths: 18 14 24 24 20

   * - Change
     - Saving
     - Timing
     - Behaviour
     - Risk
   * - Keep sharer counts only for shared tags. A tag has a nonzero count only while at least two committed registers map to it, so no more than 15 integer and 16 FP tags have one. A table of 16 entries (tag and count) per domain replaces the count of every tag.
     - About 4,500 to 5,500 µm² (15 to 19%), estimated. The unit shrinks from 5,224 to 1,469 µm² when it keeps counts for 16 tags (measured), and the tag match and the allocation of up to eight entries per cycle are estimated at 750 µm² per domain.
     - The S2 count read becomes a match against 16 entries instead of a 224:1 read. The retirement update adds the match and the allocation, against 1,292 ps of slack.
     - None at the ports. Every elimination decision is the same.
     - High. It is a new structure whose size rests on an invariant, which needs a bound assertion and new unit tests.
   * - Checkpoint the map after the whole group, and keep with each checkpoint the old tags of the group's later slots. A restore copies the checkpoint and writes those old tags back through the walk ports, which are idle in a restore cycle.
     - 860 µm² per domain, measured (1,720 µm², 5.9%), net of 672 added flip-flop bits per domain (13,216 bits in all, within the 14,000 limit).
     - The S2 path into the checkpoint maps, the worst S2 path today, loses the per-port map build. The restore gains an 8:1 read of the old tags and the write-port priority, within the 1,015 ps of the recovery stage.
     - None at the ports. A prototype passed ten top-level tests with restores and walks, after the map checker's assertion that a restore copies the checkpoint unchanged was removed from the copy, since it checks the old storage.
     - Medium. It changes what a checkpoint holds, so the map checker must be rewritten.
   * - Keep four checkpoints instead of eight.
     - 1,141 µm² per domain map, measured (2,282 µm², 7.8%), and a little more in the free lists and move elimination.
     - None.
     - Branches beyond four in flight are renamed without a checkpoint and recover by a walk of up to 32 cycles. This is a change of the specification, and its effect on throughput has not been measured.
     - Low in the RTL, high for performance.
   * - Gate the clocks of wide registers that load on an enable (checkpoint maps, free-list rows, speculative and committed maps, S2 and S3 registers), so that no flip-flop needs a hold multiplexer.
     - About 1,300 µm² (4.5%), estimated. Removing the enable of the checkpoint maps saves 341 µm² per domain (measured, 0.17 µm² per bit), and about 10,000 bits load on an enable in groups of eight or more, less one gate of 0.26 µm² per group.
     - Each enable must meet the clock gate's setup time. The latest enables come from the S2 advance, with 1,203 ps of slack.
     - None.
     - Medium. It needs a clock-gate wrapper, the platform's ICG cells are on its do-not-use list, and clock tree synthesis must balance the gated clocks.
   * - Let rename slots and walk entries share the write ports of the speculative map. They never write in the same cycle, so eight ports replace fourteen.
     - 114 µm² per domain, measured (228 µm², 0.8%).
     - A 2:1 select before the index match on the S2 write and walk paths.
     - None.
     - Low.

Restricting the S3 operand select of an integer source to the two fixed ports of its slot saved nothing in the same kind of measurement (the top level grew by 4 µm²), so it is not listed.
The first two changes act on different units and their savings add up.
The second and third both act on the checkpoint maps, so their savings do not add up.
