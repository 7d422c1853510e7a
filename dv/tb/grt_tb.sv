// Gorget-RAT top-level testbench

module grt_tb;
  import grt_pkg::*;
  import grt_tb_pkg::*;

  logic clk_i;
  logic rst_ni = 1'b0;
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

  // Place the synthesized block behind its typed wrapper in a netlist build
`ifdef GRT_GLS
`define GRT_TB_RENAME grt_gls_rename
`else
`define GRT_TB_RENAME grt_rename
`endif

  `GRT_TB_RENAME u_rename (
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

  // Clock
  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // Copy the driven inputs to the ports
  task automatic apply_inputs(grt_tb_ports ports);
    decode_rename_valid_s1 = ports.decode_valid;
    decode_rename_uop_s1 = ports.decode_uop;
    dispatch_rename_ready_s2 = ports.dispatch_ready;
    exec_rename_wakeup_wb = ports.wakeup;
    branch_rename_resolve_ex = ports.resolve;
    branch_rename_redirect_ex = ports.redirect;
    rob_rename_retire_rt = ports.retire;
    rob_rename_flush_rt = ports.flush;
    rob_rename_walk_wk = ports.walk;
    rob_rename_walk_done_wk = ports.walk_done;
  endtask

  task automatic sample_outputs(grt_tb_ports ports);
    ports.decode_ready = rename_decode_ready_s1;
    ports.take = rename_decode_take_s1;
    ports.advance = rename_dispatch_advance_s2;
    ports.kill = rename_dispatch_kill_s2;
    ports.dispatch_valid = rename_dispatch_valid_s3;
    ports.dispatch_uop = rename_dispatch_uop_s3;
    ports.stall = rename_status_stall_s2;
  endtask

  // Drive at the falling edge, sample just before the rising edge
  initial begin
    grt_tb_env env;
    string name;
    int unsigned seed;
    bit seed_given;

    if (!$value$plusargs("test=%s", name)) name = "random_int";
    seed_given = $value$plusargs("seed=%d", seed);
    env = grt_tb_create(name, seed, seed_given);
    if (env == null) $fatal(1, "unknown test %s", name);
    $display("running %s seed %0d for %0d cycles", name, env.knobs.seed, env.knobs.cycles);

    forever begin
      @(negedge clk_i);
      if (env.start_reset()) rst_ni = 1'b0;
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
