// Formal harness of the issue scheduler

// Check a property every cycle out of reset
// Yosys takes an immediate assertion, and simulation runs the same expression as concurrent SVA.
`ifdef FORMAL
`define GRT_SCHED_CHECK(label, expr) \
  always_comb if (rst_ni) label : assert (expr);
`else
`define GRT_SCHED_CHECK(label, expr) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (expr));
`endif

module grt_sched_formal_harness
  import grt_sched_pkg::*;
  import grt_sched_formal_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input grt_sched_choice_t choice_i
);

  localparam int unsigned SkidGroups = 3;
  localparam int unsigned SkidCountBits = $clog2(SkidGroups + 1);
  localparam int unsigned CountBits = 6;
  localparam int unsigned WaitBits = $clog2(QueueEntries + 1);
  localparam int unsigned LoadStages = 3;
  localparam int unsigned RobWindow = 128;

  typedef logic [CountBits-1:0] count_t;
  typedef logic [NumDomains-1:0][FormalTags-1:0] tag_mask_t;

  // Widen a harness tag to the block's tag width
  function automatic grt_sched_tag_t full_tag(formal_tag_t tag);
    return grt_sched_tag_t'(tag);
  endfunction

  // Ports of the block
  logic                                               dispatch_sched_valid_dp;
  grt_sched_uop_t    [DispatchWidth-1:0]              dispatch_sched_uop_dp;
  logic                                               sched_dispatch_ready_dp;
  grt_sched_issue_t  [     NumPorts-1:0]              sched_exec_issue_is;
  grt_load_status_t  [ NumLoadPorts-1:0]              load_sched_status_ls;
  grt_fill_t         [    FillPorts-1:0]              mem_sched_fill_ls;
  grt_spec_t                                          sched_exec_cancel_cm;
  grt_spec_t                                          sched_exec_confirm_cm;
  grt_rob_ref_t      [  NumDividers-1:0]              exec_sched_notice_ex;
  grt_rob_ref_t                                       branch_sched_redirect_ex;
  grt_rob_ref_t                                       rob_sched_flush_rt;
  grt_sched_wakeup_t [   NumDomains-1:0][WbPorts-1:0] sched_rename_wakeup_dl;
  grt_entry_count_t  [    NumQueues-1:0]              sched_status_free_qw;

  grt_sched u_grt_sched (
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

  grt_squash_t squash_ex;
  assign squash_ex.redirect = branch_sched_redirect_ex;
  assign squash_ex.flush = rob_sched_flush_rt;

  logic squash_any;
  assign squash_any = branch_sched_redirect_ex.valid || rob_sched_flush_rt.valid;

  // ---------------------------------------------------------------------------
  // Harness state

  // Reorder buffer: next index and the micro-ops handed over since reset
  grt_rob_t                                    rob_next_q;
  logic       [    BackBits:0]                 rob_window_q;
  logic                                        ready_q;

  // Rename view of every harness tag
  tag_state_e [NumDomains-1:0][FormalTags-1:0] tag_state_q;
  logic       [NumDomains-1:0][FormalTags-1:0] tag_cool_q;
  grt_rob_t   [NumDomains-1:0][FormalTags-1:0] tag_owner_q;

  // Reorder-buffer window
  // Dispatch holds while a micro-op in the skid buffer or a queue, or the watched one before it
  // retires, lies more than RobWindow - DispatchWidth indices back. The reorder buffer would stall
  // there too, and without the rule an index could come round again while its micro-op waits.
  logic rob_room;

  // ---------------------------------------------------------------------------
  // Dispatch
  // Every slot is formed from the choice and kept only where the neighbours' rules allow it.

  tag_mask_t                                   dispatch_alloc_dp;
  grt_rob_t                                    dispatch_rob_end_dp;
  logic       [           2:0]                 dispatch_count_dp;
  logic                                        dispatch_accept_dp;

  assign dispatch_sched_valid_dp = choice_i.dispatch_valid && ready_q && rob_room;
  assign dispatch_accept_dp = dispatch_sched_valid_dp && !squash_any;

  always_comb begin
    grt_rob_t  rob;
    tag_mask_t alloc;
    rob   = rob_next_q;
    alloc = '0;
    for (int unsigned slot = 0; slot < DispatchWidth; slot++) begin
      choice_slot_t      picked;
      grt_sched_class_e  op_class;
      grt_sched_domain_e dest_domain;
      logic              has_result;
      logic              dest_free;
      picked = choice_i.slot[slot];
      op_class = (picked.op_class < 4'(NumClasses)) ? grt_sched_class_e'(picked.op_class) :
          GRT_CLASS_ALU;
      dest_domain = result_domain(op_class, picked.dest_fp);
      has_result = op_class != GRT_CLASS_STORE;
      dest_free = tag_state_q[dest_domain][picked.dest_tag] == TAG_FREE
          && !alloc[dest_domain][picked.dest_tag];

      dispatch_sched_uop_dp[slot] = '0;
      dispatch_sched_uop_dp[slot].valid = picked.valid && picked.op_class < 4'(NumClasses);
      dispatch_sched_uop_dp[slot].rob = rob;
      dispatch_sched_uop_dp[slot].op_class = op_class;

      // Sources name a tag in flight or a ready tag, and in-group producers are not ready
      for (int unsigned source = 0; source < NumSources; source++) begin
        grt_sched_domain_e domain;
        formal_tag_t       tag;
        logic              in_group;
        tag_state_e        state;
        domain = source_domain(op_class, source, picked.data_fp);
        tag = picked.src[source].tag;
        in_group = alloc[domain][tag];
        state = tag_state_q[domain][tag];
        dispatch_sched_uop_dp[slot].src[source].valid = picked.src[source].valid && class_source(
            op_class, source) && (in_group || state == TAG_PENDING || state == TAG_READY);
        dispatch_sched_uop_dp[slot].src[source].domain = domain;
        dispatch_sched_uop_dp[slot].src[source].tag = full_tag(tag);
        dispatch_sched_uop_dp[slot].src[source].ready = !in_group && state == TAG_READY;
      end

      // Destinations take a free tag
      dispatch_sched_uop_dp[slot].dest.valid = picked.dest_valid && has_result && dest_free;
      dispatch_sched_uop_dp[slot].dest.domain = dest_domain;
      dispatch_sched_uop_dp[slot].dest.tag = full_tag(picked.dest_tag);

      if (dispatch_sched_uop_dp[slot].valid) begin
        rob = rob + 1'b1;
        if (dispatch_sched_uop_dp[slot].dest.valid) begin
          alloc[dest_domain][picked.dest_tag] = 1'b1;
        end
      end
    end
    dispatch_alloc_dp   = alloc;
    dispatch_rob_end_dp = rob;
    dispatch_count_dp   = 3'(rob - rob_next_q);
  end

  // ---------------------------------------------------------------------------
  // Redirect and flush
  // Each names a micro-op handed over earlier and not dropped, counted back from the newest one.

  always_comb begin
    branch_sched_redirect_ex.valid = choice_i.redirect_valid
        && ({1'b0, choice_i.redirect_back} < rob_window_q);
    branch_sched_redirect_ex.rob = rob_next_q - grt_rob_t'(choice_i.redirect_back) - 1'b1;
    rob_sched_flush_rt.valid = choice_i.flush_valid && ({1'b0, choice_i.flush_back} < rob_window_q);
    rob_sched_flush_rt.rob = rob_next_q - grt_rob_t'(choice_i.flush_back) - 1'b1;
  end

  // Rewind the reorder buffer to the oldest squash point
  grt_rob_t              rob_next_d;
  logic     [BackBits:0] rob_window_d;

  always_comb begin
    logic [  BackBits:0] back;
    logic [BackBits+3:0] window;
    back   = '0;
    window = '0;
    if (branch_sched_redirect_ex.valid) begin
      back = {1'b0, choice_i.redirect_back};
    end
    if (rob_sched_flush_rt.valid && {1'b0, choice_i.flush_back} + 1'b1 > back) begin
      back = {1'b0, choice_i.flush_back} + 1'b1;
    end
    rob_next_d   = rob_next_q - grt_rob_t'(back);
    rob_window_d = rob_window_q - back;
    if (dispatch_accept_dp) begin
      rob_next_d = dispatch_rob_end_dp;
      window = (BackBits + 4)'(rob_window_q) + (BackBits + 4)'(dispatch_count_dp);
      rob_window_d = (window > (BackBits + 4)'({(BackBits + 1) {1'b1}})) ? '1 : (BackBits + 1)'(window);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_next_q   <= '0;
      rob_window_q <= '0;
      ready_q      <= 1'b0;
    end else begin
      rob_next_q   <= rob_next_d;
      rob_window_q <= rob_window_d;
      ready_q      <= sched_dispatch_ready_dp;
    end
  end

  // ---------------------------------------------------------------------------
  // Tags
  // A tag is pending from its allocation until its confirmed wakeup. It cools for three cycles
  // after its retirement or the squash of its owner before it can be allocated again.

  logic [NumDomains-1:0][FormalTags-1:0] tag_woken_dl;

  always_comb begin
    tag_woken_dl = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned w = 0; w < WbPorts; w++) begin
        for (int unsigned t = 0; t < FormalTags; t++) begin
          tag_woken_dl[d][t] |= sched_rename_wakeup_dl[d][w].valid
              && sched_rename_wakeup_dl[d][w].tag == full_tag(formal_tag_t'(t));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_state_q <= {NumDomains * FormalTags{TAG_FREE}};
      tag_cool_q  <= '0;
    end else begin
      for (int unsigned d = 0; d < NumDomains; d++) begin
        for (int unsigned t = 0; t < FormalTags; t++) begin
          if (tag_state_q[d][t] inside {TAG_PENDING, TAG_READY} && squashed(
                  tag_owner_q[d][t], squash_ex
              )) begin
            tag_state_q[d][t] <= TAG_COOL;
            tag_cool_q[d][t]  <= 1'b0;
          end else if (tag_state_q[d][t] == TAG_PENDING && tag_woken_dl[d][t]) begin
            tag_state_q[d][t] <= TAG_READY;
          end else if (tag_state_q[d][t] == TAG_READY && choice_i.retire_valid[d]
                       && choice_i.retire_tag[d] == formal_tag_t'(t)) begin
            tag_state_q[d][t] <= TAG_COOL;
            tag_cool_q[d][t]  <= 1'b0;
          end else if (tag_state_q[d][t] == TAG_COOL) begin
            tag_cool_q[d][t] <= 1'b1;
            if (tag_cool_q[d][t]) begin
              tag_state_q[d][t] <= TAG_FREE;
            end
          end
          if (dispatch_accept_dp && dispatch_alloc_dp[d][t]) begin
            tag_state_q[d][t] <= TAG_PENDING;
          end
        end
      end
    end
  end

  // Owners of newly allocated tags
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < DispatchWidth; slot++) begin
      grt_sched_uop_t uop;
      uop = dispatch_sched_uop_dp[slot];
      if (dispatch_accept_dp && uop.valid && uop.dest.valid) begin
        tag_owner_q[uop.dest.domain][formal_tag_t'(uop.dest.tag)] <= uop.rob;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Load pipe
  // A load on the issue output in X+1 gets its status in X+4 unless a mask drops it. A load that a
  // squash dropped may still get one, which the block ignores.

  logic      [NumLoadPorts-1:0][LoadStages-1:0] load_valid_q;
  logic      [NumLoadPorts-1:0][LoadStages-1:0] load_dropped_q;
  grt_rob_t  [NumLoadPorts-1:0][LoadStages-1:0] load_rob_q;
  grt_spec_t [NumLoadPorts-1:0][LoadStages-1:0] load_spec_q;
  logic      [NumLoadPorts-1:0]                 load_status_hit;
  grt_rob_t  [NumLoadPorts-1:0]                 load_status_rob;

  always_comb begin
    for (int unsigned p = 0; p < NumLoadPorts; p++) begin
      logic           live;
      logic           dropped;
      choice_status_t picked;
      picked = choice_i.status[p];
      live = load_valid_q[p][LoadStages-1]
          && !(|(load_spec_q[p][LoadStages-1] & sched_exec_cancel_cm));
      dropped = load_dropped_q[p][LoadStages-1] || squashed(load_rob_q[p][LoadStages-1], squash_ex);
      load_sched_status_ls[p].valid = live && (!dropped || picked.send_dropped);
      load_sched_status_ls[p].kind = (picked.kind == 2'd3) ? GRT_LOAD_RETRY :
          grt_load_kind_e'(picked.kind);
      load_sched_status_ls[p].fill_id = picked.fill_id;
      load_status_hit[p] = load_sched_status_ls[p].valid
          && load_sched_status_ls[p].kind == GRT_LOAD_HIT;
      load_status_rob[p] = load_rob_q[p][LoadStages-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumLoadPorts; p++) begin
        load_valid_q[p][0] <= sched_exec_issue_is[GRT_PORT_M0+p].valid
            && sched_exec_issue_is[GRT_PORT_M0+p].op_class == GRT_CLASS_LOAD
            && !(|(sched_exec_issue_is[GRT_PORT_M0+p].spec & sched_exec_cancel_cm));
        for (int unsigned k = 1; k < LoadStages; k++) begin
          load_valid_q[p][k] <= load_valid_q[p][k-1]
              && !(|(load_spec_q[p][k-1] & sched_exec_cancel_cm));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NumLoadPorts; p++) begin
      grt_sched_issue_t issue;
      issue = sched_exec_issue_is[GRT_PORT_M0+p];
      load_rob_q[p][0] <= issue.rob;
      load_spec_q[p][0] <= issue.spec & ~sched_exec_confirm_cm;
      load_dropped_q[p][0] <= squashed(issue.rob, squash_ex);
      for (int unsigned k = 1; k < LoadStages; k++) begin
        load_rob_q[p][k] <= load_rob_q[p][k-1];
        load_spec_q[p][k] <= load_spec_q[p][k-1] & ~sched_exec_confirm_cm;
        load_dropped_q[p][k] <= load_dropped_q[p][k-1] || squashed(load_rob_q[p][k-1], squash_ex);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fills
  // An identifier can be filled once a miss status has named it, in that cycle or later.

  logic [FillIds-1:0] fill_named_q;
  logic [FillIds-1:0] fill_named_now;

  always_comb begin
    fill_named_now = fill_named_q;
    for (int unsigned p = 0; p < NumLoadPorts; p++) begin
      if (load_sched_status_ls[p].valid && load_sched_status_ls[p].kind == GRT_LOAD_MISS) begin
        fill_named_now[load_sched_status_ls[p].fill_id] = 1'b1;
      end
    end
    for (int unsigned f = 0; f < FillPorts; f++) begin
      mem_sched_fill_ls[f].valid = choice_i.fill[f].valid && fill_named_now[choice_i.fill[f].fill_id];
      mem_sched_fill_ls[f].fill_id = choice_i.fill[f].fill_id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_named_q <= '0;
    end else begin
      fill_named_q <= fill_named_now;
      for (int unsigned f = 0; f < FillPorts; f++) begin
        if (mem_sched_fill_ls[f].valid) begin
          fill_named_q[mem_sched_fill_ls[f].fill_id] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Dividers
  // A divide on the issue output is held until its notice, which may come from the next cycle on.

  logic      [NumDividers-1:0] divide_valid_q;
  grt_rob_t  [NumDividers-1:0] divide_rob_q;
  grt_spec_t [NumDividers-1:0] divide_spec_q;
  logic      [NumDividers-1:0] divide_dest_q;
  logic      [NumDividers-1:0] divide_live;
  logic      [NumDividers-1:0] divide_issue;

  always_comb begin
    for (int unsigned i = 0; i < NumDividers; i++) begin
      divide_issue[i] = sched_exec_issue_is[DividerPort[i]].valid
          && sched_exec_issue_is[DividerPort[i]].op_class == DividerClass[i];
      divide_live[i] = divide_valid_q[i] && !(|(divide_spec_q[i] & sched_exec_cancel_cm))
          && !squashed(divide_rob_q[i], squash_ex);
      exec_sched_notice_ex[i].valid = divide_live[i] && choice_i.notice[i];
      exec_sched_notice_ex[i].rob = divide_rob_q[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      divide_valid_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumDividers; i++) begin
        divide_valid_q[i] <= divide_live[i] && !exec_sched_notice_ex[i].valid;
        if (divide_issue[i]) begin
          divide_valid_q[i] <= !(|(sched_exec_issue_is[DividerPort[i]].spec & sched_exec_cancel_cm))
              && !squashed(sched_exec_issue_is[DividerPort[i]].rob, squash_ex);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NumDividers; i++) begin
      divide_spec_q[i] <= divide_spec_q[i] & ~sched_exec_confirm_cm;
      if (divide_issue[i]) begin
        divide_rob_q[i]  <= sched_exec_issue_is[DividerPort[i]].rob;
        divide_spec_q[i] <= sched_exec_issue_is[DividerPort[i]].spec & ~sched_exec_confirm_cm;
        divide_dest_q[i] <= sched_exec_issue_is[DividerPort[i]].dest.valid;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Views of the block's state

  logic     [ NumQueues-1:0][ QueueEntries-1:0]                   queue_valid;
  grt_rob_t [ NumQueues-1:0][ QueueEntries-1:0]                   queue_rob;
  logic     [ NumQueues-1:0][ QueueEntries-1:0]                   queue_release;
  logic     [ NumQueues-1:0][ QueueEntries-1:0]                   queue_squash;
  logic     [ NumQueues-1:0][ QueueEntries-1:0]                   queue_request;
  logic     [ NumQueues-1:0][ QueueEntries-1:0]                   queue_grant;
  logic     [ NumQueues-1:0][ QueueEntries-1:0][QueueEntries-1:0] queue_older;
  logic     [ NumQueues-1:0][ QueueEntries-1:0]                   queue_write;
  logic     [SkidGroups-1:0][DispatchWidth-1:0]                   skid_valid;
  grt_rob_t [SkidGroups-1:0][DispatchWidth-1:0]                   skid_rob;

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue_view
    assign queue_valid[q]   = u_grt_sched.g_queue[q].u_grt_iq.entry_valid_q;
    assign queue_rob[q]     = u_grt_sched.g_queue[q].u_grt_iq.entry_rob;
    assign queue_release[q] = u_grt_sched.g_queue[q].u_grt_iq.entry_release;
    assign queue_squash[q]  = u_grt_sched.g_queue[q].u_grt_iq.entry_squash_ex;
    assign queue_request[q] = u_grt_sched.g_queue[q].u_grt_iq.entry_request_sl;
    assign queue_grant[q]   = u_grt_sched.g_queue[q].u_grt_iq.entry_grant_sl;
    assign queue_older[q]   = u_grt_sched.g_queue[q].u_grt_iq.entry_older_qw;
    assign queue_write[q]   = u_grt_sched.g_queue[q].u_grt_iq.entry_write_qw;
  end

  always_comb begin
    for (int unsigned g = 0; g < SkidGroups; g++) begin
      for (int unsigned s = 0; s < DispatchWidth; s++) begin
        skid_valid[g][s] = u_grt_sched.u_grt_sched_dispatch.skid_valid_q[g][s];
        skid_rob[g][s]   = u_grt_sched.u_grt_sched_dispatch.skid_entry_q[g][s].rob;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watched micro-op
  // One micro-op, picked by the choice when its group is taken, is followed through the block
  // and its execution.

  watch_state_e   watch_state_q;
  logic           watch_owns_tag;
  logic           watch_issue_now;
  logic           watch_exec_q;
  logic           watch_written_q;
  logic           watch_expect_q;
  grt_sched_uop_t watch_q;
  logic           watch_squash;
  count_t         watch_places;
  count_t         watch_releases;

  always_comb begin
    watch_squash   = squashed(watch_q.rob, squash_ex);
    watch_places   = '0;
    watch_releases = '0;
    for (int unsigned g = 0; g < SkidGroups; g++) begin
      for (int unsigned s = 0; s < DispatchWidth; s++) begin
        watch_places += count_t'(skid_valid[g][s] && skid_rob[g][s] == watch_q.rob);
      end
    end
    for (int unsigned q = 0; q < NumQueues; q++) begin
      for (int unsigned i = 0; i < QueueEntries; i++) begin
        watch_places += count_t'(queue_valid[q][i] && queue_rob[q][i] == watch_q.rob);
        watch_releases += count_t'(queue_valid[q][i] && queue_release[q][i] && !queue_squash[q][i]
            && queue_rob[q][i] == watch_q.rob);
      end
    end
  end

  // A micro-op that has left and whose execution has drained can make way for another
  logic watch_quiet;
  logic watch_start;

  assign watch_quiet = !watch_owns_tag && !watch_issue_now && !watch_exec_q && !watch_written_q
      && !watch_expect_q;
  assign watch_start = watch_state_q == WATCH_IDLE && choice_i.watch && dispatch_accept_dp
      && choice_i.watch_slot < 3'(DispatchWidth)
      && dispatch_sched_uop_dp[choice_i.watch_slot].valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_state_q <= WATCH_IDLE;
    end else begin
      unique case (watch_state_q)
        WATCH_IDLE: if (watch_start) watch_state_q <= WATCH_LIVE;
        WATCH_LIVE:
        if (watch_squash) watch_state_q <= WATCH_OVER;
        else if (watch_releases != '0) watch_state_q <= WATCH_DONE;
        WATCH_DONE:
        if (watch_squash) watch_state_q <= WATCH_OVER;
        else if (choice_i.unwatch && watch_quiet) watch_state_q <= WATCH_IDLE;
        default: if (watch_quiet) watch_state_q <= WATCH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_start) begin
      watch_q <= dispatch_sched_uop_dp[choice_i.watch_slot];
    end
  end

  // Distance of each held index behind the next one
  function automatic grt_rob_t rob_distance(grt_rob_t rob);
    return rob_next_q - rob;
  endfunction

  function automatic logic rob_far(grt_rob_t rob);
    return rob_distance(rob) > grt_rob_t'(RobWindow - DispatchWidth);
  endfunction

  function automatic logic rob_outside(grt_rob_t rob);
    return rob_distance(rob) == '0 || rob_distance(rob) > grt_rob_t'(RobWindow);
  endfunction

  logic held_far;
  logic held_outside;

  always_comb begin
    held_far = (watch_state_q == WATCH_LIVE || watch_state_q == WATCH_DONE) && rob_far(watch_q.rob);
    held_outside = 1'b0;
    for (int unsigned g = 0; g < SkidGroups; g++) begin
      for (int unsigned s = 0; s < DispatchWidth; s++) begin
        held_far |= skid_valid[g][s] && rob_far(skid_rob[g][s]);
        held_outside |= skid_valid[g][s] && rob_outside(skid_rob[g][s]);
      end
    end
    for (int unsigned q = 0; q < NumQueues; q++) begin
      for (int unsigned i = 0; i < QueueEntries; i++) begin
        held_far |= queue_valid[q][i] && rob_far(queue_rob[q][i]);
        held_outside |= queue_valid[q][i] && rob_outside(queue_rob[q][i]);
      end
    end
  end

  assign rob_room = !held_far;

  // Execution of the watched micro-op
  // The countdown runs from the issue output to the writeback slot. A divide waits for its notice
  // and a load for a hit status.
  grt_spec_t         watch_issue_spec;
  logic              watch_notice_wait_q;
  logic        [1:0] watch_count_q;
  grt_spec_t         watch_spec_q;
  logic              watch_load;
  logic              watch_divide;
  logic              watch_live;
  logic              watch_notice;
  logic              watch_writeback;
  int unsigned       watch_latency;

  assign watch_load = watch_q.op_class == GRT_CLASS_LOAD;
  assign watch_divide = class_variable(watch_q.op_class);
  assign watch_latency = class_latency(watch_q.op_class);

  always_comb begin
    watch_issue_now  = 1'b0;
    watch_issue_spec = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (sched_exec_issue_is[p].valid && sched_exec_issue_is[p].rob == watch_q.rob) begin
        watch_issue_now  = 1'b1;
        watch_issue_spec = sched_exec_issue_is[p].spec;
      end
    end
    watch_issue_now &= watch_state_q == WATCH_LIVE || watch_state_q == WATCH_DONE;
    watch_live   = watch_exec_q && !(|(watch_spec_q & sched_exec_cancel_cm)) && !watch_squash;
    watch_notice = 1'b0;
    for (int unsigned i = 0; i < NumDividers; i++) begin
      watch_notice |= exec_sched_notice_ex[i].valid && exec_sched_notice_ex[i].rob == watch_q.rob;
    end
    watch_writeback = 1'b0;
    if (watch_issue_now && watch_latency == 1) begin
      watch_writeback = !(|(watch_issue_spec & sched_exec_cancel_cm)) && !watch_squash;
    end else if (watch_live && !watch_notice_wait_q && watch_count_q == '0) begin
      watch_writeback = watch_load ? (load_status_hit[0] && load_status_rob[0] == watch_q.rob)
          || (load_status_hit[1] && load_status_rob[1] == watch_q.rob) : 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_exec_q        <= 1'b0;
      watch_notice_wait_q <= 1'b0;
      watch_count_q       <= '0;
      watch_spec_q        <= '0;
      watch_written_q     <= 1'b0;
      watch_expect_q      <= 1'b0;
    end else begin
      if (watch_issue_now && watch_latency != 1) begin
        watch_exec_q <= !(|(watch_issue_spec & sched_exec_cancel_cm)) && !watch_squash;
        watch_notice_wait_q <= watch_divide;
        watch_count_q <= watch_divide ? 2'd0 : 2'(watch_latency - 2);
        watch_spec_q <= watch_issue_spec & ~sched_exec_confirm_cm;
      end else if (watch_live && watch_notice_wait_q) begin
        watch_notice_wait_q <= !watch_notice;
        watch_count_q <= watch_notice ? 2'd2 : 2'd0;
      end else if (watch_live && watch_count_q != '0) begin
        watch_count_q <= watch_count_q - 1'b1;
        watch_spec_q  <= watch_spec_q & ~sched_exec_confirm_cm;
      end else begin
        watch_exec_q <= 1'b0;
      end
      watch_written_q <= watch_writeback && watch_q.dest.valid;
      watch_expect_q  <= watch_written_q && !watch_squash;
    end
  end

  // Wakeups of the watched micro-op's tag while it owns the tag
  logic watch_woken;
  formal_tag_t watch_tag;

  assign watch_tag = formal_tag_t'(watch_q.dest.tag);
  assign watch_owns_tag = (watch_state_q == WATCH_LIVE || watch_state_q == WATCH_DONE)
      && watch_q.dest.valid
      && (tag_state_q[watch_q.dest.domain][watch_tag] inside {TAG_PENDING, TAG_READY})
      && tag_owner_q[watch_q.dest.domain][watch_tag] == watch_q.rob;
  assign watch_woken = tag_woken_dl[watch_q.dest.domain][watch_tag];

  // ---------------------------------------------------------------------------
  // Writeback ports
  // Every result is counted in its writeback slot from the issue output or the notice, whether or
  // not a mask or squash later drops it.

  logic [NumDomains-1:0][WbPorts-1:0][3:0][1:0] result_claim;
  logic [NumDomains-1:0][WbPorts-1:0][2:0][1:0] result_pending_q;
  logic [NumDomains-1:0][WbPorts-1:0][1:0]      result_now;

  always_comb begin
    result_claim = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      grt_sched_issue_t  issue;
      int unsigned       latency;
      int unsigned       wb;
      grt_sched_domain_e domain;
      issue = sched_exec_issue_is[p];
      latency = class_latency(issue.op_class);
      wb = result_wb_port(grt_sched_port_e'(p), issue.op_class, issue.dest.domain);
      domain = ClassByDest[issue.op_class] ? issue.dest.domain :
          grt_sched_domain_e'(ClassDomain[issue.op_class]);
      if (issue.valid && issue.dest.valid && latency > 0 && wb < WbPorts) begin
        result_claim[domain][wb][latency-1] += 2'd1;
      end
    end
    for (int unsigned i = 0; i < NumDividers; i++) begin
      if (exec_sched_notice_ex[i].valid && divide_dest_q[i]) begin
        result_claim[ClassDomain[DividerClass[i]]][PortClassWb[DividerPort[i]][DividerClass[i]]][
            WbNotice] += 2'd1;
      end
    end
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned w = 0; w < WbPorts; w++) begin
        result_now[d][w] = result_pending_q[d][w][0] + result_claim[d][w][0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_pending_q <= '0;
    end else begin
      for (int unsigned d = 0; d < NumDomains; d++) begin
        for (int unsigned w = 0; w < WbPorts; w++) begin
          for (int unsigned k = 0; k < 3; k++) begin
            result_pending_q[d][w][k] <= (k < 2 ? result_pending_q[d][w][k+1] : 2'd0)
                + result_claim[d][w][k+1];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties

`ifdef GRT_SCHED_FORMAL_TRACK
  // A micro-op handed over sits in exactly one place until it completes or is squashed
  `GRT_SCHED_CHECK(a_track_one_place, watch_state_q != WATCH_LIVE || watch_places == count_t'(1))
  `GRT_SCHED_CHECK(a_track_gone, watch_state_q != WATCH_DONE || watch_places == '0)
  `GRT_SCHED_CHECK(
      a_track_once,
      watch_releases <= count_t'(watch_state_q == WATCH_LIVE) || watch_state_q == WATCH_IDLE || watch_state_q == WATCH_OVER)

`ifdef GRT_SCHED_FORMAL_LEMMAS
  // Tie the reorder-buffer window and the skid occupancy to the block
  logic [SkidCountBits-1:0] skid_groups;

  always_comb begin
    skid_groups = '0;
    for (int unsigned g = 0; g < SkidGroups; g++) begin
      skid_groups += SkidCountBits'(skid_valid[g] != '0);
    end
  end

  // Name only classes of the class table in the skid buffer
  logic skid_class_wrong;

  always_comb begin
    skid_class_wrong = 1'b0;
    for (int unsigned g = 0; g < SkidGroups; g++) begin
      for (int unsigned s = 0; s < DispatchWidth; s++) begin
        skid_class_wrong |= skid_valid[g][s]
            && u_grt_sched.u_grt_sched_dispatch.skid_entry_q[g][s].op_class >= grt_sched_class_e'(NumClasses);
      end
    end
  end

  `GRT_SCHED_CHECK(l_track_class, !skid_class_wrong)
  `GRT_SCHED_CHECK(l_track_window, !held_outside)
  `GRT_SCHED_CHECK(
      l_track_watch_window,
      !(watch_state_q == WATCH_LIVE || watch_state_q == WATCH_DONE) || !rob_outside(watch_q.rob))
  `GRT_SCHED_CHECK(l_track_skid_count,
                   skid_groups == u_grt_sched.u_grt_sched_dispatch.skid_count_q)
  `GRT_SCHED_CHECK(l_track_ready, ready_q == u_grt_sched.u_grt_sched_dispatch.dispatch_ready_q)
  `GRT_SCHED_CHECK(l_track_room, !ready_q || skid_groups < SkidCountBits'(SkidGroups))

  // Hold every index in one place only, and keep each queue's free count exact
  localparam int unsigned Places = SkidGroups * DispatchWidth + NumQueues * QueueEntries;

  logic     [Places-1:0] place_valid;
  grt_rob_t [Places-1:0] place_rob;
  logic                  place_twice;
  logic                  free_wrong;

  always_comb begin
    for (int unsigned g = 0; g < SkidGroups; g++) begin
      for (int unsigned s = 0; s < DispatchWidth; s++) begin
        place_valid[g*DispatchWidth+s] = skid_valid[g][s];
        place_rob[g*DispatchWidth+s]   = skid_rob[g][s];
      end
    end
    for (int unsigned q = 0; q < NumQueues; q++) begin
      for (int unsigned i = 0; i < QueueEntries; i++) begin
        place_valid[SkidGroups*DispatchWidth+q*QueueEntries+i] = queue_valid[q][i];
        place_rob[SkidGroups*DispatchWidth+q*QueueEntries+i]   = queue_rob[q][i];
      end
    end
    place_twice = 1'b0;
    for (int unsigned a = 0; a < Places; a++) begin
      for (int unsigned b = a + 1; b < Places; b++) begin
        place_twice |= place_valid[a] && place_valid[b] && place_rob[a] == place_rob[b];
      end
    end
  end

  always_comb begin
    free_wrong = 1'b0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      grt_entry_count_t free;
      free = '0;
      for (int unsigned i = 0; i < QueueEntries; i++) begin
        free += grt_entry_count_t'(!queue_valid[q][i]);
      end
      free_wrong |= free != sched_status_free_qw[q];
    end
  end

  `GRT_SCHED_CHECK(l_track_distinct, !place_twice)
  `GRT_SCHED_CHECK(l_track_free, !free_wrong)
`endif
`endif

`ifdef GRT_SCHED_FORMAL_AGE
  // The age matrix orders the valid entries strictly, and the grant is the oldest request
  logic [NumQueues-1:0] age_wrong;
  logic [NumQueues-1:0] grant_wrong;
  logic [NumQueues-1:0] program_wrong;

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      age_wrong[q] = 1'b0;
      grant_wrong[q] = (queue_request[q] != '0) != (queue_grant[q] != '0);
      program_wrong[q] = 1'b0;
      for (int unsigned i = 0; i < QueueEntries; i++) begin
        grant_wrong[q] |= queue_grant[q][i] && !queue_request[q][i];
        for (int unsigned j = 0; j < QueueEntries; j++) begin
          if (i != j && queue_valid[q][i] && queue_valid[q][j]) begin
            age_wrong[q] |= queue_older[q][i][j] == queue_older[q][j][i];
            program_wrong[q] |= queue_older[q][i][j] != rob_younger(
                queue_rob[q][j], queue_rob[q][i]
            );
            for (int unsigned k = 0; k < QueueEntries; k++) begin
              age_wrong[q] |= queue_valid[q][k] && queue_older[q][i][j] && queue_older[q][j][k]
                  && !queue_older[q][i][k];
            end
          end
          if (i != j && queue_grant[q][i] && queue_request[q][j]) begin
            grant_wrong[q] |= queue_older[q][j][i];
            program_wrong[q] |= !rob_younger(queue_rob[q][j], queue_rob[q][i]);
          end
        end
      end
    end
  end

  `GRT_SCHED_CHECK(a_age_order, age_wrong == '0)
  `GRT_SCHED_CHECK(a_age_grant, grant_wrong == '0)
`ifndef GRT_SCHED_FORMAL_INDUCTION
  // Program order rests on the reorder-buffer window, which the harness keeps only from reset
  `GRT_SCHED_CHECK(a_age_program, program_wrong == '0)
`endif
`endif

`ifdef GRT_SCHED_FORMAL_WB
  // At most one result per writeback port per cycle
  logic wb_clash;

  always_comb begin
    wb_clash = 1'b0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned w = 0; w < WbPorts; w++) begin
        wb_clash |= result_now[d][w] > 2'd1;
      end
    end
  end

  `GRT_SCHED_CHECK(a_wb_single, !wb_clash)

`ifdef GRT_SCHED_FORMAL_LEMMAS
  // A divide that the harness holds is the one in the divider record
  // The record drops its load bits after the mask cycle of its select, and the harness keeps
  // them, so only the harness can drop the divide first.
  logic divide_wrong;

  always_comb begin
    divide_wrong = 1'b0;
    for (int unsigned i = 0; i < NumDividers; i++) begin
      divide_wrong |= divide_valid_q[i] && (!u_grt_sched.u_grt_sched_wake.divide_valid_q[i]
          || u_grt_sched.u_grt_sched_wake.divide_q[i].rob != divide_rob_q[i]);
    end
  end

  // Every counted result of a shared writeback port holds its slot in the reservations
  // The writeback ports of the loads take results from their own port only and are left out.
  typedef int unsigned load_table_t[NumDomains][WbPorts];

  function automatic logic load_wb(load_table_t table_in, int unsigned domain, int unsigned wb);
    return table_in[domain][wb] < NumLoadPorts;
  endfunction

  logic [NumDomains-1:0][WbPorts-1:0][3:0] issue_claim;
  logic                                    reserve_wrong;
  logic                                    future_clash;

  always_comb begin
    issue_claim = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      grt_sched_issue_t  issue;
      int unsigned       latency;
      int unsigned       wb;
      grt_sched_domain_e domain;
      issue = sched_exec_issue_is[p];
      latency = class_latency(issue.op_class);
      wb = result_wb_port(grt_sched_port_e'(p), issue.op_class, issue.dest.domain);
      domain = ClassByDest[issue.op_class] ? issue.dest.domain :
          grt_sched_domain_e'(ClassDomain[issue.op_class]);
      if (issue.valid && issue.dest.valid && latency > 0 && wb < WbPorts) begin
        issue_claim[domain][wb][latency-1] = 1'b1;
      end
    end
    reserve_wrong = 1'b0;
    future_clash  = 1'b0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned w = 0; w < WbPorts; w++) begin
        for (int unsigned k = 1; k < 4; k++) begin
          if (!load_wb(BusLoadPort, d, w)) begin
            reserve_wrong |= issue_claim[d][w][k] && !u_grt_sched.u_grt_sched_wake.reserve_q[d][w][k];
            if (k < 3) begin
              reserve_wrong |= result_pending_q[d][w][k] != '0
                  && !u_grt_sched.u_grt_sched_wake.reserve_q[d][w][k];
            end
          end
          future_clash |= 3'(k < 3 ? result_pending_q[d][w][k] : 2'd0) + 3'(result_claim[d][w][k]) > 3'd1;
        end
      end
    end
  end

  `GRT_SCHED_CHECK(l_wb_divide_record, !divide_wrong)
  `GRT_SCHED_CHECK(l_wb_reserve, !reserve_wrong)
  `GRT_SCHED_CHECK(l_wb_future, !future_clash)
`endif
`endif

`ifdef GRT_SCHED_FORMAL_WAKEUP
  // Confirmed wakeups name only pending tags, once each, and the watched micro-op's wakeup leaves
  // exactly two cycles after a writeback that no mask or squash dropped
  logic wakeup_wrong;

  always_comb begin
    wakeup_wrong = 1'b0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned w = 0; w < WbPorts; w++) begin
        grt_sched_wakeup_t wakeup;
        wakeup = sched_rename_wakeup_dl[d][w];
        if (wakeup.valid) begin
          wakeup_wrong |= wakeup.tag >= grt_sched_tag_t'(FormalTags);
          wakeup_wrong |= tag_state_q[d][formal_tag_t'(wakeup.tag)] != TAG_PENDING;
          for (int unsigned v = w + 1; v < WbPorts; v++) begin
            wakeup_wrong |= sched_rename_wakeup_dl[d][v].valid
                && sched_rename_wakeup_dl[d][v].tag == wakeup.tag;
          end
        end
      end
    end
  end

  `GRT_SCHED_CHECK(a_wakeup_pending, !wakeup_wrong)
  `GRT_SCHED_CHECK(a_wakeup_exact, !watch_owns_tag || watch_woken == watch_expect_q)

`ifdef GRT_SCHED_FORMAL_LEMMAS
  // Tie the delay line to the harness's tags and to the watched micro-op's writeback
  // The second stage of the watched micro-op is compared after this cycle's cancel, because a
  // load that misses is in that stage in its mask cycle but has no writeback.
  localparam int unsigned DelayLast = DelayStages - 1;

  logic                           line_wrong;
  logic                           line_twice;
  logic [DelayStages-1:0]         line_watch;

  always_comb begin
    grt_sched_tag_t other;
    other = '0;
    line_wrong = 1'b0;
    line_twice = 1'b0;
    line_watch = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned w = 0; w < WbPorts; w++) begin
        for (int unsigned k = 0; k < DelayStages; k++) begin
          logic           valid;
          grt_sched_tag_t tag;
          valid = u_grt_sched.u_grt_sched_wake.delay_valid_q[k][d][w];
          tag = (k < DelayLast) ? u_grt_sched.u_grt_sched_wake.delay_q[k][d][w].tag :
              u_grt_sched.u_grt_sched_wake.delay_last_tag_q[d][w];
          if (valid) begin
            line_wrong |= tag >= grt_sched_tag_t'(FormalTags);
            line_wrong |= tag_state_q[d][formal_tag_t'(tag)] != TAG_PENDING;
            if (k < DelayLast) begin
              line_wrong |= tag_owner_q[d][formal_tag_t'(tag)]
                  != u_grt_sched.u_grt_sched_wake.delay_q[k][d][w].rob;
            end
            line_watch[k] |= watch_owns_tag && d == int'(watch_q.dest.domain) && tag == watch_q.dest.tag
                && !(|(u_grt_sched.u_grt_sched_wake.delay_now[k][d][w].spec & sched_exec_cancel_cm));

            // Compare with every later entry of the domain
            for (int unsigned v = 0; v < WbPorts; v++) begin
              for (int unsigned m = 0; m < DelayStages; m++) begin
                other = (m < DelayLast) ? u_grt_sched.u_grt_sched_wake.delay_q[m][d][v].tag :
                    u_grt_sched.u_grt_sched_wake.delay_last_tag_q[d][v];
                if ((m * WbPorts + v) > (k * WbPorts + w)) begin
                  line_twice |= u_grt_sched.u_grt_sched_wake.delay_valid_q[m][d][v] && other == tag;
                end
              end
            end
          end
        end
      end
    end
  end

  `GRT_SCHED_CHECK(l_wakeup_line, !line_wrong)
  `GRT_SCHED_CHECK(l_wakeup_unique, !line_twice)
  `GRT_SCHED_CHECK(l_wakeup_watch, !watch_owns_tag || line_watch[1] == watch_written_q)
`endif
`endif

`ifdef GRT_SCHED_FORMAL_PROGRESS
  // An entry that keeps requesting is granted within QueueEntries cycles
  logic [NumQueues-1:0][QueueEntries-1:0][WaitBits-1:0] wait_q;
  logic                                                 wait_long;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        for (int unsigned i = 0; i < QueueEntries; i++) begin
          if (queue_request[q][i] && !queue_grant[q][i]) begin
            wait_q[q][i] <= wait_q[q][i] + 1'b1;
          end else begin
            wait_q[q][i] <= '0;
          end
        end
      end
    end
  end

  always_comb begin
    wait_long = 1'b0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      for (int unsigned i = 0; i < QueueEntries; i++) begin
        wait_long |= wait_q[q][i] >= WaitBits'(QueueEntries);
      end
    end
  end

  `GRT_SCHED_CHECK(a_progress, !wait_long)

`ifdef GRT_SCHED_FORMAL_LEMMAS
  // Cycles since each entry's last grant, saturating at GrantGap and restarted by a write
  localparam int unsigned GrantGap = QueueEntries - 1;

  logic [NumQueues-1:0][QueueEntries-1:0][WaitBits-1:0] granted_q;
  logic                                                 regrant_early;
  logic                                                 wait_unbacked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= {NumQueues * QueueEntries{WaitBits'(GrantGap)}};
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        for (int unsigned i = 0; i < QueueEntries; i++) begin
          if (queue_grant[q][i]) begin
            granted_q[q][i] <= '0;
          end else if (queue_write[q][i]) begin
            granted_q[q][i] <= WaitBits'(GrantGap);
          end else if (granted_q[q][i] < WaitBits'(GrantGap)) begin
            granted_q[q][i] <= granted_q[q][i] + 1'b1;
          end
        end
      end
    end
  end

  // An entry that has waited w cycles has at most QueueEntries - 1 - w older entries left that
  // were not granted in those cycles
  always_comb begin
    regrant_early = 1'b0;
    wait_unbacked = 1'b0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      for (int unsigned i = 0; i < QueueEntries; i++) begin
        logic [WaitBits-1:0] left;
        regrant_early |= queue_grant[q][i] && granted_q[q][i] != WaitBits'(GrantGap);
        regrant_early |= granted_q[q][i] > WaitBits'(GrantGap);
        left = '0;
        for (int unsigned j = 0; j < QueueEntries; j++) begin
          left += WaitBits'(j != i && queue_valid[q][j] && queue_older[q][j][i]
              && granted_q[q][j] >= wait_q[q][i]);
        end
        wait_unbacked |= wait_q[q][i] != '0 && left + wait_q[q][i] > WaitBits'(QueueEntries - 1);
      end
    end
  end

  // Shadow slot counters stay in range
  // The load unit names the slots of the loads whose status and masks are due from its counter,
  // so the counter alone must be bounded.
  logic slot_wrong;

  always_comb begin
    slot_wrong = 1'b0;
    for (int unsigned p = 0; p < NumLoadPorts; p++) begin
      slot_wrong |= u_grt_sched.u_grt_sched_load.slot_q[p] >= grt_shadow_slot_t'(ShadowSlots);
    end
  end

  `GRT_SCHED_CHECK(l_progress_slot, !slot_wrong)
  `GRT_SCHED_CHECK(l_progress_regrant, !regrant_early)
  `GRT_SCHED_CHECK(l_progress_wait, !wait_unbacked)
`endif
`endif

`ifdef GRT_SCHED_FORMAL_PRODUCERS
  // ---------------------------------------------------------------------------
  // Producers and consumers of the harness's tags
  // Every copy of a micro-op with a destination names a pending tag that it owns. A source that
  // holds live vector bits for a tag has seen the tag's broadcast, and its producer can broadcast
  // again only after a mask that also clears that source.

  localparam int unsigned ViewSources = 3;
  localparam int unsigned ViewDepth = 3;

  typedef struct packed {
    logic           valid;
    grt_sched_tag_t tag;
    logic           ready;
    grt_spec_t      spec;
  } view_source_t;

  typedef int unsigned bus_table_t[NumDomains][WbPorts];

  // Read a bus table for a generate condition
  function automatic int unsigned bus_entry(bus_table_t table_in, int unsigned domain,
                                            int unsigned wb);
    return table_in[domain][wb];
  endfunction

  // Class of a queue's class code, in class order as the queue numbers them
  function automatic grt_sched_class_e code_class(int unsigned queue, int unsigned code);
    int unsigned count;
    code_class = GRT_CLASS_ALU;
    count = 0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      grt_queue_mask_t queues;
      queues = class_queues(grt_sched_class_e'(c));
      if (queues[queue]) begin
        if (count == code) code_class = grt_sched_class_e'(c);
        count++;
      end
    end
  endfunction

  // Queue entries
  logic              [NumQueues-1:0][QueueEntries-1:0]                  queue_dest_valid;
  grt_sched_tag_t    [NumQueues-1:0][QueueEntries-1:0]                  queue_dest_tag;
  grt_sched_domain_e [NumQueues-1:0][QueueEntries-1:0]                  queue_dest_domain;
  logic              [NumQueues-1:0][QueueEntries-1:0]                  queue_issued;
  logic              [NumQueues-1:0][QueueEntries-1:0]                  queue_load;
  logic              [NumQueues-1:0][QueueEntries-1:0]                  queue_status_wait;
  grt_spec_t         [NumQueues-1:0][QueueEntries-1:0]                  queue_spec;
  grt_spec_t         [NumQueues-1:0][QueueEntries-1:0]                  queue_own_bit;
  view_source_t      [NumQueues-1:0][QueueEntries-1:0][ViewSources-1:0] queue_source;
  grt_sched_domain_e [NumQueues-1:0][QueueEntries-1:0][ViewSources-1:0] queue_source_domain;

  for (genvar q = 0; q < NumQueues; q++) begin : g_entry_view
    localparam bit IsMem = q == GRT_PORT_M0 || q == GRT_PORT_M1;
    localparam bit IsFp = q == GRT_PORT_F0 || q == GRT_PORT_F1;
    localparam int unsigned Sources = IsFp ? 3 : 2;

    for (genvar i = 0; i < QueueEntries; i++) begin : g_entry
      grt_sched_class_e op_class;
      logic             domain_bit;

      assign op_class = code_class(q, int'(u_grt_sched.g_queue[q].u_grt_iq.entry_fixed_q[i].code));
      assign domain_bit = u_grt_sched.g_queue[q].u_grt_iq.entry_domain_bit_q[i];
      assign queue_dest_valid[q][i] = u_grt_sched.g_queue[q].u_grt_iq.entry_fixed_q[i].dest_valid;
      assign queue_dest_tag[q][i] = u_grt_sched.g_queue[q].u_grt_iq.entry_fixed_q[i].dest_tag;
      assign queue_dest_domain[q][i] = IsMem ? (domain_bit ? GRT_SCHED_FP : GRT_SCHED_INT) :
          grt_sched_domain_e'(ClassDomain[op_class]);
      assign queue_issued[q][i] = u_grt_sched.g_queue[q].u_grt_iq.entry_issued_q[i];
      assign queue_load[q][i] = u_grt_sched.g_queue[q].u_grt_iq.entry_load[i];
      assign queue_status_wait[q][i] = u_grt_sched.g_queue[q].u_grt_iq.entry_status_wait_q[i];
      assign queue_spec[q][i] = u_grt_sched.g_queue[q].u_grt_iq.entry_spec[i];

      // Bit of a load's own shadow slot
      if (IsMem) begin : g_own
        always_comb begin
          queue_own_bit[q][i] = '0;
          for (int unsigned k = 0; k < ShadowSlots; k++) begin
            if (u_grt_sched.g_queue[q].u_grt_iq.entry_track_q[i] == grt_shadow_slot_t'(k)) begin
              queue_own_bit[q][i][(q-int'(GRT_PORT_M0))*ShadowSlots+k] = 1'b1;
            end
          end
        end
      end else begin : g_no_own
        assign queue_own_bit[q][i] = '0;
      end

      for (genvar s = 0; s < ViewSources; s++) begin : g_source
        if (s < Sources) begin : g_held
          assign queue_source[q][i][s] =
              view_source_t'(u_grt_sched.g_queue[q].u_grt_iq.entry_source_q[i][s]);
        end else begin : g_unused
          assign queue_source[q][i][s] = '{valid: 1'b0, tag: '0, ready: 1'b1, spec: '0};
        end
        assign queue_source_domain[q][i][s] = (IsFp || (IsMem && s == 1 && domain_bit)) ?
            GRT_SCHED_FP : GRT_SCHED_INT;
      end
    end
  end

  // Latency pipelines
  logic     [NumDomains-1:0][WbPorts-1:0][ViewDepth-1:0] pipe_valid;
  grt_sched_tag_t [NumDomains-1:0][WbPorts-1:0][ViewDepth-1:0] pipe_tag;
  grt_rob_t [NumDomains-1:0][WbPorts-1:0][ViewDepth-1:0] pipe_rob;

  for (genvar d = 0; d < NumDomains; d++) begin : g_pipe_domain
    for (genvar w = 0; w < WbPorts; w++) begin : g_pipe_bus
      for (genvar j = 0; j < ViewDepth; j++) begin : g_stage
        if (j < bus_entry(BusDepth, d, w)) begin : g_held
          assign pipe_valid[d][w][j] =
              u_grt_sched.u_grt_sched_wake.g_domain[d].g_bus[w].g_pending.pending_valid_q[j];
          assign pipe_tag[d][w][j] =
              u_grt_sched.u_grt_sched_wake.g_domain[d].g_bus[w].g_pending.pending_q[j].tag;
          assign pipe_rob[d][w][j] =
              u_grt_sched.u_grt_sched_wake.g_domain[d].g_bus[w].g_pending.pending_q[j].rob;
        end else begin : g_unused
          assign pipe_valid[d][w][j] = 1'b0;
          assign pipe_tag[d][w][j] = '0;
          assign pipe_rob[d][w][j] = '0;
        end
      end
    end
  end

  // Owner of every copy, and the tag summaries
  logic owner_wrong;
  logic source_wrong;
  logic producer_twice;
  logic [NumDomains-1:0][FormalTags-1:0] producer_seen;
  logic [NumDomains-1:0][FormalTags-1:0] producer_waiting;
  logic [NumDomains-1:0][FormalTags-1:0] producer_flight;
  logic [NumDomains-1:0][FormalTags-1:0] consumer_live;
  grt_spec_t [NumDomains-1:0][FormalTags-1:0] consumer_spec;

  function automatic logic owned(grt_sched_domain_e domain, grt_sched_tag_t tag, grt_rob_t rob,
                                 tag_state_e [NumDomains-1:0][FormalTags-1:0] state,
                                 grt_rob_t [NumDomains-1:0][FormalTags-1:0] owner);
    return tag < grt_sched_tag_t'(FormalTags) && state[domain][formal_tag_t'(tag)] == TAG_PENDING
        && owner[domain][formal_tag_t'(tag)] == rob;
  endfunction

  // Check one source, and note its live bits
  function automatic logic source_bad(logic valid, logic ready, grt_sched_tag_t tag,
                                      grt_spec_t spec);
    return valid ? (tag >= grt_sched_tag_t'(FormalTags) || (!ready && spec != '0)) :
        (!ready || spec != '0);
  endfunction

  always_comb begin
    view_source_t source;
    source = '0;
    owner_wrong = 1'b0;
    source_wrong = 1'b0;
    producer_twice = 1'b0;
    producer_seen = '0;
    producer_waiting = '0;
    producer_flight = '0;
    consumer_live = '0;
    consumer_spec = '1;

    // Skid buffer
    for (int unsigned g = 0; g < SkidGroups; g++) begin
      for (int unsigned s = 0; s < DispatchWidth; s++) begin
        grt_entry_t entry;
        entry = u_grt_sched.u_grt_sched_dispatch.skid_entry_q[g][s];
        if (skid_valid[g][s]) begin
          if (entry.dest.valid) begin
            owner_wrong |= !owned(entry.dest.domain, entry.dest.tag, entry.rob, tag_state_q,
                                  tag_owner_q);
            producer_twice |= producer_seen[entry.dest.domain][formal_tag_t'(entry.dest.tag)];
            producer_seen[entry.dest.domain][formal_tag_t'(entry.dest.tag)] = 1'b1;
            producer_waiting[entry.dest.domain][formal_tag_t'(entry.dest.tag)] = 1'b1;
          end
          for (int unsigned k = 0; k < NumSources; k++) begin
            source_wrong |= source_bad(entry.src[k].valid, entry.src[k].ready, entry.src[k].tag,
                                       entry.src[k].spec);
            if (entry.src[k].valid && entry.src[k].ready && entry.src[k].spec != '0) begin
              consumer_live[entry.src[k].domain][formal_tag_t'(entry.src[k].tag)] = 1'b1;
              consumer_spec[entry.src[k].domain][formal_tag_t'(entry.src[k].tag)] &=
                  entry.src[k].spec;
            end
          end
        end
      end
    end

    // Queue entries
    for (int unsigned q = 0; q < NumQueues; q++) begin
      for (int unsigned i = 0; i < QueueEntries; i++) begin
        if (queue_valid[q][i]) begin
          if (queue_dest_valid[q][i]) begin
            owner_wrong |= !owned(queue_dest_domain[q][i], queue_dest_tag[q][i], queue_rob[q][i],
                                  tag_state_q, tag_owner_q);
            producer_twice |=
                producer_seen[queue_dest_domain[q][i]][formal_tag_t'(queue_dest_tag[q][i])];
            producer_seen[queue_dest_domain[q][i]][formal_tag_t'(queue_dest_tag[q][i])] = 1'b1;
            producer_waiting[queue_dest_domain[q][i]][formal_tag_t'(queue_dest_tag[q][i])] |=
                !queue_issued[q][i];
          end
          for (int unsigned k = 0; k < ViewSources; k++) begin
            source = queue_source[q][i][k];
            source_wrong |= source_bad(source.valid, source.ready, source.tag, source.spec);
            if (source.valid && source.ready && source.spec != '0) begin
              consumer_live[queue_source_domain[q][i][k]][formal_tag_t'(source.tag)] = 1'b1;
              consumer_spec[queue_source_domain[q][i][k]][formal_tag_t'(source.tag)] &=
                  source.spec;
            end
          end
        end
      end
    end

    // Latency pipelines, load pipelines and divider records
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned w = 0; w < WbPorts; w++) begin
        for (int unsigned j = 0; j < ViewDepth; j++) begin
          if (pipe_valid[d][w][j]) begin
            owner_wrong |= !owned(grt_sched_domain_e'(d), pipe_tag[d][w][j], pipe_rob[d][w][j],
                                  tag_state_q, tag_owner_q);
            producer_flight[d][formal_tag_t'(pipe_tag[d][w][j])] = 1'b1;
          end
        end
      end
    end
    for (int unsigned l = 0; l < NumLoadPorts; l++) begin
      for (int unsigned k = 0; k < LoadStages; k++) begin
        if (u_grt_sched.u_grt_sched_wake.load_valid_q[l][k]) begin
          owner_wrong |= !owned(u_grt_sched.u_grt_sched_wake.load_q[l][k].domain,
                                u_grt_sched.u_grt_sched_wake.load_q[l][k].tag,
                                u_grt_sched.u_grt_sched_wake.load_q[l][k].rob, tag_state_q,
                                tag_owner_q);
          producer_flight[u_grt_sched.u_grt_sched_wake.load_q[l][k].domain][
              formal_tag_t'(u_grt_sched.u_grt_sched_wake.load_q[l][k].tag)] = 1'b1;
        end
      end
    end
    for (int unsigned i = 0; i < NumDividers; i++) begin
      if (u_grt_sched.u_grt_sched_wake.divide_valid_q[i]
          && u_grt_sched.u_grt_sched_wake.divide_q[i].dest.valid) begin
        owner_wrong |= !owned(u_grt_sched.u_grt_sched_wake.divide_q[i].dest.domain,
                              u_grt_sched.u_grt_sched_wake.divide_q[i].dest.tag,
                              u_grt_sched.u_grt_sched_wake.divide_q[i].rob, tag_state_q,
                              tag_owner_q);
        producer_flight[u_grt_sched.u_grt_sched_wake.divide_q[i].dest.domain][
            formal_tag_t'(u_grt_sched.u_grt_sched_wake.divide_q[i].dest.tag)] = 1'b1;
      end
    end
  end

  // A live consumer's producer is issued, holds no bit that the consumer lacks, and a load
  // producer's own bit is among the consumer's
  logic consumer_wrong;

  always_comb begin
    consumer_wrong = 1'b0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned t = 0; t < FormalTags; t++) begin
        if (consumer_live[d][t]) begin
          consumer_wrong |= tag_state_q[d][t] != TAG_PENDING || producer_waiting[d][t]
              || producer_flight[d][t];
        end
      end
    end
    for (int unsigned q = 0; q < NumQueues; q++) begin
      for (int unsigned i = 0; i < QueueEntries; i++) begin
        grt_spec_t held;
        held = consumer_spec[queue_dest_domain[q][i]][formal_tag_t'(queue_dest_tag[q][i])];
        if (queue_valid[q][i] && queue_dest_valid[q][i]
            && consumer_live[queue_dest_domain[q][i]][formal_tag_t'(queue_dest_tag[q][i])]) begin
          consumer_wrong |= (queue_spec[q][i] & ~held) != '0;
          consumer_wrong |= queue_status_wait[q][i] && (queue_own_bit[q][i] & ~held) != '0;
        end
      end
    end
  end

  // Hold only bits of the loads whose masks come in this cycle or the next
  // A load selected in X broadcasts in X+3 and is resolved in X+5, so every stored vector holds bits
  // of the loads selected four and five cycles back only.
  grt_spec_t slots_live;
  logic      slots_wrong;

  always_comb begin
    slots_live = '0;
    for (int unsigned l = 0; l < NumLoadPorts; l++) begin
      for (int unsigned k = 0; k < ShadowSlots; k++) begin
        if (u_grt_sched.u_grt_sched_load.slot_q[l] == grt_shadow_slot_t'((k + ShadowSlots - 1) % ShadowSlots)
            || u_grt_sched.u_grt_sched_load.slot_q[l]
            == grt_shadow_slot_t'((k + ShadowSlots - 2) % ShadowSlots)) begin
          slots_live[l*ShadowSlots+k] = 1'b1;
        end
      end
    end
    slots_wrong = 1'b0;
    for (int unsigned g = 0; g < SkidGroups; g++) begin
      for (int unsigned s = 0; s < DispatchWidth; s++) begin
        for (int unsigned k = 0; k < NumSources; k++) begin
          slots_wrong |= skid_valid[g][s]
              && (u_grt_sched.u_grt_sched_dispatch.skid_entry_q[g][s].src[k].spec & ~slots_live) != '0;
        end
      end
    end
    for (int unsigned q = 0; q < NumQueues; q++) begin
      for (int unsigned i = 0; i < QueueEntries; i++) begin
        for (int unsigned k = 0; k < ViewSources; k++) begin
          slots_wrong |= queue_valid[q][i] && (queue_source[q][i][k].spec & ~slots_live) != '0;
        end
      end
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      slots_wrong |= sched_exec_issue_is[p].valid && (sched_exec_issue_is[p].spec & ~slots_live) != '0;
    end
  end

  `GRT_SCHED_CHECK(l_source_slots, !slots_wrong)
  `GRT_SCHED_CHECK(l_producer_owner, !owner_wrong)
  `GRT_SCHED_CHECK(l_producer_once, !producer_twice)
  `GRT_SCHED_CHECK(l_source_clean, !source_wrong)
  `GRT_SCHED_CHECK(l_consumer_seen, !consumer_wrong)
`endif

`ifdef GRT_SCHED_FORMAL_WAKEUP
`ifdef GRT_SCHED_FORMAL_LEMMAS
`ifdef GRT_SCHED_FORMAL_PRODUCERS
  // Tie the watched micro-op's execution to the block's copies of it
  // A pending stage j holds the result j + 1 cycles before its broadcast, a load stage k the
  // load k cycles after its issue output, and the first delay stage the broadcast of the cycle
  // before the writeback slot.
  logic [ViewDepth-1:0]  watch_pipe_held;
  logic [ViewDepth-1:0]  watch_pipe_due;
  logic [LoadStages-1:0] watch_load_held;
  logic [LoadStages-1:0] watch_load_due;
  logic                  watch_record_held;
  logic                  watch_record_due;
  logic                  watch_line_held;
  logic                  watch_line_due;

  always_comb begin
    watch_pipe_held   = '0;
    watch_load_held   = '0;
    watch_record_held = 1'b0;
    watch_line_held   = 1'b0;
    for (int unsigned w = 0; w < WbPorts; w++) begin
      for (int unsigned j = 0; j < ViewDepth; j++) begin
        watch_pipe_held[j] |= pipe_valid[watch_q.dest.domain][w][j]
            && pipe_tag[watch_q.dest.domain][w][j] == watch_q.dest.tag
            && pipe_rob[watch_q.dest.domain][w][j] == watch_q.rob;
      end
      watch_line_held |= u_grt_sched.u_grt_sched_wake.delay_valid_q[0][watch_q.dest.domain][w]
          && u_grt_sched.u_grt_sched_wake.delay_q[0][watch_q.dest.domain][w].tag == watch_q.dest.tag
          && u_grt_sched.u_grt_sched_wake.delay_q[0][watch_q.dest.domain][w].rob == watch_q.rob;
    end
    for (int unsigned l = 0; l < NumLoadPorts; l++) begin
      for (int unsigned k = 0; k < LoadStages; k++) begin
        watch_load_held[k] |= u_grt_sched.u_grt_sched_wake.load_valid_q[l][k]
            && u_grt_sched.u_grt_sched_wake.load_q[l][k].domain == watch_q.dest.domain
            && u_grt_sched.u_grt_sched_wake.load_q[l][k].tag == watch_q.dest.tag
            && u_grt_sched.u_grt_sched_wake.load_q[l][k].rob == watch_q.rob;
      end
    end
    for (int unsigned i = 0; i < NumDividers; i++) begin
      watch_record_held |= u_grt_sched.u_grt_sched_wake.divide_valid_q[i]
          && u_grt_sched.u_grt_sched_wake.divide_q[i].dest.valid
          && u_grt_sched.u_grt_sched_wake.divide_q[i].rob == watch_q.rob;
    end

    // Copies that the harness's countdown expects
    for (int unsigned j = 0; j < ViewDepth; j++) begin
      watch_pipe_due[j] = (watch_exec_q && !watch_notice_wait_q && !watch_load
          && watch_count_q == 2'(j + 1))
          || (watch_issue_now && !watch_load && !watch_divide && watch_latency == j + 2);
    end
    for (int unsigned k = 0; k < LoadStages; k++) begin
      watch_load_due[k] = watch_load && ((watch_issue_now && k == 0)
          || (watch_exec_q && k > 0 && watch_count_q == 2'(LoadStages - k)));
    end
    watch_record_due = watch_divide && ((watch_exec_q && watch_notice_wait_q) || watch_issue_now);
    watch_line_due = (watch_exec_q && !watch_notice_wait_q && watch_count_q == '0)
        || (watch_issue_now && watch_latency == 1);
  end

  `GRT_SCHED_CHECK(l_wakeup_pipe, !watch_owns_tag || watch_pipe_held == watch_pipe_due)
  `GRT_SCHED_CHECK(l_wakeup_load, !watch_owns_tag || watch_load_held == watch_load_due)
  `GRT_SCHED_CHECK(l_wakeup_record, !watch_owns_tag || watch_record_held == watch_record_due)
  `GRT_SCHED_CHECK(l_wakeup_first, !watch_owns_tag || watch_line_held == watch_line_due)

  // Leave the producer of a delay-line entry issued, and gone before its wakeup leaves
  logic line_copied;

  always_comb begin
    line_copied = 1'b0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned w = 0; w < WbPorts; w++) begin
        for (int unsigned k = 0; k < DelayStages; k++) begin
          grt_sched_tag_t tag;
          tag = (k < DelayLast) ? u_grt_sched.u_grt_sched_wake.delay_q[k][d][w].tag :
              u_grt_sched.u_grt_sched_wake.delay_last_tag_q[d][w];
          if (u_grt_sched.u_grt_sched_wake.delay_valid_q[k][d][w] && tag < grt_sched_tag_t'(FormalTags))
          begin
            line_copied |= producer_waiting[d][formal_tag_t'(tag)]
                || producer_flight[d][formal_tag_t'(tag)];
            line_copied |= k == DelayLast && producer_seen[d][formal_tag_t'(tag)];
          end
        end
      end
    end
  end

  `GRT_SCHED_CHECK(l_wakeup_alone, !line_copied)
`endif
`endif
`endif

`ifdef GRT_SCHED_FORMAL_COVER
  // Events that a bounded proof reaches or not
  logic [NumQueues-1:0][QueueEntries-1:0] cover_selected_q;
  logic                                   cover_miss;
  logic                                   cover_replay;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cover_selected_q <= '0;
    end else begin
      cover_selected_q <= (cover_selected_q & ~queue_write) | queue_grant;
    end
  end

  always_comb begin
    cover_miss = 1'b0;
    for (int unsigned p = 0; p < NumLoadPorts; p++) begin
      cover_miss |= load_sched_status_ls[p].valid && load_sched_status_ls[p].kind == GRT_LOAD_MISS
          && !load_dropped_q[p][LoadStages-1] && !squashed(load_status_rob[p], squash_ex);
    end
    cover_replay = (cover_selected_q & queue_grant) != '0;
  end

  always_comb begin
    if (rst_ni) begin
      c_load_miss : cover (cover_miss);
      c_cancel : cover (sched_exec_cancel_cm != '0);
      c_replay : cover (cover_replay);
    end
  end
`endif

`ifdef FORMAL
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
