// Random simulation of the scheduler formal harness

module grt_sched_formal_sim;
  import grt_sched_pkg::*;
  import grt_sched_formal_pkg::*;

  localparam int unsigned DefaultCycles = 20000;

  logic              clk_i;
  logic              rst_ni;
  grt_sched_choice_t choice;

  string             test;
  int unsigned       seed;
  int unsigned       cycles;
  int unsigned       dispatched;
  int unsigned       issued;
  int unsigned       cancels;
  int unsigned       confirms;
  int unsigned       misses;
  int unsigned       fills;
  int unsigned       notices;
  int unsigned       squashes;
  int unsigned       wakeups;
  int unsigned       watched;
  int unsigned       watched_done;
  int unsigned       watched_woken;
  int unsigned       full_queues;

  grt_sched_formal_harness u_grt_sched_formal_harness (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .choice_i(choice)
  );

  // Draw one bit that is set with the given percentage
  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Draw the free choices of one cycle
  // Phase 0 is ordinary traffic, phase 1 holds back fills and notices so that the queues fill,
  // and phase 2 squashes often.
  function automatic grt_sched_choice_t draw(int unsigned phase);
    grt_sched_choice_t next;
    logic [$bits(next)+31:0] bits;
    for (int unsigned w = 0; w < $bits(next) / 32 + 1; w++) begin
      bits[w*32+:32] = $urandom;
    end
    next = bits[$bits(next)-1:0];
    next.dispatch_valid = chance(70);
    for (int unsigned slot = 0; slot < DispatchWidth; slot++) begin
      next.slot[slot].valid = chance(60);
      next.slot[slot].op_class = 4'($urandom % NumClasses);
      next.slot[slot].dest_valid = chance(85);
      for (int unsigned source = 0; source < NumSources; source++) begin
        next.slot[slot].src[source].valid = chance(70);
      end
    end
    for (int unsigned p = 0; p < NumLoadPorts; p++) begin
      next.status[p].kind = chance(70) ? 2'(GRT_LOAD_HIT) :
          chance(50) ? 2'(GRT_LOAD_MISS) : 2'(GRT_LOAD_RETRY);
      next.status[p].send_dropped = chance(50);
    end
    for (int unsigned f = 0; f < FillPorts; f++) begin
      next.fill[f].valid = chance(phase == 1 ? 2 : 25);
    end
    for (int unsigned i = 0; i < NumDividers; i++) begin
      next.notice[i] = chance(phase == 1 ? 5 : 40);
    end
    next.redirect_valid = chance(phase == 2 ? 12 : 2);
    next.flush_valid = chance(phase == 2 ? 4 : 1);
    for (int unsigned d = 0; d < NumDomains; d++) begin
      next.retire_valid[d] = chance(60);
    end
    next.watch   = chance(30);
    next.unwatch = chance(20);
    return next;
  endfunction

  // Count events of the harness
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (u_grt_sched_formal_harness.dispatch_accept_dp) begin
        dispatched += 32'(u_grt_sched_formal_harness.dispatch_count_dp);
      end
      for (int unsigned p = 0; p < NumPorts; p++) begin
        issued += 32'(u_grt_sched_formal_harness.sched_exec_issue_is[p].valid);
      end
      for (int unsigned q = 0; q < NumQueues; q++) begin
        full_queues += 32'(u_grt_sched_formal_harness.sched_status_free_qw[q] == '0);
      end
      cancels += 32'(u_grt_sched_formal_harness.sched_exec_cancel_cm != '0);
      confirms += 32'(u_grt_sched_formal_harness.sched_exec_confirm_cm != '0);
      for (int unsigned p = 0; p < NumLoadPorts; p++) begin
        misses += 32'(u_grt_sched_formal_harness.load_sched_status_ls[p].valid
            && u_grt_sched_formal_harness.load_sched_status_ls[p].kind == GRT_LOAD_MISS);
      end
      for (int unsigned f = 0; f < FillPorts; f++) begin
        fills += 32'(u_grt_sched_formal_harness.mem_sched_fill_ls[f].valid);
      end
      for (int unsigned i = 0; i < NumDividers; i++) begin
        notices += 32'(u_grt_sched_formal_harness.exec_sched_notice_ex[i].valid);
      end
      squashes += 32'(u_grt_sched_formal_harness.squash_any);
      for (int unsigned d = 0; d < NumDomains; d++) begin
        for (int unsigned w = 0; w < WbPorts; w++) begin
          wakeups += 32'(u_grt_sched_formal_harness.sched_rename_wakeup_dl[d][w].valid);
        end
      end
      watched += 32'(u_grt_sched_formal_harness.watch_start);
      watched_done += 32'(u_grt_sched_formal_harness.watch_state_q == WATCH_LIVE
          && u_grt_sched_formal_harness.watch_releases != '0);
      watched_woken += 32'(u_grt_sched_formal_harness.watch_owns_tag
          && u_grt_sched_formal_harness.watch_woken);
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = DefaultCycles;
    void'($urandom(seed));
    dispatched = 0;
    issued = 0;
    cancels = 0;
    confirms = 0;
    misses = 0;
    fills = 0;
    notices = 0;
    squashes = 0;
    wakeups = 0;
    watched = 0;
    watched_done = 0;
    watched_woken = 0;
    full_queues = 0;

    // Reset for two cycles, with an edge so that the asynchronous reset takes effect at once
    clk_i = 1'b0;
    rst_ni = 1'b1;
    choice = draw(0);
    #1 rst_ni = 1'b0;
    repeat (2) begin
      #5 clk_i = 1'b1;
      #5 clk_i = 1'b0;
    end
    rst_ni = 1'b1;

    // Drive fresh choices at every falling edge
    for (int unsigned cycle = 1; cycle <= cycles; cycle++) begin
      choice = draw((cycle / 300) % 3);
      #5 clk_i = 1'b1;
      #5 clk_i = 1'b0;
      if (cycle % 5000 == 0) begin
        $display("cycle %0d: dispatched %0d, issued %0d, cancels %0d, squashes %0d, wakeups %0d",
                 cycle, dispatched, issued, cancels, squashes, wakeups);
      end
    end

    $display("dispatched %0d, issued %0d, wakeups %0d", dispatched, issued, wakeups);
    $display("cancel cycles %0d, confirm cycles %0d, misses %0d, fills %0d, notices %0d", cancels,
             confirms, misses, fills, notices);
    $display("squashes %0d, cycles with a full queue %0d", squashes, full_queues);
    $display("watched %0d, completed %0d, woken %0d", watched, watched_done, watched_woken);

    // Fail a run that missed the situations the properties are about
    if (dispatched < 10000 || cancels < 200 || misses < 100 || fills < 100 || notices < 100
        || squashes < 200 || full_queues < 100 || watched_done < 100 || watched_woken < 100) begin
      $fatal(1, "ERROR stimulus too weak");
    end
    $display("PASS %0s seed %0d", test, seed);
    $finish;
  end

endmodule
