// Gorget-RAT issue scheduler

module grt_sched
  import grt_sched_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Dispatch
    input  logic                                               dispatch_sched_valid_dp,
    input  grt_sched_uop_t    [DispatchWidth-1:0]              dispatch_sched_uop_dp,
    output logic                                               sched_dispatch_ready_dp,
    // Issue
    output grt_sched_issue_t  [     NumPorts-1:0]              sched_exec_issue_is,
    // Load pipe
    input  grt_load_status_t  [ NumLoadPorts-1:0]              load_sched_status_ls,
    input  grt_fill_t         [    FillPorts-1:0]              mem_sched_fill_ls,
    output grt_spec_t                                          sched_exec_cancel_cm,
    output grt_spec_t                                          sched_exec_confirm_cm,
    // Variable-latency units
    input  grt_rob_ref_t      [  NumDividers-1:0]              exec_sched_notice_ex,
`ifdef GRT_VECTOR
    // Vector load unit
    input  grt_rob_ref_t                                       vmem_sched_notice_ex,
`endif
    // Branch unit and reorder buffer
    input  grt_rob_ref_t                                       branch_sched_redirect_ex,
    input  grt_rob_ref_t                                       rob_sched_flush_rt,
    // Rename
    output grt_sched_wakeup_t [   NumDomains-1:0][WbPorts-1:0] sched_rename_wakeup_dl,
    // Status
    output grt_entry_count_t  [    NumQueues-1:0]              sched_status_free_qw
);

  // Redirect and flush of this cycle
  grt_squash_t                                                       sched_all_squash_ex;

  // Dispatch to the queues
  grt_queue_write_t [   NumQueues-1:0][QueueWrites-1:0]              dispatch_iq_write_qw;
  grt_entry_count_t [   NumQueues-1:0]                               iq_dispatch_free_qw;

  // Broadcasts and the delay line
  grt_bcast_t       [  NumDomains-1:0][    WbPorts-1:0]              wake_all_bcast_bc;
  grt_bcast_t       [ DelayStages-1:0][ NumDomains-1:0][WbPorts-1:0] wake_dispatch_delay_dl;
  grt_class_mask_t  [    NumPorts-1:0]                               wake_iq_class_ready_sl;

  // Selects
  grt_select_t      [    NumPorts-1:0]                               iq_wake_select_sl;
  grt_select_t      [NumLoadPorts-1:0]                               iq_load_select_sl;

  // Load shadow
  grt_shadow_slot_t [NumLoadPorts-1:0]                               load_all_slot_sl;
  grt_spec_t                                                         load_all_cancel_cm;
  grt_spec_t                                                         load_all_confirm_cm;
  grt_load_result_t [NumLoadPorts-1:0]                               load_iq_result_cm;

  assign sched_all_squash_ex.redirect = branch_sched_redirect_ex;
  assign sched_all_squash_ex.flush = rob_sched_flush_rt;

  grt_sched_dispatch u_grt_sched_dispatch (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .dispatch_sched_valid_dp (dispatch_sched_valid_dp),
      .dispatch_sched_uop_dp   (dispatch_sched_uop_dp),
      .sched_dispatch_ready_dp (sched_dispatch_ready_dp),
      .wake_dispatch_bcast_bc  (wake_all_bcast_bc),
      .wake_dispatch_delay_dl  (wake_dispatch_delay_dl),
      .load_dispatch_cancel_cm (load_all_cancel_cm),
      .load_dispatch_confirm_cm(load_all_confirm_cm),
      .sched_dispatch_squash_ex(sched_all_squash_ex),
      .iq_dispatch_free_qw     (iq_dispatch_free_qw),
      .dispatch_iq_write_qw    (dispatch_iq_write_qw)
  );

  // One queue per execution port
  for (genvar port = 0; port < NumPorts; port++) begin : g_queue
    grt_iq #(
        .Port(grt_sched_port_e'(port))
    ) u_grt_iq (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .dispatch_iq_write_qw  (dispatch_iq_write_qw[port]),
        .iq_dispatch_free_qw   (iq_dispatch_free_qw[port]),
        .wake_iq_bcast_bc      (wake_all_bcast_bc),
        .wake_iq_class_ready_sl(wake_iq_class_ready_sl[port]),
        .load_iq_cancel_cm     (load_all_cancel_cm),
        .load_iq_confirm_cm    (load_all_confirm_cm),
        .load_iq_slot_sl       (load_all_slot_sl[port%NumLoadPorts]),
        .load_iq_result_cm     (load_iq_result_cm[port%NumLoadPorts]),
        .mem_iq_fill_ls        (mem_sched_fill_ls),
        .sched_iq_squash_ex    (sched_all_squash_ex),
        .iq_wake_select_sl     (iq_wake_select_sl[port]),
        .iq_exec_issue_is      (sched_exec_issue_is[port])
    );
  end

  // Memory queues feed the load shadow
  for (genvar load = 0; load < NumLoadPorts; load++) begin : g_load_select
    assign iq_load_select_sl[load] = iq_wake_select_sl[GRT_PORT_M0+load];
  end

  grt_sched_wake u_grt_sched_wake (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .iq_wake_select_sl     (iq_wake_select_sl),
      .load_wake_slot_sl     (load_all_slot_sl),
      .exec_wake_notice_ex   (exec_sched_notice_ex),
`ifdef GRT_VECTOR
      .vmem_wake_notice_ex   (vmem_sched_notice_ex),
`endif
      .load_wake_cancel_cm   (load_all_cancel_cm),
      .load_wake_confirm_cm  (load_all_confirm_cm),
      .sched_wake_squash_ex  (sched_all_squash_ex),
      .wake_all_bcast_bc     (wake_all_bcast_bc),
      .wake_dispatch_delay_dl(wake_dispatch_delay_dl),
      .wake_iq_class_ready_sl(wake_iq_class_ready_sl),
      .sched_rename_wakeup_dl(sched_rename_wakeup_dl)
  );

  grt_sched_load u_grt_sched_load (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .iq_load_select_sl   (iq_load_select_sl),
      .load_sched_status_ls(load_sched_status_ls),
      .mem_load_fill_ls    (mem_sched_fill_ls),
      .sched_load_squash_ex(sched_all_squash_ex),
      .load_all_slot_sl    (load_all_slot_sl),
      .load_all_cancel_cm  (load_all_cancel_cm),
      .load_all_confirm_cm (load_all_confirm_cm),
      .load_iq_result_cm   (load_iq_result_cm)
  );

  assign sched_exec_cancel_cm  = load_all_cancel_cm;
  assign sched_exec_confirm_cm = load_all_confirm_cm;
  assign sched_status_free_qw  = iq_dispatch_free_qw;

endmodule
