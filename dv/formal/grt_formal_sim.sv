// Random simulation of the formal harness

module grt_formal_sim;
  import grt_pkg::*;
  import grt_formal_pkg::*;

  localparam int unsigned DefaultCycles = 20000;

  logic               clk_i;
  logic               rst_ni;
  grt_formal_choice_t choice;

  string              test;
  int unsigned        seed;
  int unsigned        cycles;
  int unsigned        renamed;
  int unsigned        eliminated;
  int unsigned        restores;
  int unsigned        walks;
  int unsigned        full_walks;
  int unsigned        walked;
  int unsigned        flushes;
  int unsigned        retired;
  int unsigned        settled;
  int unsigned        stalls;

  grt_formal_harness u_grt_formal_harness (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .choice_i(choice)
  );

  // Draw one bit that is set with the given percentage
  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Draw the free choices of one cycle
  // Phase 0 is ordinary traffic and phase 1 drains the buffer. Phase 2 fills it with branches and
  // resolves none, so that checkpoints run out. Phase 3 resolves the oldest checkpoints, so that a
  // branch renamed without one reaches the head, and redirects it once the buffer is full behind
  // it.
  function automatic grt_formal_choice_t draw(int unsigned phase);
    grt_formal_choice_t next;
    logic [$bits(next)+31:0] bits;
    int unsigned resolved;
    for (int unsigned w = 0; w < $bits(next) / 32 + 1; w++) begin
      bits[w*32+:32] = $urandom;
    end
    next = bits[$bits(next)-1:0];
    next.decode_valid = phase != 1 && chance(80);
    next.dispatch_ready = chance(80);
    next.retire_count = grt_retire_count_t'($urandom % (RetireWidth + 1));
    next.flush = chance(phase == 0 ? 2 : 0);
    next.resolve_valid = {chance(phase == 0 ? 40 : 0), chance(phase == 0 ? 40 : 0)};
    next.redirect_valid = chance(phase == 0 ? 10 : 0);
    next.walk_count = BeatBits'($urandom % (WalkWidth + 1));
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      next.decode_uop[i].valid = chance(75);
      next.decode_uop[i].move = chance(30);
      next.decode_uop[i].dest.valid = chance(85);
      next.decode_uop[i].branch = chance(phase == 2 ? 100 : phase == 0 ? 20 : 0) ? GRT_BRANCH_COND :
          GRT_BRANCH_NONE;
    end
    if (phase == 2 && chance(60)) begin
      next.decode_uop[1].valid = 1'b0;
    end

    // Resolve the oldest checkpoints
    if (phase == 1 || phase == 3) begin
      resolved = 0;
      for (int unsigned e = 0; e < RobDepth; e++) begin
        grt_formal_rob_t entry;
        entry = u_grt_formal_harness.rob_q[e];
        if (grt_formal_index_t'(e) < u_grt_formal_harness.rob_live_q
            && entry.entry.checkpoint_valid && !entry.resolved && resolved < ResolveWidth) begin
          next.resolve_valid[resolved] = 1'b1;
          next.resolve_index[resolved] = grt_formal_index_t'(e);
          resolved++;
        end
      end
    end

    // Keep the oldest branch without a checkpoint from retiring while it waits for its redirect
    if (phase == 3) begin
      for (int e = RobDepth - 1; e >= 0; e--) begin
        grt_formal_rob_t entry;
        entry = u_grt_formal_harness.rob_q[e];
        if (grt_formal_index_t'(e) < u_grt_formal_harness.rob_live_q && entry.branch
            && !entry.resolved && !entry.entry.checkpoint_valid
            && next.retire_count > grt_retire_count_t'(e)) begin
          next.retire_count = grt_retire_count_t'(e);
        end
      end
    end

    // Redirect the oldest live branch without a checkpoint, mostly once the buffer is full
    if (phase == 0 || phase == 3) begin
      for (int e = RobDepth - 1; e >= 0; e--) begin
        grt_formal_rob_t entry;
        entry = u_grt_formal_harness.rob_q[e];
        if (grt_formal_index_t'(e) < u_grt_formal_harness.rob_live_q && entry.branch
            && !entry.resolved && !entry.entry.checkpoint_valid
            && chance(
                u_grt_formal_harness.rob_count_q == grt_formal_index_t'(RobDepth) ? 40 : 3
            )) begin
          next.redirect_valid = 1'b1;
          next.redirect_index = grt_formal_index_t'(e);
          next.retire_count   = '0;
        end
      end
    end
    return next;
  endfunction

  // Count events of the harness
  always @(posedge clk_i) begin
    if (rst_ni) begin
      renamed += 32'(u_grt_formal_harness.presented_count);
      for (int unsigned i = 0; i < DecodeWidth; i++) begin
        eliminated += 32'(u_grt_formal_harness.rename_dispatch_uop_s3[i].valid
            && u_grt_formal_harness.rename_dispatch_uop_s3[i].eliminated);
      end
      restores += 32'(u_grt_formal_harness.event_restore);
      walks += 32'(u_grt_formal_harness.event_walk);
      walked += u_grt_formal_harness.beat_applied ? 32'(u_grt_formal_harness.walk_beat) : 0;
      flushes += 32'(u_grt_formal_harness.event_flush);
      retired += 32'(u_grt_formal_harness.retire_count);
      settled += 32'(u_grt_formal_harness.settled_q);
      stalls += 32'(u_grt_formal_harness.rename_status_stall_s2 != '0);
      full_walks += 32'(u_grt_formal_harness.walk_ended_q && u_grt_formal_harness.full_walk_q);
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = DefaultCycles;
    void'($urandom(seed));
    renamed = 0;
    eliminated = 0;
    restores = 0;
    walks = 0;
    full_walks = 0;
    walked = 0;
    flushes = 0;
    retired = 0;
    settled = 0;
    stalls = 0;

    // Reset for two cycles
    clk_i = 1'b0;
    rst_ni = 1'b0;
    choice = draw(0);
    repeat (2) begin
      #5 clk_i = 1'b1;
      #5 clk_i = 1'b0;
    end
    rst_ni = 1'b1;

    // Drive fresh choices at every falling edge
    for (int unsigned cycle = 1; cycle <= cycles; cycle++) begin
      choice = draw((cycle / 200) % 4);
      #5 clk_i = 1'b1;
      #5 clk_i = 1'b0;
      if (cycle % 5000 == 0) begin
        $display("cycle %0d: renamed %0d, retired %0d, restores %0d, walks %0d, flushes %0d",
                 cycle, renamed, retired, restores, walks, flushes);
      end
    end

    $display("renamed %0d, eliminated %0d, retired %0d, restores %0d, flushes %0d", renamed,
             eliminated, retired, restores, flushes);
    $display("walks %0d (%0d of a full window), walked %0d", walks, full_walks, walked);
    $display("cycles with S2 stalled on free tags %0d", stalls);

    // Fail a run that missed the situations the properties are about
    if (eliminated < 100 || restores < 20 || walks < 10 || full_walks < 1 || flushes < 20
        || settled < 60) begin
      $fatal(1, "ERROR stimulus too weak");
    end
    $display("PASS %0s seed %0d", test, seed);
    $finish;
  end

endmodule
