// Gorget-RAT scheduler netlist reset check

`timescale 1ns / 10ps

module grt_gls_sched_reset_tb;
  import grt_gls_sched_pkg::*;

  localparam int ResetCycles = 4;
  localparam int Groups = 8;
  localparam int Uops = Groups * DispatchWidth;
  localparam int DrainCycles = 60;

  // Tags of the sources that are ready from the start, above every destination tag
  localparam int ReadyTagBase = 128;

  logic                        clk_i;
  logic                        rst_ni;
  logic                        dispatch_sched_valid_dp;
  logic [DispatchPortBits-1:0] dispatch_sched_uop_dp;
  logic                        sched_dispatch_ready_dp;
  logic [   IssuePortBits-1:0] sched_exec_issue_is;
  logic [  StatusPortBits-1:0] load_sched_status_ls;
  logic [    FillPortBits-1:0] mem_sched_fill_ls;
  logic [        SpecBits-1:0] sched_exec_cancel_cm;
  logic [        SpecBits-1:0] sched_exec_confirm_cm;
  logic [  NoticePortBits-1:0] exec_sched_notice_ex;
  logic [      RobRefBits-1:0] branch_sched_redirect_ex;
  logic [      RobRefBits-1:0] rob_sched_flush_rt;
  logic [  WakeupPortBits-1:0] sched_rename_wakeup_dl;
  logic [    FreePortBits-1:0] sched_status_free_qw;

  int                          idle_cycles;
  int                          cycle;
  int                          released;
  int                          errors;
  int                          groups_sent;
  int                          issued;
  int                          woken;
  logic                        last_ready;
  logic                        issued_rob      [Uops];
  logic                        woken_tag       [Uops];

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

  // Build an integer source or destination field
  function automatic [UopSourceBits-1:0] source(input logic valid, input int tag, input logic ready);
    source = {valid, {DomainBits{1'b0}}, TagBits'(tag), ready};
  endfunction

  function automatic [DestBits-1:0] dest(input int tag);
    dest = {1'b1, {DomainBits{1'b0}}, TagBits'(tag)};
  endfunction

  // Build one slot of a group as an ALU micro-op, chained to the slot before it
  // Every micro-op writes its own tag, and slot 0 reads only tags that are ready from the start.
  function automatic [UopBits-1:0] alu_uop(input int group, input int slot);
    int number;
    number = group * DispatchWidth + slot;
    alu_uop = {
      1'b1,
      RobBits'(number),
      ClassAlu,
      dest(number),
      source(1'b0, 0, 1'b0),
      source(1'b1, ReadyTagBase + slot, 1'b1),
      slot == 0 ? source(1'b1, ReadyTagBase + 8 + group, 1'b1) : source(1'b1, number - 1, 1'b0)
    };
  endfunction

  // Drive every input to its idle value
  task automatic drive_idle();
    dispatch_sched_valid_dp = 1'b0;
    dispatch_sched_uop_dp = '0;
    load_sched_status_ls = '0;
    mem_sched_fill_ls = '0;
    exec_sched_notice_ex = '0;
    branch_sched_redirect_ex = '0;
    rob_sched_flush_rt = '0;
  endtask

  task automatic drive_group(input int group);
    dispatch_sched_valid_dp = 1'b1;
    for (int slot = 0; slot < DispatchWidth; slot++) begin
      dispatch_sched_uop_dp[slot*UopBits+:UopBits] = alu_uop(group, slot);
    end
  endtask

  function automatic logic [NumPorts-1:0] issue_valid();
    for (int port = 0; port < NumPorts; port++) begin
      issue_valid[port] = sched_exec_issue_is[port*IssueBits+IssueValidBit];
    end
  endfunction

  function automatic logic [NumDomains*WbPorts-1:0] wakeup_valid();
    for (int port = 0; port < NumDomains * WbPorts; port++) begin
      wakeup_valid[port] = sched_rename_wakeup_dl[port*WakeupBits+WakeupValidBit];
    end
  endfunction

  function automatic logic [NumPorts+NumDomains*WbPorts+2*SpecBits:0] controls();
    controls = {
      sched_dispatch_ready_dp, issue_valid(), sched_exec_cancel_cm, sched_exec_confirm_cm, wakeup_valid()
    };
  endfunction

  task automatic fail(input string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
  endtask

  task automatic show_controls(input string phase);
    $display("[%0d] %s ready %b issue %b cancel %h confirm %h wakeup %b free %h", cycle, phase,
             sched_dispatch_ready_dp, issue_valid(), sched_exec_cancel_cm, sched_exec_confirm_cm,
             wakeup_valid(), sched_status_free_qw);
  endtask

  // Check that every queue reports all of its entries free
  task automatic check_free(input string when);
    for (int queue = 0; queue < NumQueues; queue++) begin
      if (sched_status_free_qw[queue*CountBits+:CountBits] !== CountBits'(QueueEntries)) begin
        fail($sformatf("queue %0d reports %b free entries %s", queue,
                       sched_status_free_qw[queue*CountBits+:CountBits], when));
      end
    end
  endtask

  // Check that no output is valid while rst_ni is low and in the first cycle after it rises
  task automatic check_quiet(input string phase);
    show_controls(phase);
    if (controls() !== '0) fail("a control output is not low in reset or in the first cycle after it");
    check_free("in reset");
  endtask

  // Check that every control output is 0 or 1, every valid issue and wakeup known, and count them
  task automatic check_known(input string phase);
    logic [IssueBits-1:0] issue;
    logic [WakeupBits-1:0] wakeup;
    logic valid;
    int rob;
    int tag;

    show_controls(phase);
    if (^controls() === 1'bx) fail("a control output is X or Z");
    if (^sched_status_free_qw === 1'bx) fail("a free count is X or Z");

    for (int port = 0; port < NumPorts; port++) begin
      issue = sched_exec_issue_is[port*IssueBits+:IssueBits];
      if (issue[IssueValidBit] !== 1'b1) continue;
      if (^issue[IssueValidBit:IssueDestLow+DestBits-1] === 1'bx || ^issue[SpecBits-1:0] === 1'bx) begin
        fail($sformatf("port %0d issues %h with a field at X or Z", port, issue));
      end
      if (issue[IssueDestLow+:DestBits] !== dest(issue[IssueRobLow+:RobBits])) begin
        fail($sformatf("port %0d issues rob %h with destination %h", port, issue[IssueRobLow+:RobBits],
                       issue[IssueDestLow+:DestBits]));
      end
      for (int src = 0; src < NumSources; src++) begin
        valid = issue[IssueSourceLow+(src+1)*IssueSourceBits-1];
        if (valid === 1'bx || valid === 1'bz || (valid &&
            ^issue[IssueSourceLow+src*IssueSourceBits+:IssueSourceBits] === 1'bx)) begin
          fail($sformatf("port %0d issues source %0d %h", port, src,
                         issue[IssueSourceLow+src*IssueSourceBits+:IssueSourceBits]));
        end
      end
      rob = issue[IssueRobLow+:RobBits];
      if (rob >= groups_sent * DispatchWidth || issued_rob[rob]) begin
        fail($sformatf("port %0d issues rob %0d, which was not presented or already issued", port, rob));
      end else begin
        issued_rob[rob] = 1'b1;
        issued++;
      end
    end

    for (int port = 0; port < NumDomains * WbPorts; port++) begin
      wakeup = sched_rename_wakeup_dl[port*WakeupBits+:WakeupBits];
      if (wakeup[WakeupValidBit] !== 1'b1) continue;
      tag = wakeup[TagBits-1:0];
      if (^wakeup === 1'bx || port >= WbPorts || tag >= groups_sent * DispatchWidth || woken_tag[tag]) begin
        fail($sformatf("confirmed wakeup %h on port %0d of domain %0d is not a presented destination", wakeup,
                       port % WbPorts, port / WbPorts));
      end else begin
        woken_tag[tag] = 1'b1;
        woken++;
      end
    end
  endtask

  // Drive at the falling edge, sample just before the rising edge
  initial begin
    if (!$value$plusargs("idle_cycles=%d", idle_cycles)) idle_cycles = 4;
    cycle = 0;
    errors = 0;
    groups_sent = 0;
    issued = 0;
    woken = 0;
    for (int number = 0; number < Uops; number++) begin
      issued_rob[number] = 1'b0;
      woken_tag[number] = 1'b0;
    end
    $display("scheduler reset check, every flop at X, %0d idle cycles after release", idle_cycles);

    // Assert reset with an edge before the first clock, then hold it with the clock running
    rst_ni = 1'b1;
    drive_idle();
    #1 rst_ni = 1'b0;
    #3;
    repeat (ResetCycles) begin
      check_quiet("reset");
      @(negedge clk_i);
      cycle++;
      #4;
    end

    // Release reset just after a rising edge, as a reset synchronizer does
    @(posedge clk_i);
    #1 rst_ni = 1'b1;
    $display("[%0d] rst_ni released", cycle);
    @(negedge clk_i);
    cycle++;
    released = cycle;

    // Stay quiet in the first cycle after release
    #4;
    check_quiet("first");
    @(negedge clk_i);
    cycle++;

    // Offer the groups whenever the handshake allows, after the idle cycles
    // Ready must be high in the second cycle after release, because the block is empty.
    last_ready = 1'b0;
    while (groups_sent < Groups || issued < Uops || woken < Uops) begin
      if (cycle - released > idle_cycles + Groups + DrainCycles) begin
        fail($sformatf("%0d of %0d groups presented, %0d issued, %0d confirmed wakeups by the end", groups_sent,
                       Groups, issued, woken));
        break;
      end
      if (last_ready && groups_sent < Groups && cycle - released > idle_cycles) begin
        drive_group(groups_sent);
        groups_sent++;
      end else begin
        drive_idle();
      end
      #4;
      check_known(dispatch_sched_valid_dp ? "offer" : "idle");
      if (cycle - released == 1 && sched_dispatch_ready_dp !== 1'b1) begin
        fail("ready is not high in the second cycle after release");
      end
      last_ready = sched_dispatch_ready_dp === 1'b1;
      @(negedge clk_i);
      cycle++;
    end

    // Drain and check that every entry is free again
    drive_idle();
    repeat (4) begin
      #4;
      check_known("drain");
      @(negedge clk_i);
      cycle++;
    end
    check_free("after the drain");

    $display("%0d groups presented, %0d micro-ops issued, %0d confirmed wakeups", groups_sent, issued, woken);
    if (errors != 0) $fatal(1, "FAIL gls reset idle %0d, %0d errors", idle_cycles, errors);
    $display("PASS gls reset idle %0d", idle_cycles);
    $finish;
  end
endmodule
