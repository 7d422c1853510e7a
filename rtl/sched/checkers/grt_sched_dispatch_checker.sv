// Scheduler dispatch checker

module grt_sched_dispatch_checker
  import grt_sched_pkg::*;
#(
    parameter int unsigned SkidGroups = 3,
    parameter int unsigned SkidCountBits = 2
) (
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input logic                                                    dispatch_sched_valid_dp,
    input logic                                                    sched_dispatch_ready_dp,
    input grt_squash_t                                             sched_dispatch_squash_ex,
    input grt_entry_count_t [    NumQueues-1:0]                    iq_dispatch_free_qw,
    input grt_queue_write_t [    NumQueues-1:0][  QueueWrites-1:0] dispatch_iq_write_qw,
    input logic             [SkidCountBits-1:0]                    skid_count_q,
    input logic             [   SkidGroups-1:0][DispatchWidth-1:0] skid_valid_q,
    input grt_entry_t       [DispatchWidth-1:0]                    skid_head_entry_q,
    input logic             [DispatchWidth-1:0]                    arrival_valid_dp,
    input logic             [DispatchWidth-1:0]                    slot_written_qw,
    input grt_queue_mask_t  [DispatchWidth-1:0]                    slot_queue_qw
);

  logic        [SkidGroups-1:0] group_busy;
  int unsigned                  group_count;

  always_comb begin
    group_count = 0;
    for (int group = 0; group < SkidGroups; group++) begin
      group_busy[group] = skid_valid_q[group] != '0;
      group_count += int'(group_busy[group]);
    end
  end

  // Occupancy
  a_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(skid_count_q) == group_count)
  else $error("skid count %0d with %0d groups held", skid_count_q, group_count);

  for (genvar group = 1; group < SkidGroups; group++) begin : g_packed
    a_groups_packed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_busy[group] |-> group_busy[group-1])
    else $error("skid group %0d held behind an empty group", group);
  end

  a_arrival_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arrival_valid_dp != '0 |-> group_count < SkidGroups)
  else $error("group arrives with a full skid buffer");

  a_ready_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_dispatch_ready_dp |-> group_count + int'(dispatch_sched_valid_dp) < SkidGroups)
  else $error("ready without room for the next group");

  a_ready_flow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && group_count + int'(dispatch_sched_valid_dp) < SkidGroups |-> sched_dispatch_ready_dp)
  else $error("ready low with room for the next group");

  // Queue writes
  for (genvar queue = 0; queue < NumQueues; queue++) begin : g_queue
    int unsigned writes;
    assign writes = int'(dispatch_iq_write_qw[queue][0].valid)
        + int'(dispatch_iq_write_qw[queue][1].valid);

    a_write_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      writes <= int'(iq_dispatch_free_qw[queue]))
    else $error("queue %0d: %0d writes with %0d free", queue, writes, iq_dispatch_free_qw[queue]);

    for (genvar port = 0; port < QueueWrites; port++) begin : g_port
      a_write_class :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        dispatch_iq_write_qw[queue][port].valid
          |-> class_queues(
          dispatch_iq_write_qw[queue][port].entry.op_class
      ) [queue])
      else
        $error(
            "queue %0d port %0d: class %0d not allowed",
            queue,
            port,
            dispatch_iq_write_qw[queue][port].entry.op_class
        );

      a_write_live :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        dispatch_iq_write_qw[queue][port].valid
          |-> !squashed(
          dispatch_iq_write_qw[queue][port].entry.rob, sched_dispatch_squash_ex
      ))
      else $error("queue %0d port %0d: squashed micro-op written", queue, port);
    end

    a_write_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch_iq_write_qw[queue][1].valid |-> dispatch_iq_write_qw[queue][0].valid
        && rob_younger(
        dispatch_iq_write_qw[queue][1].entry.rob, dispatch_iq_write_qw[queue][0].entry.rob
    ))
    else $error("queue %0d: write port 1 without an older write on port 0", queue);
  end

  // Micro-ops leave the head group in slot order, and one waits only without room
  int unsigned queue_writes[NumQueues];

  always_comb begin
    for (int queue = 0; queue < NumQueues; queue++) begin
      queue_writes[queue] = int'(dispatch_iq_write_qw[queue][0].valid)
          + int'(dispatch_iq_write_qw[queue][1].valid);
    end
  end

  for (genvar slot = 0; slot < DispatchWidth; slot++) begin : g_slot
    logic older_waiting;
    logic room;

    always_comb begin
      older_waiting = 1'b0;
      for (int older = 0; older < slot; older++) begin
        older_waiting |= skid_valid_q[0][older] && !slot_written_qw[older];
      end
      room = 1'b0;
      for (int queue = 0; queue < NumQueues; queue++) begin
        room |= class_queues(skid_head_entry_q[slot].op_class) [queue] && queue_writes[queue] <
            QueueWrites && queue_writes[queue] < int'(iq_dispatch_free_qw[queue]);
      end
    end

    a_slot_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_written_qw[slot] |-> skid_valid_q[0][slot] && !older_waiting)
    else $error("head slot %0d written while an older slot waits", slot);

    a_slot_waits_for_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      skid_valid_q[0][slot] && !slot_written_qw[slot] && !older_waiting && !sched_dispatch_squash_ex.redirect.valid
        && !sched_dispatch_squash_ex.flush.valid |-> !room)
    else $error("head slot %0d waits with room in an eligible queue", slot);

    // Check the sources that the queue writes leave off
    for (genvar queue = 0; queue < NumQueues; queue++) begin : g_kept
      for (
          genvar source = queue_sources(grt_sched_port_e'(queue)); source < NumSources; source++
      ) begin : g_dropped
        a_dropped_source_invalid :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          slot_written_qw[slot] && slot_queue_qw[slot][queue]
            |-> !skid_head_entry_q[slot].src[source].valid)
        else
          $error(
              "head slot %0d: valid source %0d written to queue %0d, which keeps no such source",
              slot,
              source,
              queue
          );
      end
    end
  end

endmodule

bind grt_sched_dispatch grt_sched_dispatch_checker #(
    .SkidGroups   (SkidGroups),
    .SkidCountBits(SkidCountBits)
) u_grt_sched_dispatch_checker (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .dispatch_sched_valid_dp (dispatch_sched_valid_dp),
    .sched_dispatch_ready_dp (sched_dispatch_ready_dp),
    .sched_dispatch_squash_ex(sched_dispatch_squash_ex),
    .iq_dispatch_free_qw     (iq_dispatch_free_qw),
    .dispatch_iq_write_qw    (dispatch_iq_write_qw),
    .skid_count_q            (skid_count_q),
    .skid_valid_q            (skid_valid_q),
    .skid_head_entry_q       (skid_entry_q[0]),
    .arrival_valid_dp        (arrival_valid_dp),
    .slot_written_qw         (slot_written_qw),
    .slot_queue_qw           (slot_first_qw | slot_second_qw)
);
