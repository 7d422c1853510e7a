// Formal harness definitions

package grt_formal_pkg;
  import grt_pkg::*;

  // Reorder buffer of the harness
  // Nine entries are the fewest that can hold eight checkpointed branches and a branch renamed
  // without a checkpoint, which is what a walk needs.
  localparam int unsigned RobDepth = 9;
  localparam int unsigned RobIndexBits = $clog2(RobDepth + 1);
  localparam int unsigned NumTags = 1 << TagBits;
  localparam int unsigned RefBits = 6;
  localparam int unsigned BeatBits = $clog2(WalkWidth + 1);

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
