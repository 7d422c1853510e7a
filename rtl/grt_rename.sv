// Gorget-RAT rename unit

module grt_rename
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

  // Recovery
  logic                                                recover_rename_kill_ex;
  logic                                                recover_rename_hold_ex;
  grt_checkpoint_ref_t                                 recover_map_restore_ex;
  logic                                                recover_map_flush_r2;
  grt_rob_entry_t        [          WalkWidth-1:0]     recover_map_walk_wk;
  grt_retire_count_t     [         NumDomains-1:0]     recover_free_rewind_wk;
  grt_retire_count_t     [         NumDomains-1:0]     recover_mvelim_rewind_wk;
  grt_checkpoint_write_t [CheckpointsPerGroup-1:0]     recover_map_checkpoint_s2;
  grt_checkpoint_count_t                               recover_steer_free_s1;
  logic                  [        DecodeWidth-1:0]     recover_rename_checkpoint_valid_s2;
  grt_checkpoint_t       [        DecodeWidth-1:0]     recover_rename_checkpoint_s2;

  // Pipeline state
  logic                                                rename_valid_s2_q;
  grt_steer_group_t                                    rename_group_s2_q;
  logic                  [        DecodeWidth-1:0]     rename_taken_s1_q;
  logic                  [        DecodeWidth-1:0]     rename_slot_valid_s3_q;
  grt_rename_uop_t       [        DecodeWidth-1:0]     rename_uop_s3_q;
  logic                                                rename_valid_s3_q;

  // S1 steering
  grt_decode_uop_t       [        DecodeWidth-1:0]     decode_steer_uop_s1;
  logic                  [        DecodeWidth-1:0]     decode_slot_valid_s1;
  logic                  [        DecodeWidth-1:0]     steer_rename_take_s1;
  grt_steer_group_t                                    steer_rename_group_s1;
  logic                                                rename_accept_s1;
  logic                  [        DecodeWidth-1:0]     rename_take_s1;
  logic                                                rename_last_s1;
  logic                                                rename_load_s2;

  // S2 control
  logic                                                rename_free_stall_s2;
  logic                                                rename_advance_s2;
  logic                  [        DecodeWidth-1:0]     rename_request_s2;
  grt_rename_uop_t       [        DecodeWidth-1:0]     rename_uop_s2;

  // Per-domain results
  logic                  [         NumDomains-1:0][DecodeWidth-1:0]  rename_dest_s2;
  logic                  [         NumDomains-1:0][DecodeWidth-1:0]  rename_alloc_s2;
  grt_tag_t              [         NumDomains-1:0][DecodeWidth-1:0]  rename_tag_s2;
  logic                  [         NumDomains-1:0][DecodeWidth-1:0]  rename_slot_ready_s2;
  grt_tag_t              [         NumDomains-1:0][DecodeWidth-1:0]  free_rename_tag_s2;
  logic                  [         NumDomains-1:0][DecodeWidth-1:0]  mvelim_rename_eliminated_s2;
  grt_tag_t              [         NumDomains-1:0][DecodeWidth-1:0]  mvelim_rename_tag_s2;
  logic                  [         NumDomains-1:0][MapReadPorts-1:0] busy_mvelim_root_ready_s2;
  logic                  [         NumDomains-1:0]                   free_rename_stall_s2;
  grt_tag_t              [         NumDomains-1:0][MapReadPorts-1:0] map_rename_src_tag_s2;
  grt_tag_t              [         NumDomains-1:0][DecodeWidth-1:0]  map_rename_old_tag_s2;
  grt_tag_t              [         NumDomains-1:0][MapReadPorts-1:0] map_busy_read_tag_s2;
  grt_tag_t              [         NumDomains-1:0][DecodeWidth-1:0]  map_busy_departed_tag_s2;
  logic                  [         NumDomains-1:0][MapReadPorts-1:0] busy_rename_ready_s2;

  // Retirement
  grt_map_write_t        [         NumDomains-1:0][RetireWidth-1:0]  retire_map_write_r1;
  grt_retire_count_t     [         NumDomains-1:0]                   retire_free_advance_r1;
  grt_free_push_t        [         NumDomains-1:0]                   retire_free_push_r2;
  grt_release_t          [         NumDomains-1:0][RetireWidth-1:0]  retire_mvelim_release_r1;
  logic                  [         NumDomains-1:0][RetireWidth-1:0]  mvelim_retire_free_r1;

  // Mask decode slots with the group valid
  always_comb begin
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      decode_steer_uop_s1[slot] = decode_rename_uop_s1[slot];
      decode_steer_uop_s1[slot].valid = decode_rename_valid_s1 & decode_rename_uop_s1[slot].valid;
      decode_slot_valid_s1[slot] = decode_steer_uop_s1[slot].valid;
    end
  end

  grt_steer u_grt_steer (
    .decode_steer_uop_s1  (decode_steer_uop_s1),
    .rename_steer_taken_s1(rename_taken_s1_q),
    .rename_steer_valid_s2(rename_valid_s2_q),
    .rename_steer_slot_s2 (rename_group_s2_q.slot),
    .recover_steer_free_s1(recover_steer_free_s1),
    .steer_rename_take_s1 (steer_rename_take_s1),
    .steer_rename_group_s1(steer_rename_group_s1)
  );

  // Advance S2 when dispatch is ready and every domain has its tags
  assign rename_free_stall_s2 = |free_rename_stall_s2;
  assign rename_advance_s2 = rename_valid_s2_q & dispatch_rename_ready_s2 & ~rename_free_stall_s2
      & ~recover_rename_kill_ex;

  // Take the next part when S2 is free or leaving
  assign rename_accept_s1 = decode_rename_valid_s1 & ~recover_rename_hold_ex
      & (~rename_valid_s2_q | rename_advance_s2);
  assign rename_take_s1 = rename_accept_s1 ? steer_rename_take_s1 : '0;
  assign rename_load_s2 = |rename_take_s1;
  assign rename_last_s1 = rename_accept_s1
      & ((rename_taken_s1_q | steer_rename_take_s1) == decode_slot_valid_s1);

  // Gate the decode handshake with reset itself, so that nothing is taken while the block is in
  // reset and the first cycle after it can transfer. The flops behind it are held in reset anyway.
  assign rename_decode_take_s1 = rst_ni ? rename_take_s1 : '0;
  assign rename_decode_ready_s1 = rst_ni & rename_last_s1;

  assign rename_dispatch_advance_s2 = rename_advance_s2;
  assign rename_dispatch_kill_s2 = rst_ni & recover_rename_kill_ex;

  // Record slots taken from a split group
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rename_taken_s1_q <= '0;
    end else if (recover_rename_kill_ex || rename_last_s1) begin
      rename_taken_s1_q <= '0;
    end else if (rename_load_s2) begin
      rename_taken_s1_q <= rename_taken_s1_q | rename_take_s1;
    end
  end

  // S2 valid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rename_valid_s2_q <= 1'b0;
    end else if (recover_rename_kill_ex) begin
      rename_valid_s2_q <= 1'b0;
    end else if (rename_load_s2 || rename_advance_s2) begin
      rename_valid_s2_q <= rename_load_s2;
    end
  end

  // S2 steering payload
  always_ff @(posedge clk_i) begin
    if (rename_load_s2) begin
      rename_group_s2_q <= steer_rename_group_s1;
    end
  end

  // Classify S2 destinations by domain
  always_comb begin
    for (int domain = 0; domain < NumDomains; domain++) begin
      for (int slot = 0; slot < DecodeWidth; slot++) begin
        rename_dest_s2[domain][slot] = rename_group_s2_q.slot[slot].valid
            & rename_group_s2_q.slot[slot].dest_valid
            & (rename_group_s2_q.slot[slot].dest_domain == grt_domain_e'(domain));
      end
    end
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      rename_request_s2[slot] = rename_valid_s2_q & rename_group_s2_q.slot[slot].valid
          & rename_group_s2_q.slot[slot].checkpoint;
    end
  end

  // Per-domain maps, free lists and ready bits
  for (genvar domain = 0; domain < NumDomains; domain++) begin : g_domain
    if (domain == GRT_DOMAIN_INT) begin : g_int
      grt_imap u_grt_imap (
        .clk_i                    (clk_i),
        .rst_ni                   (rst_ni),
        .steer_map_lookup_s1      (steer_rename_group_s1.lookup[domain]),
        .steer_map_slot_s1        (steer_rename_group_s1.slot),
        .rename_map_load_s1       (rename_load_s2),
        .rename_map_lookup_s2     (rename_group_s2_q.lookup[domain]),
        .rename_map_slot_s2       (rename_group_s2_q.slot),
        .rename_map_dest_tag_s2   (rename_tag_s2[domain]),
        .rename_map_commit_s2     (rename_advance_s2),
        .map_rename_src_tag_s2    (map_rename_src_tag_s2[domain]),
        .map_rename_old_tag_s2    (map_rename_old_tag_s2[domain]),
        .map_busy_read_tag_s2     (map_busy_read_tag_s2[domain]),
        .map_busy_departed_tag_s2 (map_busy_departed_tag_s2[domain]),
        .recover_map_checkpoint_s2(recover_map_checkpoint_s2),
        .recover_map_restore_ex   (recover_map_restore_ex),
        .recover_map_flush_r2     (recover_map_flush_r2),
        .recover_map_walk_wk      (recover_map_walk_wk),
        .retire_map_write_r1      (retire_map_write_r1[domain])
      );
    end else if (domain == GRT_DOMAIN_FP) begin : g_fp
      grt_fmap u_grt_fmap (
        .clk_i                    (clk_i),
        .rst_ni                   (rst_ni),
        .steer_map_lookup_s1      (steer_rename_group_s1.lookup[domain]),
        .steer_map_slot_s1        (steer_rename_group_s1.slot),
        .rename_map_load_s1       (rename_load_s2),
        .rename_map_lookup_s2     (rename_group_s2_q.lookup[domain]),
        .rename_map_slot_s2       (rename_group_s2_q.slot),
        .rename_map_dest_tag_s2   (rename_tag_s2[domain]),
        .rename_map_commit_s2     (rename_advance_s2),
        .map_rename_src_tag_s2    (map_rename_src_tag_s2[domain]),
        .map_rename_old_tag_s2    (map_rename_old_tag_s2[domain]),
        .map_busy_read_tag_s2     (map_busy_read_tag_s2[domain]),
        .map_busy_departed_tag_s2 (map_busy_departed_tag_s2[domain]),
        .recover_map_checkpoint_s2(recover_map_checkpoint_s2),
        .recover_map_restore_ex   (recover_map_restore_ex),
        .recover_map_flush_r2     (recover_map_flush_r2),
        .recover_map_walk_wk      (recover_map_walk_wk),
        .retire_map_write_r1      (retire_map_write_r1[domain])
      );
    end else begin : g_vec
      grt_vmap u_grt_vmap (
        .clk_i                    (clk_i),
        .rst_ni                   (rst_ni),
        .steer_map_lookup_s1      (steer_rename_group_s1.lookup[domain]),
        .steer_map_slot_s1        (steer_rename_group_s1.slot),
        .rename_map_load_s1       (rename_load_s2),
        .rename_map_lookup_s2     (rename_group_s2_q.lookup[domain]),
        .rename_map_slot_s2       (rename_group_s2_q.slot),
        .rename_map_dest_tag_s2   (rename_tag_s2[domain]),
        .rename_map_commit_s2     (rename_advance_s2),
        .map_rename_src_tag_s2    (map_rename_src_tag_s2[domain]),
        .map_rename_old_tag_s2    (map_rename_old_tag_s2[domain]),
        .map_busy_read_tag_s2     (map_busy_read_tag_s2[domain]),
        .map_busy_departed_tag_s2 (map_busy_departed_tag_s2[domain]),
        .recover_map_checkpoint_s2(recover_map_checkpoint_s2),
        .recover_map_restore_ex   (recover_map_restore_ex),
        .recover_map_flush_r2     (recover_map_flush_r2),
        .recover_map_walk_wk      (recover_map_walk_wk),
        .retire_map_write_r1      (retire_map_write_r1[domain])
      );
    end

    logic [$clog2(PhysRegs[domain]+1)-1:0] free_status_count;

    grt_free #(
      .NumPhys  (PhysRegs[domain]),
      .NumMapped(ArchRegs - FirstReg[domain])
    ) u_grt_free (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .rename_free_need_s2       (rename_dest_s2[domain]),
      .rename_free_alloc_s2      (rename_alloc_s2[domain]),
      .rename_free_commit_s2     (rename_advance_s2),
      .free_rename_tag_s2        (free_rename_tag_s2[domain]),
      .free_rename_stall_s2      (free_rename_stall_s2[domain]),
      .recover_free_checkpoint_s2(recover_map_checkpoint_s2),
      .recover_free_restore_ex   (recover_map_restore_ex),
      .recover_free_flush_r2     (recover_map_flush_r2),
      .recover_free_rewind_wk    (recover_free_rewind_wk[domain]),
      .retire_free_advance_r1    (retire_free_advance_r1[domain]),
      .retire_free_push_r2       (retire_free_push_r2[domain]),
      .free_status_count         (free_status_count)
    );

    grt_busy #(
      .NumPhys(PhysRegs[domain])
    ) u_grt_busy (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .exec_busy_wakeup_wb     (exec_rename_wakeup_wb[domain]),
      .rename_busy_lookup_s2   (rename_group_s2_q.lookup[domain]),
      .map_busy_read_tag_s2    (map_busy_read_tag_s2[domain]),
      .map_busy_departed_tag_s2(map_busy_departed_tag_s2[domain]),
      .busy_rename_ready_s2    (busy_rename_ready_s2[domain]),
      .rename_busy_commit_s2   (rename_advance_s2),
      .rename_busy_alloc_s2    (rename_alloc_s2[domain]),
      .rename_busy_alloc_tag_s2(free_rename_tag_s2[domain]),
      .rename_busy_slot_ready_s2(rename_slot_ready_s2[domain]),
      .busy_mvelim_root_ready_s2(busy_mvelim_root_ready_s2[domain])
    );

    // Eliminate moves in the integer and FP domains
    if (domain == GRT_DOMAIN_INT || domain == GRT_DOMAIN_FP) begin : g_mvelim
      grt_mvelim #(
        .Domain (grt_domain_e'(domain)),
        .NumPhys(PhysRegs[domain])
      ) u_grt_mvelim (
        .clk_i                       (clk_i),
        .rst_ni                      (rst_ni),
        .rename_mvelim_slot_s2       (rename_group_s2_q.slot),
        .rename_mvelim_lookup_s2     (rename_group_s2_q.lookup[domain]),
        .map_mvelim_read_tag_s2      (map_busy_read_tag_s2[domain]),
        .map_mvelim_departed_tag_s2  (map_busy_departed_tag_s2[domain]),
        .free_mvelim_tag_s2          (free_rename_tag_s2[domain]),
        .rename_mvelim_commit_s2     (rename_advance_s2),
        .mvelim_rename_eliminated_s2 (mvelim_rename_eliminated_s2[domain]),
        .mvelim_rename_tag_s2        (mvelim_rename_tag_s2[domain]),
        .recover_mvelim_checkpoint_s2(recover_map_checkpoint_s2),
        .recover_mvelim_restore_ex   (recover_map_restore_ex),
        .recover_mvelim_flush_r2     (recover_map_flush_r2),
        .recover_mvelim_rewind_wk    (recover_mvelim_rewind_wk[domain]),
        .retire_mvelim_release_r1    (retire_mvelim_release_r1[domain]),
        .mvelim_retire_free_r1       (mvelim_retire_free_r1[domain])
      );
    end else begin : g_no_mvelim
      // Free every vector old tag, since vector moves are never eliminated
      logic unused_release;
      assign unused_release = ^{retire_mvelim_release_r1[domain], recover_mvelim_rewind_wk[domain],
                                busy_mvelim_root_ready_s2[domain]};
      assign mvelim_rename_eliminated_s2[domain] = '0;
      assign mvelim_rename_tag_s2[domain] = '0;
      assign mvelim_retire_free_r1[domain] = '1;
    end

    // Allocate for every destination that is not eliminated
    for (genvar slot = 0; slot < DecodeWidth; slot++) begin : g_slot
      grt_port_t root_port;
      assign root_port = rename_group_s2_q.slot[slot].root_port;
      assign rename_alloc_s2[domain][slot] = rename_dest_s2[domain][slot]
          & ~mvelim_rename_eliminated_s2[domain][slot];
      assign rename_tag_s2[domain][slot] = mvelim_rename_eliminated_s2[domain][slot]
          ? mvelim_rename_tag_s2[domain][slot] : free_rename_tag_s2[domain][slot];
      assign rename_slot_ready_s2[domain][slot] = mvelim_rename_eliminated_s2[domain][slot]
          & busy_mvelim_root_ready_s2[domain][root_port];
    end

    // Attribute a stall to its own domain
    assign rename_status_stall_s2[domain] = rename_valid_s2_q & free_rename_stall_s2[domain];
  end

  grt_recover u_grt_recover (
    .clk_i                             (clk_i),
    .rst_ni                            (rst_ni),
    .rename_recover_request_s2         (rename_request_s2),
    .rename_recover_commit_s2          (rename_advance_s2),
    .recover_rename_checkpoint_valid_s2(recover_rename_checkpoint_valid_s2),
    .recover_rename_checkpoint_s2      (recover_rename_checkpoint_s2),
    .recover_map_checkpoint_s2         (recover_map_checkpoint_s2),
    .recover_steer_free_s1             (recover_steer_free_s1),
    .branch_recover_resolve_ex         (branch_rename_resolve_ex),
    .branch_recover_redirect_ex        (branch_rename_redirect_ex),
    .rob_recover_flush_rt              (rob_rename_flush_rt),
    .rob_recover_walk_wk               (rob_rename_walk_wk),
    .rob_recover_walk_done_wk          (rob_rename_walk_done_wk),
    .recover_map_restore_ex            (recover_map_restore_ex),
    .recover_map_flush_r2              (recover_map_flush_r2),
    .recover_map_walk_wk               (recover_map_walk_wk),
    .recover_free_rewind_wk            (recover_free_rewind_wk),
    .recover_mvelim_rewind_wk          (recover_mvelim_rewind_wk),
    .recover_rename_kill_ex            (recover_rename_kill_ex),
    .recover_rename_hold_ex            (recover_rename_hold_ex)
  );

  grt_retire u_grt_retire (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .rob_retire_entry_rt   (rob_rename_retire_rt),
    .retire_map_write_r1   (retire_map_write_r1),
    .retire_free_advance_r1(retire_free_advance_r1),
    .retire_mvelim_release_r1(retire_mvelim_release_r1),
    .mvelim_retire_free_r1 (mvelim_retire_free_r1),
    .retire_free_push_r2   (retire_free_push_r2)
  );

  // Assemble the renamed group
  always_comb begin
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      rename_uop_s2[slot] = '0;
      rename_uop_s2[slot].valid = rename_group_s2_q.slot[slot].valid;
      rename_uop_s2[slot].eliminated =
          mvelim_rename_eliminated_s2[rename_group_s2_q.slot[slot].dest_domain][slot];
      rename_uop_s2[slot].crossing = rename_group_s2_q.slot[slot].crossing;
      rename_uop_s2[slot].checkpoint_valid = recover_rename_checkpoint_valid_s2[slot];
      rename_uop_s2[slot].checkpoint = recover_rename_checkpoint_s2[slot];

      rename_uop_s2[slot].dest.valid = rename_group_s2_q.slot[slot].dest_valid;
      rename_uop_s2[slot].dest.domain = rename_group_s2_q.slot[slot].dest_domain;
      rename_uop_s2[slot].dest.index = rename_group_s2_q.slot[slot].dest_index;
      rename_uop_s2[slot].dest.tag =
          rename_tag_s2[rename_group_s2_q.slot[slot].dest_domain][slot];
      rename_uop_s2[slot].dest.old_tag =
          map_rename_old_tag_s2[rename_group_s2_q.slot[slot].dest_domain][slot];

      for (int source = 0; source < NumSources; source++) begin
        grt_route_t route;
        route = rename_group_s2_q.slot[slot].src[source];
        rename_uop_s2[slot].src[source].valid = route.valid;
        rename_uop_s2[slot].src[source].domain = route.domain;
        rename_uop_s2[slot].src[source].tag = map_rename_src_tag_s2[route.domain][route.port];
        rename_uop_s2[slot].src[source].ready = busy_rename_ready_s2[route.domain][route.port];
      end
    end
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rename_valid_s3_q <= 1'b0;
      rename_slot_valid_s3_q <= '0;
    end else begin
      rename_valid_s3_q <= rename_advance_s2;
      if (rename_advance_s2) begin
        for (int slot = 0; slot < DecodeWidth; slot++) begin
          rename_slot_valid_s3_q[slot] <= rename_uop_s2[slot].valid;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rename_advance_s2) begin
      rename_uop_s3_q <= rename_uop_s2;
    end
  end

  // Present for one cycle
  assign rename_dispatch_valid_s3 = rename_valid_s3_q;
  always_comb begin
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      rename_dispatch_uop_s3[slot] = rename_uop_s3_q[slot];
      rename_dispatch_uop_s3[slot].valid = rename_valid_s3_q & rename_slot_valid_s3_q[slot];
    end
  end

endmodule
