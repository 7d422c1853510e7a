// Rename map storage of one domain

module grt_map_table
  import grt_pkg::*;
#(
    parameter grt_domain_e Domain      = GRT_DOMAIN_INT,
    parameter int unsigned FirstIndex  = 1,
    parameter type         store_tag_t = grt_tag_t
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // S1 reads
    input  grt_lookup_t           [       MapReadPorts-1:0] steer_map_lookup_s1,
    input  grt_steer_slot_t       [        DecodeWidth-1:0] steer_map_slot_s1,
    input  logic                                            rename_map_load_s1,
    // S2 resolution and write
    input  grt_lookup_t           [       MapReadPorts-1:0] rename_map_lookup_s2,
    input  grt_steer_slot_t       [        DecodeWidth-1:0] rename_map_slot_s2,
    input  store_tag_t            [        DecodeWidth-1:0] rename_map_dest_tag_s2,
    input  logic                                            rename_map_commit_s2,
    output store_tag_t            [       MapReadPorts-1:0] map_rename_src_tag_s2,
    output store_tag_t            [        DecodeWidth-1:0] map_rename_old_tag_s2,
    output store_tag_t            [       MapReadPorts-1:0] map_busy_read_tag_s2,
    output store_tag_t            [        DecodeWidth-1:0] map_busy_departed_tag_s2,
    // Checkpoints
    input  grt_checkpoint_write_t [CheckpointsPerGroup-1:0] recover_map_checkpoint_s2,
    input  grt_checkpoint_ref_t                             recover_map_restore_ex,
    input  logic                                            recover_map_flush_r2,
    input  grt_rob_entry_t        [          WalkWidth-1:0] recover_map_walk_wk,
    // Committed map
    input  grt_map_write_t        [        RetireWidth-1:0] retire_map_write_r1
);

  localparam int unsigned IndexBits = $clog2(ArchRegs);
  localparam int unsigned WritePorts = (WalkWidth > DecodeWidth) ? WalkWidth : DecodeWidth;
  localparam int unsigned NumRecords = DecodeWidth - 1;
  localparam int unsigned StoreBits = $bits(store_tag_t);

  typedef logic [IndexBits-1:0] store_index_t;

  // Speculative write with a stored tag
  typedef struct packed {
    logic       valid;
    grt_reg_t   index;
    store_tag_t tag;
  } store_write_t;

  // Old tag of a slot after a checkpointed branch
  typedef struct packed {
    logic         valid;
    store_index_t index;
    store_tag_t   tag;
  } old_record_t;

  // Check the storage width
  if (StoreBits > TagBits) begin : g_store_check
    $error("grt_map_table: StoreBits wider than TagBits");
  end

  // Map storage
  store_tag_t   [ArchRegs-1:FirstIndex]                          speculative_map_q;
  store_tag_t   [ArchRegs-1:FirstIndex]                          speculative_map_d;
  logic         [ArchRegs-1:FirstIndex]                          speculative_enable;
  store_tag_t   [ArchRegs-1:FirstIndex]                          port_map;
  store_tag_t   [ArchRegs-1:FirstIndex]                          committed_map_q;
  store_tag_t   [ArchRegs-1:FirstIndex]                          committed_map_d;
  logic         [ArchRegs-1:FirstIndex]                          committed_enable;

  // Checkpoint storage
  store_tag_t   [   NumCheckpoints-1:0][  ArchRegs-1:FirstIndex] checkpoint_map_q;
  old_record_t  [   NumCheckpoints-1:0][         NumRecords-1:0] checkpoint_record_q;
  old_record_t  [   NumCheckpoints-1:0][         NumRecords-1:0] checkpoint_record_d;
  logic         [   NumCheckpoints-1:0]                          checkpoint_enable;

  // S1 reads
  store_tag_t   [         ArchRegs-1:0]                          speculative_view;
  store_tag_t   [     MapReadPorts-1:0]                          source_read_s1;
  store_tag_t   [      DecodeWidth-1:0]                          old_read_s1;
  store_tag_t   [     MapReadPorts-1:0]                          source_tag_q;
  store_tag_t   [      DecodeWidth-1:0]                          old_tag_q;
  store_tag_t   [      DecodeWidth-1:0]                          departed_tag_q;

  // S2 and recovery writes
  logic         [      DecodeWidth-1:0]                          slot_dest_s2;
  store_write_t [       WritePorts-1:0]                          rename_write_s2;
  store_write_t [       WritePorts-1:0]                          walk_write_wk;
  store_write_t [       WritePorts-1:0]                          speculative_write;
  old_record_t  [       NumRecords-1:0]                          record_s2;
  old_record_t  [       NumRecords-1:0]                          restore_record_ex;
  logic         [   NumCheckpoints-1:0][CheckpointsPerGroup-1:0] checkpoint_port_s2;

  // Collect unused steering and walk fields
  logic                                                          unused_steer;
  logic                                                          unused_walk;
  logic                                                          unused_retire;

  assign unused_steer = ^{steer_map_lookup_s1, steer_map_slot_s1, rename_map_lookup_s2,
                          rename_map_slot_s2};
  assign unused_walk = ^recover_map_walk_wk;
  assign unused_retire = ^retire_map_write_r1;

  // Widen the map for reads
  // Entries below FirstIndex are never read with a valid lookup and read as zero.
  always_comb begin
    speculative_view                        = '0;
    speculative_view[ArchRegs-1:FirstIndex] = speculative_map_q;
  end

  // Read sources and old destinations
  always_comb begin
    for (int unsigned p = 0; p < MapReadPorts; p++) begin
      source_read_s1[p] = speculative_view[steer_map_lookup_s1[p].index[IndexBits-1:0]];
    end
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      old_read_s1[i] = speculative_view[steer_map_slot_s1[i].dest_index[IndexBits-1:0]];
    end
  end

  // Register the S1 reads
  always_ff @(posedge clk_i) begin
    if (rename_map_load_s1) begin
      source_tag_q <= source_read_s1;
      old_tag_q    <= old_read_s1;
    end
  end

  // Pick the tag named by a bypass
  function automatic store_tag_t resolve_tag(grt_bypass_t bypass, store_tag_t map_tag,
                                             store_tag_t [DecodeWidth-1:0] group_tag,
                                             store_tag_t [DecodeWidth-1:0] departed_tag);
    if (bypass.group_hit) begin
      return group_tag[bypass.group_slot];
    end else if (bypass.departed_hit) begin
      return departed_tag[bypass.departed_slot];
    end
    return map_tag;
  endfunction

  // Resolve sources and old destinations
  always_comb begin
    for (int unsigned p = 0; p < MapReadPorts; p++) begin
      map_rename_src_tag_s2[p] = resolve_tag(rename_map_lookup_s2[p].bypass, source_tag_q[p],
                                             rename_map_dest_tag_s2, departed_tag_q);
    end
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      map_rename_old_tag_s2[i] = resolve_tag(rename_map_slot_s2[i].dest_bypass, old_tag_q[i],
                                             rename_map_dest_tag_s2, departed_tag_q);
    end
  end

  assign map_busy_read_tag_s2     = source_tag_q;
  assign map_busy_departed_tag_s2 = departed_tag_q;

  // Load the last-departed register
  // Every slot is loaded, because a departed hit only ever names a slot that wrote this domain.
  always_ff @(posedge clk_i) begin
    if (rename_map_commit_s2) begin
      departed_tag_q <= rename_map_dest_tag_s2;
    end
  end

  // Find destinations in this domain
  always_comb begin
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      slot_dest_s2[i] = rename_map_slot_s2[i].valid && rename_map_slot_s2[i].dest_valid
                        && (rename_map_slot_s2[i].dest_domain == Domain);
    end
  end

  // Build rename and walk writes
  // Walk entries come youngest first, so the oldest walked writer of a register sits on the
  // later port.
  always_comb begin
    rename_write_s2 = '0;
    walk_write_wk   = '0;
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      rename_write_s2[i].valid = rename_map_commit_s2 && slot_dest_s2[i]
                                 && rename_map_slot_s2[i].map_write;
      rename_write_s2[i].index = rename_map_slot_s2[i].dest_index;
      rename_write_s2[i].tag = rename_map_dest_tag_s2[i];
    end
    for (int unsigned e = 0; e < WalkWidth; e++) begin
      walk_write_wk[e].valid = recover_map_walk_wk[e].valid && recover_map_walk_wk[e].dest.valid
                               && (recover_map_walk_wk[e].dest.domain == Domain);
      walk_write_wk[e].index = recover_map_walk_wk[e].dest.index;
      walk_write_wk[e].tag = recover_map_walk_wk[e].dest.old_tag[StoreBits-1:0];
    end
  end

  // Read the records of the restored checkpoint
  assign restore_record_ex = checkpoint_record_q[recover_map_restore_ex.checkpoint];

  // Share the write ports
  // Rename slots and walk entries never write in the same cycle, and grt_recover drops the
  // walk beat of a restore cycle, so a restore takes the ports for its records.
  always_comb begin
    for (int unsigned p = 0; p < WritePorts; p++) begin
      if (recover_map_restore_ex.valid) begin
        speculative_write[p] = '0;
        if (p < NumRecords) begin
          speculative_write[p].valid = restore_record_ex[p].valid;
          speculative_write[p].index = grt_reg_t'(restore_record_ex[p].index);
          speculative_write[p].tag   = restore_record_ex[p].tag;
        end
      end else if (walk_write_wk[p].valid) begin
        speculative_write[p] = walk_write_wk[p];
      end else begin
        speculative_write[p] = rename_write_s2[p];
      end
    end
  end

  // Select the next speculative map
  for (genvar r = FirstIndex; r < ArchRegs; r++) begin : g_speculative
    logic       [WritePorts-1:0] write_hit;
    logic       [WritePorts-1:0] write_select;
    logic                        write_later;
    store_tag_t                  write_tag;

    // Match write ports
    always_comb begin
      for (int unsigned w = 0; w < WritePorts; w++) begin
        write_hit[w] = speculative_write[w].valid && (speculative_write[w].index == grt_reg_t'(r));
      end
    end

    // Keep the last matching port
    always_comb begin
      write_later = 1'b0;
      write_tag   = '0;
      for (int w = WritePorts - 1; w >= 0; w--) begin
        write_select[w] = write_hit[w] && !write_later;
        write_later     = write_later || write_hit[w];
        write_tag       = write_tag | ({StoreBits{write_select[w]}} & speculative_write[w].tag);
      end
    end

    assign port_map[r] = write_later ? write_tag : speculative_map_q[r];

    // Order the flush copy, restore and writes
    // The records of a restore overwrite its copy, and a flush copy overrides both.
    always_comb begin
      speculative_enable[r] = recover_map_flush_r2 || recover_map_restore_ex.valid || write_later;
      if (recover_map_flush_r2) begin
        speculative_map_d[r] = committed_map_q[r];
      end else if (recover_map_restore_ex.valid && !write_later) begin
        speculative_map_d[r] = checkpoint_map_q[recover_map_restore_ex.checkpoint][r];
      end else begin
        speculative_map_d[r] = port_map[r];
      end
    end
  end

  // Store the speculative map
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = FirstIndex; r < ArchRegs; r++) begin
        speculative_map_q[r] <= store_tag_t'(r - FirstIndex);
      end
    end else begin
      for (int unsigned r = FirstIndex; r < ArchRegs; r++) begin
        if (speculative_enable[r]) begin
          speculative_map_q[r] <= speculative_map_d[r];
        end
      end
    end
  end

  // Record the old tag of every slot
  // Record p holds slot DecodeWidth-1-p, so that the oldest slot of a register sits on the
  // later port and wins on a restore.
  always_comb begin
    for (int unsigned p = 0; p < NumRecords; p++) begin
      record_s2[p].valid = slot_dest_s2[DecodeWidth-1-p];
      record_s2[p].index = rename_map_slot_s2[DecodeWidth-1-p].dest_index[IndexBits-1:0];
      record_s2[p].tag   = map_rename_old_tag_s2[DecodeWidth-1-p];
    end
  end

  // Route checkpoint writes
  // Ports of one group name distinct checkpoints. Each checkpoint keeps the records of the
  // slots after its own branch.
  always_comb begin
    for (int unsigned c = 0; c < NumCheckpoints; c++) begin
      for (int unsigned a = 0; a < CheckpointsPerGroup; a++) begin
        checkpoint_port_s2[c][a] = rename_map_commit_s2 && recover_map_checkpoint_s2[a].valid
                                   && (recover_map_checkpoint_s2[a].checkpoint
                                       == grt_checkpoint_t'(c));
      end
      checkpoint_enable[c] = |checkpoint_port_s2[c];
      for (int unsigned p = 0; p < NumRecords; p++) begin
        checkpoint_record_d[c][p]       = record_s2[p];
        checkpoint_record_d[c][p].valid = 1'b0;
        for (int unsigned a = 0; a < CheckpointsPerGroup; a++) begin
          checkpoint_record_d[c][p].valid |= checkpoint_port_s2[c][a] && record_s2[p].valid
              && (grt_slot_t'(DecodeWidth - 1 - p) > recover_map_checkpoint_s2[a].slot);
        end
      end
    end
  end

  // Store the checkpoints
  // Every checkpoint of a group stores the map after the whole group. The storage is not reset,
  // because a restore only ever names a checkpoint written since reset.
  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NumCheckpoints; c++) begin
      if (checkpoint_enable[c]) begin
        checkpoint_map_q[c]    <= port_map;
        checkpoint_record_q[c] <= checkpoint_record_d[c];
      end
    end
  end

  // Select the next committed map
  for (genvar r = FirstIndex; r < ArchRegs; r++) begin : g_committed
    logic       [RetireWidth-1:0] write_hit;
    logic       [RetireWidth-1:0] write_select;
    logic                         write_later;
    store_tag_t [RetireWidth-1:0] retire_tag;
    store_tag_t                   write_tag;

    // Match retirement ports
    always_comb begin
      for (int unsigned w = 0; w < RetireWidth; w++) begin
        write_hit[w] = retire_map_write_r1[w].valid
                       && (retire_map_write_r1[w].index == grt_reg_t'(r));
        retire_tag[w] = retire_map_write_r1[w].tag[StoreBits-1:0];
      end
    end

    // Keep the last matching port
    always_comb begin
      write_later = 1'b0;
      write_tag   = '0;
      for (int w = RetireWidth - 1; w >= 0; w--) begin
        write_select[w] = write_hit[w] && !write_later;
        write_later     = write_later || write_hit[w];
        write_tag       = write_tag | ({StoreBits{write_select[w]}} & retire_tag[w]);
      end
    end

    assign committed_enable[r] = write_later;
    assign committed_map_d[r]  = write_tag;
  end

  // Store the committed map
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = FirstIndex; r < ArchRegs; r++) begin
        committed_map_q[r] <= store_tag_t'(r - FirstIndex);
      end
    end else begin
      for (int unsigned r = FirstIndex; r < ArchRegs; r++) begin
        if (committed_enable[r]) begin
          committed_map_q[r] <= committed_map_d[r];
        end
      end
    end
  end

endmodule
