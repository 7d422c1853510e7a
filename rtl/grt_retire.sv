// Retirement: committed maps and tag release

module grt_retire
  import grt_pkg::*;
(
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  grt_rob_entry_t    [RetireWidth-1:0]                  rob_retire_entry_rt,
    output grt_map_write_t    [ NumDomains-1:0][RetireWidth-1:0] retire_map_write_r1,
    output grt_retire_count_t [ NumDomains-1:0]                  retire_free_advance_r1,
    output grt_release_t      [ NumDomains-1:0][RetireWidth-1:0] retire_mvelim_release_r1,
    input  logic              [ NumDomains-1:0][RetireWidth-1:0] mvelim_retire_free_r1,
    output grt_free_push_t    [ NumDomains-1:0]                  retire_free_push_r2
);

  // Only the domains of this build are registered
  localparam int unsigned DomainIndexBits = $clog2(NumDomains);

  typedef struct packed {
    logic                       eliminated;
    logic [DomainIndexBits-1:0] domain;
    grt_reg_t                   index;
    grt_tag_t                   tag;
    grt_tag_t                   old_tag;
  } retire_entry_t;

  // R1 registers
  logic              [RetireWidth-1:0]                  entry_load_rt;
  logic              [RetireWidth-1:0]                  entry_valid_r1;
  retire_entry_t     [RetireWidth-1:0]                  entry_r1;

  // R1 decode
  logic              [ NumDomains-1:0][RetireWidth-1:0] domain_write_r1;
  logic              [RetireWidth-1:0]                  entry_release_r1;
  logic              [ NumDomains-1:0][RetireWidth-1:0] release_mask_next_r1;

  // R2 registers
  logic              [ NumDomains-1:0][RetireWidth-1:0] release_mask_r2;
  grt_tag_t          [RetireWidth-1:0]                  release_tag_r2;

  // R2 compaction
  grt_retire_count_t [ NumDomains-1:0][RetireWidth-1:0] release_position_r2;

  // Unused port fields
  logic                                                 unused_fields_rt;

  // Keep only entries with a renamed destination
  // An entry without one has no effect on rename state, so its valid bit and
  // payload are not registered.
  always_comb begin
    unused_fields_rt = 1'b0;
    for (int unsigned k = 0; k < RetireWidth; k++) begin
      entry_load_rt[k] = rob_retire_entry_rt[k].valid && rob_retire_entry_rt[k].dest.valid;
      unused_fields_rt ^= ^{rob_retire_entry_rt[k].checkpoint_valid,
                            rob_retire_entry_rt[k].checkpoint,
                            rob_retire_entry_rt[k].dest.domain};
    end
  end

  // Register the retiring group
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_r1 <= '0;
    end else begin
      entry_valid_r1 <= entry_load_rt;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < RetireWidth; k++) begin
      if (entry_load_rt[k]) begin
        entry_r1[k].eliminated <= rob_retire_entry_rt[k].eliminated;
        entry_r1[k].domain     <= DomainIndexBits'(rob_retire_entry_rt[k].dest.domain);
        entry_r1[k].index      <= rob_retire_entry_rt[k].dest.index;
        entry_r1[k].tag        <= rob_retire_entry_rt[k].dest.tag;
        entry_r1[k].old_tag    <= rob_retire_entry_rt[k].dest.old_tag;
      end
    end
  end

  // Decode destinations by domain
  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned k = 0; k < RetireWidth; k++) begin
        domain_write_r1[d][k] = entry_valid_r1[k] && (entry_r1[k].domain == DomainIndexBits'(d));
        retire_map_write_r1[d][k].valid = domain_write_r1[d][k];
        retire_map_write_r1[d][k].index = entry_r1[k].index;
        retire_map_write_r1[d][k].tag = entry_r1[k].tag;
      end
    end
  end

  // Count the popped tags
  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      retire_free_advance_r1[d] = '0;
      for (int unsigned k = 0; k < RetireWidth; k++) begin
        retire_free_advance_r1[d] += grt_retire_count_t'(domain_write_r1[d][k] &&
                                                         !entry_r1[k].eliminated);
      end
    end
  end

  // Hand the releases to the sharer counts
  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned k = 0; k < RetireWidth; k++) begin
        retire_mvelim_release_r1[d][k].valid = domain_write_r1[d][k];
        retire_mvelim_release_r1[d][k].eliminated = entry_r1[k].eliminated;
        retire_mvelim_release_r1[d][k].tag = entry_r1[k].tag;
        retire_mvelim_release_r1[d][k].old_tag = entry_r1[k].old_tag;
      end
    end
  end

  // Keep only the freed old tags
  always_comb begin
    entry_release_r1 = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      release_mask_next_r1[d] = domain_write_r1[d] & mvelim_retire_free_r1[d];
      entry_release_r1 |= release_mask_next_r1[d];
    end
  end

  // Register the released tags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_mask_r2 <= '0;
    end else begin
      release_mask_r2 <= release_mask_next_r1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < RetireWidth; k++) begin
      if (entry_release_r1[k]) begin
        release_tag_r2[k] <= entry_r1[k].old_tag;
      end
    end
  end

  // Number released tags in slot order
  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      release_position_r2[d][0] = '0;
      for (int unsigned k = 1; k < RetireWidth; k++) begin
        release_position_r2[d][k] = release_position_r2[d][k-1] +
            grt_retire_count_t'(release_mask_r2[d][k-1]);
      end
    end
  end

  // Compact into the push
  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      retire_free_push_r2[d].count = release_position_r2[d][RetireWidth-1] +
          grt_retire_count_t'(release_mask_r2[d][RetireWidth-1]);
      for (int unsigned j = 0; j < RetireWidth; j++) begin
        retire_free_push_r2[d].tag[j] = '0;
        for (int unsigned k = j; k < RetireWidth; k++) begin
          if (release_mask_r2[d][k] && (release_position_r2[d][k] == grt_retire_count_t'(j))) begin
            retire_free_push_r2[d].tag[j] |= release_tag_r2[k];
          end
        end
      end
    end
  end

endmodule
