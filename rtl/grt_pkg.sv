// Gorget-RAT shared definitions

package grt_pkg;

  // Build selection
`ifdef GRT_VECTOR
  localparam int unsigned NumDomains = 3;
  localparam int unsigned NumSources = 4;
`else
  localparam int unsigned NumDomains = 2;
  localparam int unsigned NumSources = 3;
`endif

  // Group, retirement and port widths
`ifdef GRT_NARROW
  // Narrow formal configuration
  localparam int unsigned DecodeWidth = 3;
  localparam int unsigned RetireWidth = 2;
  localparam int unsigned WalkWidth = 2;
  localparam int unsigned WakeupWidth = 2;
  localparam int unsigned ResolveWidth = 2;
  localparam int unsigned MapReadPorts = 6;
  localparam int unsigned IntPortsPerSlot = 2;
  localparam int unsigned NumCheckpoints = 3;
  localparam int unsigned CheckpointsPerGroup = 2;
  localparam int unsigned ElimQueueDepth = 4;
  localparam int unsigned NumBanks = 4;
`else
  localparam int unsigned DecodeWidth = 6;
  localparam int unsigned RetireWidth = 8;
  localparam int unsigned WalkWidth = 8;
  localparam int unsigned WakeupWidth = 6;
  localparam int unsigned ResolveWidth = 2;
  localparam int unsigned MapReadPorts = 12;
  localparam int unsigned IntPortsPerSlot = 2;
  localparam int unsigned NumCheckpoints = 8;
  localparam int unsigned CheckpointsPerGroup = 3;
  localparam int unsigned ElimQueueDepth = 16;
  localparam int unsigned NumBanks = 8;
`endif

  // Domain sizes, small formal configuration
`ifdef GRT_SMALL
  localparam int unsigned ArchRegs = 8;
  localparam int unsigned TagBits = 4;
  localparam int unsigned PhysRegs[3] = '{16, 16, 16};
`else
  localparam int unsigned ArchRegs = 32;
  localparam int unsigned TagBits = 8;
  localparam int unsigned PhysRegs[3] = '{224, 192, 128};
`endif

  // First renamed register per domain (x0 is never renamed)
  localparam int unsigned FirstReg[3] = '{1, 0, 0};

  // Derived widths
  localparam int unsigned RegBits = 5;
  localparam int unsigned SlotBits = $clog2(DecodeWidth);
  localparam int unsigned PortBits = $clog2(MapReadPorts);
  localparam int unsigned CheckpointBits = $clog2(NumCheckpoints);
  localparam int unsigned DomainBits = 2;
  localparam int unsigned GroupCountBits = $clog2(DecodeWidth + 1);
  localparam int unsigned RetireCountBits = $clog2(RetireWidth + 1);
  localparam int unsigned CheckpointCountBits = $clog2(NumCheckpoints + 1);

  typedef enum logic [DomainBits-1:0] {
    GRT_DOMAIN_INT = 2'd0,
    GRT_DOMAIN_FP  = 2'd1,
    GRT_DOMAIN_VEC = 2'd2
  } grt_domain_e;

  typedef enum logic [1:0] {
    GRT_BRANCH_NONE = 2'd0,
    GRT_BRANCH_COND = 2'd1,
    GRT_BRANCH_JALR = 2'd2,
    GRT_BRANCH_JAL  = 2'd3
  } grt_branch_e;

  typedef logic [RegBits-1:0] grt_reg_t;
  typedef logic [TagBits-1:0] grt_tag_t;
  typedef logic [SlotBits-1:0] grt_slot_t;
  typedef logic [PortBits-1:0] grt_port_t;
  typedef logic [CheckpointBits-1:0] grt_checkpoint_t;
  typedef logic [GroupCountBits-1:0] grt_group_count_t;
  typedef logic [RetireCountBits-1:0] grt_retire_count_t;
  typedef logic [CheckpointCountBits-1:0] grt_checkpoint_count_t;

  // ---------------------------------------------------------------------------
  // Top-level port types

  // Architectural operand as the decoder names it
  typedef struct packed {
    logic        valid;
    grt_domain_e domain;
    grt_reg_t    index;
  } grt_operand_t;

  // Micro-op at the decode port
  typedef struct packed {
    logic                          valid;
    grt_branch_e                   branch;
    logic                          move;
    logic                          memory;
    grt_operand_t                  dest;
    grt_operand_t [NumSources-1:0] src;
  } grt_decode_uop_t;

  // Renamed source operand
  typedef struct packed {
    logic        valid;
    grt_domain_e domain;
    grt_tag_t    tag;
    logic        ready;
  } grt_src_out_t;

  // Renamed destination, also recorded by the reorder buffer
  typedef struct packed {
    logic        valid;
    grt_domain_e domain;
    grt_reg_t    index;
    grt_tag_t    tag;
    grt_tag_t    old_tag;
  } grt_dest_out_t;

  // Micro-op at the dispatch port
  typedef struct packed {
    logic                          valid;
    logic                          eliminated;
    logic                          crossing;
    logic                          checkpoint_valid;
    grt_checkpoint_t               checkpoint;
    grt_dest_out_t                 dest;
    grt_src_out_t [NumSources-1:0] src;
  } grt_rename_uop_t;

  // Reorder-buffer entry returned at retirement and on a walk
  typedef struct packed {
    logic            valid;
    logic            eliminated;
    logic            checkpoint_valid;
    grt_checkpoint_t checkpoint;
    grt_dest_out_t   dest;
  } grt_rob_entry_t;

  // Writeback of one physical register
  typedef struct packed {
    logic     valid;
    grt_tag_t tag;
  } grt_wakeup_t;

  // Correct resolution, or a restore, of one checkpoint
  typedef struct packed {
    logic            valid;
    grt_checkpoint_t checkpoint;
  } grt_checkpoint_ref_t;

  // Mispredict of the oldest wrong branch
  typedef struct packed {
    logic            valid;
    logic            checkpoint_valid;
    grt_checkpoint_t checkpoint;
  } grt_redirect_t;

  // ---------------------------------------------------------------------------
  // Unit boundary types

  // Where a tag comes from when the map read is stale
  typedef struct packed {
    logic      group_hit;
    grt_slot_t group_slot;
    logic      departed_hit;
    grt_slot_t departed_slot;
  } grt_bypass_t;

  // One source read port of a domain map
  typedef struct packed {
    logic        valid;
    grt_reg_t    index;
    grt_bypass_t bypass;
  } grt_lookup_t;

  // Map read port that serves one source operand of a slot
  typedef struct packed {
    logic        valid;
    grt_domain_e domain;
    grt_port_t   port;
  } grt_route_t;

  // Per-slot steering result
  typedef struct packed {
    logic                        valid;
    logic                        checkpoint;
    logic                        move;
    grt_port_t                   root_port;
    logic                        crossing;
    logic                        dest_valid;
    grt_domain_e                 dest_domain;
    grt_reg_t                    dest_index;
    grt_bypass_t                 dest_bypass;
    logic                        map_write;
    grt_route_t [NumSources-1:0] src;
  } grt_steer_slot_t;

  // Steering result of one group part, registered between S1 and S2
  typedef struct packed {
    grt_steer_slot_t [DecodeWidth-1:0]                  slot;
    grt_lookup_t [NumDomains-1:0][MapReadPorts-1:0]     lookup;
  } grt_steer_group_t;

  // Checkpoint write in S2: the map and head as they stand after slot
  typedef struct packed {
    logic            valid;
    grt_checkpoint_t checkpoint;
    grt_slot_t       slot;
  } grt_checkpoint_write_t;

  // Committed-map write from the first retirement stage
  typedef struct packed {
    logic     valid;
    grt_reg_t index;
    grt_tag_t tag;
  } grt_map_write_t;

  // Retiring destination of one domain in the first retirement stage
  typedef struct packed {
    logic     valid;
    logic     eliminated;
    grt_tag_t tag;
    grt_tag_t old_tag;
  } grt_release_t;

  // Compacted free-list push from the second retirement stage
  typedef struct packed {
    grt_retire_count_t                count;
    grt_tag_t [RetireWidth-1:0]       tag;
  } grt_free_push_t;

endpackage
