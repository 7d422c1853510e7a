// Gorget-RAT scheduler netlist wrapper

// The synthesized grt_sched has flat vector ports. This wrapper gives it the typed ports of the
// RTL's scalar build, so the scheduler testbench connects to it unchanged.
module grt_gls_sched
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
  // Branch unit and reorder buffer
  input  grt_rob_ref_t                                       branch_sched_redirect_ex,
  input  grt_rob_ref_t                                       rob_sched_flush_rt,
  // Rename
  output grt_sched_wakeup_t [   NumDomains-1:0][WbPorts-1:0] sched_rename_wakeup_dl,
  // Status
  output grt_entry_count_t  [    NumQueues-1:0]              sched_status_free_qw
);

  // Check the width table of the Icarus reset check against grt_sched_pkg
  initial begin
    grt_sched_uop_t   uop;
    grt_sched_issue_t issue;

    if ($bits(dispatch_sched_uop_dp) != grt_gls_sched_pkg::DispatchPortBits) $fatal(1, "dispatch width");
    if ($bits(sched_exec_issue_is) != grt_gls_sched_pkg::IssuePortBits) $fatal(1, "issue width");
    if ($bits(load_sched_status_ls) != grt_gls_sched_pkg::StatusPortBits) $fatal(1, "status width");
    if ($bits(mem_sched_fill_ls) != grt_gls_sched_pkg::FillPortBits) $fatal(1, "fill width");
    if ($bits(sched_exec_cancel_cm) != grt_gls_sched_pkg::SpecBits) $fatal(1, "mask width");
    if ($bits(exec_sched_notice_ex) != grt_gls_sched_pkg::NoticePortBits) $fatal(1, "notice width");
    if ($bits(branch_sched_redirect_ex) != grt_gls_sched_pkg::RobRefBits) $fatal(1, "redirect width");
    if ($bits(sched_rename_wakeup_dl) != grt_gls_sched_pkg::WakeupPortBits) $fatal(1, "wakeup width");
    if ($bits(sched_status_free_qw) != grt_gls_sched_pkg::FreePortBits) $fatal(1, "free count width");
    if (int'(GRT_CLASS_ALU) != int'(grt_gls_sched_pkg::ClassAlu)) $fatal(1, "ALU class encoding");

    // Check the field positions that the reset check drives and reads
    uop = '0;
    uop.valid = 1'b1;
    if (uop != grt_sched_uop_t'(1) << grt_gls_sched_pkg::UopValidBit) $fatal(1, "micro-op valid bit");
    uop = '0;
    uop.rob.lap = 1'b1;
    if (uop != grt_sched_uop_t'(1) << (grt_gls_sched_pkg::UopValidBit - 1)) $fatal(1, "micro-op rob field");
    uop = '0;
    uop.op_class = GRT_CLASS_BRANCH;
    if (uop != grt_sched_uop_t'(1) << grt_gls_sched_pkg::UopClassLow) $fatal(1, "micro-op class field");
    uop = '0;
    uop.dest.valid = 1'b1;
    if (uop != grt_sched_uop_t'(1) << (grt_gls_sched_pkg::UopClassLow - 1)) $fatal(1, "micro-op dest field");
    uop = '0;
    uop.src[1].valid = 1'b1;
    uop.src[1].ready = 1'b1;
    if (uop != grt_sched_uop_t'(12'h801) << grt_gls_sched_pkg::UopSourceBits) $fatal(1, "micro-op source field");
    issue = '0;
    issue.valid = 1'b1;
    if (issue != grt_sched_issue_t'(1) << grt_gls_sched_pkg::IssueValidBit) $fatal(1, "issue valid bit");
    issue = '0;
    issue.dest.valid = 1'b1;
    if (issue != grt_sched_issue_t'(1) << (grt_gls_sched_pkg::IssueClassLow - 1)) $fatal(1, "issue dest field");
    issue = '0;
    issue.src[0].valid = 1'b1;
    if (issue != grt_sched_issue_t'(1) << (grt_gls_sched_pkg::IssueSourceLow + grt_gls_sched_pkg::IssueSourceBits - 1)) begin
      $fatal(1, "issue source field");
    end
    issue = '0;
    issue.spec[0] = 1'b1;
    if (issue != grt_sched_issue_t'(1)) $fatal(1, "issue vector field");
  end

  // Flat ports of the netlist take the packed structs bit for bit
  grt_sched u_netlist (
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
    .branch_sched_redirect_ex(branch_sched_redirect_ex),
    .rob_sched_flush_rt      (rob_sched_flush_rt),
    .sched_rename_wakeup_dl  (sched_rename_wakeup_dl),
    .sched_status_free_qw    (sched_status_free_qw)
  );

endmodule
