// Gorget-RAT netlist reset check

`timescale 1ns / 10ps

module grt_gls_reset_tb;
  import grt_gls_pkg::*;

  localparam int ResetCycles = 4;
  localparam int DrainCycles = 6;

  // Offer no more groups than the integer free list holds at reset
  localparam int IntRegs = ArchRegs - 1;
  localparam int FreeGroups = (IntTags - IntRegs) / DecodeWidth;
  localparam int OfferCycles = FreeGroups < 8 ? FreeGroups : 8;

  // Renamed micro-op fields, counted from the low end of a slot
  localparam int SrcValidBit = TagBits + DomainBits + 1;
  localparam int DestLow = NumSources * SrcOutBits;
  localparam int DestValidBit = DestLow + DestOutBits - 1;
  localparam int CheckpointLow = DestLow + DestOutBits;
  localparam int CheckpointValidBit = CheckpointLow + CheckpointBits;
  localparam int UopValidBit = RenameUopBits - 1;

  logic                        clk_i;
  logic                        rst_ni;
  logic                        decode_rename_valid_s1;
  logic [  DecodePortBits-1:0] decode_rename_uop_s1;
  logic                        rename_decode_ready_s1;
  logic [     DecodeWidth-1:0] rename_decode_take_s1;
  logic                        dispatch_rename_ready_s2;
  logic                        rename_dispatch_advance_s2;
  logic                        rename_dispatch_kill_s2;
  logic                        rename_dispatch_valid_s3;
  logic [DispatchPortBits-1:0] rename_dispatch_uop_s3;
  logic [  WakeupPortBits-1:0] exec_rename_wakeup_wb;
  logic [ ResolvePortBits-1:0] branch_rename_resolve_ex;
  logic [    RedirectBits-1:0] branch_rename_redirect_ex;
  logic [  RetirePortBits-1:0] rob_rename_retire_rt;
  logic                        rob_rename_flush_rt;
  logic [    WalkPortBits-1:0] rob_rename_walk_wk;
  logic                        rob_rename_walk_done_wk;
  logic [      NumDomains-1:0] rename_status_stall_s2;

  int                          idle_cycles;
  int                          cycle;
  int                          errors;
  int                          parts_taken;
  int                          parts_presented;
  logic                        accepted;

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

  // Clock
  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // Build an integer micro-op that writes dest from two sources
  function automatic [DecodeUopBits-1:0] int_uop(input [RegBits-1:0] dest,
                                                 input [RegBits-1:0] first,
                                                 input [RegBits-1:0] second);
    int_uop = {
      1'b1,
      {BranchBits{1'b0}},
      1'b0,
      1'b0,
      {1'b1, {DomainBits{1'b0}}, dest},
      {((NumSources - 2) * OperandBits) {1'b0}},
      {1'b1, {DomainBits{1'b0}}, second},
      {1'b1, {DomainBits{1'b0}}, first}
    };
  endfunction

  // Drive every input to its idle value
  task automatic drive_idle();
    decode_rename_valid_s1 = 1'b0;
    decode_rename_uop_s1 = '0;
    dispatch_rename_ready_s2 = 1'b1;
    exec_rename_wakeup_wb = '0;
    branch_rename_resolve_ex = '0;
    branch_rename_redirect_ex = '0;
    rob_rename_retire_rt = '0;
    rob_rename_flush_rt = 1'b0;
    rob_rename_walk_wk = '0;
    rob_rename_walk_done_wk = 1'b0;
  endtask

  // Offer a full group of integer micro-ops
  task automatic drive_group();
    decode_rename_valid_s1 = 1'b1;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      decode_rename_uop_s1[slot*DecodeUopBits+:DecodeUopBits] = int_uop(
          RegBits'(1 + slot % IntRegs), RegBits'(1 + (slot + 1) % IntRegs),
          RegBits'(1 + (slot + 2) % IntRegs));
    end
  endtask

  function automatic logic [DecodeWidth+NumDomains+3:0] controls();
    controls = {
      rename_decode_ready_s1,
      rename_decode_take_s1,
      rename_dispatch_advance_s2,
      rename_dispatch_kill_s2,
      rename_dispatch_valid_s3,
      rename_status_stall_s2
    };
  endfunction

  task automatic fail(input string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
  endtask

  task automatic show_controls(input string phase);
    $display(
        "[%0d] %s ready %b take %b advance %b kill %b valid_s3 %b stall %b",
        cycle,
        phase,
        rename_decode_ready_s1,
        rename_decode_take_s1,
        rename_dispatch_advance_s2,
        rename_dispatch_kill_s2,
        rename_dispatch_valid_s3,
        rename_status_stall_s2);
  endtask

  // Check that every control output is low during reset
  task automatic check_in_reset();
    show_controls("reset");
    if (controls() !== '0) fail("a control output is not low while rst_ni is low");
  endtask

  // Check that every control output is 0 or 1, and every presented slot known
  task automatic check_known(input string phase);
    logic [RenameUopBits-1:0] uop;

    show_controls(phase);
    if (^controls() === 1'bx) fail("a control output is X or Z");
    if (rename_dispatch_valid_s3 !== 1'b1) return;

    for (int slot = 0; slot < DecodeWidth; slot++) begin
      uop = rename_dispatch_uop_s3[slot*RenameUopBits+:RenameUopBits];
      if (uop[UopValidBit] === 1'bx || uop[UopValidBit] === 1'bz) begin
        fail($sformatf("slot %0d valid is X or Z in a presented group", slot));
      end else if (uop[UopValidBit]) begin
        if (^uop[UopValidBit:CheckpointValidBit] === 1'bx) begin
          fail($sformatf("slot %0d flags %b", slot, uop[UopValidBit:CheckpointValidBit]));
        end
        if (uop[CheckpointValidBit] && ^uop[CheckpointValidBit-1:CheckpointLow] === 1'bx) begin
          fail($sformatf("slot %0d checkpoint is X or Z", slot));
        end
        if (uop[DestValidBit] === 1'bx) fail($sformatf("slot %0d dest.valid is X or Z", slot));
        if (uop[DestValidBit] && ^uop[DestValidBit:DestLow] === 1'bx) begin
          fail($sformatf("slot %0d dest %h", slot, uop[DestValidBit:DestLow]));
        end
        for (int src = 0; src < NumSources; src++) begin
          if (uop[src*SrcOutBits+SrcValidBit] === 1'bx) begin
            fail($sformatf("slot %0d src %0d valid is X or Z", slot, src));
          end
          if (uop[src*SrcOutBits+SrcValidBit] && ^uop[src*SrcOutBits+:SrcOutBits] === 1'bx) begin
            fail($sformatf("slot %0d src %0d %h", slot, src, uop[src*SrcOutBits+:SrcOutBits]));
          end
        end
      end
    end
  endtask

  // Count the parts taken and presented
  task automatic count_parts();
    if (rename_decode_take_s1 !== '0) parts_taken++;
    if (rename_dispatch_valid_s3 === 1'b1) parts_presented++;
  endtask

  // Drive at the falling edge, sample just before the rising edge
  initial begin
    if (!$value$plusargs("idle_cycles=%d", idle_cycles)) idle_cycles = 4;
    cycle = 0;
    errors = 0;
    parts_taken = 0;
    parts_presented = 0;
    $display("reset check, every flop at X, %0d idle cycles after release", idle_cycles);

    // Hold reset with the clock running
    rst_ni = 1'b0;
    drive_idle();
    repeat (ResetCycles) begin
      #4;
      check_in_reset();
      @(negedge clk_i);
      cycle++;
    end

    // Release reset just after a rising edge, as a reset synchronizer does
    @(posedge clk_i);
    #1 rst_ni = 1'b1;
    $display("[%0d] rst_ni released", cycle);
    @(negedge clk_i);
    cycle++;

    // Stay idle
    repeat (idle_cycles) begin
      #4;
      check_known("idle");
      count_parts();
      @(negedge clk_i);
      cycle++;
    end

    // Offer groups, the first of which must be taken whole at once
    // Keep the last group offered until it is taken, since only a recovery may withdraw it.
    accepted = 1'b0;
    for (int offer = 0; offer < OfferCycles || !accepted; offer++) begin
      if (offer == OfferCycles + DrainCycles) begin
        fail("the last group offered was never taken");
        break;
      end
      drive_group();
      #4;
      check_known("offer");
      if (offer == 0 && (rename_decode_ready_s1 !== 1'b1 || rename_decode_take_s1 !== '1)) begin
        fail("the first group offered with S2 empty was not taken whole");
      end
      accepted = rename_decode_ready_s1 === 1'b1;
      count_parts();
      @(negedge clk_i);
      cycle++;
    end

    // Drain
    drive_idle();
    repeat (DrainCycles) begin
      #4;
      check_known("drain");
      count_parts();
      @(negedge clk_i);
      cycle++;
    end

    $display("%0d parts taken, %0d presented", parts_taken, parts_presented);
    if (parts_taken == 0) fail("no part was taken");
    if (parts_presented != parts_taken) fail("every taken part must be presented once");

    if (errors != 0) $fatal(1, "FAIL gls reset idle %0d, %0d errors", idle_cycles, errors);
    $display("PASS gls reset idle %0d", idle_cycles);
    $finish;
  end
endmodule
