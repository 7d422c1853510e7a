// Wakeup timing checker

module grt_sched_wake_checker
  import grt_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input grt_select_t [NumPorts-1:0] iq_wake_select_sl,
    input grt_shadow_slot_t [NumLoadPorts-1:0] load_wake_slot_sl,
    input grt_spec_t load_wake_cancel_cm,
    input grt_spec_t load_wake_confirm_cm,
    input grt_class_mask_t [NumPorts-1:0] wake_iq_class_ready_sl,
    input grt_sched_wakeup_t [NumDomains-1:0][WbPorts-1:0] sched_rename_wakeup_dl,
    input grt_bcast_t [DelayStages-1:0][NumDomains-1:0][WbPorts-1:0] delay_d,
`ifdef GRT_VECTOR
    input grt_squash_t sched_wake_squash_ex,
    input logic [VecLoadRecords-1:0] vload_valid_q,
    input logic [VecLoadRecords-1:0] vload_hit,
    input grt_rob_t [VecLoadRecords-1:0] vload_rob,
    input grt_spec_t [VecLoadRecords-1:0] vload_spec,
`endif
    input logic [NumDividers-1:0] notice_hit
);

  // Landing bit k in cycle t stands for a result in cycle t+k
  localparam int unsigned Horizon = MaxFixedLatency + 1;

  typedef logic [Horizon-1:0] landing_t;

  // Bits that may be live in a select and when entering each delay stage
  grt_spec_t                                select_window;
  grt_spec_t [DelayStages-1:0]              delay_window;

  landing_t  [ NumDomains-1:0][WbPorts-1:0] landing_q;
  landing_t  [ NumDomains-1:0][WbPorts-1:0] landing_d;
  landing_t  [ NumDomains-1:0][WbPorts-1:0] request;
  logic      [ NumDomains-1:0][WbPorts-1:0] collision;

  // Domain of a result, loads by their destination
  function automatic int unsigned domain_of(grt_sched_class_e op_class,
                                            grt_sched_domain_e dest_domain);
    case (op_class)
      GRT_CLASS_I2F, GRT_CLASS_FMA, GRT_CLASS_F2F, GRT_CLASS_FDIV: return int'(GRT_SCHED_FP);
      GRT_CLASS_LOAD: return int'(dest_domain);
`ifdef GRT_VECTOR
      GRT_CLASS_VALU, GRT_CLASS_VFMA, GRT_CLASS_VLOAD: return int'(GRT_SCHED_VEC);
      GRT_CLASS_V2S:
      return (dest_domain == GRT_SCHED_FP) ? int'(GRT_SCHED_FP) : int'(GRT_SCHED_INT);
`endif
      default: return int'(GRT_SCHED_INT);
    endcase
  endfunction

  // Mark the slots of the loads selected four and three cycles ago
  always_comb begin
    select_window = '0;
    delay_window  = '0;
    for (int unsigned l = 0; l < NumLoadPorts; l++) begin
      automatic int unsigned status_slot = (int'(load_wake_slot_sl[l]) + 2) % ShadowSlots;
      automatic int unsigned broadcast_slot = (int'(load_wake_slot_sl[l]) + 3) % ShadowSlots;
      select_window[l*ShadowSlots+status_slot] = 1'b1;
      delay_window[0][l*ShadowSlots+status_slot] = 1'b1;
      delay_window[0][l*ShadowSlots+broadcast_slot] = 1'b1;
      delay_window[1][l*ShadowSlots+status_slot] = 1'b1;
    end
  end

  // Collect the results that selects and notices place on each writeback port
  always_comb begin
    request   = '0;
    collision = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      automatic grt_sched_class_e op_class = iq_wake_select_sl[p].op_class;
      automatic int unsigned latency = class_latency(op_class);
      automatic int unsigned domain = domain_of(op_class, iq_wake_select_sl[p].dest.domain);
      automatic
      int unsigned
      wb = result_wb_port(
          grt_sched_port_e'(p), op_class, grt_sched_domain_e'(domain)
      );
      if (iq_wake_select_sl[p].valid && latency > 0 && !class_variable(
              op_class
          ) && domain < NumDomains) begin
        collision[domain][wb] |= request[domain][wb][latency] || landing_q[domain][wb][latency];
        request[domain][wb][latency] = 1'b1;
      end
    end
    for (int unsigned i = 0; i < NumDividers; i++) begin
      automatic grt_sched_class_e op_class = (i == 0) ? GRT_CLASS_DIV : GRT_CLASS_FDIV;
      automatic grt_sched_port_e port = (i == 0) ? GRT_PORT_I3 : GRT_PORT_F1;
      automatic int unsigned domain = domain_of(op_class, GRT_SCHED_INT);
      automatic int unsigned wb = result_wb_port(port, op_class, grt_sched_domain_e'(domain));
      if (notice_hit[i]) begin
        collision[domain][wb] |= request[domain][wb][WbNotice] || landing_q[domain][wb][WbNotice];
        request[domain][wb][WbNotice] = 1'b1;
      end
    end
`ifdef GRT_VECTOR
    if (|vload_hit) begin
      automatic int unsigned wb = result_wb_port(GRT_PORT_VM0, GRT_CLASS_VLOAD, GRT_SCHED_VEC);
      collision[GRT_SCHED_VEC][wb] |= request[GRT_SCHED_VEC][wb][WbNotice]
          || landing_q[GRT_SCHED_VEC][wb][WbNotice];
      request[GRT_SCHED_VEC][wb][WbNotice] = 1'b1;
    end
`endif
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned w = 0; w < WbPorts; w++) begin
        landing_d[d][w] = (landing_q[d][w] >> 1) | (request[d][w] >> 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landing_q <= '0;
    end else begin
      landing_q <= landing_d;
    end
  end

  // Waive the reset check
  // The reset is also sampled by disable iff, which is no synchronous use in the design.
  /* verilator lint_off SYNCASYNCNET */

  // Selects as the queues must make them
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        iq_wake_select_sl[p].valid |-> class_queues(
        iq_wake_select_sl[p].op_class
    ) [p])
    else
      $error(
          "port %0d: select of class %0d that the port does not take",
          p,
          iq_wake_select_sl[p].op_class
      );

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        iq_wake_select_sl[p].valid |-> wake_iq_class_ready_sl[p][iq_wake_select_sl[p].op_class])
    else
      $error(
          "port %0d: select of class %0d that is not eligible", p, iq_wake_select_sl[p].op_class
      );

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        iq_wake_select_sl[p].valid |->
        (iq_wake_select_sl[p].spec & (load_wake_cancel_cm | load_wake_confirm_cm)) == '0)
    else $error("port %0d: select vector holds a bit of this cycle's masks", p);

    // The unit keeps only the bits of loads selected four cycles before a select
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        iq_wake_select_sl[p].valid |-> (iq_wake_select_sl[p].spec & ~select_window) == '0)
    else
      $error(
          "port %0d: select vector %h holds a bit of a load not selected four cycles before",
          p,
          iq_wake_select_sl[p].spec
      );
  end

  // Loads take a free shadow slot
  for (genvar l = 0; l < NumLoadPorts; l++) begin : g_load
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        iq_wake_select_sl[int'(GRT_PORT_M0)+l].valid
        && iq_wake_select_sl[int'(GRT_PORT_M0)+l].op_class == GRT_CLASS_LOAD |->
        !iq_wake_select_sl[int'(GRT_PORT_M0)+l].spec[l*ShadowSlots+int'(load_wake_slot_sl[l])])
    else
      $error("load port %0d: select vector holds the load's own slot %0d", l, load_wake_slot_sl[l]);
  end

  // One result per writeback port and cycle
  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    for (genvar w = 0; w < WbPorts; w++) begin : g_wb
      assert property (@(posedge clk_i) disable iff (!rst_ni) !collision[d][w])
      else $error("domain %0d writeback port %0d: two results in one cycle", d, w);

      // Resolved vectors before the wakeup leaves, and only live bits before
      for (genvar k = 0; k < DelayStages; k++) begin : g_stage
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            delay_d[k][d][w].valid |-> (delay_d[k][d][w].spec & ~delay_window[k]) == '0)
        else
          $error(
              "domain %0d writeback port %0d: vector %h enters delay stage %0d with a bit it cannot keep",
              d,
              w,
              delay_d[k][d][w].spec,
              k
          );
      end
    end
  end

  // Nothing leaves during reset
  for (genvar d = 0; d < NumDomains; d++) begin : g_reset
    for (genvar w = 0; w < WbPorts; w++) begin : g_wb
      assert property (@(posedge clk_i) !rst_ni |-> !sched_rename_wakeup_dl[d][w].valid)
      else $error("domain %0d wakeup %0d valid during reset", d, w);
    end
  end

`ifdef GRT_VECTOR
  // Vector-load records hold only live micro-ops, one record each
  grt_squash_t squash_q;
  grt_spec_t   cancel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squash_q <= '0;
      cancel_q <= '0;
    end else begin
      squash_q <= sched_wake_squash_ex;
      cancel_q <= load_wake_cancel_cm;
    end
  end

  for (genvar r = 0; r < VecLoadRecords; r++) begin : g_record
    assert property (@(posedge clk_i) disable iff (!rst_ni) vload_valid_q[r] |-> !squashed(
        vload_rob[r], squash_q
    ))
    else $error("vector-load record %0d holds a micro-op squashed in the previous cycle", r);

    assert property (@(posedge clk_i) disable iff (!rst_ni) vload_valid_q[r] && $past(
        vload_valid_q[r]
    ) && $past(
        vload_rob[r]
    ) == vload_rob[r] |-> ($past(
        vload_spec[r]
    ) & cancel_q) == '0)
    else $error("vector-load record %0d survived a cancel of its vector", r);

    for (genvar other = r + 1; other < VecLoadRecords; other++) begin : g_other
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          vload_valid_q[r] && vload_valid_q[other] |-> vload_rob[r] != vload_rob[other])
      else $error("vector-load records %0d and %0d hold one micro-op", r, other);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(vload_hit))
  else $error("a vector-load notice matched two records");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      iq_wake_select_sl[GRT_PORT_VM0].valid
      && iq_wake_select_sl[GRT_PORT_VM0].op_class == GRT_CLASS_VLOAD |-> !(&vload_valid_q))
  else $error("vector load selected with every record held");
`endif

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind grt_sched_wake grt_sched_wake_checker u_grt_sched_wake_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .iq_wake_select_sl     (iq_wake_select_sl),
    .load_wake_slot_sl     (load_wake_slot_sl),
    .load_wake_cancel_cm   (load_wake_cancel_cm),
    .load_wake_confirm_cm  (load_wake_confirm_cm),
    .wake_iq_class_ready_sl(wake_iq_class_ready_sl),
    .sched_rename_wakeup_dl(sched_rename_wakeup_dl),
    .delay_d               (delay_d),
`ifdef GRT_VECTOR
    .sched_wake_squash_ex  (sched_wake_squash_ex),
    .vload_valid_q         (vload_valid_q),
    .vload_hit             (vload_hit),
    .vload_rob             (vload_rob),
    .vload_spec            (vload_spec),
`endif
    .notice_hit            (notice_hit)
);
