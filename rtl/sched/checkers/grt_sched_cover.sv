// Scheduler test plan cover points

module grt_sched_cover
  import grt_sched_pkg::*;
#(
    localparam int unsigned SkidGroups    = 3,
    localparam int unsigned QueueRequests = 3
) (
    input logic clk_i,
    input logic rst_ni,
    // Ports
    input logic dispatch_sched_valid_dp,
    input grt_sched_uop_t [DispatchWidth-1:0] dispatch_sched_uop_dp,
    input grt_sched_issue_t [NumPorts-1:0] sched_exec_issue_is,
    input grt_fill_t [FillPorts-1:0] mem_sched_fill_ls,
    input grt_load_status_t [NumLoadPorts-1:0] load_sched_status_ls,
    // Unit boundaries
    input grt_squash_t sched_all_squash_ex,
    input logic [NumDividers-1:0] notice_hit_ex,
    input grt_queue_write_t [NumQueues-1:0][QueueWrites-1:0] dispatch_iq_write_qw,
    input grt_entry_count_t [NumQueues-1:0] iq_dispatch_free_qw,
    input grt_bcast_t [NumDomains-1:0][WbPorts-1:0] wake_all_bcast_bc,
    input grt_bcast_t [DelayStages-1:0][NumDomains-1:0][WbPorts-1:0] wake_dispatch_delay_dl,
    input logic i3_alu_ready_sl,
    input logic i3_divide_ready_sl,
    input logic i3_convert_ready_sl,
    input logic f0_select_valid_sl,
    input grt_sched_class_e f0_select_class_sl,
    input grt_spec_t load_all_cancel_cm,
    input grt_load_result_t [NumLoadPorts-1:0] load_iq_result_cm,
`ifdef GRT_VECTOR
    // Vector build
    input logic v0_select_valid_sl,
    input grt_sched_class_e v0_select_class_sl,
    input logic v0_select_fp_dest_sl,
    input logic i0_alu_ready_sl,
    input logic v0_v2s_ready_sl,
    input logic v0_valu_ready_sl,
    input logic [QueueEntries-1:0] i0_valid_q,
    input logic [QueueEntries-1:0] i0_issued_q,
    input logic [QueueEntries-1:0] i0_ready,
    input logic [QueueEntries-1:0] i0_class_ready,
    input logic [QueueEntries-1:0] i0_cancel_cm,
    input logic [QueueEntries-1:0] v0_valid_q,
    input logic [QueueEntries-1:0] v0_issued_q,
    input logic [QueueEntries-1:0] v0_ready,
    input logic [QueueEntries-1:0] v0_class_ready,
    input logic [QueueEntries-1:0] v0_cancel_cm,
    input logic [QueueEntries-1:0] vm0_valid_q,
    input logic [QueueEntries-1:0] vm0_cancel_cm,
    input logic [VecLoadRecords-1:0] vload_valid_q,
    input logic [VecLoadRecords-1:0] vload_hit,
    input grt_rob_t [VecLoadRecords-1:0] vload_rob,
`endif
    // Skid buffer
    input logic [SkidGroups-1:0][DispatchWidth-1:0] skid_valid_q,
    input grt_entry_t [SkidGroups-1:0][DispatchWidth-1:0] skid_entry_q,
    // Queues
    input logic [NumQueues-1:0][QueueEntries-1:0] queue_request_sl,
    input logic [NumQueues-1:0][QueueEntries-1:0] queue_grant_sl,
    input logic [NumLoadPorts-1:0][QueueEntries-1:0] load_valid_q,
    input logic [NumLoadPorts-1:0][QueueEntries-1:0] load_fill_wait_q,
    input grt_shadow_slot_t [NumLoadPorts-1:0][QueueEntries-1:0] load_track_q,
    input logic [QueueEntries-1:0] i3_valid_q,
    input logic [QueueEntries-1:0] i3_issued_q,
    input logic [QueueEntries-1:0] i3_ready,
    input logic [QueueEntries-1:0] i3_class_ready,
    input logic [QueueEntries-1:0] i3_cancel_cm
);

  logic squash_any_ex;
  assign squash_any_ex = sched_all_squash_ex.redirect.valid || sched_all_squash_ex.flush.valid;

  // Count nothing in the first cycle after reset
  // The inputs carry no transfer in that cycle, and the testbench drives them at random.
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Cancel against every vector written in its cycle

  // Source vector after this cycle's broadcasts, before the masks
  function automatic grt_spec_t snooped_spec(grt_entry_src_t source,
                                             grt_bcast_t [NumDomains-1:0][WbPorts-1:0] bcast);
    if (source.valid && !source.ready && bcast_hit(source.domain, source.tag, bcast)) begin
      return bcast_spec(source.domain, source.tag, bcast);
    end
    return source.valid ? source.spec : '0;
  endfunction

  // Match presented sources against the bus and the delay line
  logic cancel_arrival;

  always_comb begin
    cancel_arrival = 1'b0;
    for (int slot = 0; slot < DispatchWidth; slot++) begin
      for (int source = 0; source < NumSources; source++) begin
        grt_sched_src_t presented;
        logic           hit;
        grt_spec_t      hit_spec;
        presented = dispatch_sched_uop_dp[slot].src[source];
        hit = bcast_hit(presented.domain, presented.tag, wake_all_bcast_bc);
        hit_spec = bcast_spec(presented.domain, presented.tag, wake_all_bcast_bc);
        for (int stage = 0; stage < DelayStages; stage++) begin
          hit |= bcast_hit(presented.domain, presented.tag, wake_dispatch_delay_dl[stage]);
          hit_spec |= bcast_spec(presented.domain, presented.tag, wake_dispatch_delay_dl[stage]);
        end
        cancel_arrival |= dispatch_sched_valid_dp && !squash_any_ex
            && dispatch_sched_uop_dp[slot].valid && presented.valid && !presented.ready && hit
            && (hit_spec & load_all_cancel_cm) != '0;
      end
    end
  end

  c_cancel_arrival :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && cancel_arrival);

  // Find held micro-ops, and the head-group ones written now, with a cancelled bit
  logic cancel_skid;
  logic cancel_queue_write;

  always_comb begin
    cancel_skid = 1'b0;
    cancel_queue_write = 1'b0;
    for (int group = 0; group < SkidGroups; group++) begin
      for (int slot = 0; slot < DispatchWidth; slot++) begin
        logic meets;
        logic written;
        meets = 1'b0;
        for (int source = 0; source < NumSources; source++) begin
          meets |= (snooped_spec(skid_entry_q[group][slot].src[source], wake_all_bcast_bc) &
                    load_all_cancel_cm) != '0;
        end
        written = 1'b0;
        for (int queue = 0; queue < NumQueues; queue++) begin
          for (int port = 0; port < QueueWrites; port++) begin
            written |= group == 0 && dispatch_iq_write_qw[queue][port].valid
                && dispatch_iq_write_qw[queue][port].entry.rob == skid_entry_q[group][slot].rob;
          end
        end
        cancel_skid |= skid_valid_q[group][slot] && meets;
        cancel_queue_write |= skid_valid_q[group][slot] && written && meets;
      end
    end
  end

  c_cancel_skid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && cancel_skid);

  c_cancel_queue_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && cancel_queue_write);

  // Issue output holding a bit cancelled in its cycle, and the bits cancelled by a miss
  logic      cancel_issue;
  logic      load_source_miss;
  grt_spec_t miss_cm;

  always_comb begin
    miss_cm = '0;
    for (int load = 0; load < NumLoadPorts; load++) begin
      for (int slot = 0; slot < ShadowSlots; slot++) begin
        miss_cm[load*ShadowSlots+slot] = load_iq_result_cm[load].valid
            && load_iq_result_cm[load].kind == GRT_LOAD_MISS
            && load_iq_result_cm[load].slot == grt_shadow_slot_t'(slot);
      end
    end
  end

  always_comb begin
    cancel_issue = 1'b0;
    load_source_miss = 1'b0;
    for (int port = 0; port < NumPorts; port++) begin
      cancel_issue |= sched_exec_issue_is[port].valid
          && (sched_exec_issue_is[port].spec & load_all_cancel_cm) != '0;
    end
    for (int load = 0; load < NumLoadPorts; load++) begin
      load_source_miss |= sched_exec_issue_is[int'(GRT_PORT_M0)+load].valid
          && sched_exec_issue_is[int'(GRT_PORT_M0)+load].op_class == GRT_CLASS_LOAD
          && (sched_exec_issue_is[int'(GRT_PORT_M0)+load].spec & miss_cm) != '0;
    end
  end

  c_cancel_issue :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && cancel_issue);

  // ---------------------------------------------------------------------------
  // Load pipe

  // A load issued on the value of a load that missed
  c_load_source_miss :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && load_source_miss);

  // Flag a miss status whose fill comes in the same cycle
  logic [NumLoadPorts-1:0] status_fill_ls;
  logic [NumLoadPorts-1:0] status_fill_q;

  always_comb begin
    for (int load = 0; load < NumLoadPorts; load++) begin
      status_fill_ls[load] = 1'b0;
      for (int fill = 0; fill < FillPorts; fill++) begin
        status_fill_ls[load] |= load_sched_status_ls[load].valid
            && load_sched_status_ls[load].kind == GRT_LOAD_MISS && mem_sched_fill_ls[fill].valid
            && mem_sched_fill_ls[fill].fill_id == load_sched_status_ls[load].fill_id;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_fill_q <= '0;
    end else begin
      status_fill_q <= status_fill_ls;
    end
  end

  // The load unit's result of the next cycle shows that the status was taken
  logic fill_status;
  logic retry;

  always_comb begin
    fill_status = 1'b0;
    retry = 1'b0;
    for (int load = 0; load < NumLoadPorts; load++) begin
      fill_status |= load_iq_result_cm[load].valid && load_iq_result_cm[load].kind == GRT_LOAD_MISS
          && status_fill_q[load];
      retry |= load_iq_result_cm[load].valid && load_iq_result_cm[load].kind == GRT_LOAD_RETRY;
    end
  end

  c_fill_in_status_cycle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && fill_status);

  c_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && retry);

  // Count the waiting loads of both memory queues that one fill wakes
  // A freed entry can keep its fill-wait bit, so only valid entries count.
  logic shared_fill;

  always_comb begin
    shared_fill = 1'b0;
    for (int fill = 0; fill < FillPorts; fill++) begin
      int unsigned woken;
      woken = 0;
      for (int load = 0; load < NumLoadPorts; load++) begin
        for (int entry = 0; entry < QueueEntries; entry++) begin
          woken += int'(mem_sched_fill_ls[fill].valid && load_valid_q[load][entry]
              && load_fill_wait_q[load][entry]
              && grt_fill_id_t'(load_track_q[load][entry]) == mem_sched_fill_ls[fill].fill_id);
        end
      end
      shared_fill |= woken >= 2;
    end
  end

  c_two_loads_one_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && shared_fill);

  // ---------------------------------------------------------------------------
  // Dividers and writeback slots

  c_int_divider_notice :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && notice_hit_ex[0]);

  c_fp_divider_notice :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && notice_hit_ex[1]);

  // An I3 ALU kept off int WB3 by the slot of an FP-to-int move selected on F0
  // The divide and int-to-FP classes of I3 must be eligible, so that the refused entry is an ALU.
  logic f2i_select_q;
  logic wb3_refused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2i_select_q <= 1'b0;
    end else begin
      f2i_select_q <= f0_select_valid_sl && f0_select_class_sl == GRT_CLASS_F2I;
    end
  end

  assign wb3_refused = f2i_select_q && !i3_alu_ready_sl && i3_divide_ready_sl && i3_convert_ready_sl
      && (i3_valid_q & ~i3_issued_q & i3_ready & ~i3_class_ready & ~i3_cancel_cm) != '0;

  c_i3_f0_wb3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && wb3_refused);

  // ---------------------------------------------------------------------------
  // Dispatch and queues

  // Three groups held while every queue of some class is full
  logic skid_class_full;

  always_comb begin
    logic three_groups;
    three_groups = 1'b1;
    for (int group = 0; group < SkidGroups; group++) begin
      three_groups &= skid_valid_q[group] != '0;
    end
    skid_class_full = 1'b0;
    for (int op_class = 0; op_class < NumClasses; op_class++) begin
      grt_queue_mask_t queues;
      logic            full;
      queues = class_queues(grt_sched_class_e'(op_class));
      full   = 1'b1;
      for (int queue = 0; queue < NumQueues; queue++) begin
        full &= !queues[queue] || iq_dispatch_free_qw[queue] == '0;
      end
      skid_class_full |= three_groups && full;
    end
  end

  c_skid_full_class :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && skid_class_full);

  // Each queue full, and all of them at once
  // Coverage merges the points of a generate loop, so every queue has a cover of its own.
  logic [NumQueues-1:0] queue_full;

  always_comb begin
    for (int queue = 0; queue < NumQueues; queue++) begin
      queue_full[queue] = iq_dispatch_free_qw[queue] == '0;
    end
  end

  c_alu0_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && queue_full[GRT_PORT_I0]);

  c_alu1_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && queue_full[GRT_PORT_I1]);

  c_alu2_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && queue_full[GRT_PORT_I2]);

  c_alu3_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && queue_full[GRT_PORT_I3]);

  c_mem0_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && queue_full[GRT_PORT_M0]);

  c_mem1_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && queue_full[GRT_PORT_M1]);

  c_fp0_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && queue_full[GRT_PORT_F0]);

  c_fp1_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && queue_full[GRT_PORT_F1]);

`ifdef GRT_VECTOR
  c_vec_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && queue_full[GRT_PORT_V0]);

  c_vmem_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && queue_full[GRT_PORT_VM0]);
`endif

  c_all_queues_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && (&queue_full));

  // Select among at least three requests of one queue
  // The queue checker holds the grant to the oldest request.
  logic select_of_three;

  always_comb begin
    select_of_three = 1'b0;
    for (int queue = 0; queue < NumQueues; queue++) begin
      select_of_three |= $countones(queue_request_sl[queue]) >= QueueRequests &&
          queue_grant_sl[queue] != '0;
    end
  end

  c_select_oldest_of_three :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && select_of_three);

  // ---------------------------------------------------------------------------
  // Redirect and flush

  c_redirect_and_flush :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    settled_q && sched_all_squash_ex.redirect.valid && sched_all_squash_ex.flush.valid);

  // The last stage carries no index, so the flush meets the first two stages only
  logic flush_older_delay;

  always_comb begin
    flush_older_delay = 1'b0;
    for (int stage = 0; stage < DelayStages - 1; stage++) begin
      for (int domain = 0; domain < NumDomains; domain++) begin
        for (int wb = 0; wb < WbPorts; wb++) begin
          flush_older_delay |= sched_all_squash_ex.flush.valid
              && wake_dispatch_delay_dl[stage][domain][wb].valid
              && rob_younger(sched_all_squash_ex.flush.rob,
                             wake_dispatch_delay_dl[stage][domain][wb].rob);
        end
      end
    end
  end

  c_flush_older_delay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && flush_older_delay);

`ifdef GRT_VECTOR
  // ---------------------------------------------------------------------------
  // Vector build

  // V2S against the shared WB0 slots
  // Only V2S reserves int WB0, so an I0 entry refused for its class waits for the slot of a V2S
  // selected two cycles before. On V0 a VALU that stays eligible leaves V2S as the refused class,
  // which an FMA selected on F0 in the cycle before holds off FP WB0.
  logic       v2s_int_select;
  logic [1:0] v2s_select_q;
  logic       fma_select_q;
  logic       i0_wb0_refused;
  logic       v2s_wb0_refused;

  // A V2S without an FP destination takes int WB0
  assign v2s_int_select = v0_select_valid_sl && v0_select_class_sl == GRT_CLASS_V2S
      && !v0_select_fp_dest_sl;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2s_select_q <= '0;
      fma_select_q <= 1'b0;
    end else begin
      v2s_select_q <= {v2s_select_q[0], v2s_int_select};
      fma_select_q <= f0_select_valid_sl && f0_select_class_sl == GRT_CLASS_FMA;
    end
  end

  assign i0_wb0_refused = v2s_select_q[1] && !i0_alu_ready_sl
      && (i0_valid_q & ~i0_issued_q & i0_ready & ~i0_class_ready & ~i0_cancel_cm) != '0;
  assign v2s_wb0_refused = fma_select_q && !v0_v2s_ready_sl && v0_valu_ready_sl
      && (v0_valid_q & ~v0_issued_q & v0_ready & ~v0_class_ready & ~v0_cancel_cm) != '0;

  c_v2s_int_wb0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && i0_wb0_refused);

  c_fma_v2s_fp_wb0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && v2s_wb0_refused);

  // Vector-load records
  logic vload_squash;

  always_comb begin
    vload_squash = 1'b0;
    for (int record = 0; record < VecLoadRecords; record++) begin
      vload_squash |= vload_valid_q[record] && squashed(vload_rob[record], sched_all_squash_ex);
    end
  end

  c_vector_load_notice :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && vload_hit != '0);

  c_vector_load_records_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && (&vload_valid_q));

  c_squash_vector_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && vload_squash);

  // Cancel against a vector micro-op in the VEC or VMEM queue or on its issue output
  // Vector micro-ops take a load's bit only through a scalar source, such as the base of a vector load.
  logic cancel_vector;

  always_comb begin
    cancel_vector = (v0_valid_q & v0_cancel_cm) != '0 || (vm0_valid_q & vm0_cancel_cm) != '0;
    for (int port = int'(GRT_PORT_V0); port <= int'(GRT_PORT_VM0); port++) begin
      cancel_vector |= sched_exec_issue_is[port].valid
          && (sched_exec_issue_is[port].spec & load_all_cancel_cm) != '0;
    end
  end

  c_cancel_vector :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && cancel_vector);

  // Indexed store on VM0 with its vector index and data
  logic indexed_store;

  assign indexed_store = sched_exec_issue_is[GRT_PORT_VM0].valid
      && sched_exec_issue_is[GRT_PORT_VM0].op_class == GRT_CLASS_VSTORE
      && sched_exec_issue_is[GRT_PORT_VM0].src[1].valid
      && sched_exec_issue_is[GRT_PORT_VM0].src[1].domain == GRT_SCHED_VEC
      && sched_exec_issue_is[GRT_PORT_VM0].src[2].valid;

  c_indexed_store :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && indexed_store);

  // Redirect or flush that drops a held vector micro-op
  logic skid_vector_squash;

  always_comb begin
    skid_vector_squash = 1'b0;
    for (int group = 0; group < SkidGroups; group++) begin
      for (int slot = 0; slot < DispatchWidth; slot++) begin
        skid_vector_squash |= skid_valid_q[group][slot]
            && skid_entry_q[group][slot].op_class >= GRT_CLASS_VALU
            && squashed(skid_entry_q[group][slot].rob, sched_all_squash_ex);
      end
    end
  end

  c_squash_skid_vector :
  cover property (@(posedge clk_i) disable iff (!rst_ni) settled_q && skid_vector_squash);
`endif

endmodule

bind grt_sched grt_sched_cover u_grt_sched_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .dispatch_sched_valid_dp(dispatch_sched_valid_dp),
    .dispatch_sched_uop_dp(dispatch_sched_uop_dp),
    .sched_exec_issue_is(sched_exec_issue_is),
    .mem_sched_fill_ls(mem_sched_fill_ls),
    .load_sched_status_ls(load_sched_status_ls),
    .sched_all_squash_ex(sched_all_squash_ex),
    .notice_hit_ex(u_grt_sched_wake.notice_hit),
    .dispatch_iq_write_qw(dispatch_iq_write_qw),
    .iq_dispatch_free_qw(iq_dispatch_free_qw),
    .wake_all_bcast_bc(wake_all_bcast_bc),
    .wake_dispatch_delay_dl(wake_dispatch_delay_dl),
    .i3_alu_ready_sl        (wake_iq_class_ready_sl[grt_sched_pkg::GRT_PORT_I3][grt_sched_pkg::GRT_CLASS_ALU]),
    .i3_divide_ready_sl     (wake_iq_class_ready_sl[grt_sched_pkg::GRT_PORT_I3][grt_sched_pkg::GRT_CLASS_DIV]),
    .i3_convert_ready_sl    (wake_iq_class_ready_sl[grt_sched_pkg::GRT_PORT_I3][grt_sched_pkg::GRT_CLASS_I2F]),
    .f0_select_valid_sl(iq_wake_select_sl[grt_sched_pkg::GRT_PORT_F0].valid),
    .f0_select_class_sl(iq_wake_select_sl[grt_sched_pkg::GRT_PORT_F0].op_class),
    .load_all_cancel_cm(load_all_cancel_cm),
    .load_iq_result_cm(load_iq_result_cm),
`ifdef GRT_VECTOR
    .v0_select_valid_sl(iq_wake_select_sl[grt_sched_pkg::GRT_PORT_V0].valid),
    .v0_select_class_sl(iq_wake_select_sl[grt_sched_pkg::GRT_PORT_V0].op_class),
    .v0_select_fp_dest_sl(iq_wake_select_sl[grt_sched_pkg::GRT_PORT_V0].dest.valid
        && iq_wake_select_sl[grt_sched_pkg::GRT_PORT_V0].dest.domain == grt_sched_pkg::GRT_SCHED_FP),
    .i0_alu_ready_sl(wake_iq_class_ready_sl[grt_sched_pkg::GRT_PORT_I0][grt_sched_pkg::GRT_CLASS_ALU]),
    .v0_v2s_ready_sl(wake_iq_class_ready_sl[grt_sched_pkg::GRT_PORT_V0][grt_sched_pkg::GRT_CLASS_V2S]),
    .v0_valu_ready_sl(wake_iq_class_ready_sl[grt_sched_pkg::GRT_PORT_V0][grt_sched_pkg::GRT_CLASS_VALU]),
    .i0_valid_q(g_queue[0].u_grt_iq.entry_valid_q),
    .i0_issued_q(g_queue[0].u_grt_iq.entry_issued_q),
    .i0_ready(g_queue[0].u_grt_iq.entry_ready),
    .i0_class_ready(g_queue[0].u_grt_iq.entry_class_ready),
    .i0_cancel_cm(g_queue[0].u_grt_iq.entry_cancel_cm),
    .v0_valid_q(g_queue[8].u_grt_iq.entry_valid_q),
    .v0_issued_q(g_queue[8].u_grt_iq.entry_issued_q),
    .v0_ready(g_queue[8].u_grt_iq.entry_ready),
    .v0_class_ready(g_queue[8].u_grt_iq.entry_class_ready),
    .v0_cancel_cm(g_queue[8].u_grt_iq.entry_cancel_cm),
    .vm0_valid_q(g_queue[9].u_grt_iq.entry_valid_q),
    .vm0_cancel_cm(g_queue[9].u_grt_iq.entry_cancel_cm),
    .vload_valid_q(u_grt_sched_wake.vload_valid_q),
    .vload_hit(u_grt_sched_wake.vload_hit),
    .vload_rob(u_grt_sched_wake.vload_rob),
`endif
    .skid_valid_q(u_grt_sched_dispatch.skid_valid_q),
    .skid_entry_q(u_grt_sched_dispatch.skid_entry_q),
    .queue_request_sl({
`ifdef GRT_VECTOR
      g_queue[9].u_grt_iq.entry_request_sl,
      g_queue[8].u_grt_iq.entry_request_sl,
`endif
      g_queue[7].u_grt_iq.entry_request_sl,
      g_queue[6].u_grt_iq.entry_request_sl,
      g_queue[5].u_grt_iq.entry_request_sl,
      g_queue[4].u_grt_iq.entry_request_sl,
      g_queue[3].u_grt_iq.entry_request_sl,
      g_queue[2].u_grt_iq.entry_request_sl,
      g_queue[1].u_grt_iq.entry_request_sl,
      g_queue[0].u_grt_iq.entry_request_sl
    }),
    .queue_grant_sl({
`ifdef GRT_VECTOR
      g_queue[9].u_grt_iq.entry_grant_sl,
      g_queue[8].u_grt_iq.entry_grant_sl,
`endif
      g_queue[7].u_grt_iq.entry_grant_sl,
      g_queue[6].u_grt_iq.entry_grant_sl,
      g_queue[5].u_grt_iq.entry_grant_sl,
      g_queue[4].u_grt_iq.entry_grant_sl,
      g_queue[3].u_grt_iq.entry_grant_sl,
      g_queue[2].u_grt_iq.entry_grant_sl,
      g_queue[1].u_grt_iq.entry_grant_sl,
      g_queue[0].u_grt_iq.entry_grant_sl
    }),
    .load_valid_q({g_queue[5].u_grt_iq.entry_valid_q, g_queue[4].u_grt_iq.entry_valid_q}),
    .load_fill_wait_q({
      g_queue[5].u_grt_iq.entry_fill_wait_q, g_queue[4].u_grt_iq.entry_fill_wait_q
    }),
    .load_track_q({g_queue[5].u_grt_iq.entry_track_q, g_queue[4].u_grt_iq.entry_track_q}),
    .i3_valid_q(g_queue[3].u_grt_iq.entry_valid_q),
    .i3_issued_q(g_queue[3].u_grt_iq.entry_issued_q),
    .i3_ready(g_queue[3].u_grt_iq.entry_ready),
    .i3_class_ready(g_queue[3].u_grt_iq.entry_class_ready),
    .i3_cancel_cm(g_queue[3].u_grt_iq.entry_cancel_cm)
);
