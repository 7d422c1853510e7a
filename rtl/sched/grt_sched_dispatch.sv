// Scheduler dispatch and skid buffer

module grt_sched_dispatch
  import grt_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic dispatch_sched_valid_dp,
    input grt_sched_uop_t [DispatchWidth-1:0] dispatch_sched_uop_dp,
    output logic sched_dispatch_ready_dp,
    input grt_bcast_t [NumDomains-1:0][WbPorts-1:0] wake_dispatch_bcast_bc,
    input grt_bcast_t [DelayStages-1:0][NumDomains-1:0][WbPorts-1:0] wake_dispatch_delay_dl,
    input grt_spec_t load_dispatch_cancel_cm,
    input grt_spec_t load_dispatch_confirm_cm,
    input grt_squash_t sched_dispatch_squash_ex,
    input grt_entry_count_t [NumQueues-1:0] iq_dispatch_free_qw,
    output grt_queue_write_t [NumQueues-1:0][QueueWrites-1:0] dispatch_iq_write_qw
);

  // Ready is formed from the registered occupancy alone, so a group presented while ready
  // was high may arrive before the queue writes of the previous cycle are known. Three
  // groups cover that without a bubble.
  localparam int unsigned SkidGroups = 3;
  localparam int unsigned SkidCountBits = $clog2(SkidGroups + 1);

  typedef logic [DispatchWidth-1:0] slot_mask_t;
  typedef grt_entry_t [DispatchWidth-1:0] group_entry_t;
  typedef logic [SkidCountBits-1:0] skid_count_t;

  // Queue with the most free entries among a set, the lowest on a tie
  function automatic grt_queue_mask_t most_free(grt_queue_mask_t queues,
                                                grt_entry_count_t [NumQueues-1:0] free);
    grt_queue_mask_t  best;
    grt_entry_count_t best_free;
    best = '0;
    best_free = '0;
    for (int queue = 0; queue < NumQueues; queue++) begin
      if (queues[queue] && (best == '0 || free[queue] > best_free)) begin
        best = '0;
        best[queue] = 1'b1;
        best_free = free[queue];
      end
    end
    return best;
  endfunction

  // Lowest queue of a set
  function automatic grt_queue_mask_t lowest_queue(grt_queue_mask_t queues);
    return queues & (~queues + 1'b1);
  endfunction

  // Queues that some class may take both of, the only ones that compete for a micro-op
  typedef logic [NumQueues-1:0][NumQueues-1:0] queue_pairs_t;

  function automatic queue_pairs_t class_shared();
    queue_pairs_t    pairs;
    grt_queue_mask_t queues;
    pairs = '0;
    for (int op_class = 0; op_class < NumClasses; op_class++) begin
      queues = class_queues(grt_sched_class_e'(op_class));
      for (int queue = 0; queue < NumQueues; queue++) begin
        for (int other = 0; other < NumQueues; other++) begin
          if (queues[queue] && queues[other]) pairs[queue][other] = 1'b1;
        end
      end
    end
    return pairs;
  endfunction

  localparam queue_pairs_t SameGroup = class_shared();

  logic                          dispatch_ready_q;
  logic                          reset_done_q;
  skid_count_t                   skid_count_q;
  slot_mask_t   [SkidGroups-1:0] skid_valid_q;
  group_entry_t [SkidGroups-1:0] skid_entry_q;

  logic                          squash_any_ex;
  assign squash_any_ex = sched_dispatch_squash_ex.redirect.valid | sched_dispatch_squash_ex.flush.valid;

  // Ready
  assign sched_dispatch_ready_dp = reset_done_q
      && (dispatch_sched_valid_dp ? skid_count_q < skid_count_t'(SkidGroups - 1)
                                  : skid_count_q < skid_count_t'(SkidGroups));

  // Arrival readiness check
  slot_mask_t   arrival_valid_dp;
  group_entry_t arrival_entry_dp;

  always_comb begin
    for (int slot = 0; slot < DispatchWidth; slot++) begin
      arrival_valid_dp[slot] = dispatch_sched_valid_dp && dispatch_ready_q && !squash_any_ex
          && dispatch_sched_uop_dp[slot].valid;
      arrival_entry_dp[slot].rob = dispatch_sched_uop_dp[slot].rob;
      arrival_entry_dp[slot].op_class = dispatch_sched_uop_dp[slot].op_class;
      arrival_entry_dp[slot].dest = dispatch_sched_uop_dp[slot].dest;
      for (int source = 0; source < NumSources; source++) begin
        grt_sched_src_t presented;
        grt_entry_src_t matched;
        logic           hit;
        grt_spec_t      hit_spec;
        presented = dispatch_sched_uop_dp[slot].src[source];
        matched.valid = presented.valid;
        matched.domain = presented.domain;
        matched.tag = presented.tag;
        matched.ready = presented.ready;
        matched.spec = '0;
        hit = bcast_hit(matched.domain, matched.tag, wake_dispatch_bcast_bc);
        hit_spec = bcast_spec(matched.domain, matched.tag, wake_dispatch_bcast_bc);
        for (int stage = 0; stage < DelayStages; stage++) begin
          hit |= bcast_hit(matched.domain, matched.tag, wake_dispatch_delay_dl[stage]);
          hit_spec |= bcast_spec(matched.domain, matched.tag, wake_dispatch_delay_dl[stage]);
        end
        if (!presented.ready && hit) begin
          matched.ready = 1'b1;
          matched.spec  = hit_spec;
        end
        arrival_entry_dp[slot].src[source] =
            apply_masks(matched, load_dispatch_cancel_cm, load_dispatch_confirm_cm);
      end
    end
  end

  // Snoop of every buffered micro-op
  slot_mask_t   [SkidGroups-1:0] skid_live_qw;
  group_entry_t [SkidGroups-1:0] skid_entry_qw;

  always_comb begin
    for (int group = 0; group < SkidGroups; group++) begin
      for (int slot = 0; slot < DispatchWidth; slot++) begin
        skid_live_qw[group][slot] = skid_valid_q[group][slot] &&
            !squashed(skid_entry_q[group][slot].rob, sched_dispatch_squash_ex);
        skid_entry_qw[group][slot] = skid_entry_q[group][slot];
        for (int source = 0; source < NumSources; source++) begin
          skid_entry_qw[group][slot].src[source] = snoop_source(
            skid_entry_q[group][slot].src[source],
            wake_dispatch_bcast_bc,
            load_dispatch_cancel_cm,
            load_dispatch_confirm_cm
          );
        end
      end
    end
  end

  // Preferred queue of each class set, from the free counts of the previous cycle
  grt_queue_mask_t alu_prefer_q;
  grt_queue_mask_t branch_prefer_q;
  grt_queue_mask_t mem_prefer_q;
  grt_queue_mask_t fp_prefer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alu_prefer_q <= lowest_queue(class_queues(GRT_CLASS_ALU));
      branch_prefer_q <= lowest_queue(class_queues(GRT_CLASS_BRANCH));
      mem_prefer_q <= lowest_queue(class_queues(GRT_CLASS_LOAD));
      fp_prefer_q <= lowest_queue(class_queues(GRT_CLASS_FMA));
    end else begin
      alu_prefer_q <= most_free(class_queues(GRT_CLASS_ALU), iq_dispatch_free_qw);
      branch_prefer_q <= most_free(class_queues(GRT_CLASS_BRANCH), iq_dispatch_free_qw);
      mem_prefer_q <= most_free(class_queues(GRT_CLASS_LOAD), iq_dispatch_free_qw);
      fp_prefer_q <= most_free(class_queues(GRT_CLASS_FMA), iq_dispatch_free_qw);
    end
  end

  // Queue choice of the head group in slot order
  // Each queue keeps two bits through the slots, first when it can still take its port 0 write
  // and second when it can take its port 1 write. Picks only compete within a queue group, so
  // each group forms a short chain of its own. A micro-op takes the first open port, preferring
  // a queue that no older micro-op took, then the preferred queue, then the lowest.
  grt_queue_mask_t [DispatchWidth-1:0] slot_first_qw;
  grt_queue_mask_t [DispatchWidth-1:0] slot_second_qw;
  slot_mask_t slot_fail_qw;
  slot_mask_t slot_written_qw;

  always_comb begin
    grt_queue_mask_t first_open;
    grt_queue_mask_t second_open;
    grt_queue_mask_t room_two;
    for (int queue = 0; queue < NumQueues; queue++) begin
      first_open[queue] = iq_dispatch_free_qw[queue] != '0;
      room_two[queue]   = iq_dispatch_free_qw[queue] > grt_entry_count_t'(1);
    end
    second_open = '0;
    for (int slot = 0; slot < DispatchWidth; slot++) begin
      grt_sched_class_e op_class;
      grt_queue_mask_t  eligible;
      grt_queue_mask_t  prefer;
      op_class = skid_entry_q[0][slot].op_class;
      eligible = skid_valid_q[0][slot] ? class_queues(op_class) : '0;
      case (op_class)
        GRT_CLASS_ALU:    prefer = alu_prefer_q;
        GRT_CLASS_BRANCH: prefer = branch_prefer_q;
        GRT_CLASS_LOAD:   prefer = mem_prefer_q;
        GRT_CLASS_STORE:  prefer = mem_prefer_q;
        GRT_CLASS_FMA:    prefer = fp_prefer_q;
        default:          prefer = class_queues(op_class);
      endcase

      // Pick the best open port of the slot's group
      for (int queue = 0; queue < NumQueues; queue++) begin
        logic any_first;
        logic beaten_first;
        logic beaten_second;
        any_first = 1'b0;
        beaten_first = 1'b0;
        beaten_second = 1'b0;
        for (int other = 0; other < NumQueues; other++) begin
          if (SameGroup[queue][other]) begin
            any_first |= eligible[other] && first_open[other];
            if (other != queue) begin
              logic better;
              better = prefer[other] || (!prefer[queue] && other < queue);
              beaten_first |= eligible[other] && first_open[other] && better;
              beaten_second |= eligible[other] && second_open[other] && better;
            end
          end
        end
        slot_first_qw[slot][queue] = eligible[queue] && first_open[queue] && !beaten_first;
        slot_second_qw[slot][queue] = eligible[queue] && second_open[queue] && !any_first &&
            !beaten_second;
      end
      slot_fail_qw[slot] = skid_valid_q[0][slot] &&
          (eligible & (first_open | second_open)) == '0;

      // Close the ports taken
      // The picks assume that no older slot failed, because a failed slot blocks every younger one.
      second_open = (second_open & ~slot_second_qw[slot]) | (slot_first_qw[slot] & room_two);
      first_open  = first_open & ~slot_first_qw[slot];
    end
  end

  // Write the slots ahead of the first one that found no queue
  always_comb begin
    logic blocked;
    blocked = 1'b0;
    for (int slot = 0; slot < DispatchWidth; slot++) begin
      blocked |= slot_fail_qw[slot];
      slot_written_qw[slot] = skid_valid_q[0][slot] && !blocked;
    end
  end

  // Queue writes, with the broadcasts and masks of this cycle
  // Each port of a queue has at most one slot picking it, so the payload is selected by the
  // pick alone and only the valid waits for the blocking of older slots. The sources that a
  // queue does not keep are left off its write ports, so that no mux is built for them.
  // Dispatch must present them invalid.
  always_comb begin
    for (int queue = 0; queue < NumQueues; queue++) begin
      for (int port = 0; port < QueueWrites; port++) begin
        dispatch_iq_write_qw[queue][port] = '0;
        for (int slot = 0; slot < DispatchWidth; slot++) begin
          if (port == 0 ? slot_first_qw[slot][queue] : slot_second_qw[slot][queue]) begin
            dispatch_iq_write_qw[queue][port].valid |= slot_written_qw[slot] &&
                skid_live_qw[0][slot];
            dispatch_iq_write_qw[queue][port].entry |= skid_entry_qw[0][slot];
          end
        end
        for (int source = 0; source < NumSources; source++) begin
          if (source >= int'(queue_sources(grt_sched_port_e'(queue)))) begin
            dispatch_iq_write_qw[queue][port].entry.src[source] = '0;
          end
        end
      end
    end
  end

  // Next skid contents
  // Only the head group loses written micro-ops, and a squash empties a suffix of the
  // buffer, so the remaining groups stay packed from position 0 after at most one shift.
  slot_mask_t   [SkidGroups-1:0] skid_remain_qw;
  slot_mask_t   [SkidGroups-1:0] skid_valid_d;
  group_entry_t [SkidGroups-1:0] skid_entry_d;
  skid_count_t                   skid_count_d;

  always_comb begin
    logic head_empty;
    logic arrival_any;
    logic placed;
    skid_remain_qw = skid_live_qw;
    skid_remain_qw[0] = skid_live_qw[0] & ~slot_written_qw;
    head_empty = skid_remain_qw[0] == '0;
    arrival_any = arrival_valid_dp != '0;
    placed = 1'b0;
    skid_count_d = '0;
    for (int group = 0; group < SkidGroups; group++) begin
      if (!head_empty) begin
        skid_valid_d[group] = skid_remain_qw[group];
        skid_entry_d[group] = skid_entry_qw[group];
      end else if (group + 1 < SkidGroups) begin
        skid_valid_d[group] = skid_remain_qw[group+1];
        skid_entry_d[group] = skid_entry_qw[group+1];
      end else begin
        skid_valid_d[group] = '0;
        skid_entry_d[group] = skid_entry_qw[group];
      end
      if (skid_valid_d[group] == '0 && arrival_any && !placed) begin
        skid_valid_d[group] = arrival_valid_dp;
        skid_entry_d[group] = arrival_entry_dp;
        placed = 1'b1;
      end
      skid_count_d += skid_count_t'(skid_valid_d[group] != '0);
    end
  end

  // Skid registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= '0;
      skid_count_q <= '0;
    end else begin
      skid_valid_q <= skid_valid_d;
      skid_count_q <= skid_count_d;
    end
  end

  for (genvar group = 0; group < SkidGroups; group++) begin : g_skid_entry
    logic entry_enable;
    assign entry_enable = skid_valid_d[group] != '0;

    always_ff @(posedge clk_i) begin
      if (entry_enable) begin
        skid_entry_q[group] <= skid_entry_d[group];
      end
    end
  end

  // Reset release and the ready of the previous cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_done_q <= 1'b0;
      dispatch_ready_q <= 1'b0;
    end else begin
      reset_done_q <= 1'b1;
      dispatch_ready_q <= sched_dispatch_ready_dp;
    end
  end

endmodule
