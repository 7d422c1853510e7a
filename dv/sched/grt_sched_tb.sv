// Issue scheduler testbench

module grt_sched_tb;
  import grt_sched_pkg::*;
  import grt_sched_tb_pkg::*;

  logic clk_i;
  logic rst_ni = 1'b1;
  logic dispatch_sched_valid_dp;
  grt_sched_uop_t [DispatchWidth-1:0] dispatch_sched_uop_dp;
  logic sched_dispatch_ready_dp;
  grt_sched_issue_t [NumPorts-1:0] sched_exec_issue_is;
  grt_load_status_t [NumLoadPorts-1:0] load_sched_status_ls;
  grt_fill_t [FillPorts-1:0] mem_sched_fill_ls;
  grt_spec_t sched_exec_cancel_cm;
  grt_spec_t sched_exec_confirm_cm;
  grt_rob_ref_t [NumDividers-1:0] exec_sched_notice_ex;
`ifdef GRT_VECTOR
  grt_rob_ref_t vmem_sched_notice_ex;
`endif
  grt_rob_ref_t branch_sched_redirect_ex;
  grt_rob_ref_t rob_sched_flush_rt;
  grt_sched_wakeup_t [NumDomains-1:0][WbPorts-1:0] sched_rename_wakeup_dl;
  grt_entry_count_t [NumQueues-1:0] sched_status_free_qw;

  // Place the synthesized block behind its typed wrapper in a netlist build
`ifdef GRT_GLS
`define GRT_TB_SCHED grt_gls_sched
`else
`define GRT_TB_SCHED grt_sched
`endif

  `GRT_TB_SCHED u_sched (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .dispatch_sched_valid_dp (dispatch_sched_valid_dp),
    .dispatch_sched_uop_dp   (dispatch_sched_uop_dp),
    .sched_dispatch_ready_dp (sched_dispatch_ready_dp),
    .sched_exec_issue_is     (sched_exec_issue_is),
    .load_sched_status_ls    (load_sched_status_ls),
    .mem_sched_fill_ls       (mem_sched_fill_ls),
    .sched_exec_cancel_cm    (sched_exec_cancel_cm),
    .sched_exec_confirm_cm   (sched_exec_confirm_cm),
    .exec_sched_notice_ex    (exec_sched_notice_ex),
`ifdef GRT_VECTOR
    .vmem_sched_notice_ex    (vmem_sched_notice_ex),
`endif
    .branch_sched_redirect_ex(branch_sched_redirect_ex),
    .rob_sched_flush_rt      (rob_sched_flush_rt),
    .sched_rename_wakeup_dl  (sched_rename_wakeup_dl),
    .sched_status_free_qw    (sched_status_free_qw)
  );

  // Clock
  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  task automatic apply_inputs(grt_sched_tb_ports ports);
    dispatch_sched_valid_dp = ports.dispatch_valid;
    dispatch_sched_uop_dp = ports.dispatch_uop;
    load_sched_status_ls = ports.status;
    mem_sched_fill_ls = ports.fill;
    exec_sched_notice_ex = ports.notice;
`ifdef GRT_VECTOR
    vmem_sched_notice_ex = ports.vector_notice;
`endif
    branch_sched_redirect_ex = ports.redirect;
    rob_sched_flush_rt = ports.flush;
  endtask

  task automatic sample_outputs(grt_sched_tb_ports ports);
    ports.dispatch_ready = sched_dispatch_ready_dp;
    ports.issue = sched_exec_issue_is;
    ports.cancel = sched_exec_cancel_cm;
    ports.confirm = sched_exec_confirm_cm;
    ports.wakeup = sched_rename_wakeup_dl;
    ports.free = sched_status_free_qw;
  endtask

  // Drive at the falling edge, sample just before the rising edge
  initial begin
    grt_sched_tb_env env;
    string name;
    int unsigned seed;
    bit seed_given;

    if (!$value$plusargs("test=%s", name)) name = "random_mix";
    seed_given = $value$plusargs("seed=%d", seed);
    env = grt_sched_tb_create(name, seed, seed_given);
    if (env == null) $fatal(1, "unknown test %s", name);
    $display("running %s seed %0d", name, env.knobs.seed);

    // Assert reset with an edge, so that every flop with an asynchronous reset takes it before the first clock
    #1 rst_ni = 1'b0;

    forever begin
      @(negedge clk_i);
      void'(env.start_reset());
      if (env.in_reset) rst_ni = 1'b0;
      env.drive();
      apply_inputs(env.ports);
      #4;
      sample_outputs(env.ports);
      env.process();
      if (env.done) break;

      // Release reset on a rising edge, as a reset synchronizer does
      if (env.end_reset()) begin
        @(posedge clk_i);
        rst_ni <= 1'b1;
      end
    end
    env.finish();
    $finish;
  end
endmodule
