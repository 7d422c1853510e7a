// Operand steering and in-group dependencies

module grt_steer
  import grt_pkg::*;
(
    input  grt_decode_uop_t       [DecodeWidth-1:0] decode_steer_uop_s1,
    input  logic                  [DecodeWidth-1:0] rename_steer_taken_s1,
    input  logic                                    rename_steer_valid_s2,
    input  grt_steer_slot_t       [DecodeWidth-1:0] rename_steer_slot_s2,
    input  grt_checkpoint_count_t                   recover_steer_free_s1,
    output logic                  [DecodeWidth-1:0] steer_rename_take_s1,
    output grt_steer_group_t                        steer_rename_group_s1
);

  localparam int unsigned SlotCountBits = $clog2(NumSources + 1);
  localparam int unsigned LookupCountBits = $clog2(DecodeWidth * NumSources + 1);
  localparam int unsigned LookupBits = $bits(grt_lookup_t);

  typedef logic [SlotCountBits-1:0] slot_count_t;
  typedef logic [LookupCountBits-1:0] lookup_count_t;
  typedef lookup_count_t [DecodeWidth-1:0] slot_counts_t;

  // Test for a renamed operand of this build
  function automatic logic operand_renamed(grt_operand_t operand);
    return operand.valid && operand.domain < DomainBits'(NumDomains) &&
        !(operand.domain == GRT_DOMAIN_INT && operand.index == '0);
  endfunction

  // Encode the youngest set slot
  function automatic grt_slot_t youngest_slot(logic [DecodeWidth-1:0] match);
    grt_slot_t slot;
    slot = '0;
    for (int j = 0; j < DecodeWidth; j++) begin
      slot |= grt_slot_t'(j) & {SlotBits{match[j] && (match >> (j + 1)) == '0}};
    end
    return slot;
  endfunction

  // Sum each slot with the slots before it
  // The Sklansky tree keeps the split decision at three adder levels rather than a ripple of six.
  function automatic slot_counts_t prefix_sum(slot_counts_t count);
    slot_counts_t sum;
    sum = count;
    for (int span = 1; span < DecodeWidth; span *= 2) begin
      for (int i = 0; i < DecodeWidth; i++) begin
        if ((i & span) != 0) begin
          sum[i] += sum[(i&~(span-1))-1];
        end
      end
    end
    return sum;
  endfunction

  // Pick the in-part writer first, the S2 group second
  function automatic grt_bypass_t select_bypass(logic [DecodeWidth-1:0] group_match,
                                                logic [DecodeWidth-1:0] departed_match);
    grt_bypass_t bypass;
    bypass = '0;
    bypass.group_hit = |group_match;
    bypass.group_slot = youngest_slot(group_match);
    if (!bypass.group_hit) begin
      bypass.departed_hit  = |departed_match;
      bypass.departed_slot = youngest_slot(departed_match);
    end
    return bypass;
  endfunction

  logic          [DecodeWidth-1:0]                                    slot_open;
  logic          [DecodeWidth-1:0]                                    slot_checkpoint;
  logic          [DecodeWidth-1:0]                                    dest_renamed;
  logic          [DecodeWidth-1:0][ NumSources-1:0]                   source_renamed;
  logic          [ NumDomains-1:0][DecodeWidth-1:0][  NumSources-1:0] source_in_domain;
  logic          [DecodeWidth-1:0][ NumSources-1:0]                   source_second_int;

  slot_count_t   [ NumDomains-1:1][DecodeWidth-1:0]                   slot_lookups;
  slot_count_t   [ NumDomains-1:1][DecodeWidth-1:0][  NumSources-1:0] slot_lookups_before;
  slot_counts_t  [ NumDomains-1:1]                                    lookups_through;
  slot_counts_t  [ NumDomains-1:1]                                    lookups_before;
  logic          [ NumDomains-1:1][DecodeWidth-1:0][MapReadPorts-1:0] lookups_before_is;
  lookup_count_t [ NumDomains-1:1][DecodeWidth-1:0][  NumSources-1:0] source_rank;
  slot_counts_t                                                       checkpoints_through;
  logic          [DecodeWidth-1:0]                                    lookup_overflow;
  logic          [DecodeWidth-1:0]                                    checkpoint_overflow;
  logic          [DecodeWidth-1:0]                                    take;

  logic          [DecodeWidth-1:0][DecodeWidth-1:0]                   dest_same;
  logic          [DecodeWidth-1:0][DecodeWidth-1:0]                   first_source_match;
  grt_bypass_t   [DecodeWidth-1:0][ NumSources-1:0]                   source_bypass;
  grt_bypass_t   [DecodeWidth-1:0]                                    dest_bypass;
  grt_port_t     [DecodeWidth-1:0][ NumSources-1:0]                   source_port;

  logic          [DecodeWidth-1:0]                                    move_candidate;
  logic          [DecodeWidth-1:0][DecodeWidth-1:0]                   chain_link;
  logic          [DecodeWidth-1:0][DecodeWidth-1:0]                   chain_root;
  grt_port_t     [DecodeWidth-1:0]                                    root_port;

  // Classify operands
  always_comb begin
    for (int i = 0; i < DecodeWidth; i++) begin
      slot_open[i] = decode_steer_uop_s1[i].valid && !rename_steer_taken_s1[i];
      slot_checkpoint[i] = decode_steer_uop_s1[i].branch inside {GRT_BRANCH_COND, GRT_BRANCH_JALR};
      dest_renamed[i] = decode_steer_uop_s1[i].valid &&
          operand_renamed(decode_steer_uop_s1[i].dest);
      for (int k = 0; k < NumSources; k++) begin
        source_renamed[i][k] = decode_steer_uop_s1[i].valid &&
            operand_renamed(decode_steer_uop_s1[i].src[k]);
        // Leave slot valid and the x0 test out of the compacted domains to keep them off the
        // split path. Slot valid is applied later through slot_open and take.
        source_in_domain[GRT_DOMAIN_INT][i][k] = source_renamed[i][k] &&
            decode_steer_uop_s1[i].src[k].domain == GRT_DOMAIN_INT;
        for (int d = 1; d < NumDomains; d++) begin
          source_in_domain[d][i][k] = decode_steer_uop_s1[i].src[k].valid &&
              decode_steer_uop_s1[i].src[k].domain == grt_domain_e'(d);
        end
      end
    end
  end

  // Rank integer sources within their slot
  always_comb begin
    for (int i = 0; i < DecodeWidth; i++) begin
      source_second_int[i] = '0;
      for (int k = 1; k < NumSources; k++) begin
        source_second_int[i][k] = source_second_int[i][k-1] ||
            source_in_domain[GRT_DOMAIN_INT][i][k-1];
      end
    end
  end

  // Count compacted lookups per slot
  always_comb begin
    for (int d = 1; d < NumDomains; d++) begin
      for (int i = 0; i < DecodeWidth; i++) begin
        slot_lookups_before[d][i][0] = '0;
        for (int k = 1; k < NumSources; k++) begin
          slot_lookups_before[d][i][k] = slot_lookups_before[d][i][k-1] +
              slot_count_t'(source_in_domain[d][i][k-1]);
        end
        slot_lookups[d][i] = slot_lookups_before[d][i][NumSources-1] +
            slot_count_t'(source_in_domain[d][i][NumSources-1]);
      end
    end
  end

  // Sum lookups and checkpoints of open slots
  always_comb begin
    slot_counts_t checkpoints;
    for (int d = 1; d < NumDomains; d++) begin
      slot_counts_t lookups;
      for (int i = 0; i < DecodeWidth; i++) begin
        lookups[i] = slot_open[i] ? lookup_count_t'(slot_lookups[d][i]) : '0;
      end
      lookups_through[d] = prefix_sum(lookups);
    end
    for (int i = 0; i < DecodeWidth; i++) begin
      checkpoints[i] = lookup_count_t'(slot_open[i] && slot_checkpoint[i]);
    end
    checkpoints_through = prefix_sum(checkpoints);
  end

  // Rank compacted sources across the part
  always_comb begin
    for (int d = 1; d < NumDomains; d++) begin
      for (int i = 0; i < DecodeWidth; i++) begin
        lookups_before[d][i] = i > 0 ? lookups_through[d][i-1] : '0;
        for (int p = 0; p < MapReadPorts; p++) begin
          lookups_before_is[d][i][p] = lookups_before[d][i] == lookup_count_t'(p);
        end
        for (int k = 0; k < NumSources; k++) begin
          source_rank[d][i][k] = lookups_before[d][i] +
              lookup_count_t'(slot_lookups_before[d][i][k]);
        end
      end
    end
  end

  // Split the group
  always_comb begin
    for (int i = 0; i < DecodeWidth; i++) begin
      lookup_overflow[i] = 1'b0;
      for (int d = 1; d < NumDomains; d++) begin
        lookup_overflow[i] |= lookups_through[d][i] > lookup_count_t'(MapReadPorts);
      end
      checkpoint_overflow[i] =
          checkpoints_through[i] > lookup_count_t'(CheckpointsPerGroup) &&
          recover_steer_free_s1 > grt_checkpoint_count_t'(CheckpointsPerGroup);
      take[i] = slot_open[i] && !lookup_overflow[i] && !checkpoint_overflow[i];
    end
  end

  assign steer_rename_take_s1 = take;

  // Compare destinations within the group
  always_comb begin
    dest_same = '0;
    for (int i = 0; i < DecodeWidth; i++) begin
      for (int j = 0; j < i; j++) begin
        dest_same[i][j] = dest_renamed[i] && dest_renamed[j] &&
            decode_steer_uop_s1[i].dest.domain == decode_steer_uop_s1[j].dest.domain &&
            decode_steer_uop_s1[i].dest.index == decode_steer_uop_s1[j].dest.index;
        dest_same[j][i] = dest_same[i][j];
      end
    end
  end

  // Find source producers
  always_comb begin
    for (int i = 0; i < DecodeWidth; i++) begin
      for (int k = 0; k < NumSources; k++) begin
        logic [DecodeWidth-1:0] group_match;
        logic [DecodeWidth-1:0] departed_match;
        group_match = '0;
        for (int j = 0; j < i; j++) begin
          group_match[j] = slot_open[j] && dest_renamed[j] &&
              decode_steer_uop_s1[j].dest.domain == decode_steer_uop_s1[i].src[k].domain &&
              decode_steer_uop_s1[j].dest.index == decode_steer_uop_s1[i].src[k].index;
        end
        for (int j = 0; j < DecodeWidth; j++) begin
          departed_match[j] = rename_steer_valid_s2 && rename_steer_slot_s2[j].valid &&
              rename_steer_slot_s2[j].dest_valid &&
              rename_steer_slot_s2[j].dest_domain == decode_steer_uop_s1[i].src[k].domain &&
              rename_steer_slot_s2[j].dest_index == decode_steer_uop_s1[i].src[k].index;
        end
        source_bypass[i][k] = select_bypass(group_match, departed_match);
        if (k == 0) begin
          first_source_match[i] = group_match;
        end
      end
    end
  end

  // Find previous writers of each destination
  always_comb begin
    for (int i = 0; i < DecodeWidth; i++) begin
      logic [DecodeWidth-1:0] group_match;
      logic [DecodeWidth-1:0] departed_match;
      group_match = '0;
      for (int j = 0; j < i; j++) begin
        group_match[j] = slot_open[j] && dest_same[i][j];
      end
      for (int j = 0; j < DecodeWidth; j++) begin
        departed_match[j] = rename_steer_valid_s2 && rename_steer_slot_s2[j].valid &&
            rename_steer_slot_s2[j].dest_valid &&
            rename_steer_slot_s2[j].dest_domain == decode_steer_uop_s1[i].dest.domain &&
            rename_steer_slot_s2[j].dest_index == decode_steer_uop_s1[i].dest.index;
      end
      dest_bypass[i] = select_bypass(group_match, departed_match);
    end
  end

  // Assign map read ports
  always_comb begin
    for (int i = 0; i < DecodeWidth; i++) begin
      for (int k = 0; k < NumSources; k++) begin
        source_port[i][k] = '0;
        if (source_in_domain[GRT_DOMAIN_INT][i][k]) begin
          source_port[i][k] = grt_port_t'(IntPortsPerSlot * i) |
              grt_port_t'(source_second_int[i][k]);
        end
        for (int d = 1; d < NumDomains; d++) begin
          if (source_in_domain[d][i][k]) begin
            source_port[i][k] = grt_port_t'(source_rank[d][i][k]);
          end
        end
      end
    end
  end

  // Find elimination candidates
  always_comb begin
    for (int i = 0; i < DecodeWidth; i++) begin
      move_candidate[i] = decode_steer_uop_s1[i].move && dest_renamed[i] && source_renamed[i][0] &&
          decode_steer_uop_s1[i].src[0].domain == decode_steer_uop_s1[i].dest.domain &&
          decode_steer_uop_s1[i].dest.domain inside {GRT_DOMAIN_INT, GRT_DOMAIN_FP} &&
          decode_steer_uop_s1[i].src[0].index != decode_steer_uop_s1[i].dest.index;
    end
  end

  // Link each candidate to a candidate producer
  // A slot without a link points at itself, so following the links ends at the chain start.
  always_comb begin
    for (int i = 0; i < DecodeWidth; i++) begin
      logic [DecodeWidth-1:0] link;
      for (int j = 0; j < DecodeWidth; j++) begin
        link[j] = move_candidate[i] && move_candidate[j] && first_source_match[i][j] &&
            (first_source_match[i] >> (j + 1)) == '0;
      end
      chain_link[i] = link;
      chain_link[i][i] = !(|link);
    end
  end

  // Follow the links by pointer doubling
  // Three doublings cover the five links of the longest chain, so the select is three AND-OR
  // levels deep rather than five.
  always_comb begin
    chain_root = chain_link;
    for (int span = 1; span < DecodeWidth - 1; span *= 2) begin
      logic [DecodeWidth-1:0][DecodeWidth-1:0] next_root;
      next_root = '0;
      for (int i = 0; i < DecodeWidth; i++) begin
        for (int j = 0; j < DecodeWidth; j++) begin
          if (chain_root[i][j]) begin
            next_root[i] |= chain_root[j];
          end
        end
      end
      chain_root = next_root;
    end
  end

  // Select the root source port
  always_comb begin
    for (int i = 0; i < DecodeWidth; i++) begin
      root_port[i] = '0;
      for (int j = 0; j <= i; j++) begin
        root_port[i] |= source_port[j][0] & {PortBits{chain_root[i][j]}};
      end
    end
  end

  // Build the slots of the part
  always_comb begin
    for (int i = 0; i < DecodeWidth; i++) begin
      grt_domain_e dest_domain;
      grt_reg_t dest_index;
      grt_operand_t [NumSources-1:0] src;
      grt_steer_slot_t slot;
      dest_domain = decode_steer_uop_s1[i].dest.domain;
      dest_index = decode_steer_uop_s1[i].dest.index;
      src = decode_steer_uop_s1[i].src;
      slot = '0;
      // Pass the destination index ungated, because the maps read the old tag with it before
      // the split is known. It counts only with dest_valid.
      slot.dest_index = dest_index;
      if (take[i]) begin
        slot.valid = 1'b1;
        slot.checkpoint = slot_checkpoint[i];
        slot.dest_valid = dest_renamed[i];
        if (dest_renamed[i]) begin
          slot.dest_domain = dest_domain;
          slot.dest_bypass = dest_bypass[i];
          slot.map_write   = 1'b1;
          for (int j = i + 1; j < DecodeWidth; j++) begin
            if (take[j] && dest_same[i][j]) begin
              slot.map_write = 1'b0;
            end
          end
        end
        if (move_candidate[i]) begin
          slot.move = 1'b1;
          slot.root_port = root_port[i];
        end
        for (int k = 0; k < NumSources; k++) begin
          if (source_renamed[i][k]) begin
            slot.src[k].valid  = 1'b1;
            slot.src[k].domain = src[k].domain;
            slot.src[k].port   = source_port[i][k];
            if (dest_renamed[i] && src[k].domain != dest_domain &&
                !decode_steer_uop_s1[i].memory) begin
              slot.crossing = 1'b1;
            end
          end
        end
      end
      steer_rename_group_s1.slot[i] = slot;
    end
  end

  // Gather lookups onto the ports
  // Only the valid bit waits for the split, so that the map read does not. Every open slot has
  // its own ports, which lets the index and bypass of an untaken slot fill a port left invalid.
  always_comb begin
    steer_rename_group_s1.lookup = '0;
    for (int i = 0; i < DecodeWidth; i++) begin
      for (int k = 0; k < NumSources; k++) begin
        grt_lookup_t entry;
        entry.valid  = take[i];
        entry.index  = decode_steer_uop_s1[i].src[k].index;
        entry.bypass = source_bypass[i][k];

        for (int n = 0; n < IntPortsPerSlot; n++) begin
          steer_rename_group_s1.lookup[GRT_DOMAIN_INT][IntPortsPerSlot*i+n] |= entry &
              {LookupBits{source_in_domain[GRT_DOMAIN_INT][i][k] &&
                          source_second_int[i][k] == (n != 0)}};
        end

        // Match the port on the decoded slot base and the offset in the slot to keep the rank
        // adder away from the map read. A rank never exceeds the flat position, so port p skips
        // the sources before position p.
        for (int d = 1; d < NumDomains; d++) begin
          for (int p = 0; p < MapReadPorts && p <= NumSources * i + k; p++) begin
            logic select;
            select = 1'b0;
            for (int offset = 0; offset <= k && offset <= p; offset++) begin
              select |= lookups_before_is[d][i][p-offset] &&
                  slot_lookups_before[d][i][k] == slot_count_t'(offset);
            end
            steer_rename_group_s1.lookup[d][p] |= entry &
                {LookupBits{slot_open[i] && source_in_domain[d][i][k] && select}};
          end
        end
      end
    end
  end

endmodule
