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
  localparam int unsigned CountBits = 6;
  localparam int unsigned WaitBits = $clog2(QueueEntries + 1);
  localparam int unsigned LoadStages = 3;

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

  // ---------------------------------------------------------------------------
  // Dispatch
  // Every slot is formed from the choice and kept only where the neighbours' rules allow it.

  tag_mask_t                                   dispatch_alloc_dp;
  grt_rob_t                                    dispatch_rob_end_dp;
  logic       [           2:0]                 dispatch_count_dp;
  logic                                        dispatch_accept_dp;

  assign dispatch_sched_valid_dp = choice_i.dispatch_valid && ready_q;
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

`ifdef GRT_SCHED_FORMAL_INDUCTION
  // A divide that the harness holds is the one in the divider record, with its load bits resolved
  logic divide_wrong;

  always_comb begin
    divide_wrong = 1'b0;
    for (int unsigned i = 0; i < NumDividers; i++) begin
      divide_wrong |= divide_valid_q[i] && (!u_grt_sched.u_grt_sched_wake.divide_valid_q[i]
          || u_grt_sched.u_grt_sched_wake.divide_q[i].rob != divide_rob_q[i]
          || u_grt_sched.u_grt_sched_wake.divide_q[i].source != '0 || divide_spec_q[i] != '0);
    end
  end

  `GRT_SCHED_CHECK(l_wb_divide_record, !divide_wrong)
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
