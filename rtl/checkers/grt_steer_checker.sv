// Steering checker

module grt_steer_checker
  import grt_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input grt_decode_uop_t       [DecodeWidth-1:0] decode_steer_uop_s1,
    input logic                  [DecodeWidth-1:0] rename_steer_taken_s1,
    input logic                                    rename_steer_valid_s2,
    input grt_steer_slot_t       [DecodeWidth-1:0] rename_steer_slot_s2,
    input grt_checkpoint_count_t                   recover_steer_free_s1,
    input logic                  [DecodeWidth-1:0] steer_rename_take_s1,
    input grt_steer_group_t                        steer_rename_group_s1
);

  // Test for a renamed operand of this build
  function automatic logic renamed(grt_operand_t operand);
    return operand.valid && int'(operand.domain) < NumDomains &&
        !(operand.domain == GRT_DOMAIN_INT && operand.index == '0);
  endfunction

  // Apply the candidate rule to one decode slot
  function automatic logic candidate(int slot);
    grt_operand_t dest;
    grt_operand_t source;
    logic both_renamed;
    dest = decode_steer_uop_s1[slot].dest;
    source = decode_steer_uop_s1[slot].src[0];
    both_renamed = renamed(dest) && renamed(source);
    return decode_steer_uop_s1[slot].valid && decode_steer_uop_s1[slot].move && both_renamed &&
        source.domain == dest.domain && source.index != dest.index &&
        dest.domain inside {GRT_DOMAIN_INT, GRT_DOMAIN_FP};
  endfunction

  // Sample at the clock edge of the top, where it also holds off in reset, because grt_steer
  // has no clock and its inputs only count where a flop takes them.
  always @(posedge clk_i) begin
    logic [DecodeWidth-1:0] open;
    int unsigned checkpoints;
    checkpoints = 0;
    if (rst_ni) begin
      for (int i = 0; i < DecodeWidth; i++) begin
        open[i] = decode_steer_uop_s1[i].valid && !rename_steer_taken_s1[i];
      end

      // Check decode group shape
      assert (recover_steer_free_s1 <= grt_checkpoint_count_t'(NumCheckpoints))
      else $error("free checkpoint count %0d out of range", recover_steer_free_s1);
      for (int i = 1; i < DecodeWidth; i++) begin
        assert (!decode_steer_uop_s1[i].valid || decode_steer_uop_s1[i-1].valid)
        else $error("slot %0d valid after an invalid slot", i);
        assert (!rename_steer_taken_s1[i] || rename_steer_taken_s1[i-1])
        else $error("taken slots are not a prefix at slot %0d", i);
      end
      for (int i = 0; i < DecodeWidth; i++) begin
        int unsigned integer_sources;
        integer_sources = 0;
        assert (!rename_steer_taken_s1[i] || decode_steer_uop_s1[i].valid)
        else $error("invalid slot %0d is marked taken", i);
        for (int k = 0; k < NumSources; k++) begin
          if (decode_steer_uop_s1[i].valid && decode_steer_uop_s1[i].src[k].valid) begin
            assert (decode_steer_uop_s1[i].src[k].domain < DomainBits'(NumDomains))
            else $error("slot %0d source %0d names a domain outside the build", i, k);
            integer_sources += int'(decode_steer_uop_s1[i].src[k].domain == GRT_DOMAIN_INT);
          end
        end
        assert (!decode_steer_uop_s1[i].valid || integer_sources <= IntPortsPerSlot)
        else $error("slot %0d has %0d integer sources", i, integer_sources);
      end

      // Check the part is a run from the first open slot
      assert ((|open) == (|steer_rename_take_s1))
      else $error("take %b does not match open slots %b", steer_rename_take_s1, open);
      for (int i = 0; i < DecodeWidth; i++) begin
        assert (!steer_rename_take_s1[i] || open[i])
        else $error("slot %0d taken but not open", i);
        assert (!steer_rename_take_s1[i] || i == 0 || steer_rename_take_s1[i-1] ||
                    rename_steer_taken_s1[i-1])
        else $error("take %b is not contiguous", steer_rename_take_s1);
        assert (steer_rename_group_s1.slot[i].valid == steer_rename_take_s1[i])
        else $error("slot %0d valid differs from take", i);
        checkpoints += int'(steer_rename_take_s1[i] && steer_rename_group_s1.slot[i].checkpoint);
      end
      assert (checkpoints <= CheckpointsPerGroup ||
                  recover_steer_free_s1 <= grt_checkpoint_count_t'(CheckpointsPerGroup))
      else $error("part holds %0d checkpointed branches", checkpoints);

      // Check routes and bypass selects
      for (int i = 0; i < DecodeWidth; i++) begin
        grt_bypass_t dest_bypass;
        grt_route_t [NumSources-1:0] route;
        dest_bypass = steer_rename_group_s1.slot[i].dest_bypass;
        route = steer_rename_group_s1.slot[i].src;
        assert (!(dest_bypass.group_hit && dest_bypass.departed_hit))
        else $error("slot %0d destination has two bypass hits", i);
        assert (!dest_bypass.departed_hit || rename_steer_valid_s2 &&
                    rename_steer_slot_s2[dest_bypass.departed_slot].dest_valid)
        else $error("slot %0d destination hits an empty S2 slot", i);
        assert (!dest_bypass.group_hit || int'(dest_bypass.group_slot) < i &&
                    steer_rename_take_s1[dest_bypass.group_slot])
        else $error("slot %0d destination hits a slot outside the part", i);
        for (int k = 0; k < NumSources; k++) begin
          if (route[k].valid) begin
            assert (route[k].port < grt_port_t'(MapReadPorts) &&
                        steer_rename_group_s1.lookup[route[k].domain][route[k].port].valid &&
                        steer_rename_group_s1.lookup[route[k].domain][route[k].port].index ==
                        decode_steer_uop_s1[i].src[k].index)
            else $error("slot %0d source %0d has a bad route", i, k);
          end
        end
      end

      // Check candidates and chain roots
      for (int i = 0; i < DecodeWidth; i++) begin
        logic move;
        grt_port_t root_port;
        grt_domain_e domain;
        int root;
        move = steer_rename_group_s1.slot[i].move;
        root_port = steer_rename_group_s1.slot[i].root_port;
        assert (move == (steer_rename_take_s1[i] && candidate(i)))
        else $error("slot %0d move flag %0b disagrees with the candidate rule", i, move);
        root = i;
        if (move) begin
          for (int step = 0; step < DecodeWidth; step++) begin
            grt_domain_e source_domain;
            grt_reg_t source_index;
            int producer;
            source_domain = decode_steer_uop_s1[root].src[0].domain;
            source_index = decode_steer_uop_s1[root].src[0].index;
            producer = -1;
            for (int j = 0; j < root; j++) begin
              grt_operand_t dest;
              logic writer;
              dest   = decode_steer_uop_s1[j].dest;
              writer = renamed(dest);
              if (steer_rename_take_s1[j] && writer && dest.domain == source_domain &&
                  dest.index == source_index) begin
                producer = j;
              end
            end
            if (producer >= 0 && candidate(producer)) begin
              root = producer;
            end
          end
          domain = decode_steer_uop_s1[i].dest.domain;
          assert (root_port == steer_rename_group_s1.slot[root].src[0].port &&
                      steer_rename_group_s1.lookup[domain][root_port].valid &&
                      steer_rename_group_s1.lookup[domain][root_port].index ==
                      decode_steer_uop_s1[root].src[0].index)
          else $error("slot %0d root port %0d, expected the port of slot %0d", i, root_port, root);
        end else begin
          assert (root_port == '0)
          else $error("slot %0d root port %0d without a candidate", i, root_port);
        end
      end

      for (int d = 0; d < NumDomains; d++) begin
        for (int p = 0; p < MapReadPorts; p++) begin
          assert (!(steer_rename_group_s1.lookup[d][p].bypass.group_hit &&
                        steer_rename_group_s1.lookup[d][p].bypass.departed_hit))
          else $error("domain %0d port %0d has two bypass hits", d, p);
        end
      end
    end
  end

endmodule

bind grt_rename grt_steer_checker u_grt_steer_checker (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .decode_steer_uop_s1  (decode_steer_uop_s1),
    .rename_steer_taken_s1(rename_taken_s1_q),
    .rename_steer_valid_s2(rename_valid_s2_q),
    .rename_steer_slot_s2 (rename_group_s2_q.slot),
    .recover_steer_free_s1(recover_steer_free_s1),
    .steer_rename_take_s1 (steer_rename_take_s1),
    .steer_rename_group_s1(steer_rename_group_s1)
);
