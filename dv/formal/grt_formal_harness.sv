// Formal harness of the rename unit

// Check a property every cycle out of reset
// Yosys takes an immediate assertion, and simulation runs the same expression as concurrent SVA.
// A run that proves one group of checks assumes the groups before it in the same cycle and the
// groups after it in the cycle before. Each check then rests only on checks that come earlier in
// time or in group order, so the groups can be proved in separate runs.
`ifdef FORMAL
`define GRT_FORMAL_CHECK(label, expr) \
  if (grt_formal_pkg::proved(`"label`")) begin : label``_proof \
    always_comb if (rst_ni) label : assert (expr); \
  end else if (grt_formal_pkg::earlier(`"label`")) begin : label``_given \
    always_comb if (rst_ni) assume (expr); \
  end else begin : label``_held \
    logic held_q; \
    always_ff @(posedge clk_i) held_q <= !rst_ni || (expr); \
    always_comb if (rst_ni) assume (held_q); \
  end
`else
`define GRT_FORMAL_CHECK(label, expr) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (expr));
`endif

module grt_formal_harness
  import grt_pkg::*;
  import grt_formal_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input grt_formal_choice_t choice_i
);

  localparam int unsigned IndexBits = $clog2(ArchRegs);
  localparam int unsigned PositionBits = $clog2(NumTags);
  localparam int unsigned QueueBits = $clog2(ElimQueueDepth);
  localparam int unsigned NumRows = NumTags / NumBanks;
  localparam int unsigned BankBits = $clog2(NumBanks);
  localparam int unsigned NumRecords = DecodeWidth - 1;
  localparam int unsigned RecordBits = 1 + IndexBits + TagBits;

  // Ports of the unit
  logic                                                    decode_rename_valid_s1;
  grt_decode_uop_t     [ DecodeWidth-1:0]                  decode_rename_uop_s1;
  logic                                                    rename_decode_ready_s1;
  logic                [ DecodeWidth-1:0]                  rename_decode_take_s1;
  logic                                                    dispatch_rename_ready_s2;
  logic                                                    rename_dispatch_advance_s2;
  logic                                                    rename_dispatch_kill_s2;
  logic                                                    rename_dispatch_valid_s3;
  grt_rename_uop_t     [ DecodeWidth-1:0]                  rename_dispatch_uop_s3;
  grt_wakeup_t         [  NumDomains-1:0][WakeupWidth-1:0] exec_rename_wakeup_wb;
  grt_checkpoint_ref_t [ResolveWidth-1:0]                  branch_rename_resolve_ex;
  grt_redirect_t                                           branch_rename_redirect_ex;
  grt_rob_entry_t      [ RetireWidth-1:0]                  rob_rename_retire_rt;
  logic                                                    rob_rename_flush_rt;
  grt_rob_entry_t      [   WalkWidth-1:0]                  rob_rename_walk_wk;
  logic                                                    rob_rename_walk_done_wk;
  logic                [  NumDomains-1:0]                  rename_status_stall_s2;

  grt_rename u_grt_rename (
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

  // Read one reorder-buffer entry, empty past the end
  function automatic grt_formal_rob_t rob_at(grt_formal_rob_t [RobDepth-1:0] rob,
                                             grt_formal_index_t index);
    rob_at = '0;
    for (int unsigned e = 0; e < RobDepth; e++) begin
      if (index == grt_formal_index_t'(e)) begin
        rob_at = rob[e];
      end
    end
  endfunction

  // Test whether an entry names a tag of a domain as its destination
  function automatic logic names_tag(grt_dest_out_t dest, int unsigned domain, grt_tag_t tag);
    return dest.valid && (dest.domain == grt_domain_e'(domain)) && (dest.tag == tag);
  endfunction

  // ---------------------------------------------------------------------------
  // Harness state

  // Decoder
  logic                                                decode_hold_q;
  grt_decode_uop_t    [ DecodeWidth-1:0]               decode_held_q;

  // Payload shadows of S2 and the output register
  logic               [ DecodeWidth-1:0]               stage2_slots_q;
  logic               [ DecodeWidth-1:0]               stage2_branch_q;
  logic               [ DecodeWidth-1:0]               stage3_branch_q;

  // Reorder buffer, entry 0 oldest
  // Entries from rob_live_q up to rob_count_q are squashed: they wait for the walk, or for the
  // flush copy two cycles after a flush.
  grt_formal_rob_t    [    RobDepth-1:0]               rob_q;
  grt_formal_rob_t    [    RobDepth-1:0]               rob_d;
  grt_formal_index_t                                   rob_count_q;
  grt_formal_index_t                                   rob_count_d;
  grt_formal_index_t                                   rob_live_q;
  grt_formal_index_t                                   rob_live_d;
  logic                                                walking_q;
  logic                                                walking_d;
  logic                                                flush_r1_q;
  logic                                                flush_r2_q;

  // Retired group in its first stage, and the committed maps it is applied to
  logic               [ RetireWidth-1:0]               retired_valid_r1_q;
  grt_rob_entry_t     [ RetireWidth-1:0]               retired_r1_q;
  grt_tag_t           [  NumDomains-1:0][ArchRegs-1:0] committed_q;
  grt_tag_t           [  NumDomains-1:0][ArchRegs-1:0] committed_d;
  logic               [  NumDomains-1:0][ NumTags-1:0] awaiting_q;
  logic               [  NumDomains-1:0][ NumTags-1:0] awaiting_d;

  // Recovery just completed
  logic                                                settled_q;

  // ---------------------------------------------------------------------------
  // Stimulus

  grt_decode_uop_t    [ DecodeWidth-1:0]               decode_offer;
  grt_retire_count_t                                   retire_limit;
  grt_retire_count_t                                   retire_count;
  logic               [ResolveWidth-1:0]               resolve_ok;
  logic                                                redirect_ok;
  grt_formal_rob_t                                     redirect_entry;
  grt_formal_index_t                                   walk_region;
  grt_formal_index_t                                   walk_beat;
  logic                                                recovery;
  logic                                                event_flush;
  logic                                                event_restore;
  logic                                                event_walk;
  logic                                                beat_applied;
  grt_formal_index_t                                   presented_count;
  grt_formal_index_t                                   stage2_count;

  // Narrow the choices for the walk witness
  // The witness only has to show that a walk after a full window is reachable, so it runs without
  // the flushes, wakeups, sources, moves and destinations that the scenario does not need.
  grt_formal_choice_t                                  choice;

  always_comb begin
    choice = choice_i;
`ifdef GRT_FORMAL_WALK_GUIDE
    choice.flush = 1'b0;
    choice.wakeup_valid = '0;
    for (int i = 0; i < DecodeWidth; i++) begin
      choice.decode_uop[i].move = 1'b0;
      choice.decode_uop[i].dest.valid = 1'b0;
      for (int k = 0; k < NumSources; k++) begin
        choice.decode_uop[i].src[k].valid = 1'b0;
      end
    end
`endif
  end

  // Shape a decode group
  // Operands are kept to registers 0 to 7 of the integer and FP domains, and a third integer
  // source is moved to the FP domain.
  function automatic grt_decode_uop_t [DecodeWidth-1:0] shape_group(
      grt_decode_uop_t [DecodeWidth-1:0] raw);
    logic open;
    open = 1'b1;
    for (int i = 0; i < DecodeWidth; i++) begin
      grt_decode_uop_t uop;
      int unsigned int_sources;
      uop = raw[i];
      open &= (i == 0) || uop.valid;
      uop.valid = open;
      uop.dest.domain = grt_domain_e'({1'b0, uop.dest.domain[0]});
      uop.dest.index = grt_reg_t'(uop.dest.index[IndexBits-1:0]);
      int_sources = 0;
      for (int k = 0; k < NumSources; k++) begin
        uop.src[k].domain = grt_domain_e'({1'b0, uop.src[k].domain[0]});
        uop.src[k].index  = grt_reg_t'(uop.src[k].index[IndexBits-1:0]);
        int_sources += 32'(uop.src[k].valid && uop.src[k].domain == GRT_DOMAIN_INT);
      end
      if (int_sources > 2) begin
        uop.src[NumSources-1].domain = GRT_DOMAIN_FP;
      end
      shape_group[i] = uop;
    end
  endfunction

  assign decode_offer = shape_group(choice.decode_uop);

  // Offer a group, holding it until it is taken or withdrawn
  assign decode_rename_valid_s1 = decode_hold_q || choice.decode_valid;
  assign decode_rename_uop_s1 = decode_hold_q ? decode_held_q : decode_offer;

  // Retire a prefix of live entries, stopping at an unresolved checkpoint
  always_comb begin
    logic blocked;
    blocked = 1'b0;
    retire_limit = '0;
    for (int unsigned k = 0; k < RetireWidth; k++) begin
      blocked |= (grt_formal_index_t'(k) >= rob_live_q)
          || (rob_q[k].entry.checkpoint_valid && !rob_q[k].resolved);
      if (!blocked) begin
        retire_limit = grt_retire_count_t'(k + 1);
      end
    end
    retire_count = (choice.retire_count < retire_limit) ? choice.retire_count : retire_limit;
  end

  always_comb begin
    for (int unsigned k = 0; k < RetireWidth; k++) begin
      rob_rename_retire_rt[k] = '0;
      if (grt_retire_count_t'(k) < retire_count) begin
        rob_rename_retire_rt[k] = rob_q[k].entry;
        rob_rename_retire_rt[k].valid = 1'b1;
      end
    end
  end

  // Flush on the oldest entry that does not retire
  assign rob_rename_flush_rt = choice.flush && (grt_formal_index_t'(retire_count) < rob_live_q);

  // Redirect an unresolved live branch that does not retire in this cycle
  assign redirect_entry = rob_at(rob_q, choice.redirect_index);
  assign redirect_ok = choice.redirect_valid && (choice.redirect_index < rob_live_q)
      && (choice.redirect_index >= grt_formal_index_t'(retire_count))
      && redirect_entry.branch && !redirect_entry.resolved;

  always_comb begin
    branch_rename_redirect_ex = '0;
    branch_rename_redirect_ex.valid = redirect_ok;
    branch_rename_redirect_ex.checkpoint_valid = redirect_entry.entry.checkpoint_valid;
    branch_rename_redirect_ex.checkpoint = redirect_entry.entry.checkpoint_valid
        ? redirect_entry.entry.checkpoint : choice.redirect_garbage;
  end

  // Resolve live checkpointed branches correctly, each once
  always_comb begin
    for (int unsigned j = 0; j < ResolveWidth; j++) begin
      grt_formal_rob_t   entry;
      grt_formal_index_t index;
      index = choice.resolve_index[j];
      entry = rob_at(rob_q, index);
      resolve_ok[j] = choice.resolve_valid[j] && (index < rob_live_q)
          && entry.entry.checkpoint_valid && !entry.resolved
          && !(redirect_ok && index == choice.redirect_index);
      for (int unsigned other = 0; other < j; other++) begin
        if (resolve_ok[other] && choice.resolve_index[other] == index) begin
          resolve_ok[j] = 1'b0;
        end
      end
      branch_rename_resolve_ex[j].valid = resolve_ok[j];
      branch_rename_resolve_ex[j].checkpoint = entry.entry.checkpoint;
    end
  end

  // Walk squashed entries youngest first
  assign walk_region = rob_count_q - rob_live_q;
  always_comb begin
    walk_beat = grt_formal_index_t'(choice.walk_count);
    if (walk_beat > grt_formal_index_t'(WalkWidth)) begin
      walk_beat = grt_formal_index_t'(WalkWidth);
    end
    if (walk_beat > walk_region) begin
      walk_beat = walk_region;
    end
    if (!walking_q) begin
      walk_beat = '0;
    end
  end

  assign rob_rename_walk_done_wk = walking_q && (walk_beat == walk_region);

  always_comb begin
    for (int unsigned i = 0; i < WalkWidth; i++) begin
      rob_rename_walk_wk[i] = '0;
      if (grt_formal_index_t'(i) < walk_beat) begin
        rob_rename_walk_wk[i] = rob_at(rob_q, rob_count_q - grt_formal_index_t'(i + 1)).entry;
        rob_rename_walk_wk[i].valid = 1'b1;
      end
    end
  end

  // Wake up destinations of live entries that allocated, each once
  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned p = 0; p < WakeupWidth; p++) begin
        grt_formal_rob_t   entry;
        grt_formal_index_t index;
        index = choice.wakeup_index[d][p];
        entry = rob_at(rob_q, index);
        exec_rename_wakeup_wb[d][p].valid = choice.wakeup_valid[d][p] && (index < rob_live_q)
            && entry.entry.dest.valid && (entry.entry.dest.domain == grt_domain_e'(d))
            && !entry.entry.eliminated;
        for (int unsigned other = 0; other < p; other++) begin
          if (choice.wakeup_index[d][other] == index) begin
            exec_rename_wakeup_wb[d][p].valid = 1'b0;
          end
        end
        exec_rename_wakeup_wb[d][p].tag = entry.entry.dest.tag;
      end
    end
  end

  // Let S2 advance only when the buffer has room for it behind the presented group
  always_comb begin
    presented_count = '0;
    stage2_count = '0;
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      presented_count += grt_formal_index_t'(rename_dispatch_uop_s3[i].valid);
      stage2_count += grt_formal_index_t'(stage2_slots_q[i]);
    end
  end

  assign dispatch_rename_ready_s2 = choice.dispatch_ready
      && ((5'(rob_count_q) + 5'(presented_count) + 5'(stage2_count)) <= 5'(RobDepth));

  // ---------------------------------------------------------------------------
  // Harness updates

  assign recovery = branch_rename_redirect_ex.valid || rob_rename_flush_rt;
  assign event_flush = rob_rename_flush_rt;
  assign event_restore = redirect_ok && redirect_entry.entry.checkpoint_valid && !event_flush;
  assign event_walk = redirect_ok && !redirect_entry.entry.checkpoint_valid && !event_flush;
  assign beat_applied = walking_q && !event_flush && !event_restore;
  assign walking_d = event_walk || (beat_applied && !rob_rename_walk_done_wk);

  // Move the reorder buffer: resolve, retire, walk, recover, then append the presented group
  always_comb begin
    grt_formal_rob_t [RobDepth-1:0] resolved;
    grt_formal_index_t appended;
    logic append_live;

    resolved = rob_q;
    for (int unsigned e = 0; e < RobDepth; e++) begin
      for (int unsigned j = 0; j < ResolveWidth; j++) begin
        if (resolve_ok[j] && choice.resolve_index[j] == grt_formal_index_t'(e)) begin
          resolved[e].resolved = 1'b1;
        end
      end
      if (redirect_ok && choice.redirect_index == grt_formal_index_t'(e)) begin
        resolved[e].resolved = 1'b1;
      end
    end

    rob_d = '0;
    for (int unsigned e = 0; e < RobDepth; e++) begin
      for (int unsigned n = 0; n <= RetireWidth; n++) begin
        if (retire_count == grt_retire_count_t'(n) && e + n < RobDepth) begin
          rob_d[e] = resolved[e+n];
        end
      end
    end
    rob_count_d = rob_count_q - grt_formal_index_t'(retire_count);
    rob_live_d  = rob_live_q - grt_formal_index_t'(retire_count);

    if (beat_applied) begin
      rob_count_d -= walk_beat;
    end
    if (event_flush) begin
      rob_live_d = '0;
    end else if (event_restore) begin
      rob_count_d = choice.redirect_index + 1'b1 - grt_formal_index_t'(retire_count);
      rob_live_d  = rob_count_d;
    end else if (event_walk) begin
      rob_live_d = choice.redirect_index + 1'b1 - grt_formal_index_t'(retire_count);
    end
    if (flush_r2_q) begin
      rob_count_d = '0;
      rob_live_d  = '0;
    end

    // Clear entries past the count so that the buffer holds no stale payload
    for (int unsigned e = 0; e < RobDepth; e++) begin
      if (grt_formal_index_t'(e) >= rob_count_d) begin
        rob_d[e] = '0;
      end
    end

    // Append the presented slots in slot order
    // They are squashed at once when the cycle flushes or starts or continues a walk.
    appended = '0;
    append_live = !event_flush && !walking_d && !flush_r1_q && !flush_r2_q;
    if (!event_restore) begin
      for (int unsigned i = 0; i < DecodeWidth; i++) begin
        if (rename_dispatch_uop_s3[i].valid) begin
          for (int unsigned e = 0; e < RobDepth; e++) begin
            if (rob_count_d + appended == grt_formal_index_t'(e)) begin
              rob_d[e].entry.valid = 1'b1;
              rob_d[e].entry.eliminated = rename_dispatch_uop_s3[i].eliminated;
              rob_d[e].entry.checkpoint_valid = rename_dispatch_uop_s3[i].checkpoint_valid;
              rob_d[e].entry.checkpoint = rename_dispatch_uop_s3[i].checkpoint;
              rob_d[e].entry.dest = rename_dispatch_uop_s3[i].dest;
              rob_d[e].branch = stage3_branch_q[i];
              rob_d[e].resolved = 1'b0;
            end
          end
          appended += 1'b1;
        end
      end
    end
    rob_count_d += appended;
    if (append_live) begin
      rob_live_d += appended;
    end
  end

  // Apply the first retirement stage to the committed maps
  always_comb begin
    committed_d = committed_q;
    awaiting_d  = '0;
    for (int unsigned k = 0; k < RetireWidth; k++) begin
      grt_dest_out_t dest;
      dest = retired_r1_q[k].dest;
      if (retired_valid_r1_q[k] && dest.valid) begin
        for (int unsigned d = 0; d < NumDomains; d++) begin
          if (dest.domain == grt_domain_e'(d)) begin
            committed_d[d][dest.index[IndexBits-1:0]] = dest.tag;
            awaiting_d[d][dest.old_tag] = 1'b1;
          end
        end
      end
    end
  end

  // Register the harness state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_hold_q <= 1'b0;
      stage2_slots_q <= '0;
      stage2_branch_q <= '0;
      stage3_branch_q <= '0;
      rob_q <= '0;
      rob_count_q <= '0;
      rob_live_q <= '0;
      walking_q <= 1'b0;
      flush_r1_q <= 1'b0;
      flush_r2_q <= 1'b0;
      retired_valid_r1_q <= '0;
      awaiting_q <= '0;
      settled_q <= 1'b0;
      for (int unsigned d = 0; d < NumDomains; d++) begin
        for (int unsigned r = 0; r < ArchRegs; r++) begin
          committed_q[d][r] <= (r < FirstReg[d]) ? '0 : grt_tag_t'(r - FirstReg[d]);
        end
      end
    end else begin
      decode_hold_q   <= decode_rename_valid_s1 && !rename_decode_ready_s1 && !recovery;
      stage3_branch_q <= rename_dispatch_advance_s2 ? stage2_branch_q : '0;
      if (!recovery && rename_decode_take_s1 != '0) begin
        stage2_slots_q <= rename_decode_take_s1;
        for (int unsigned i = 0; i < DecodeWidth; i++) begin
          stage2_branch_q[i] <= rename_decode_take_s1[i]
              && (decode_rename_uop_s1[i].branch inside {GRT_BRANCH_COND, GRT_BRANCH_JALR});
        end
      end else if (rename_dispatch_advance_s2 || recovery) begin
        stage2_slots_q  <= '0;
        stage2_branch_q <= '0;
      end
      rob_q <= rob_d;
      rob_count_q <= rob_count_d;
      rob_live_q <= rob_live_d;
      walking_q <= walking_d;
      flush_r1_q <= event_flush;
      flush_r2_q <= flush_r1_q;
      for (int unsigned k = 0; k < RetireWidth; k++) begin
        retired_valid_r1_q[k] <= grt_retire_count_t'(k) < retire_count;
      end
      committed_q <= committed_d;
      awaiting_q <= awaiting_d;
      settled_q <= event_restore || (beat_applied && rob_rename_walk_done_wk && !event_walk)
          || flush_r2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    decode_held_q <= decode_rename_uop_s1;
    for (int unsigned k = 0; k < RetireWidth; k++) begin
      retired_r1_q[k] <= rob_q[k].entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference counts

  // Count references to each tag: committed registers, and the destinations of every micro-op
  // that is presented, in the buffer, or in the first retirement stage
  grt_formal_refs_t [NumDomains-1:0][NumTags-1:0] refs;

  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        refs[d][t] = '0;
        for (int unsigned r = FirstReg[d]; r < ArchRegs; r++) begin
          refs[d][t] += grt_formal_refs_t'(committed_q[d][r] == grt_tag_t'(t));
        end
        for (int unsigned e = 0; e < RobDepth; e++) begin
          refs[d][t] += grt_formal_refs_t'((grt_formal_index_t'(e) < rob_count_q) &&
                                           names_tag(rob_q[e].entry.dest, d, grt_tag_t'(t)));
        end
        for (int unsigned i = 0; i < DecodeWidth; i++) begin
          refs[d][t] += grt_formal_refs_t'(rename_dispatch_uop_s3[i].valid && names_tag(
                                           rename_dispatch_uop_s3[i].dest, d, grt_tag_t'(t)));
        end
        for (int unsigned k = 0; k < RetireWidth; k++) begin
          refs[d][t] += grt_formal_refs_t
              '(retired_valid_r1_q[k] && names_tag(retired_r1_q[k].dest, d, grt_tag_t'(t)));
        end
      end
    end
  end


  // ---------------------------------------------------------------------------
  // Micro-ops in flight, oldest first: the first retirement stage, the buffer, the presented group

  localparam int unsigned FlightDepth = RetireWidth + RobDepth + DecodeWidth;
  localparam int unsigned FlightBits = $clog2(FlightDepth + 1);

  typedef logic [FlightBits-1:0] flight_count_t;

  logic           [FlightDepth-1:0] flight_valid;
  logic           [FlightDepth-1:0] flight_holds;
  grt_rob_entry_t [FlightDepth-1:0] flight;

  // Mark entries that still hold their checkpoint
  // A flush releases every checkpoint in its own cycle, so the squashed entries it leaves in the
  // buffer hold none.
  always_comb begin
    for (int unsigned k = 0; k < RetireWidth; k++) begin
      flight_valid[k] = retired_valid_r1_q[k];
      flight[k] = retired_r1_q[k];
      flight_holds[k] = 1'b0;
    end
    for (int unsigned e = 0; e < RobDepth; e++) begin
      flight_valid[RetireWidth+e] = grt_formal_index_t'(e) < rob_count_q;
      flight[RetireWidth+e] = rob_q[e].entry;
      flight_holds[RetireWidth+e] = grt_formal_index_t'(e) < rob_count_q
          && rob_q[e].entry.checkpoint_valid && !rob_q[e].resolved && !flush_r1_q && !flush_r2_q;
    end
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      flight_valid[RetireWidth+RobDepth+i] = rename_dispatch_uop_s3[i].valid;
      flight[RetireWidth+RobDepth+i].valid = rename_dispatch_uop_s3[i].valid;
      flight[RetireWidth+RobDepth+i].eliminated = rename_dispatch_uop_s3[i].eliminated;
      flight[RetireWidth+RobDepth+i].checkpoint_valid = rename_dispatch_uop_s3[i].checkpoint_valid;
      flight[RetireWidth+RobDepth+i].checkpoint = rename_dispatch_uop_s3[i].checkpoint;
      flight[RetireWidth+RobDepth+i].dest = rename_dispatch_uop_s3[i].dest;
      flight_holds[RetireWidth+RobDepth+i] = rename_dispatch_uop_s3[i].valid
          && rename_dispatch_uop_s3[i].checkpoint_valid;
    end
  end

  // Build the map after each entry, and count allocations and eliminations before it
  grt_tag_t      [NumDomains-1:0][FlightDepth:0][ArchRegs-1:0] after_map;
  flight_count_t [NumDomains-1:0][FlightDepth:0]               alloc_before;
  flight_count_t [NumDomains-1:0][FlightDepth:0]               elim_before;

  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      after_map[d][0] = committed_q[d];
      alloc_before[d][0] = '0;
      elim_before[d][0] = '0;
      for (int unsigned j = 0; j < FlightDepth; j++) begin
        logic writes;
        writes = flight_valid[j] && flight[j].dest.valid
            && flight[j].dest.domain == grt_domain_e'(d);
        after_map[d][j+1] = after_map[d][j];
        if (writes) begin
          after_map[d][j+1][flight[j].dest.index[IndexBits-1:0]] = flight[j].dest.tag;
        end
        alloc_before[d][j+1] = alloc_before[d][j]
            + flight_count_t'(writes && !flight[j].eliminated);
        elim_before[d][j+1] = elim_before[d][j] + flight_count_t'(writes && flight[j].eliminated);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // State of the unit

  grt_tag_t [NumDomains-1:0][ArchRegs-1:0] unit_speculative;
  grt_tag_t [NumDomains-1:0][ArchRegs-1:0] unit_committed;

  always_comb begin
    unit_speculative = '0;
    unit_committed = '0;
    unit_speculative[GRT_DOMAIN_INT][ArchRegs-1:1] =
        u_grt_rename.g_domain[GRT_DOMAIN_INT].g_int.u_grt_imap.u_grt_map_table.speculative_map_q;
    unit_committed[GRT_DOMAIN_INT][ArchRegs-1:1] =
        u_grt_rename.g_domain[GRT_DOMAIN_INT].g_int.u_grt_imap.u_grt_map_table.committed_map_q;
    unit_speculative[GRT_DOMAIN_FP] =
        u_grt_rename.g_domain[GRT_DOMAIN_FP].g_fp.u_grt_fmap.u_grt_map_table.speculative_map_q;
    unit_committed[GRT_DOMAIN_FP] =
        u_grt_rename.g_domain[GRT_DOMAIN_FP].g_fp.u_grt_fmap.u_grt_map_table.committed_map_q;
  end

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    grt_tag_t [NumBanks-1:0][NumRows-1:0] free_array;
    logic [PositionBits:0] free_head;
    logic [PositionBits:0] free_tail;
    logic [PositionBits:0] free_span;
    localparam int unsigned SharedEntries = (ArchRegs - FirstReg[d]) / 2 + RetireWidth;
    logic [SharedEntries-1:0] shared_valid;
    logic [SharedEntries-1:0][TagBits+1:0] shared_entries;
    grt_tag_t [ElimQueueDepth-1:0] queue;
    logic [QueueBits:0] queue_head;
    logic [QueueBits:0] queue_tail;
    logic [NumTags-1:0] free_live;
    grt_tag_t [NumTags-1:0] free_tag;
    grt_formal_refs_t [NumTags-1:0] table_count;
    grt_formal_refs_t [NumTags-1:0] sharers;
    logic [NumTags-1:0] mapped;
    logic [NumTags-1:0] awaiting;

    assign free_array = u_grt_rename.g_domain[d].u_grt_free.array_q;
    assign free_head = u_grt_rename.g_domain[d].u_grt_free.head_q;
    assign free_tail = u_grt_rename.g_domain[d].u_grt_free.tail_q;
    assign shared_valid = u_grt_rename.g_domain[d].g_mvelim.u_grt_mvelim.shared_valid_q;
    assign shared_entries = u_grt_rename.g_domain[d].g_mvelim.u_grt_mvelim.shared_q;
    assign queue = u_grt_rename.g_domain[d].g_mvelim.u_grt_mvelim.queue_q;
    assign queue_head = u_grt_rename.g_domain[d].g_mvelim.u_grt_mvelim.head_q;
    assign queue_tail = u_grt_rename.g_domain[d].g_mvelim.u_grt_mvelim.tail_q;

    // Mark the free-list positions from the head up to the tail
    assign free_span = free_tail - free_head;

    always_comb begin
      for (int unsigned p = 0; p < NumTags; p++) begin
        logic [PositionBits-1:0] offset;
        offset = PositionBits'(p) - free_head[PositionBits-1:0];
        free_live[p] = {1'b0, offset} < free_span;
        free_tag[p] = free_array[p%NumBanks][p/NumBanks];
      end
    end

    // Add the committed sharer counts of the table entries of a tag to its queued eliminations
    // A second entry of one tag adds its count again, so the sum shows it.
    always_comb begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        table_count[t] = '0;
        for (int unsigned e = 0; e < SharedEntries; e++) begin
          table_count[t] += grt_formal_refs_t'(shared_entries[e][1:0]) &
              {$bits(grt_formal_refs_t) {
               shared_valid[e] && (shared_entries[e][TagBits+1:2] == grt_tag_t'(t))}};
        end
        sharers[t] = table_count[t];
        for (int unsigned e = 0; e < ElimQueueDepth; e++) begin
          logic [QueueBits-1:0] offset;
          offset = QueueBits'(e) - queue_head[QueueBits-1:0];
          sharers[t] += grt_formal_refs_t'(({1'b0, offset} < (queue_tail - queue_head))
              && (queue[e] == grt_tag_t'(t)));
        end
        mapped[t]   = refs[d][t] != '0;
        awaiting[t] = awaiting_q[d][t] && !mapped[t];
      end
    end


`ifdef GRT_FORMAL_LEMMAS
    // Lemmas that tie the state of the unit to the micro-ops in flight
    localparam int unsigned FirstIndex = FirstReg[d];

    logic [PositionBits:0] free_committed;
    logic [PositionBits:0] free_count;
    logic reload;
    grt_tag_t [NumBanks-1:0] window;
    logic [NumCheckpoints-1:0][PositionBits:0] checkpoint_head;
    logic [NumCheckpoints-1:0][QueueBits:0] checkpoint_tail;
    grt_tag_t [NumCheckpoints-1:0][ArchRegs-1:FirstIndex] checkpoint_map;
    grt_tag_t [NumCheckpoints-1:0][ArchRegs-1:FirstIndex] stored_map;
    logic [NumCheckpoints-1:0][NumRecords-1:0][RecordBits-1:0] stored_record;
    logic [RetireWidth-1:0] release_mask;
    logic [NumTags-1:0] pushed;

    assign free_committed = u_grt_rename.g_domain[d].u_grt_free.committed_q;
    assign free_count = u_grt_rename.g_domain[d].u_grt_free.count_q;
    assign reload = u_grt_rename.g_domain[d].u_grt_free.reload_q;
    assign window = u_grt_rename.g_domain[d].u_grt_free.window_q;
    assign checkpoint_head = u_grt_rename.g_domain[d].u_grt_free.checkpoint_head_q;
    assign checkpoint_tail = u_grt_rename.g_domain[d].g_mvelim.u_grt_mvelim.checkpoint_tail_q;
    assign release_mask = u_grt_rename.u_grt_retire.release_mask_r2[d];

    if (d == GRT_DOMAIN_INT) begin : g_int
      assign stored_map =
          u_grt_rename.g_domain[d].g_int.u_grt_imap.u_grt_map_table.checkpoint_map_q;
      assign stored_record =
          u_grt_rename.g_domain[d].g_int.u_grt_imap.u_grt_map_table.checkpoint_record_q;
    end else begin : g_fp
      assign stored_map = u_grt_rename.g_domain[d].g_fp.u_grt_fmap.u_grt_map_table.checkpoint_map_q;
      assign stored_record =
          u_grt_rename.g_domain[d].g_fp.u_grt_fmap.u_grt_map_table.checkpoint_record_q;
    end

    // Apply each checkpoint's old tags to its group map, the oldest slot last
    always_comb begin
      for (int unsigned c = 0; c < NumCheckpoints; c++) begin
        checkpoint_map[c] = stored_map[c];
        for (int unsigned p = 0; p < NumRecords; p++) begin
          logic [RecordBits-1:0] record;
          record = stored_record[c][p];
          for (int unsigned r = FirstIndex; r < ArchRegs; r++) begin
            if (record[RecordBits-1] && record[TagBits+:IndexBits] == IndexBits'(r)) begin
              checkpoint_map[c][r] = record[TagBits-1:0];
            end
          end
        end
      end
    end

    always_comb begin
      pushed = '0;
      for (int unsigned k = 0; k < RetireWidth; k++) begin
        if (release_mask[k]) begin
          pushed[u_grt_rename.u_grt_retire.release_tag_r2[k]] = 1'b1;
        end
      end
    end

    // Speculative map is the committed map with every micro-op in flight applied
    for (genvar r = FirstIndex; r < ArchRegs; r++) begin : g_map
      `GRT_FORMAL_CHECK(l_speculative, unit_speculative[d][r] == after_map[d][FlightDepth][r])
    end

    // Free list holds the allocated tags from the committed head up to the head, in order
    `GRT_FORMAL_CHECK(
        l_head, free_head == free_committed + (PositionBits + 1)'(alloc_before[d][FlightDepth]))
    `GRT_FORMAL_CHECK(l_count, free_count == free_tail - free_head)
    for (genvar b = 0; b < NumBanks; b++) begin : g_window
      logic [BankBits-1:0] offset;
      logic [PositionBits-1:0] position;
      assign offset = BankBits'(b) - free_head[BankBits-1:0];
      grt_tag_t stored;
      assign position = free_head[PositionBits-1:0] + PositionBits'(offset);
      assign stored   = free_array[position[BankBits-1:0]][position[PositionBits-1:BankBits]];
      `GRT_FORMAL_CHECK(l_window, reload || window[b] == stored)
    end
    `GRT_FORMAL_CHECK(l_queue,
                      queue_tail == queue_head + (QueueBits + 1)'(elim_before[d][FlightDepth]))
    `GRT_FORMAL_CHECK(l_pushed, pushed == awaiting)

    for (genvar j = 0; j < FlightDepth; j++) begin : g_flight
      logic writes;
      logic [PositionBits-1:0] position;
      logic [QueueBits-1:0] slot;
      grt_tag_t stored;
      assign writes = flight_valid[j] && flight[j].dest.valid
          && flight[j].dest.domain == grt_domain_e'(d);
      assign position = free_committed[PositionBits-1:0] + PositionBits'(alloc_before[d][j]);
      assign slot = queue_head[QueueBits-1:0] + QueueBits'(elim_before[d][j]);
      assign stored = free_array[position[BankBits-1:0]][position[PositionBits-1:BankBits]];

      `GRT_FORMAL_CHECK(l_allocated,
                        !(writes && !flight[j].eliminated) || stored == flight[j].dest.tag)
      `GRT_FORMAL_CHECK(l_queued,
                        !(writes && flight[j].eliminated) || queue[slot] == flight[j].dest.tag)
      `GRT_FORMAL_CHECK(l_checkpoint_map,
                        !flight_holds[j]
            || checkpoint_map[flight[j].checkpoint] == after_map[d][j+1][ArchRegs-1:FirstIndex])
      `GRT_FORMAL_CHECK(l_checkpoint_head,
                        !flight_holds[j] || checkpoint_head[flight[j].checkpoint]
            == free_committed + (PositionBits + 1)'(alloc_before[d][j+1]))
      `GRT_FORMAL_CHECK(l_checkpoint_tail,
                        !flight_holds[j] || checkpoint_tail[flight[j].checkpoint]
            == queue_head + (QueueBits + 1)'(elim_before[d][j+1]))
    end

    // Free positions hold distinct tags that are neither mapped nor awaiting release, and every
    // other tag is mapped or awaiting release
    logic [NumTags-1:0] placed;

    always_comb begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        placed[t] = refs[d][t] != '0 || awaiting_q[d][t];
        for (int unsigned p = 0; p < NumTags; p++) begin
          placed[t] |= free_live[p] && free_tag[p] == grt_tag_t'(t);
        end
      end
    end

    for (genvar p = 0; p < NumTags; p++) begin : g_free
      `GRT_FORMAL_CHECK(
          l_free_unmapped,
          !free_live[p] || (refs[d][free_tag[p]] == '0 && !awaiting_q[d][free_tag[p]]))
      for (genvar other = p + 1; other < NumTags; other++) begin : g_other
        `GRT_FORMAL_CHECK(l_free_distinct,
                          !(free_live[p] && free_live[other]) || free_tag[p] != free_tag[other])
      end
    end

    for (genvar t = 0; t < NumTags; t++) begin : g_placed
      `GRT_FORMAL_CHECK(l_placed, placed[t])
    end

    // Committed sharer counts follow the committed map
    grt_formal_refs_t [NumTags-1:0] committed_refs;

    always_comb begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        committed_refs[t] = '0;
        for (int unsigned r = FirstIndex; r < ArchRegs; r++) begin
          committed_refs[t] += grt_formal_refs_t'(committed_q[d][r] == grt_tag_t'(t));
        end
      end
    end

    for (genvar t = 0; t < NumTags; t++) begin : g_count
      `GRT_FORMAL_CHECK(
          l_shared_count,
          table_count[t] == ((committed_refs[t] == '0) ? '0 : committed_refs[t] - 1'b1))
      `GRT_FORMAL_CHECK(l_sharer_limit, sharers[t] <= grt_formal_refs_t'(SharerLimit))
    end

    // Table entries hold distinct tags with nonzero counts
    for (genvar e = 0; e < SharedEntries; e++) begin : g_shared
      `GRT_FORMAL_CHECK(l_shared_entry, !shared_valid[e] || shared_entries[e][1:0] != '0)
      for (genvar other = e + 1; other < SharedEntries; other++) begin : g_other
        `GRT_FORMAL_CHECK(l_shared_once,
                          !(shared_valid[e] && shared_valid[other])
            || shared_entries[e][TagBits+1:2] != shared_entries[other][TagBits+1:2])
      end
    end

    `GRT_FORMAL_CHECK(l_queue_length, (queue_tail - queue_head) <= (QueueBits + 1)'(ElimQueueDepth))

    // Each freed tag is pushed once
    for (genvar k = 0; k < RetireWidth; k++) begin : g_push
      for (genvar later = k + 1; later < RetireWidth; later++) begin : g_later
        `GRT_FORMAL_CHECK(l_pushed_once,
                          !(release_mask[k] && release_mask[later])
            || u_grt_rename.u_grt_retire.release_tag_r2[k]
            != u_grt_rename.u_grt_retire.release_tag_r2[later])
      end
    end

    // Old tags and shared roots of the micro-ops in flight
    // An eliminated move shares a tag that another register names before it.
    for (genvar j = 0; j < FlightDepth; j++) begin : g_root
      logic writes;
      logic [ArchRegs-1:0] names;

      assign writes = flight_valid[j] && flight[j].dest.valid
          && flight[j].dest.domain == grt_domain_e'(d);

      always_comb begin
        names = '0;
        for (int unsigned r = FirstIndex; r < ArchRegs; r++) begin
          names[r] = after_map[d][j][r] == flight[j].dest.tag
              && flight[j].dest.index[IndexBits-1:0] != IndexBits'(r);
        end
      end

      `GRT_FORMAL_CHECK(
          l_alloc_unmapped,
          !(writes && !flight[j].eliminated) || committed_refs[flight[j].dest.tag] == '0)
      for (genvar later = j + 1; later < FlightDepth; later++) begin : g_later
        `GRT_FORMAL_CHECK(l_alloc_once,
                          !(writes && !flight[j].eliminated && flight_valid[later]
            && flight[later].dest.valid && flight[later].dest.domain == grt_domain_e'(d)
            && !flight[later].eliminated) || flight[later].dest.tag != flight[j].dest.tag)
      end
      `GRT_FORMAL_CHECK(
          l_old_tag,
          !writes || flight[j].dest.old_tag == after_map[d][j][flight[j].dest.index[IndexBits-1:0]])
      `GRT_FORMAL_CHECK(l_shared_root, !(writes && flight[j].eliminated) || names != '0)
    end

    // Group in S2 against the speculative map
    grt_steer_slot_t [DecodeWidth-1:0] stage2_slot;
    grt_lookup_t [MapReadPorts-1:0] stage2_lookup;
    logic [DecodeWidth-1:0] stage2_writes;
    logic [DecodeWidth-1:0] stage2_candidate;
    grt_tag_t [DecodeWidth:0][ArchRegs-1:0] stage2_map;

    assign stage2_slot   = u_grt_rename.rename_group_s2_q.slot;
    assign stage2_lookup = u_grt_rename.rename_group_s2_q.lookup[d];

    // Apply the S2 slots in order to the speculative map
    always_comb begin
      for (int unsigned i = 0; i < DecodeWidth; i++) begin
        stage2_writes[i] = u_grt_rename.rename_valid_s2_q && stage2_slot[i].valid
            && stage2_slot[i].dest_valid && stage2_slot[i].dest_domain == grt_domain_e'(d);
        stage2_candidate[i] = u_grt_rename.rename_valid_s2_q && stage2_slot[i].valid
            && stage2_slot[i].move && stage2_slot[i].dest_domain == grt_domain_e'(d);
      end
    end

    always_comb begin
      grt_tag_t [ArchRegs-1:0] map;
      map = unit_speculative[d];
      for (int unsigned i = 0; i < DecodeWidth; i++) begin
        stage2_map[i] = map;
        if (stage2_writes[i]) begin
          map[stage2_slot[i].dest_index[IndexBits-1:0]] = u_grt_rename.rename_tag_s2[d][i];
        end
      end
      stage2_map[DecodeWidth] = map;
    end

    for (genvar i = 0; i < DecodeWidth; i++) begin : g_stage2
      logic later_same;
      logic earlier_same;
      grt_slot_t earlier_slot;
      logic root_valid;
      logic direct;
      logic producer_ok;
      logic chained;
      logic [DecodeWidth-1:0] rewritten;
      grt_lookup_t root;
      grt_port_t root_port;

      always_comb begin
        later_same = 1'b0;
        for (int unsigned j = i + 1; j < DecodeWidth; j++) begin
          later_same |= stage2_writes[j] && stage2_slot[j].dest_index == stage2_slot[i].dest_index;
        end
      end

      // Find the youngest earlier slot with the same destination
      always_comb begin
        earlier_same = 1'b0;
        earlier_slot = '0;
        for (int unsigned j = 0; j < i; j++) begin
          if (stage2_writes[j] && stage2_slot[j].dest_index == stage2_slot[i].dest_index) begin
            earlier_same = 1'b1;
            earlier_slot = grt_slot_t'(j);
          end
        end
      end

      `GRT_FORMAL_CHECK(l_stage2_dest,
                        !stage2_writes[i] || (stage2_slot[i].dest_index < ArchRegs
          && (d != GRT_DOMAIN_INT || stage2_slot[i].dest_index != '0)
          && (!stage2_slot[i].dest_bypass.group_hit
              || stage2_slot[i].dest_bypass.group_slot < grt_slot_t'(DecodeWidth))
          && (!stage2_slot[i].dest_bypass.departed_hit
              || stage2_slot[i].dest_bypass.departed_slot < grt_slot_t'(DecodeWidth))))
      `GRT_FORMAL_CHECK(l_stage2_old_tag,
                        !stage2_writes[i] || u_grt_rename.map_rename_old_tag_s2[d][i]
          == stage2_map[i][stage2_slot[i].dest_index[IndexBits-1:0]])
      `GRT_FORMAL_CHECK(l_stage2_map_write,
                        !stage2_writes[i] || stage2_slot[i].map_write == !later_same)
      `GRT_FORMAL_CHECK(l_stage2_dest_bypass,
                        !stage2_writes[i]
          || (stage2_slot[i].dest_bypass.group_hit == earlier_same
              && (!earlier_same || stage2_slot[i].dest_bypass.group_slot == earlier_slot)))

      // Find the root lookup of a move candidate, and an earlier candidate on the same root
      // A later candidate on the same root can only be eliminated along with the earlier one, so
      // its root stays named by that candidate's destination when the root register is rewritten.
      assign root_port = stage2_slot[i].root_port;

      always_comb begin
        root = '0;
        root_valid = 1'b0;
        for (int unsigned p = 0; p < MapReadPorts; p++) begin
          if (root_port == grt_port_t'(p)) begin
            root = stage2_lookup[p];
            root_valid = stage2_lookup[p].valid;
          end
        end
      end

      always_comb begin
        producer_ok = 1'b0;
        for (int unsigned s = 0; s < DecodeWidth; s++) begin
          producer_ok |= s < i && root.bypass.group_slot == grt_slot_t'(s) && !stage2_slot[s].move;
        end
      end

      always_comb begin
        direct = root.index != stage2_slot[i].dest_index;
        for (int unsigned q = 0; q < i; q++) begin
          if (!root.bypass.group_hit || root.bypass.group_slot < grt_slot_t'(q)) begin
            direct &= !(stage2_writes[q] && stage2_slot[q].dest_index == root.index);
          end
        end
      end

      always_comb begin
        chained = 1'b0;
        for (int unsigned earlier = 0; earlier < DecodeWidth; earlier++) begin
          rewritten[earlier] = 1'b0;
          for (int unsigned q = 0; q < DecodeWidth; q++) begin
            rewritten[earlier] |= earlier < q && q < i && stage2_writes[q]
                && stage2_slot[q].dest_index == stage2_slot[earlier].dest_index;
          end
          chained |= earlier < i && stage2_candidate[earlier]
              && stage2_slot[earlier].root_port == root_port && !rewritten[earlier]
              && stage2_slot[earlier].dest_index != stage2_slot[i].dest_index;
        end
      end

      `GRT_FORMAL_CHECK(
          l_root_lookup,
          !stage2_candidate[i] || (root_valid && (!root.bypass.group_hit || producer_ok)))
      `GRT_FORMAL_CHECK(l_root_value, !stage2_candidate[i] || chained || direct)
    end

    // Lookups of S2 against the group and the speculative map
    for (genvar p = 0; p < MapReadPorts; p++) begin : g_lookup
      logic live;
      logic producer_ok;

      assign live = u_grt_rename.rename_valid_s2_q && stage2_lookup[p].valid;

      always_comb begin
        producer_ok = 1'b0;
        for (int unsigned s = 0; s < DecodeWidth; s++) begin
          producer_ok |= stage2_lookup[p].bypass.group_slot == grt_slot_t'(s) && stage2_writes[s]
              && stage2_slot[s].dest_index == stage2_lookup[p].index;
        end
      end

      `GRT_FORMAL_CHECK(l_lookup_index,
                        !live || (stage2_lookup[p].index < ArchRegs
          && (d != GRT_DOMAIN_INT || stage2_lookup[p].index != '0)
          && (!stage2_lookup[p].bypass.departed_hit
              || stage2_lookup[p].bypass.departed_slot < grt_slot_t'(DecodeWidth))))
      `GRT_FORMAL_CHECK(l_lookup_group, !(live && stage2_lookup[p].bypass.group_hit) || producer_ok)
      `GRT_FORMAL_CHECK(l_lookup_held,
                        !(live && !stage2_lookup[p].bypass.group_hit)
          || u_grt_rename.map_rename_src_tag_s2[d][p]
          == stage2_map[0][stage2_lookup[p].index[IndexBits-1:0]])
    end
`endif

`ifdef GRT_FORMAL_TAG_STATE
    // Every tag is free, mapped or awaiting release, and once only
    for (genvar t = 0; t < NumTags; t++) begin : g_tag
      logic free_hit;
      logic free_twice;

      // Find the tag at one free position, or at two
      always_comb begin
        free_hit   = 1'b0;
        free_twice = 1'b0;
        for (int unsigned p = 0; p < NumTags; p++) begin
          free_twice |= free_hit && free_live[p] && free_tag[p] == grt_tag_t'(t);
          free_hit |= free_live[p] && free_tag[p] == grt_tag_t'(t);
        end
      end

      `GRT_FORMAL_CHECK(a_tag_state,
                        !free_twice && 2'(free_hit) + 2'(mapped[t]) + 2'(awaiting[t]) == 2'd1)
      `GRT_FORMAL_CHECK(a_tag_sharers, sharers[t] == (mapped[t] ? refs[d][t] - 1'b1 : '0))
    end

    // The speculative map names mapped tags only
    for (genvar r = FirstReg[d]; r < ArchRegs; r++) begin : g_speculative
      `GRT_FORMAL_CHECK(a_speculative_mapped, mapped[unit_speculative[d][r]])
    end
`endif

`ifdef GRT_FORMAL_TAG_ALLOC
    // Allocate only tags that are neither mapped nor awaiting release, and each once
    for (genvar i = 0; i < DecodeWidth; i++) begin : g_slot
      logic allocates;
      grt_tag_t tag;
      logic repeated;

      assign allocates = rename_dispatch_advance_s2 && u_grt_rename.rename_uop_s2[i].valid
          && u_grt_rename.rename_uop_s2[i].dest.valid
          && (u_grt_rename.rename_uop_s2[i].dest.domain == grt_domain_e'(d))
          && !u_grt_rename.rename_uop_s2[i].eliminated;
      assign tag = u_grt_rename.rename_uop_s2[i].dest.tag;

      always_comb begin
        repeated = 1'b0;
        for (int j = 0; j < i; j++) begin
          repeated |= u_grt_rename.rename_uop_s2[j].valid
              && u_grt_rename.rename_uop_s2[j].dest.valid
              && (u_grt_rename.rename_uop_s2[j].dest.domain == grt_domain_e'(d))
              && !u_grt_rename.rename_uop_s2[j].eliminated
              && (u_grt_rename.rename_uop_s2[j].dest.tag == tag);
        end
      end

      `GRT_FORMAL_CHECK(a_alloc_not_live,
                        !allocates || (refs[d][tag] == '0 && !awaiting_q[d][tag] && !repeated))
    end
`endif

`ifdef GRT_FORMAL_MAP_RECOVERY
    // Replay the surviving micro-ops onto the committed map
    grt_tag_t [ArchRegs-1:0] expected;

    always_comb begin
      expected = committed_q[d];
      for (int unsigned k = 0; k < RetireWidth; k++) begin
        if (retired_valid_r1_q[k] && retired_r1_q[k].dest.valid
            && retired_r1_q[k].dest.domain == grt_domain_e'(d)) begin
          expected[retired_r1_q[k].dest.index[IndexBits-1:0]] = retired_r1_q[k].dest.tag;
        end
      end
      for (int unsigned e = 0; e < RobDepth; e++) begin
        if (grt_formal_index_t'(e) < rob_count_q && rob_q[e].entry.dest.valid
            && rob_q[e].entry.dest.domain == grt_domain_e'(d)) begin
          expected[rob_q[e].entry.dest.index[IndexBits-1:0]] = rob_q[e].entry.dest.tag;
        end
      end
      for (int unsigned i = 0; i < DecodeWidth; i++) begin
        if (rename_dispatch_uop_s3[i].valid && rename_dispatch_uop_s3[i].dest.valid
            && rename_dispatch_uop_s3[i].dest.domain == grt_domain_e'(d)) begin
          expected[rename_dispatch_uop_s3[i].dest.index[IndexBits-1:0]] =
              rename_dispatch_uop_s3[i].dest.tag;
        end
      end
    end

    for (genvar r = FirstReg[d]; r < ArchRegs; r++) begin : g_recovered
      `GRT_FORMAL_CHECK(a_committed_map, unit_committed[d][r] == committed_q[d][r])
      `GRT_FORMAL_CHECK(a_recovered_map, !settled_q || unit_speculative[d][r] == expected[r])
    end
`endif
  end


`ifdef GRT_FORMAL_LEMMAS
  // Checkpoints are held by the live branches in flight, and ordered as they are
  logic [NumCheckpoints-1:0] held;

  always_comb begin
    held = '0;
    for (int unsigned j = 0; j < FlightDepth; j++) begin
      if (flight_holds[j]) begin
        held[flight[j].checkpoint] = 1'b1;
      end
    end
  end

  `GRT_FORMAL_CHECK(l_held, u_grt_rename.u_grt_recover.checkpoint_valid_q == held)
  `GRT_FORMAL_CHECK(l_free_checkpoints,
                    u_grt_rename.recover_steer_free_s1 == grt_checkpoint_count_t'($countones
                    (~u_grt_rename.u_grt_recover.checkpoint_valid_q)))

  // A checkpoint held by a branch is never carried by a younger micro-op
  for (genvar j = 0; j < FlightDepth; j++) begin : g_checkpoint
    `GRT_FORMAL_CHECK(l_checkpoint_range,
                      !(flight_valid[j] && flight[j].checkpoint_valid)
        || flight[j].checkpoint < grt_checkpoint_t'(NumCheckpoints))
    for (genvar later = j + 1; later < FlightDepth; later++) begin : g_later
      `GRT_FORMAL_CHECK(l_checkpoint_younger,
                        !(flight_holds[j] && flight_valid[later]
          && flight[later].checkpoint_valid) || flight[later].checkpoint != flight[j].checkpoint)
    end
  end

  for (genvar j = 0; j < FlightDepth; j++) begin : g_age
    for (genvar later = j + 1; later < FlightDepth; later++) begin : g_later
      `GRT_FORMAL_CHECK(l_age,
                        !(flight_holds[j] && flight_holds[later])
            || u_grt_rename.u_grt_recover.older[flight[later].checkpoint][flight[j].checkpoint])
    end
  end

  // Buffer bounds and entries
  `GRT_FORMAL_CHECK(l_rob_count,
                    rob_live_q <= rob_count_q && rob_count_q <= grt_formal_index_t'(RobDepth))
  `GRT_FORMAL_CHECK(l_rob_room, 5'(rob_count_q) + 5'(presented_count) <= 5'(RobDepth))
  `GRT_FORMAL_CHECK(l_squashed, walking_q || flush_r1_q || flush_r2_q || rob_live_q == rob_count_q)
  `GRT_FORMAL_CHECK(
      l_flushing,
      !(flush_r1_q || flush_r2_q) || (rob_live_q == '0 && !walking_q && !(flush_r1_q && flush_r2_q)))
  `GRT_FORMAL_CHECK(l_flush_retired, !flush_r2_q || retired_valid_r1_q == '0)

  for (genvar e = 0; e < RobDepth; e++) begin : g_rob
    `GRT_FORMAL_CHECK(l_rob_empty, grt_formal_index_t'(e) < rob_count_q || rob_q[e] == '0)
    `GRT_FORMAL_CHECK(l_rob_entry,
                      grt_formal_index_t'(e) >= rob_count_q
        || (rob_q[e].entry.valid && (!rob_q[e].entry.checkpoint_valid || rob_q[e].branch)
            && (!rob_q[e].resolved || rob_q[e].branch)))
  end

  // Destinations in flight name a renamed register
  for (genvar j = 0; j < FlightDepth; j++) begin : g_flight_dest
    `GRT_FORMAL_CHECK(l_flight_dest,
                      !(flight_valid[j] && flight[j].dest.valid)
        || (flight[j].dest.domain inside {GRT_DOMAIN_INT, GRT_DOMAIN_FP}
            && flight[j].dest.index < ArchRegs
            && (flight[j].dest.domain != GRT_DOMAIN_INT || flight[j].dest.index != '0)))
    `GRT_FORMAL_CHECK(l_flight_elim,
                      !(flight_valid[j] && flight[j].eliminated) || flight[j].dest.valid)
  end

  // S2 and S3 match the shadows of the harness
  for (genvar i = 0; i < DecodeWidth; i++) begin : g_shadow
    grt_steer_slot_t slot;
    assign slot = u_grt_rename.rename_group_s2_q.slot[i];

    `GRT_FORMAL_CHECK(l_stage2_slot,
                      stage2_slots_q[i] == (u_grt_rename.rename_valid_s2_q && slot.valid))
    `GRT_FORMAL_CHECK(l_stage2_branch, stage2_branch_q[i] == (stage2_slots_q[i] && slot.checkpoint))
    `GRT_FORMAL_CHECK(l_stage2_domain,
                      !stage2_slots_q[i] || slot.dest_domain inside {GRT_DOMAIN_INT, GRT_DOMAIN_FP})
    `GRT_FORMAL_CHECK(l_stage2_move, !(stage2_slots_q[i] && slot.move) || slot.dest_valid)
    `GRT_FORMAL_CHECK(l_stage3_branch,
                      !(rename_dispatch_uop_s3[i].valid
        && rename_dispatch_uop_s3[i].checkpoint_valid) || stage3_branch_q[i])
  end

  // A held decode group keeps its shape
  `GRT_FORMAL_CHECK(l_decode_held, !decode_hold_q || shape_group(decode_held_q) == decode_held_q)

  // Slots taken from a split group are a prefix of the held group, short of all of it
  logic [DecodeWidth-1:0] held_valid;

  always_comb begin
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      held_valid[i] = decode_held_q[i].valid;
    end
  end

  `GRT_FORMAL_CHECK(
      l_taken,
      u_grt_rename.rename_taken_s1_q == '0 || (decode_hold_q && (u_grt_rename.rename_taken_s1_q & ~held_valid) == '0 && u_grt_rename.rename_taken_s1_q != held_valid && ((u_grt_rename.rename_taken_s1_q + 1'b1) & u_grt_rename.rename_taken_s1_q) == '0))

  // S2 holds one run of slots
  for (genvar i = 1; i + 1 < DecodeWidth; i++) begin : g_run
    `GRT_FORMAL_CHECK(
        l_stage2_run,
        stage2_slots_q[i] || stage2_slots_q[i-1:0] == '0 || stage2_slots_q[DecodeWidth-1:i+1] == '0)
  end

  // S2 is empty while a recovery holds decode, and the free lists reload only then
  `GRT_FORMAL_CHECK(l_stage2_quiet,
                    !u_grt_rename.rename_valid_s2_q || !(walking_q || flush_r1_q || flush_r2_q))
  `GRT_FORMAL_CHECK(l_stage3_quiet,
                    !u_grt_rename.rename_valid_s3_q || !(walking_q || flush_r1_q || flush_r2_q))
  `GRT_FORMAL_CHECK(
      l_reload,
      !u_grt_rename.rename_valid_s2_q || !(u_grt_rename.g_domain[GRT_DOMAIN_INT].u_grt_free.reload_q || u_grt_rename.g_domain[GRT_DOMAIN_FP].u_grt_free.reload_q))

  // Recovery sequencing matches the harness
  `GRT_FORMAL_CHECK(l_walking, u_grt_rename.u_grt_recover.walking_q == walking_q)
  `GRT_FORMAL_CHECK(l_flush_r1, u_grt_rename.u_grt_recover.flush_r1_q == flush_r1_q)
  `GRT_FORMAL_CHECK(l_flush_r2, u_grt_rename.u_grt_recover.flush_r2_q == flush_r2_q)

  // S2 holds the slots the harness saw taken
  `GRT_FORMAL_CHECK(l_stage2, u_grt_rename.rename_valid_s2_q == (stage2_slots_q != '0))

  // First retirement stage holds the retired destinations
  for (genvar k = 0; k < RetireWidth; k++) begin : g_retired
    `GRT_FORMAL_CHECK(l_retired,
                      u_grt_rename.u_grt_retire.entry_valid_r1[k]
          == (retired_valid_r1_q[k] && retired_r1_q[k].dest.valid))
    `GRT_FORMAL_CHECK(l_retired_entry,
                      !u_grt_rename.u_grt_retire.entry_valid_r1[k]
          || (u_grt_rename.u_grt_retire.entry_r1[k].tag == retired_r1_q[k].dest.tag
              && u_grt_rename.u_grt_retire.entry_r1[k].old_tag == retired_r1_q[k].dest.old_tag
              && u_grt_rename.u_grt_retire.entry_r1[k].index == retired_r1_q[k].dest.index
              && u_grt_rename.u_grt_retire.entry_r1[k].eliminated == retired_r1_q[k].eliminated
              && u_grt_rename.u_grt_retire.entry_r1[k].domain == retired_r1_q[k].dest.domain[0]))
  end
`endif

  // Mark a walk of every entry behind a branch at the head of a full buffer
  logic full_walk_q;
  logic walk_ended_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_ended_q <= 1'b0;
    end else begin
      walk_ended_q <= beat_applied && rob_rename_walk_done_wk && !event_walk;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_walk_q <= 1'b0;
    end else if (event_walk) begin
      full_walk_q <= rob_count_q == grt_formal_index_t'(RobDepth) && retire_count == '0
          && choice.redirect_index == '0 && !walking_q;
    end
  end

`ifdef GRT_FORMAL_WALK_LATE
  // Claim that no walk after a full window ever ends
  // A trace that breaks this claim shows the walk reachable, and a proof of it up to a depth shows
  // the walk unreachable before that depth.
  always_comb if (rst_ni) a_full_walk_late : assert (!(walk_ended_q && full_walk_q));
`endif

`ifdef GRT_FORMAL_ANY_STATE
  // Start from any state with reset released
  // The checks of the last group follow within one cycle from the groups before, so a single
  // cycle from an unconstrained state proves them.
  always_comb assume (rst_ni);
`elsif FORMAL
  // Hold reset in the first cycle only
  logic formal_first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    formal_first_q <= 1'b0;
  end

  always_comb begin
    if (formal_first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end
`endif

endmodule
