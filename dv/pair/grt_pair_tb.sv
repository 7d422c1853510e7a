// Rename and scheduler pairing testbench

module grt_pair_tb;
  import grt_pkg::*;
  import grt_tb_pkg::*;
  import grt_sched_tb_pkg::*;
  import grt_pair_pkg::*;

  logic clk_i;
  logic rst_ni = 1'b1;

  // Rename block
  logic decode_rename_valid_s1;
  grt_decode_uop_t [DecodeWidth-1:0] decode_rename_uop_s1;
  logic rename_decode_ready_s1;
  logic [DecodeWidth-1:0] rename_decode_take_s1;
  logic dispatch_rename_ready_s2;
  logic rename_dispatch_advance_s2;
  logic rename_dispatch_kill_s2;
  logic rename_dispatch_valid_s3;
  grt_rename_uop_t [DecodeWidth-1:0] rename_dispatch_uop_s3;
  grt_wakeup_t [NumDomains-1:0][WakeupWidth-1:0] exec_rename_wakeup_wb;
  grt_checkpoint_ref_t [ResolveWidth-1:0] branch_rename_resolve_ex;
  grt_redirect_t branch_rename_redirect_ex;
  grt_rob_entry_t [RetireWidth-1:0] rob_rename_retire_rt;
  logic rob_rename_flush_rt;
  grt_rob_entry_t [WalkWidth-1:0] rob_rename_walk_wk;
  logic rob_rename_walk_done_wk;
  logic [NumDomains-1:0] rename_status_stall_s2;

  // Scheduler
  logic dispatch_sched_valid_dp;
  grt_sched_pkg::grt_sched_uop_t [grt_sched_pkg::DispatchWidth-1:0] dispatch_sched_uop_dp;
  logic sched_dispatch_ready_dp;
  grt_sched_pkg::grt_sched_issue_t [grt_sched_pkg::NumPorts-1:0] sched_exec_issue_is;
  grt_sched_pkg::grt_load_status_t [grt_sched_pkg::NumLoadPorts-1:0] load_sched_status_ls;
  grt_sched_pkg::grt_fill_t [grt_sched_pkg::FillPorts-1:0] mem_sched_fill_ls;
  grt_sched_pkg::grt_spec_t sched_exec_cancel_cm;
  grt_sched_pkg::grt_spec_t sched_exec_confirm_cm;
  grt_sched_pkg::grt_rob_ref_t [grt_sched_pkg::NumDividers-1:0] exec_sched_notice_ex;
`ifdef GRT_VECTOR
  grt_sched_pkg::grt_rob_ref_t vmem_sched_notice_ex;
`endif
  grt_sched_pkg::grt_rob_ref_t branch_sched_redirect_ex;
  grt_sched_pkg::grt_rob_ref_t rob_sched_flush_rt;
  grt_sched_pkg::grt_sched_wakeup_t [grt_sched_pkg::NumDomains-1:0][grt_sched_pkg::WbPorts-1:0] sched_rename_wakeup_dl;
  grt_sched_pkg::grt_entry_count_t [grt_sched_pkg::NumQueues-1:0] sched_status_free_qw;

  // Room in the reorder buffer, from the testbench
  logic rob_dispatch_room;

  // Chain dispatch ready from the scheduler
  assign dispatch_rename_ready_s2 = sched_dispatch_ready_dp && rob_dispatch_room;

  // Feed the confirmed wakeups to rename, port for port
  always_comb begin
    exec_rename_wakeup_wb = '0;
    for (int d = 0; d < grt_sched_pkg::NumDomains; d++)
      for (int w = 0; w < grt_sched_pkg::WbPorts; w++) begin
        exec_rename_wakeup_wb[d][w].valid = sched_rename_wakeup_dl[d][w].valid;
        exec_rename_wakeup_wb[d][w].tag = sched_rename_wakeup_dl[d][w].tag;
      end
  end

  grt_rename u_rename (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .decode_rename_valid_s1    (decode_rename_valid_s1),
    .decode_rename_uop_s1      (decode_rename_uop_s1),
    .rename_decode_ready_s1    (rename_decode_ready_s1),
    .rename_decode_take_s1     (rename_decode_take_s1),
    .dispatch_rename_ready_s2  (dispatch_rename_ready_s2),
    .rename_dispatch_advance_s2(rename_dispatch_advance_s2),
    .rename_dispatch_kill_s2   (rename_dispatch_kill_s2),
    .rename_dispatch_valid_s3  (rename_dispatch_valid_s3),
    .rename_dispatch_uop_s3    (rename_dispatch_uop_s3),
    .exec_rename_wakeup_wb     (exec_rename_wakeup_wb),
    .branch_rename_resolve_ex  (branch_rename_resolve_ex),
    .branch_rename_redirect_ex (branch_rename_redirect_ex),
    .rob_rename_retire_rt      (rob_rename_retire_rt),
    .rob_rename_flush_rt       (rob_rename_flush_rt),
    .rob_rename_walk_wk        (rob_rename_walk_wk),
    .rob_rename_walk_done_wk   (rob_rename_walk_done_wk),
    .rename_status_stall_s2    (rename_status_stall_s2)
  );

  grt_sched u_sched (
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

  task automatic apply_inputs(grt_pair_env env);
    decode_rename_valid_s1 = env.ports.decode_valid;
    decode_rename_uop_s1 = env.ports.decode_uop;
    rob_dispatch_room = env.ports.dispatch_ready;
    branch_rename_resolve_ex = env.ports.resolve;
    branch_rename_redirect_ex = env.ports.redirect;
    rob_rename_retire_rt = env.ports.retire;
    rob_rename_flush_rt = env.ports.flush;
    rob_rename_walk_wk = env.ports.walk;
    rob_rename_walk_done_wk = env.ports.walk_done;
    dispatch_sched_valid_dp = env.sched.ports.dispatch_valid;
    dispatch_sched_uop_dp = env.sched.ports.dispatch_uop;
    load_sched_status_ls = env.sched.ports.status;
    mem_sched_fill_ls = env.sched.ports.fill;
    exec_sched_notice_ex = env.sched.ports.notice;
`ifdef GRT_VECTOR
    vmem_sched_notice_ex = env.sched.ports.vector_notice;
`endif
    branch_sched_redirect_ex = env.sched.ports.redirect;
    rob_sched_flush_rt = env.sched.ports.flush;
  endtask

  task automatic sample_outputs(grt_pair_env env);
    env.ports.decode_ready = rename_decode_ready_s1;
    env.ports.take = rename_decode_take_s1;
    env.ports.advance = rename_dispatch_advance_s2;
    env.ports.kill = rename_dispatch_kill_s2;
    env.ports.dispatch_valid = rename_dispatch_valid_s3;
    env.ports.dispatch_uop = rename_dispatch_uop_s3;
    env.ports.stall = rename_status_stall_s2;
    env.sched.ports.dispatch_ready = sched_dispatch_ready_dp;
    env.sched.ports.issue = sched_exec_issue_is;
    env.sched.ports.cancel = sched_exec_cancel_cm;
    env.sched.ports.confirm = sched_exec_confirm_cm;
    env.sched.ports.wakeup = sched_rename_wakeup_dl;
    env.sched.ports.free = sched_status_free_qw;
  endtask

  // Drive at the falling edge and sample just before the rising edge. The presented group is read at the
  // falling edge too, because the dispatch stage passes it to the scheduler in the same cycle.
  initial begin
    grt_pair_env env;
    string name;
    int unsigned seed;
    bit seed_given;

    if (!$value$plusargs("test=%s", name)) name = "random";
    seed_given = $value$plusargs("seed=%d", seed);
    env = grt_pair_create(name, seed, seed_given);
    if (env == null) $fatal(1, "unknown test %s", name);
    $display("running %s seed %0d for at most %0d cycles", name, env.knobs.seed, env.knobs.cycles);

    // Assert reset with an edge, so that every flop with an asynchronous reset takes it before the first clock
    #1 rst_ni = 1'b0;

    forever begin
      @(negedge clk_i);
      sample_outputs(env);
      env.drive();
      apply_inputs(env);
      #4;
      sample_outputs(env);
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
