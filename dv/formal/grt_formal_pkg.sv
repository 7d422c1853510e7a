// Formal harness definitions

package grt_formal_pkg;
  import grt_pkg::*;

  // Reorder buffer of the harness
  // A walk after a full window needs a branch renamed without a checkpoint behind one branch per
  // checkpoint. The narrow configuration adds one entry so that the FP free list can run dry.
`ifdef GRT_NARROW
  localparam int unsigned RobDepth = NumCheckpoints + 2;
`else
  localparam int unsigned RobDepth = NumCheckpoints + 1;
`endif
  localparam int unsigned RobIndexBits = $clog2(RobDepth + 1);
  localparam int unsigned NumTags = 1 << TagBits;
  localparam int unsigned RefBits = 6;
  localparam int unsigned BeatBits = $clog2(WalkWidth + 1);
  // A tag holds at most three references beyond its first, as the sharer counts allow
  localparam int unsigned SharerLimit = 3;

  // Group of checks that a proof run asserts, zero for all
`ifdef GRT_FORMAL_GROUP
  localparam int unsigned ProvedGroup = `GRT_FORMAL_GROUP;
`else
  localparam int unsigned ProvedGroup = 0;
`endif

  // Name the group of each check
  // Groups 1 to 6 are proved across one clock edge. Group 7 holds the three invariants, which
  // follow from the earlier groups within one cycle.
  function automatic int unsigned check_group(string label);
    case (label)
      "l_held", "l_free_checkpoints", "l_age", "l_checkpoint_range", "l_checkpoint_younger":
      return 2;
      "l_speculative", "l_old_tag", "l_checkpoint_map", "a_committed_map": return 3;
      "l_stage2_dest", "l_stage2_old_tag", "l_stage2_map_write", "l_stage2_dest_bypass",
          "l_lookup_index", "l_lookup_group", "l_lookup_held", "l_root_lookup", "l_root_value":
      return 4;
      "l_head", "l_count", "l_window", "l_allocated", "l_checkpoint_head", "l_pushed",
          "l_pushed_once", "l_free_unmapped", "l_free_distinct", "l_placed":
      return 5;
      "l_queue", "l_queued", "l_queue_length", "l_checkpoint_tail", "l_shared_count",
          "l_shared_entry", "l_shared_once", "l_sharer_limit", "l_shared_root",
          "l_alloc_unmapped", "l_alloc_once":
      return 6;
      "a_tag_state", "a_tag_sharers", "a_speculative_mapped", "a_alloc_not_live", "a_recovered_map":
      return 7;
      default: return 1;
    endcase
  endfunction

  // Test whether a run asserts a check, or assumes it in the same cycle
  function automatic logic proved(string label);
    return ProvedGroup == 0 || check_group(label) == ProvedGroup;
  endfunction

  function automatic logic earlier(string label);
    return check_group(label) < ProvedGroup;
  endfunction

  typedef logic [RobIndexBits-1:0] grt_formal_index_t;
  typedef logic [RefBits-1:0] grt_formal_refs_t;

  // Free choices of one cycle, turned into legal stimulus by the harness
  typedef struct packed {
    logic                                                decode_valid;
    grt_decode_uop_t [DecodeWidth-1:0]                   decode_uop;
    logic                                                dispatch_ready;
    grt_retire_count_t                                   retire_count;
    logic                                                flush;
    logic [ResolveWidth-1:0]                             resolve_valid;
    grt_formal_index_t [ResolveWidth-1:0]                resolve_index;
    logic                                                redirect_valid;
    grt_formal_index_t                                   redirect_index;
    grt_checkpoint_t                                     redirect_garbage;
    logic [BeatBits-1:0]                                 walk_count;
    logic [NumDomains-1:0][WakeupWidth-1:0]              wakeup_valid;
    grt_formal_index_t [NumDomains-1:0][WakeupWidth-1:0] wakeup_index;
  } grt_formal_choice_t;

  // Reorder-buffer entry with the branch unit's view of it
  typedef struct packed {
    grt_rob_entry_t entry;
    logic           branch;
    logic           resolved;
  } grt_formal_rob_t;

endpackage
