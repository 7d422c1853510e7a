// Scheduler top-level checker

module grt_sched_checker
  import grt_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic dispatch_sched_valid_dp,
    input logic sched_dispatch_ready_dp,
    input grt_sched_issue_t [NumPorts-1:0] sched_exec_issue_is,
    input grt_spec_t sched_exec_cancel_cm,
    input grt_spec_t sched_exec_confirm_cm,
    input grt_rob_ref_t [NumDividers-1:0] exec_sched_notice_ex,
`ifdef GRT_VECTOR
    input grt_rob_ref_t vmem_sched_notice_ex,
`endif
    input grt_sched_wakeup_t [NumDomains-1:0][WbPorts-1:0] sched_rename_wakeup_dl,
    input grt_squash_t sched_all_squash_ex,
    input grt_select_t [NumPorts-1:0] iq_wake_select_sl,
    input grt_bcast_t [NumDomains-1:0][WbPorts-1:0] wake_all_bcast_bc,
    input grt_bcast_t [DelayStages-1:0][NumDomains-1:0][WbPorts-1:0] wake_dispatch_delay_dl,
    input grt_shadow_slot_t [NumLoadPorts-1:0] load_all_slot_sl
);

  localparam int unsigned LoadWindow = ShadowSlots - 1;

  typedef struct packed {
    logic                  valid;
    grt_rob_t              rob;
    grt_spec_t             spec;
    logic [WbPortBits-1:0] wb;
    logic                  fp;
  } divide_record_t;

  typedef struct packed {
    logic             valid;
    grt_rob_t         rob;
    grt_shadow_slot_t slot;
  } load_record_t;

  typedef struct packed {
    logic      valid;
    grt_rob_t  rob;
    grt_spec_t spec;
  } vload_record_t;

  // Cycles since reset
  // A simulation that starts with the reset low has no reset edge, so the flops take their
  // reset values only at the first clock edge. The checks during reset start after it.
  logic [1:0] settle_q;
  logic       reset_seen_q;

  initial reset_seen_q = 1'b0;

  always @(posedge clk_i) begin
    reset_seen_q <= reset_seen_q || !rst_ni;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (settle_q != 2'd2) begin
      settle_q <= settle_q + 2'd1;
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  // Handshake
  a_ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !sched_dispatch_ready_dp)
  else $error("dispatch ready during reset");

  a_ready_low_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    settle_q == '0 |-> !sched_dispatch_ready_dp)
  else $error("dispatch ready in the first cycle after reset");

  a_valid_needs_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dispatch_sched_valid_dp |-> settle_q != '0 && $past(
      sched_dispatch_ready_dp
  ))
  else $error("group presented without ready in the previous cycle");

  // Outputs idle in reset and in the first cycle after it
  logic outputs_busy;

  always_comb begin
    outputs_busy = sched_exec_cancel_cm != '0 || sched_exec_confirm_cm != '0;
    for (int port = 0; port < NumPorts; port++) begin
      outputs_busy |= sched_exec_issue_is[port].valid;
    end
    for (int domain = 0; domain < NumDomains; domain++) begin
      for (int wb = 0; wb < WbPorts; wb++) begin
        outputs_busy |= sched_rename_wakeup_dl[domain][wb].valid;
      end
    end
  end

  a_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni || settle_q == '0 |-> !outputs_busy)
  else $error("issue, wakeup or mask output valid in or just after reset");

  /* verilator lint_on SYNCASYNCNET */

  // Writeback slots
  // Every select of a fixed-latency class with a destination and every accepted divider
  // notice takes a slot, and a slot is counted even when its micro-op is later dropped,
  // because the reservation is never taken back.
  logic           [ NumDomains-1:0][WbPorts-1:0][ReserveDepth-1:0] slot_taken_q;
  logic           [ NumDomains-1:0][WbPorts-1:0][ReserveDepth-1:0] slot_new;
  logic                                                            slot_clash;
  divide_record_t [NumDividers-1:0]                                divide_q;
  divide_record_t [NumDividers-1:0]                                divide_d;

  always_comb begin
    slot_new   = '0;
    slot_clash = 1'b0;
    divide_d   = divide_q;

    // Notices of recorded divides
    for (int divider = 0; divider < NumDividers; divider++) begin
      if (divide_q[divider].valid && exec_sched_notice_ex[divider].valid
          && exec_sched_notice_ex[divider].rob == divide_q[divider].rob
          && (divide_q[divider].spec & sched_exec_cancel_cm) == '0
          && !squashed(
              divide_q[divider].rob, sched_all_squash_ex
          )) begin
        slot_clash |= slot_new[divide_q[divider].fp][divide_q[divider].wb][WbNotice]
            || slot_taken_q[divide_q[divider].fp][divide_q[divider].wb][WbNotice];
        slot_new[divide_q[divider].fp][divide_q[divider].wb][WbNotice] = 1'b1;
        divide_d[divider].valid = 1'b0;
      end
      if ((divide_q[divider].spec & sched_exec_cancel_cm) != '0 || squashed(
              divide_q[divider].rob, sched_all_squash_ex
          )) begin
        divide_d[divider].valid = 1'b0;
      end
      divide_d[divider].spec &= ~sched_exec_confirm_cm;
    end

    // Selects of this cycle
    for (int port = 0; port < NumPorts; port++) begin
      grt_select_t select;
      int unsigned latency;
      int unsigned wb;
      int unsigned domain;
      select  = iq_wake_select_sl[port];
      latency = class_latency(select.op_class);
      unique case (select.op_class)
        GRT_CLASS_I2F, GRT_CLASS_FMA, GRT_CLASS_F2F, GRT_CLASS_FDIV: domain = 1;
        GRT_CLASS_LOAD: domain = (select.dest.domain == GRT_SCHED_FP) ? 1 : 0;
`ifdef GRT_VECTOR
        GRT_CLASS_V2S: domain = (select.dest.domain == GRT_SCHED_FP) ? 1 : 0;
        GRT_CLASS_VALU, GRT_CLASS_VFMA, GRT_CLASS_VLOAD: domain = 2;
`endif
        default: domain = 0;
      endcase
      wb = result_wb_port(grt_sched_port_e'(port), select.op_class, grt_sched_domain_e'(domain));
      if (select.valid && select.dest.valid && latency != 0) begin
        slot_clash |= slot_new[domain][wb][latency] || slot_taken_q[domain][wb][latency];
        slot_new[domain][wb][latency] = 1'b1;
      end
      if (select.valid && class_variable(
              select.op_class
          ) && !squashed(
              select.rob, sched_all_squash_ex
          )) begin
        divide_d[class_divider(select.op_class)].valid = 1'b1;
        divide_d[class_divider(select.op_class)].rob = select.rob;
        divide_d[class_divider(select.op_class)].spec = select.spec;
        divide_d[class_divider(select.op_class)].wb = WbPortBits'(wb);
        divide_d[class_divider(select.op_class)].fp = domain != 0;
      end
    end
  end

`ifdef GRT_VECTOR
  // Vector loads in flight
  // The checker keeps its own records, takes the slot of each accepted notice and checks that
  // a vector load is selected only while a record is free.
  vload_record_t [VecLoadRecords-1:0] vload_q;
  vload_record_t [VecLoadRecords-1:0] vload_d;
  logic                               vload_full;
  logic                               vload_slot_clash;

  always_comb begin
    automatic int unsigned wb = result_wb_port(GRT_PORT_VM0, GRT_CLASS_VLOAD, GRT_SCHED_VEC);
    automatic logic placed = 1'b0;
    vload_d = vload_q;
    vload_full = 1'b1;
    vload_slot_clash = 1'b0;
    for (int record = 0; record < VecLoadRecords; record++) begin
      vload_full &= vload_q[record].valid;
      if (vload_q[record].valid && vmem_sched_notice_ex.valid
          && vmem_sched_notice_ex.rob == vload_q[record].rob) begin
        if ((vload_q[record].spec & sched_exec_cancel_cm) == '0 && !squashed(
                vload_q[record].rob, sched_all_squash_ex
            )) begin
          vload_slot_clash |= slot_taken_q[GRT_SCHED_VEC][wb][WbNotice];
        end
        vload_d[record].valid = 1'b0;
      end
      if ((vload_q[record].spec & sched_exec_cancel_cm) != '0 || squashed(
              vload_q[record].rob, sched_all_squash_ex
          )) begin
        vload_d[record].valid = 1'b0;
      end
      vload_d[record].spec &= ~sched_exec_confirm_cm;
    end
    if (iq_wake_select_sl[GRT_PORT_VM0].valid
        && iq_wake_select_sl[GRT_PORT_VM0].op_class == GRT_CLASS_VLOAD
        && !squashed(
            iq_wake_select_sl[GRT_PORT_VM0].rob, sched_all_squash_ex
        )) begin
      for (int record = 0; record < VecLoadRecords; record++) begin
        if (!vload_q[record].valid && !placed) begin
          vload_d[record] = '{
              valid: 1'b1,
              rob: iq_wake_select_sl[GRT_PORT_VM0].rob,
              spec: iq_wake_select_sl[GRT_PORT_VM0].spec
          };
          placed = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vload_q <= '0;
    end else begin
      vload_q <= vload_d;
    end
  end

  a_vload_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    iq_wake_select_sl[GRT_PORT_VM0].valid
      && iq_wake_select_sl[GRT_PORT_VM0].op_class == GRT_CLASS_VLOAD |-> !vload_full)
  else $error("vector load selected while four vector loads are in flight");

  a_vload_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !vload_slot_clash)
  else $error("vector-load notice on a writeback slot that is already taken");
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_taken_q <= '0;
      divide_q <= '0;
    end else begin
      for (int domain = 0; domain < NumDomains; domain++) begin
        for (int wb = 0; wb < WbPorts; wb++) begin
          slot_taken_q[domain][wb] <= (slot_taken_q[domain][wb] | slot_new[domain][wb]) >> 1;
        end
      end
      divide_q <= divide_d;
    end
  end

  a_one_result_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_clash)
  else $error("two results on one writeback port in one cycle");

  for (genvar divider = 0; divider < NumDividers; divider++) begin : g_divider
    a_divider_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      divide_q[divider].valid && !(exec_sched_notice_ex[divider].valid
        && exec_sched_notice_ex[divider].rob == divide_q[divider].rob)
        && (divide_q[divider].spec & sched_exec_cancel_cm) == '0
        && !squashed(
        divide_q[divider].rob, sched_all_squash_ex
    ) |-> !(iq_wake_select_sl[divider==0?GRT_PORT_I3 : GRT_PORT_F1].valid && class_variable(
        iq_wake_select_sl[divider==0?GRT_PORT_I3 : GRT_PORT_F1].op_class
    )))
    else $error("divider %0d: second divide selected while one is in flight", divider);
  end

  // Delay line
  // A shadow copy drops entries by the masks and squashes of each cycle, so every wakeup
  // that leaves must be one that survived, and every survivor must leave.
  grt_bcast_t [DelayStages-1:0][NumDomains-1:0][WbPorts-1:0] delay_q;

  function automatic grt_bcast_t age_entry(grt_bcast_t entry, grt_spec_t cancel, grt_spec_t confirm,
                                           grt_squash_t squash);
    grt_bcast_t result;
    result = entry;
    if ((entry.spec & cancel) != '0 || squashed(entry.rob, squash)) begin
      result.valid = 1'b0;
    end
    result.spec = entry.spec & ~confirm;
    return result;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_q <= '0;
    end else begin
      for (int domain = 0; domain < NumDomains; domain++) begin
        for (int wb = 0; wb < WbPorts; wb++) begin
          delay_q[0][domain][wb] <= age_entry(
              wake_all_bcast_bc[domain][wb],
              sched_exec_cancel_cm,
              sched_exec_confirm_cm,
              sched_all_squash_ex
          );
          for (int stage = 1; stage < DelayStages; stage++) begin
            delay_q[stage][domain][wb] <= age_entry(
                delay_q[stage-1][domain][wb],
                sched_exec_cancel_cm,
                sched_exec_confirm_cm,
                sched_all_squash_ex
            );
          end
        end
      end
    end
  end

  for (genvar domain = 0; domain < NumDomains; domain++) begin : g_domain
    for (genvar wb = 0; wb < WbPorts; wb++) begin : g_wb
      a_wakeup_survivor :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        sched_rename_wakeup_dl[domain][wb].valid == delay_q[DelayStages-1][domain][wb].valid
          && (!delay_q[DelayStages-1][domain][wb].valid
            || sched_rename_wakeup_dl[domain][wb].tag == delay_q[DelayStages-1][domain][wb].tag))
      else $error("domain %0d port %0d: wakeup differs from the surviving broadcast", domain, wb);

      a_wakeup_resolved :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        delay_q[DelayStages-1][domain][wb].valid |-> delay_q[DelayStages-1][domain][wb].spec == '0)
      else $error("domain %0d port %0d: wakeup leaves with an unresolved bit", domain, wb);

      for (genvar stage = 0; stage < DelayStages; stage++) begin : g_stage
        a_delay_stage :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          wake_dispatch_delay_dl[stage][domain][wb].valid == delay_q[stage][domain][wb].valid
            && (!delay_q[stage][domain][wb].valid
              || (wake_dispatch_delay_dl[stage][domain][wb].tag == delay_q[stage][domain][wb].tag
                && wake_dispatch_delay_dl[stage][domain][wb].spec == delay_q[stage][domain][wb].spec)))
        else
          $error(
              "domain %0d port %0d: delay stage %0d differs from its broadcast", domain, wb, stage
          );
      end
    end
  end

  // Shadow-slot counters, one step per cycle from reset
  grt_shadow_slot_t [NumLoadPorts-1:0] load_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_slot_q <= '0;
    end else begin
      for (int load = 0; load < NumLoadPorts; load++) begin
        load_slot_q[load] <= (load_slot_q[load] == grt_shadow_slot_t'(ShadowSlots - 1))
            ? '0 : load_slot_q[load] + 1'b1;
      end
    end
  end

  a_slot_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_all_slot_sl == load_slot_q)
  else $error("shadow slot differs from the cycle count modulo %0d", ShadowSlots);

  // Live shadow slots
  // A load's bit can appear from its broadcast until its masks, so in cycle c a vector may
  // name only the slots of loads selected in c - 5 to c - 1 and not dropped by a squash.
  load_record_t [NumLoadPorts-1:0][LoadWindow-1:0] load_q;
  grt_spec_t live_spec;
  grt_spec_t status_spec;

  always_comb begin
    live_spec   = '0;
    status_spec = '0;
    for (int load = 0; load < NumLoadPorts; load++) begin
      for (int age = 0; age < LoadWindow; age++) begin
        if (load_q[load][age].valid) begin
          live_spec[load*ShadowSlots+int'(load_q[load][age].slot)] = 1'b1;
        end
      end
      if (load_q[load][LoadWindow-1].valid) begin
        status_spec[load*ShadowSlots+int'(load_q[load][LoadWindow-1].slot)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= '0;
    end else begin
      for (int load = 0; load < NumLoadPorts; load++) begin
        load_q[load][0].valid <= iq_wake_select_sl[int'(GRT_PORT_M0)+load].valid
            && iq_wake_select_sl[int'(GRT_PORT_M0)+load].op_class == GRT_CLASS_LOAD
            && !squashed(
            iq_wake_select_sl[int'(GRT_PORT_M0)+load].rob, sched_all_squash_ex
        );
        load_q[load][0].rob <= iq_wake_select_sl[int'(GRT_PORT_M0)+load].rob;
        load_q[load][0].slot <= load_slot_q[load];
        for (int age = 1; age < LoadWindow; age++) begin
          load_q[load][age] <= load_q[load][age-1];
          if (squashed(load_q[load][age-1].rob, sched_all_squash_ex)) begin
            load_q[load][age].valid <= 1'b0;
          end
        end
      end
    end
  end

  a_masks_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sched_exec_cancel_cm & sched_exec_confirm_cm) == '0)
  else $error("slot both cancelled and confirmed");

  a_masks_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((sched_exec_cancel_cm | sched_exec_confirm_cm) & ~status_spec) == '0)
  else $error("mask names a slot without a load selected five cycles before");

  for (genvar port = 0; port < NumPorts; port++) begin : g_issue_live
    a_issue_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_exec_issue_is[port].valid |-> (sched_exec_issue_is[port].spec & ~live_spec) == '0)
    else $error("port %0d: issued vector names a slot without a live load", port);
  end

  for (genvar domain = 0; domain < NumDomains; domain++) begin : g_bcast_live
    for (genvar wb = 0; wb < WbPorts; wb++) begin : g_wb
      a_bcast_live :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        wake_all_bcast_bc[domain][wb].valid |-> (wake_all_bcast_bc[domain][wb].spec & ~live_spec) == '0)
      else $error("domain %0d port %0d: broadcast names a slot without a live load", domain, wb);
    end
  end

endmodule

bind grt_sched grt_sched_checker u_grt_sched_checker (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .dispatch_sched_valid_dp(dispatch_sched_valid_dp),
    .sched_dispatch_ready_dp(sched_dispatch_ready_dp),
    .sched_exec_issue_is    (sched_exec_issue_is),
    .sched_exec_cancel_cm   (sched_exec_cancel_cm),
    .sched_exec_confirm_cm  (sched_exec_confirm_cm),
    .exec_sched_notice_ex   (exec_sched_notice_ex),
`ifdef GRT_VECTOR
    .vmem_sched_notice_ex   (vmem_sched_notice_ex),
`endif
    .sched_rename_wakeup_dl (sched_rename_wakeup_dl),
    .sched_all_squash_ex    (sched_all_squash_ex),
    .iq_wake_select_sl      (iq_wake_select_sl),
    .wake_all_bcast_bc      (wake_all_bcast_bc),
    .wake_dispatch_delay_dl (wake_dispatch_delay_dl),
    .load_all_slot_sl       (load_all_slot_sl)
);
