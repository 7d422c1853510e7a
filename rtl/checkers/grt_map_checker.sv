// Rename map checks

module grt_map_checker
  import grt_pkg::*;
#(
    parameter grt_domain_e Domain     = GRT_DOMAIN_INT,
    parameter int unsigned FirstIndex = 1,
    parameter int unsigned StoreBits  = TagBits
) (
    input logic clk_i,
    input logic rst_ni,
    input grt_lookup_t [MapReadPorts-1:0] steer_map_lookup_s1,
    input logic rename_map_load_s1,
    input grt_lookup_t [MapReadPorts-1:0] rename_map_lookup_s2,
    input grt_steer_slot_t [DecodeWidth-1:0] rename_map_slot_s2,
    input logic [DecodeWidth-1:0][StoreBits-1:0] rename_map_dest_tag_s2,
    input logic rename_map_commit_s2,
    input grt_checkpoint_write_t [CheckpointsPerGroup-1:0] recover_map_checkpoint_s2,
    input grt_checkpoint_ref_t recover_map_restore_ex,
    input logic recover_map_flush_r2,
    input grt_rob_entry_t [WalkWidth-1:0] recover_map_walk_wk,
    input grt_map_write_t [RetireWidth-1:0] retire_map_write_r1,
    input logic [DecodeWidth-1:0] slot_dest_s2,
    input logic [ArchRegs-1:FirstIndex][StoreBits-1:0] speculative_map_q,
    input logic [ArchRegs-1:FirstIndex][StoreBits-1:0] committed_map_q,
    input logic [NumCheckpoints-1:0][ArchRegs-1:FirstIndex][StoreBits-1:0] checkpoint_map_q
);

  typedef logic [StoreBits-1:0] store_tag_t;

  // Copy the reset for disable iff
  // Lint otherwise reports rst_ni as flopped both synchronously and asynchronously.
  logic reset_active;

  assign reset_active = !rst_ni;

  // Renamed register numbers
  logic [2**RegBits-1:0] index_valid;

  always_comb begin
    for (int r = 0; r < 2 ** RegBits; r++) begin
      index_valid[r] = (r >= int'(FirstIndex)) && (r < int'(ArchRegs));
    end
  end

  // Map after each checkpoint's slot
  // Slots up to the branch are applied in order, so a later slot overwrites an earlier one.
  store_tag_t [CheckpointsPerGroup-1:0][ArchRegs-1:FirstIndex] branch_map;

  always_comb begin
    for (int unsigned a = 0; a < CheckpointsPerGroup; a++) begin
      branch_map[a] = speculative_map_q;
      for (int unsigned i = 0; i < DecodeWidth; i++) begin
        if (slot_dest_s2[i] && (grt_slot_t'(i) <= recover_map_checkpoint_s2[a].slot)) begin
          for (int r = FirstIndex; r < ArchRegs; r++) begin
            if (rename_map_slot_s2[i].dest_index == grt_reg_t'(r)) begin
              branch_map[a][r] = rename_map_dest_tag_s2[i];
            end
          end
        end
      end
    end
  end

  // Keep a full shadow map per checkpoint
  store_tag_t [   NumCheckpoints-1:0][ArchRegs-1:FirstIndex] shadow_map_q;
  logic       [   NumCheckpoints-1:0]                        shadow_valid_q;
  store_tag_t [ArchRegs-1:FirstIndex]                        restore_map;

  // Mark written checkpoints
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= '0;
    end else begin
      for (int unsigned a = 0; a < CheckpointsPerGroup; a++) begin
        if (rename_map_commit_s2 && recover_map_checkpoint_s2[a].valid) begin
          shadow_valid_q[recover_map_checkpoint_s2[a].checkpoint] <= 1'b1;
        end
      end
    end
  end

  // Store the map after each branch
  always_ff @(posedge clk_i) begin
    for (int unsigned a = 0; a < CheckpointsPerGroup; a++) begin
      if (rename_map_commit_s2 && recover_map_checkpoint_s2[a].valid) begin
        shadow_map_q[recover_map_checkpoint_s2[a].checkpoint] <= branch_map[a];
      end
    end
  end

  assign restore_map = shadow_map_q[recover_map_restore_ex.checkpoint];

  // Expected map after a walk beat
  // Entries are applied youngest first, so each later entry overwrites an earlier one.
  logic       [        WalkWidth-1:0] walk_entry;
  logic       [        WalkWidth-1:0] walk_valid;
  logic                               walk_any;
  store_tag_t [ArchRegs-1:FirstIndex] walk_map;

  always_comb begin
    walk_any = 1'b0;
    walk_map = speculative_map_q;
    for (int unsigned e = 0; e < WalkWidth; e++) begin
      walk_valid[e] = recover_map_walk_wk[e].valid;
      walk_entry[e] = recover_map_walk_wk[e].valid && recover_map_walk_wk[e].dest.valid
                      && (recover_map_walk_wk[e].dest.domain == Domain);
      if (walk_entry[e]) begin
        walk_any = 1'b1;
        for (int r = FirstIndex; r < ArchRegs; r++) begin
          if (recover_map_walk_wk[e].dest.index == grt_reg_t'(r)) begin
            walk_map[r] = recover_map_walk_wk[e].dest.old_tag[StoreBits-1:0];
          end
        end
      end
    end
  end

  // Expected in-group writers
  logic      [DecodeWidth-1:0] dest_younger;
  logic      [DecodeWidth-1:0] old_hit;
  grt_slot_t [DecodeWidth-1:0] old_slot;

  always_comb begin
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      dest_younger[i] = 1'b0;
      old_hit[i]      = 1'b0;
      old_slot[i]     = '0;
      for (int unsigned j = 0; j < DecodeWidth; j++) begin
        if (slot_dest_s2[j] && (rename_map_slot_s2[j].dest_index
                                == rename_map_slot_s2[i].dest_index)) begin
          if (j > i) begin
            dest_younger[i] = 1'b1;
          end else if (j < i) begin
            old_hit[i]  = 1'b1;
            old_slot[i] = grt_slot_t'(j);
          end
        end
      end
    end
  end

  // Expected source bypass
  // A source takes the youngest earlier slot of its own group that writes its register.
  logic      [DecodeWidth-1:0][NumSources-1:0] source_routed;
  grt_port_t [DecodeWidth-1:0][NumSources-1:0] source_port;
  logic      [DecodeWidth-1:0][NumSources-1:0] source_hit;
  grt_slot_t [DecodeWidth-1:0][NumSources-1:0] source_slot;

  always_comb begin
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      for (int unsigned k = 0; k < NumSources; k++) begin
        source_routed[i][k] = rename_map_slot_s2[i].valid && rename_map_slot_s2[i].src[k].valid
                              && (rename_map_slot_s2[i].src[k].domain == Domain);
        source_port[i][k] = rename_map_slot_s2[i].src[k].port;
        source_hit[i][k] = 1'b0;
        source_slot[i][k] = '0;
        for (int unsigned j = 0; j < i; j++) begin
          if (slot_dest_s2[j] && (rename_map_slot_s2[j].dest_index
                                  == rename_map_lookup_s2[source_port[i][k]].index)) begin
            source_hit[i][k]  = 1'b1;
            source_slot[i][k] = grt_slot_t'(j);
          end
        end
      end
    end
  end

  // Recovery never meets a commit
  a_commit_alone :
  assert property (@(posedge clk_i) disable iff (reset_active)
    rename_map_commit_s2 |-> !recover_map_restore_ex.valid && !recover_map_flush_r2 && !walk_any);

  // Hold the map when idle
  a_map_stable :
  assert property (@(posedge clk_i) disable iff (reset_active)
    !rename_map_commit_s2 && !recover_map_restore_ex.valid && !recover_map_flush_r2 && !walk_any
    |=> $stable(
      speculative_map_q
  ));

  // Write old tags back on a walk beat
  a_walk_write :
  assert property (@(posedge clk_i) disable iff (reset_active)
    walk_any && !recover_map_restore_ex.valid && !recover_map_flush_r2
    |=> speculative_map_q == $past(
      walk_map
  ));

  for (genvar e = 0; e < WalkWidth; e++) begin : g_walk
    a_walk_index :
    assert property (@(posedge clk_i) disable iff (reset_active)
      walk_entry[e] |-> index_valid[recover_map_walk_wk[e].dest.index]);

    // Old tags must fit the stored width
    a_walk_tag_width :
    assert property (@(posedge clk_i) disable iff (reset_active)
      walk_entry[e] |-> int'(recover_map_walk_wk[e].dest.old_tag) < (1 << StoreBits));
  end

  // Copy on flush and restore
  a_flush_copy :
  assert property (@(posedge clk_i) disable iff (reset_active)
    recover_map_flush_r2 |=> speculative_map_q == $past(
      committed_map_q
  ));

  // Restore the map after the branch's slot exactly
  a_restore_written :
  assert property (@(posedge clk_i) disable iff (reset_active)
    recover_map_restore_ex.valid |-> shadow_valid_q[recover_map_restore_ex.checkpoint]);

  a_restore_copy :
  assert property (@(posedge clk_i) disable iff (reset_active)
    recover_map_restore_ex.valid && !recover_map_flush_r2
    |=> speculative_map_q == $past(
      restore_map
  ));

  // A restore takes the walk ports for its records
  a_restore_no_walk :
  assert property (@(posedge clk_i) disable iff (reset_active)
    recover_map_restore_ex.valid |-> walk_valid == '0);

  // Map reads of S1
  for (genvar p = 0; p < MapReadPorts; p++) begin : g_read
    a_read_index :
    assert property (@(posedge clk_i) disable iff (reset_active)
      rename_map_load_s1 && steer_map_lookup_s1[p].valid
      |-> index_valid[steer_map_lookup_s1[p].index]);

    a_departed_slot :
    assert property (@(posedge clk_i) disable iff (reset_active)
      rename_map_commit_s2 && rename_map_lookup_s2[p].valid
      && rename_map_lookup_s2[p].bypass.departed_hit
      |-> rename_map_lookup_s2[p].bypass.departed_slot < grt_slot_t'(DecodeWidth));
  end

  // Steering of the group in S2
  for (genvar i = 0; i < DecodeWidth; i++) begin : g_slot
    a_dest_index :
    assert property (@(posedge clk_i) disable iff (reset_active)
      rename_map_commit_s2 && slot_dest_s2[i]
      |-> index_valid[rename_map_slot_s2[i].dest_index]);

    a_youngest_writer :
    assert property (@(posedge clk_i) disable iff (reset_active)
      rename_map_commit_s2 && slot_dest_s2[i]
      |-> rename_map_slot_s2[i].map_write == !dest_younger[i]);

    a_old_group_hit :
    assert property (@(posedge clk_i) disable iff (reset_active)
      rename_map_commit_s2 && slot_dest_s2[i]
      |-> rename_map_slot_s2[i].dest_bypass.group_hit == old_hit[i]
          && (!old_hit[i] || rename_map_slot_s2[i].dest_bypass.group_slot == old_slot[i]));

    a_old_departed_slot :
    assert property (@(posedge clk_i) disable iff (reset_active)
      rename_map_commit_s2 && slot_dest_s2[i]
      && rename_map_slot_s2[i].dest_bypass.departed_hit
      |-> rename_map_slot_s2[i].dest_bypass.departed_slot < grt_slot_t'(DecodeWidth));

    for (genvar k = 0; k < NumSources; k++) begin : g_source
      a_source_group_hit :
      assert property (@(posedge clk_i) disable iff (reset_active)
        rename_map_commit_s2 && source_routed[i][k]
        |-> rename_map_lookup_s2[source_port[i][k]].bypass.group_hit == source_hit[i][k]
            && (!source_hit[i][k]
                || rename_map_lookup_s2[source_port[i][k]].bypass.group_slot
                   == source_slot[i][k]));
    end
  end

  // Checkpoint writes
  for (genvar a = 0; a < CheckpointsPerGroup; a++) begin : g_checkpoint
    a_checkpoint_slot :
    assert property (@(posedge clk_i) disable iff (reset_active)
      rename_map_commit_s2 && recover_map_checkpoint_s2[a].valid
      |-> recover_map_checkpoint_s2[a].slot < grt_slot_t'(DecodeWidth)
          && rename_map_slot_s2[recover_map_checkpoint_s2[a].slot].valid);

    for (genvar b = a + 1; b < CheckpointsPerGroup; b++) begin : g_other
      a_checkpoint_distinct :
      assert property (@(posedge clk_i) disable iff (reset_active)
        rename_map_commit_s2 && recover_map_checkpoint_s2[a].valid
        && recover_map_checkpoint_s2[b].valid
        |-> recover_map_checkpoint_s2[a].checkpoint != recover_map_checkpoint_s2[b].checkpoint);
    end

    // Store the map after the whole group
    a_checkpoint_group :
    assert property (@(posedge clk_i) disable iff (reset_active)
      rename_map_commit_s2 && recover_map_checkpoint_s2[a].valid
      |=> checkpoint_map_q[$past(
        recover_map_checkpoint_s2[a].checkpoint
    )] == speculative_map_q);
  end

  // Committed writes
  for (genvar w = 0; w < RetireWidth; w++) begin : g_retire
    logic later_same;

    always_comb begin
      later_same = 1'b0;
      for (int unsigned v = w + 1; v < RetireWidth; v++) begin
        later_same = later_same || (retire_map_write_r1[v].valid
                                    && (retire_map_write_r1[v].index
                                        == retire_map_write_r1[w].index));
      end
    end

    a_retire_index :
    assert property (@(posedge clk_i) disable iff (reset_active)
      retire_map_write_r1[w].valid
      |-> index_valid[retire_map_write_r1[w].index]);

    a_retire_tag_width :
    assert property (@(posedge clk_i) disable iff (reset_active)
      retire_map_write_r1[w].valid |-> int'(retire_map_write_r1[w].tag) < (1 << StoreBits));

    a_retire_write :
    assert property (@(posedge clk_i) disable iff (reset_active)
      retire_map_write_r1[w].valid && !later_same
      |=> committed_map_q[$past(
        retire_map_write_r1[w].index
    )] == $past(
        retire_map_write_r1[w].tag[StoreBits-1:0]
    ));
  end

endmodule

bind grt_map_table grt_map_checker #(
    .Domain    (Domain),
    .FirstIndex(FirstIndex),
    .StoreBits (StoreBits)
) u_grt_map_checker (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .steer_map_lookup_s1      (steer_map_lookup_s1),
    .rename_map_load_s1       (rename_map_load_s1),
    .rename_map_lookup_s2     (rename_map_lookup_s2),
    .rename_map_slot_s2       (rename_map_slot_s2),
    .rename_map_dest_tag_s2   (rename_map_dest_tag_s2),
    .rename_map_commit_s2     (rename_map_commit_s2),
    .recover_map_checkpoint_s2(recover_map_checkpoint_s2),
    .recover_map_restore_ex   (recover_map_restore_ex),
    .recover_map_flush_r2     (recover_map_flush_r2),
    .recover_map_walk_wk      (recover_map_walk_wk),
    .retire_map_write_r1      (retire_map_write_r1),
    .slot_dest_s2             (slot_dest_s2),
    .speculative_map_q        (speculative_map_q),
    .committed_map_q          (committed_map_q),
    .checkpoint_map_q         (checkpoint_map_q)
);
