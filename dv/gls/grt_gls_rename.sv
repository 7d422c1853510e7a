// Gorget-RAT netlist wrapper

// The synthesized grt_rename has flat vector ports. This wrapper gives it the typed ports of the
// RTL, so the top-level testbench connects to it unchanged.
module grt_gls_rename
  import grt_pkg::*;
(
  input  logic                                                  clk_i,
  input  logic                                                  rst_ni,
  // Decode
  input  logic                                                  decode_rename_valid_s1,
  input  grt_decode_uop_t     [DecodeWidth-1:0]                 decode_rename_uop_s1,
  output logic                                                  rename_decode_ready_s1,
  output logic                [DecodeWidth-1:0]                 rename_decode_take_s1,
  // Dispatch
  input  logic                                                  dispatch_rename_ready_s2,
  output logic                                                  rename_dispatch_advance_s2,
  output logic                                                  rename_dispatch_kill_s2,
  output logic                                                  rename_dispatch_valid_s3,
  output grt_rename_uop_t     [DecodeWidth-1:0]                 rename_dispatch_uop_s3,
  // Writeback
  input  grt_wakeup_t         [ NumDomains-1:0][WakeupWidth-1:0] exec_rename_wakeup_wb,
  // Branch unit
  input  grt_checkpoint_ref_t [ResolveWidth-1:0]                branch_rename_resolve_ex,
  input  grt_redirect_t                                         branch_rename_redirect_ex,
  // Reorder buffer
  input  grt_rob_entry_t      [RetireWidth-1:0]                 rob_rename_retire_rt,
  input  logic                                                  rob_rename_flush_rt,
  input  grt_rob_entry_t      [  WalkWidth-1:0]                 rob_rename_walk_wk,
  input  logic                                                  rob_rename_walk_done_wk,
  // Status
  output logic                [ NumDomains-1:0]                 rename_status_stall_s2
);

  // Check the width table of the Icarus reset check against grt_pkg
  initial begin
    if ($bits(decode_rename_uop_s1) != grt_gls_pkg::DecodePortBits) $fatal(1, "decode width");
    if ($bits(rename_dispatch_uop_s3) != grt_gls_pkg::DispatchPortBits) $fatal(1, "dispatch width");
    if ($bits(exec_rename_wakeup_wb) != grt_gls_pkg::WakeupPortBits) $fatal(1, "wakeup width");
    if ($bits(branch_rename_resolve_ex) != grt_gls_pkg::ResolvePortBits) $fatal(1, "resolve width");
    if ($bits(branch_rename_redirect_ex) != grt_gls_pkg::RedirectBits) $fatal(1, "redirect width");
    if ($bits(rob_rename_retire_rt) != grt_gls_pkg::RetirePortBits) $fatal(1, "retire width");
    if ($bits(rob_rename_walk_wk) != grt_gls_pkg::WalkPortBits) $fatal(1, "walk width");
    if ($bits(rename_status_stall_s2) != grt_gls_pkg::NumDomains) $fatal(1, "stall width");
  end

  // Flat ports of the netlist take the packed structs bit for bit
  grt_rename u_netlist (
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

endmodule
