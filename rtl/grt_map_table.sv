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
  localparam int unsigned SpeculativeWritePorts = DecodeWidth + WalkWidth;
  localparam int unsigned StoreBits = $bits(store_tag_t);

  // Speculative write with a stored tag
  typedef struct packed {
    logic       valid;
    grt_reg_t   index;
    store_tag_t tag;
  } store_write_t;

  // Check the storage width
  if (StoreBits > TagBits) begin : g_store_check
    $error("grt_map_table: StoreBits wider than TagBits");
  end

  // Map storage
  store_tag_t   [    ArchRegs-1:FirstIndex]                          speculative_map_q;
  store_tag_t   [    ArchRegs-1:FirstIndex]                          speculative_map_d;
  logic         [    ArchRegs-1:FirstIndex]                          speculative_enable;
  store_tag_t   [    ArchRegs-1:FirstIndex]                          committed_map_q;
  store_tag_t   [    ArchRegs-1:FirstIndex]                          committed_map_d;
  logic         [    ArchRegs-1:FirstIndex]                          committed_enable;
  store_tag_t   [       NumCheckpoints-1:0][  ArchRegs-1:FirstIndex] checkpoint_map_q;
  store_tag_t   [       NumCheckpoints-1:0][  ArchRegs-1:FirstIndex] checkpoint_map_d;
  logic         [       NumCheckpoints-1:0]                          checkpoint_enable;

  // S1 reads
  store_tag_t   [             ArchRegs-1:0]                          speculative_view;
  store_tag_t   [         MapReadPorts-1:0]                          source_read_s1;
  store_tag_t   [          DecodeWidth-1:0]                          old_read_s1;
  store_tag_t   [         MapReadPorts-1:0]                          source_tag_q;
  store_tag_t   [          DecodeWidth-1:0]                          old_tag_q;
  store_tag_t   [          DecodeWidth-1:0]                          departed_tag_q;

  // S2 writes
  logic         [          DecodeWidth-1:0]                          slot_dest_s2;
  store_write_t [SpeculativeWritePorts-1:0]                          speculative_write;
  logic         [  CheckpointsPerGroup-1:0][        DecodeWidth-1:0] checkpoint_slots_s2;
  store_tag_t   [  CheckpointsPerGroup-1:0][  ArchRegs-1:FirstIndex] checkpoint_value_s2;
  logic         [       NumCheckpoints-1:0][CheckpointsPerGroup-1:0] checkpoint_port_s2;

  // Collect unused steering and walk fields
  logic                                                              unused_steer;
  logic                                                              unused_walk;
  logic                                                              unused_retire;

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

  // Build speculative write ports
  // A later port wins. Walk entries follow the rename ports, youngest first, so the oldest
  // walked writer of a register sets it. Walk and rename writes never share a cycle.
  always_comb begin
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      speculative_write[i].valid = rename_map_commit_s2 && slot_dest_s2[i]
                                   && rename_map_slot_s2[i].map_write;
      speculative_write[i].index = rename_map_slot_s2[i].dest_index;
      speculative_write[i].tag = rename_map_dest_tag_s2[i];
    end
    for (int unsigned e = 0; e < WalkWidth; e++) begin
      speculative_write[DecodeWidth+e].valid = recover_map_walk_wk[e].valid
                                               && recover_map_walk_wk[e].dest.valid
                                               && (recover_map_walk_wk[e].dest.domain == Domain);
      speculative_write[DecodeWidth+e].index = recover_map_walk_wk[e].dest.index;
      speculative_write[DecodeWidth+e].tag = recover_map_walk_wk[e].dest.old_tag[StoreBits-1:0];
    end
  end

  // Select the next speculative map
  for (genvar r = FirstIndex; r < ArchRegs; r++) begin : g_speculative
    logic       [SpeculativeWritePorts-1:0] write_hit;
    logic       [SpeculativeWritePorts-1:0] write_select;
    logic                                   write_later;
    store_tag_t                             write_tag;

    // Match write ports
    always_comb begin
      for (int unsigned w = 0; w < SpeculativeWritePorts; w++) begin
        write_hit[w] = speculative_write[w].valid && (speculative_write[w].index == grt_reg_t'(r));
      end
    end

    // Keep the last matching port
    always_comb begin
      write_later = 1'b0;
      write_tag   = '0;
      for (int w = SpeculativeWritePorts - 1; w >= 0; w--) begin
        write_select[w] = write_hit[w] && !write_later;
        write_later     = write_later || write_hit[w];
        write_tag       = write_tag | ({StoreBits{write_select[w]}} & speculative_write[w].tag);
      end
    end

    // Order the flush copy, restore and writes
    always_comb begin
      speculative_enable[r] = recover_map_flush_r2 || recover_map_restore_ex.valid || write_later;
      if (recover_map_flush_r2) begin
        speculative_map_d[r] = committed_map_q[r];
      end else if (recover_map_restore_ex.valid) begin
        speculative_map_d[r] = checkpoint_map_q[recover_map_restore_ex.checkpoint][r];
      end else begin
        speculative_map_d[r] = write_tag;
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

  // Mask slots up to each checkpoint
  always_comb begin
    for (int unsigned a = 0; a < CheckpointsPerGroup; a++) begin
      for (int unsigned i = 0; i < DecodeWidth; i++) begin
        checkpoint_slots_s2[a][i] = slot_dest_s2[i]
                                    && (grt_slot_t'(i) <= recover_map_checkpoint_s2[a].slot);
      end
    end
  end

  // Build the map after each checkpoint slot
  for (genvar a = 0; a < CheckpointsPerGroup; a++) begin : g_checkpoint_port
    for (genvar r = FirstIndex; r < ArchRegs; r++) begin : g_entry
      logic       [DecodeWidth-1:0] slot_hit;
      logic       [DecodeWidth-1:0] slot_select;
      logic                         slot_later;
      store_tag_t                   slot_tag;

      // Match slots
      always_comb begin
        for (int unsigned i = 0; i < DecodeWidth; i++) begin
          slot_hit[i] = checkpoint_slots_s2[a][i]
                        && (rename_map_slot_s2[i].dest_index == grt_reg_t'(r));
        end
      end

      // Keep the youngest matching slot
      always_comb begin
        slot_later = 1'b0;
        slot_tag   = '0;
        for (int i = DecodeWidth - 1; i >= 0; i--) begin
          slot_select[i] = slot_hit[i] && !slot_later;
          slot_later     = slot_later || slot_hit[i];
          slot_tag       = slot_tag | ({StoreBits{slot_select[i]}} & rename_map_dest_tag_s2[i]);
        end
      end

      assign checkpoint_value_s2[a][r] = slot_later ? slot_tag : speculative_map_q[r];
    end
  end

  // Route write ports to checkpoints
  // Ports of one group name distinct checkpoints, so the select is one-hot.
  always_comb begin
    for (int unsigned c = 0; c < NumCheckpoints; c++) begin
      checkpoint_map_d[c] = '0;
      for (int unsigned a = 0; a < CheckpointsPerGroup; a++) begin
        checkpoint_port_s2[c][a] = rename_map_commit_s2 && recover_map_checkpoint_s2[a].valid
                                   && (recover_map_checkpoint_s2[a].checkpoint
                                       == grt_checkpoint_t'(c));
        checkpoint_map_d[c] = checkpoint_map_d[c] |
            ({($bits(checkpoint_map_d[c])) {checkpoint_port_s2[c][a]}} & checkpoint_value_s2[a]);
      end
      checkpoint_enable[c] = |checkpoint_port_s2[c];
    end
  end

  // Store the checkpoints
  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NumCheckpoints; c++) begin
      if (checkpoint_enable[c]) begin
        checkpoint_map_q[c] <= checkpoint_map_d[c];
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
