// Issue scheduler shared definitions

package grt_sched_pkg;

  // Build selection
`ifdef GRT_VECTOR
  localparam int unsigned NumDomains = 3;
  localparam int unsigned NumSources = 5;
  localparam int unsigned NumPorts = 10;
  localparam int unsigned NumClasses = 16;
`else
  localparam int unsigned NumDomains = 2;
  localparam int unsigned NumSources = 3;
  localparam int unsigned NumPorts = 8;
  localparam int unsigned NumClasses = 11;
`endif

  // Widths of the block
  localparam int unsigned DispatchWidth = 6;
  localparam int unsigned TagBits = 8;
  localparam int unsigned RobIndexBits = 8;

  // Queues and ports, one queue per port
  localparam int unsigned NumQueues = NumPorts;
  localparam int unsigned QueueWrites = 2;

  // Entries per queue and fill identifiers, fewer in the small configuration of the formal proofs
`ifdef GRT_SCHED_SMALL
  localparam int unsigned QueueEntries = 4;
  localparam int unsigned FillIds = 2;
`else
  localparam int unsigned QueueEntries = 16;
  localparam int unsigned FillIds = 8;
`endif

  // Writeback ports per domain, matching the rename block's wakeups
  localparam int unsigned WbPorts = 6;
  localparam int unsigned MaxFixedLatency = 4;
  localparam int unsigned ReserveDepth = MaxFixedLatency + 1;

  // Load shadow: status in X+4, masks applied in X+5, slot free for X+6
  localparam int unsigned NumLoadPorts = 2;
  localparam int unsigned ShadowSlots = 6;
  localparam int unsigned SpecBits = NumLoadPorts * ShadowSlots;

  // Confirmation delay: every bit of a broadcast resolves within three cycles
  localparam int unsigned DelayStages = 3;

  // Variable-latency units announce their result this many cycles ahead
  localparam int unsigned NumDividers = 2;
  localparam int unsigned WbNotice = 3;

`ifdef GRT_VECTOR
  // Vector loads in flight on VM0, each waiting for its notice
  localparam int unsigned VecLoadRecords = 4;
`endif

  // Fill inputs of the load pipe
  localparam int unsigned FillPorts = 2;

  // Derived widths
  localparam int unsigned DomainBits = 2;
  localparam int unsigned PortBits = $clog2(NumPorts);
  localparam int unsigned EntryBits = $clog2(QueueEntries);
  localparam int unsigned EntryCountBits = $clog2(QueueEntries + 1);
  localparam int unsigned WbPortBits = $clog2(WbPorts);
  localparam int unsigned SlotBits = $clog2(ShadowSlots);
  localparam int unsigned FillIdBits = $clog2(FillIds);

  typedef enum logic [DomainBits-1:0] {
    GRT_SCHED_INT = 2'd0,
`ifdef GRT_VECTOR
    GRT_SCHED_FP  = 2'd1,
    GRT_SCHED_VEC = 2'd2
`else
    GRT_SCHED_FP  = 2'd1
`endif
  } grt_sched_domain_e;

  // Micro-op classes
  typedef enum logic [3:0] {
    GRT_CLASS_ALU    = 4'd0,
    GRT_CLASS_BRANCH = 4'd1,
    GRT_CLASS_MUL    = 4'd2,
    GRT_CLASS_DIV    = 4'd3,
    GRT_CLASS_I2F    = 4'd4,
    GRT_CLASS_LOAD   = 4'd5,
    GRT_CLASS_STORE  = 4'd6,
    GRT_CLASS_FMA    = 4'd7,
    GRT_CLASS_F2I    = 4'd8,
    GRT_CLASS_F2F    = 4'd9,
`ifdef GRT_VECTOR
    GRT_CLASS_FDIV   = 4'd10,
    GRT_CLASS_VALU   = 4'd11,
    GRT_CLASS_VFMA   = 4'd12,
    GRT_CLASS_V2S    = 4'd13,
    GRT_CLASS_VLOAD  = 4'd14,
    GRT_CLASS_VSTORE = 4'd15
`else
    GRT_CLASS_FDIV   = 4'd10
`endif
  } grt_sched_class_e;

  // Execution ports, which are also the queue numbers
`ifdef GRT_VECTOR
  typedef enum logic [PortBits-1:0] {
    GRT_PORT_I0  = 4'd0,
    GRT_PORT_I1  = 4'd1,
    GRT_PORT_I2  = 4'd2,
    GRT_PORT_I3  = 4'd3,
    GRT_PORT_M0  = 4'd4,
    GRT_PORT_M1  = 4'd5,
    GRT_PORT_F0  = 4'd6,
    GRT_PORT_F1  = 4'd7,
    GRT_PORT_V0  = 4'd8,
    GRT_PORT_VM0 = 4'd9
  } grt_sched_port_e;
`else
  typedef enum logic [PortBits-1:0] {
    GRT_PORT_I0 = 3'd0,
    GRT_PORT_I1 = 3'd1,
    GRT_PORT_I2 = 3'd2,
    GRT_PORT_I3 = 3'd3,
    GRT_PORT_M0 = 3'd4,
    GRT_PORT_M1 = 3'd5,
    GRT_PORT_F0 = 3'd6,
    GRT_PORT_F1 = 3'd7
  } grt_sched_port_e;
`endif

  // ---------------------------------------------------------------------------
  // Port table
  // The wakeup unit builds its routing from these tables alone, so they must agree with
  // class_queues. ClassDomain numbers the domain of a class's result (0 integer, 1 FP, 2 vector). A class
  // whose result domain follows its destination (ClassByDest) writes back on PortClassWb in the
  // integer domain and on PortFpWb in the FP domain.

  localparam int unsigned NoWb = WbPorts;
  localparam int unsigned NoPort = NumPorts;
  localparam int unsigned NoDivider = NumDividers;
  localparam int unsigned NoLoad = NumLoadPorts;

  // verilog_format: off
`ifdef GRT_VECTOR
  // Per class                      alu   branch mul   div   i2f   load  store fma   f2i   f2f   fdiv  valu  vfma  v2s   vload vstore
  localparam int unsigned ClassLatency[NumClasses] = '{
                                    1,    1,     3,    0,    2,    4,    0,    4,    2,    2,    0,    2,    4,    3,    0,    0};
  localparam int unsigned ClassDomain[NumClasses] = '{
                                    0,    0,     0,    0,    1,    0,    0,    1,    0,    1,    1,    2,    2,    0,    2,    0};
  localparam logic ClassByDest[NumClasses] = '{
                                    1'b0, 1'b0,  1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0};
  localparam int unsigned ClassDivider[NumClasses] = '{
                                    NoDivider, NoDivider, NoDivider, 0, NoDivider, NoDivider, NoDivider, NoDivider,
                                    NoDivider, NoDivider, 1, NoDivider, NoDivider, NoDivider, NoDivider, NoDivider};

  // Writeback port of each class on each port, in the class's domain
  localparam int unsigned PortClassWb[NumPorts][NumClasses] = '{
      // alu   branch mul   div   i2f   load  store fma   f2i   f2f   fdiv  valu  vfma  v2s   vload vstore
      '{0,    0,     NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb},  // I0
      '{1,    1,     NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb},  // I1
      '{2,    NoWb,  2,    NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb},  // I2
      '{3,    NoWb,  NoWb, 3,    4,    NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb},  // I3
      '{NoWb, NoWb,  NoWb, NoWb, NoWb, 4,    NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb},  // M0
      '{NoWb, NoWb,  NoWb, NoWb, NoWb, 5,    NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb},  // M1
      '{NoWb, NoWb,  NoWb, NoWb, NoWb, NoWb, NoWb, 0,    3,    NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb},  // F0
      '{NoWb, NoWb,  NoWb, NoWb, NoWb, NoWb, NoWb, 1,    NoWb, 1,    5,    NoWb, NoWb, NoWb, NoWb, NoWb},  // F1
      '{NoWb, NoWb,  NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, 0,    1,    0,    NoWb, NoWb},  // V0
      '{NoWb, NoWb,  NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, 2,    NoWb}   // VM0
  };

  // Per port                                     I0    I1    I2    I3    M0    M1    F0    F1    V0    VM0
  localparam int unsigned PortFpWb[NumPorts]   = '{NoWb, NoWb, NoWb, NoWb, 2,    3,    NoWb, NoWb, 0,    NoWb};
  localparam logic        PortSingle[NumPorts] = '{1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0};

  // Per divider
  localparam int unsigned       DividerPort[NumDividers]  = '{3,             7};  // I3, F1
  localparam grt_sched_class_e  DividerClass[NumDividers] = '{GRT_CLASS_DIV, GRT_CLASS_FDIV};

  // Per broadcast bus: the port of its single-cycle results, the load port of its loads, and
  // the depth of its latency pipeline
  // Vector WB3 to WB5 have no producer, and their buses and wakeups stay invalid.
  localparam int unsigned BusSinglePort[NumDomains][WbPorts] = '{
      // WB0    WB1     WB2     WB3     WB4     WB5
      '{0,      1,      2,      3,      NoPort, NoPort},  // int
      '{NoPort, NoPort, NoPort, NoPort, NoPort, NoPort},  // FP
      '{NoPort, NoPort, NoPort, NoPort, NoPort, NoPort}   // vector
  };
  localparam int unsigned BusLoadPort[NumDomains][WbPorts] = '{
      '{NoLoad, NoLoad, NoLoad, NoLoad, 0,      1},       // int
      '{NoLoad, NoLoad, 0,      1,      NoLoad, NoLoad},  // FP
      '{NoLoad, NoLoad, NoLoad, NoLoad, NoLoad, NoLoad}   // vector
  };
  localparam int unsigned BusDepth[NumDomains][WbPorts] = '{
      '{2,      0,      2,      2,      0,      0},       // int
      '{3,      3,      0,      0,      1,      2},       // FP
      '{1,      3,      2,      0,      0,      0}        // vector
  };
`else
  // Per class                      alu   branch mul   div   i2f   load  store fma   f2i   f2f   fdiv
  localparam int unsigned ClassLatency[NumClasses] = '{
                                    1,    1,     3,    0,    2,    4,    0,    4,    2,    2,    0};
  localparam int unsigned ClassDomain[NumClasses] = '{
                                    0,    0,     0,    0,    1,    0,    0,    1,    0,    1,    1};
  localparam logic ClassByDest[NumClasses] = '{
                                    1'b0, 1'b0,  1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0};
  localparam int unsigned ClassDivider[NumClasses] = '{
                                    NoDivider, NoDivider, NoDivider, 0, NoDivider, NoDivider,
                                    NoDivider, NoDivider, NoDivider, NoDivider, 1};

  // Writeback port of each class on each port, in the class's domain
  localparam int unsigned PortClassWb[NumPorts][NumClasses] = '{
      // alu   branch mul   div   i2f   load  store fma   f2i   f2f   fdiv
      '{0,    0,     NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb},  // I0
      '{1,    1,     NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb},  // I1
      '{2,    NoWb,  2,    NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb, NoWb},  // I2
      '{3,    NoWb,  NoWb, 3,    4,    NoWb, NoWb, NoWb, NoWb, NoWb, NoWb},  // I3
      '{NoWb, NoWb,  NoWb, NoWb, NoWb, 4,    NoWb, NoWb, NoWb, NoWb, NoWb},  // M0
      '{NoWb, NoWb,  NoWb, NoWb, NoWb, 5,    NoWb, NoWb, NoWb, NoWb, NoWb},  // M1
      '{NoWb, NoWb,  NoWb, NoWb, NoWb, NoWb, NoWb, 0,    3,    NoWb, NoWb},  // F0
      '{NoWb, NoWb,  NoWb, NoWb, NoWb, NoWb, NoWb, 1,    NoWb, 1,    5}    // F1
  };

  // Per port                                     I0    I1    I2    I3    M0    M1    F0    F1
  localparam int unsigned PortFpWb[NumPorts]   = '{NoWb, NoWb, NoWb, NoWb, 2,    3,    NoWb, NoWb};
  localparam logic        PortSingle[NumPorts] = '{1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0};

  // Per divider
  localparam int unsigned       DividerPort[NumDividers]  = '{3,             7};  // I3, F1
  localparam grt_sched_class_e  DividerClass[NumDividers] = '{GRT_CLASS_DIV, GRT_CLASS_FDIV};

  // Per broadcast bus: the port of its single-cycle results, the load port of its loads, and
  // the depth of its latency pipeline
  localparam int unsigned BusSinglePort[NumDomains][WbPorts] = '{
      // WB0    WB1     WB2     WB3     WB4     WB5
      '{0,      1,      2,      3,      NoPort, NoPort},  // int
      '{NoPort, NoPort, NoPort, NoPort, NoPort, NoPort}   // FP
  };
  localparam int unsigned BusLoadPort[NumDomains][WbPorts] = '{
      '{NoLoad, NoLoad, NoLoad, NoLoad, 0,      1},       // int
      '{NoLoad, NoLoad, 0,      1,      NoLoad, NoLoad}   // FP
  };
  localparam int unsigned BusDepth[NumDomains][WbPorts] = '{
      '{0,      0,      2,      2,      0,      0},       // int
      '{3,      3,      0,      0,      1,      2}        // FP
  };
`endif
  // verilog_format: on

  // Load status kinds
  typedef enum logic [1:0] {
    GRT_LOAD_HIT   = 2'd0,
    GRT_LOAD_MISS  = 2'd1,
    GRT_LOAD_RETRY = 2'd2
  } grt_load_kind_e;

  typedef logic [TagBits-1:0] grt_sched_tag_t;
  typedef logic [SpecBits-1:0] grt_spec_t;
  typedef logic [FillIdBits-1:0] grt_fill_id_t;
  typedef logic [SlotBits-1:0] grt_shadow_slot_t;
  typedef logic [EntryCountBits-1:0] grt_entry_count_t;
  typedef logic [NumClasses-1:0] grt_class_mask_t;
  typedef logic [NumQueues-1:0] grt_queue_mask_t;

  // Reorder-buffer index with its lap bit
  typedef struct packed {
    logic                    lap;
    logic [RobIndexBits-1:0] index;
  } grt_rob_t;

  // ---------------------------------------------------------------------------
  // Top-level port types

  // Source operand as dispatch presents it
  typedef struct packed {
    logic              valid;
    grt_sched_domain_e domain;
    grt_sched_tag_t    tag;
    logic              ready;
  } grt_sched_src_t;

  // Destination operand
  typedef struct packed {
    logic              valid;
    grt_sched_domain_e domain;
    grt_sched_tag_t    tag;
  } grt_sched_dest_t;

  // Micro-op at the dispatch port
  typedef struct packed {
    logic                            valid;
    grt_rob_t                        rob;
    grt_sched_class_e                op_class;
    grt_sched_dest_t                 dest;
    grt_sched_src_t [NumSources-1:0] src;
  } grt_sched_uop_t;

  // Source operand on an issue port, for the physical-file read
  typedef struct packed {
    logic              valid;
    grt_sched_domain_e domain;
    grt_sched_tag_t    tag;
  } grt_issue_src_t;

  // Micro-op on an issue port, one cycle after its select
  typedef struct packed {
    logic                            valid;
    grt_rob_t                        rob;
    grt_sched_class_e                op_class;
    grt_sched_dest_t                 dest;
    grt_issue_src_t [NumSources-1:0] src;
    grt_spec_t                       spec;
  } grt_sched_issue_t;

  // Load status, for the load selected on the same port four cycles before
  typedef struct packed {
    logic           valid;
    grt_load_kind_e kind;
    grt_fill_id_t   fill_id;
  } grt_load_status_t;

  // Fill of one miss identifier
  typedef struct packed {
    logic         valid;
    grt_fill_id_t fill_id;
  } grt_fill_t;

  // Result notice of a variable-latency unit, or a redirect or flush point
  typedef struct packed {
    logic     valid;
    grt_rob_t rob;
  } grt_rob_ref_t;

  // Confirmed wakeup toward the rename block
  typedef struct packed {
    logic           valid;
    grt_sched_tag_t tag;
  } grt_sched_wakeup_t;

  // ---------------------------------------------------------------------------
  // Unit boundary types

  // Broadcast of one writeback port, also one delay-line entry
  typedef struct packed {
    logic           valid;
    grt_sched_tag_t tag;
    grt_spec_t      spec;
    grt_rob_t       rob;
  } grt_bcast_t;

  // Source operand held in the skid buffer and the queues
  typedef struct packed {
    logic              valid;
    grt_sched_domain_e domain;
    grt_sched_tag_t    tag;
    logic              ready;
    grt_spec_t         spec;
  } grt_entry_src_t;

  // Micro-op as dispatch writes it into a queue
  typedef struct packed {
    grt_rob_t                        rob;
    grt_sched_class_e                op_class;
    grt_sched_dest_t                 dest;
    grt_entry_src_t [NumSources-1:0] src;
  } grt_entry_t;

  // One queue write port
  typedef struct packed {
    logic       valid;
    grt_entry_t entry;
  } grt_queue_write_t;

  // Select of one queue in its select cycle, spec after the masks of that cycle
  typedef struct packed {
    logic             valid;
    grt_rob_t         rob;
    grt_sched_class_e op_class;
    grt_sched_dest_t  dest;
    grt_spec_t        spec;
  } grt_select_t;

  // Outcome of one load port's status, applied to the load's own entry in the mask cycle
  typedef struct packed {
    logic             valid;
    grt_shadow_slot_t slot;
    grt_load_kind_e   kind;
    grt_fill_id_t     fill_id;
    logic             filled;
  } grt_load_result_t;

  // Redirect and flush points of one cycle
  typedef struct packed {
    grt_rob_ref_t redirect;
    grt_rob_ref_t flush;
  } grt_squash_t;

  // ---------------------------------------------------------------------------
  // Tables and helpers

  // True when a is younger than b in the reorder window
  function automatic logic rob_younger(grt_rob_t a, grt_rob_t b);
    return (a.lap == b.lap) ? (a.index > b.index) : (a.index < b.index);
  endfunction

  // True when a micro-op is dropped by the redirect or flush of this cycle
  function automatic logic squashed(grt_rob_t rob, grt_squash_t squash);
    return (squash.redirect.valid && rob_younger(rob, squash.redirect.rob)) ||
        (squash.flush.valid && (rob == squash.flush.rob || rob_younger(rob, squash.flush.rob)));
  endfunction

  // Queues that may take a class
`ifdef GRT_VECTOR
  function automatic grt_queue_mask_t class_queues(grt_sched_class_e op_class);
    unique case (op_class)
      GRT_CLASS_ALU:    return 10'b00_0000_1111;
      GRT_CLASS_BRANCH: return 10'b00_0000_0011;
      GRT_CLASS_MUL:    return 10'b00_0000_0100;
      GRT_CLASS_DIV:    return 10'b00_0000_1000;
      GRT_CLASS_I2F:    return 10'b00_0000_1000;
      GRT_CLASS_LOAD:   return 10'b00_0011_0000;
      GRT_CLASS_STORE:  return 10'b00_0011_0000;
      GRT_CLASS_FMA:    return 10'b00_1100_0000;
      GRT_CLASS_F2I:    return 10'b00_0100_0000;
      GRT_CLASS_F2F:    return 10'b00_1000_0000;
      GRT_CLASS_FDIV:   return 10'b00_1000_0000;
      GRT_CLASS_VALU:   return 10'b01_0000_0000;
      GRT_CLASS_VFMA:   return 10'b01_0000_0000;
      GRT_CLASS_V2S:    return 10'b01_0000_0000;
      GRT_CLASS_VLOAD:  return 10'b10_0000_0000;
      GRT_CLASS_VSTORE: return 10'b10_0000_0000;
      default:          return '0;
    endcase
  endfunction
`else
  function automatic grt_queue_mask_t class_queues(grt_sched_class_e op_class);
    unique case (op_class)
      GRT_CLASS_ALU:    return 8'b0000_1111;
      GRT_CLASS_BRANCH: return 8'b0000_0011;
      GRT_CLASS_MUL:    return 8'b0000_0100;
      GRT_CLASS_DIV:    return 8'b0000_1000;
      GRT_CLASS_I2F:    return 8'b0000_1000;
      GRT_CLASS_LOAD:   return 8'b0011_0000;
      GRT_CLASS_STORE:  return 8'b0011_0000;
      GRT_CLASS_FMA:    return 8'b1100_0000;
      GRT_CLASS_F2I:    return 8'b0100_0000;
      GRT_CLASS_F2F:    return 8'b1000_0000;
      GRT_CLASS_FDIV:   return 8'b1000_0000;
      default:          return '0;
    endcase
  endfunction

`endif

  // Sources that each queue keeps
  function automatic int unsigned queue_sources(grt_sched_port_e port);
`ifdef GRT_VECTOR
    if (port == GRT_PORT_V0) return 5;
    if (port == GRT_PORT_VM0) return 4;
`endif
    return (port == GRT_PORT_F0 || port == GRT_PORT_F1) ? 3 : 2;
  endfunction

  // Fixed latency from select to the first dependent select, zero for none or variable
  function automatic int unsigned class_latency(grt_sched_class_e op_class);
    return (int'(op_class) < NumClasses) ? ClassLatency[op_class] : 0;
  endfunction

  // Classes that complete by notice, and the divider that serves each
  function automatic logic class_variable(grt_sched_class_e op_class);
    return (int'(op_class) < NumClasses) && (ClassDivider[op_class] != NoDivider);
  endfunction

  function automatic int unsigned class_divider(grt_sched_class_e op_class);
    return class_variable(op_class) ? ClassDivider[op_class] : 0;
  endfunction

  // Writeback port of a result, by execution port, class and destination domain
  function automatic int unsigned result_wb_port(grt_sched_port_e port, grt_sched_class_e op_class,
                                                 grt_sched_domain_e domain);
    if (int'(op_class) >= NumClasses) begin
      return NoWb;
    end
    return (ClassByDest[op_class] && domain == GRT_SCHED_FP) ? PortFpWb[port] :
        PortClassWb[port][op_class];
  endfunction

  // Tag match of one source against the broadcasts of one cycle
  function automatic logic bcast_hit(grt_sched_domain_e domain_sel, grt_sched_tag_t tag,
                                     grt_bcast_t [NumDomains-1:0][WbPorts-1:0] bcast);
    logic hit;
    hit = 1'b0;
    for (int domain = 0; domain < NumDomains; domain++) begin
      for (int wb = 0; wb < WbPorts; wb++) begin
        hit |= domain_sel == grt_sched_domain_e'(domain) && bcast[domain][wb].valid
            && bcast[domain][wb].tag == tag;
      end
    end
    return hit;
  endfunction

  // Vector of the broadcasts that match one source
  function automatic grt_spec_t bcast_spec(grt_sched_domain_e domain_sel, grt_sched_tag_t tag,
                                           grt_bcast_t [NumDomains-1:0][WbPorts-1:0] bcast);
    grt_spec_t spec;
    spec = '0;
    for (int domain = 0; domain < NumDomains; domain++) begin
      for (int wb = 0; wb < WbPorts; wb++) begin
        if (domain_sel == grt_sched_domain_e'(domain) && bcast[domain][wb].valid
            && bcast[domain][wb].tag == tag) begin
          spec |= bcast[domain][wb].spec;
        end
      end
    end
    return spec;
  endfunction

  // Cancel and confirm of this cycle on one source
  function automatic grt_entry_src_t apply_masks(grt_entry_src_t src, grt_spec_t cancel,
                                                 grt_spec_t confirm);
    grt_entry_src_t result;
    result = src;
    if (!src.valid) begin
      result.ready = 1'b1;
      result.spec  = '0;
    end else if ((src.spec & cancel) != '0) begin
      result.ready = 1'b0;
      result.spec  = '0;
    end else begin
      result.spec = src.spec & ~confirm;
    end
    return result;
  endfunction

  // Wake a held source on a matching broadcast, then apply the masks of the cycle
  // The skid buffer and the queues hold sources by this rule. A ready source never matches again,
  // because a replay of its producer follows a cancel that has already cleared it.
  function automatic grt_entry_src_t snoop_source(grt_entry_src_t src,
                                                  grt_bcast_t [NumDomains-1:0][WbPorts-1:0] bcast,
                                                  grt_spec_t cancel, grt_spec_t confirm);
    grt_entry_src_t result;
    result = src;
    if (src.valid && !src.ready && bcast_hit(src.domain, src.tag, bcast)) begin
      result.ready = 1'b1;
      result.spec  = bcast_spec(src.domain, src.tag, bcast);
    end
    return apply_masks(result, cancel, confirm);
  endfunction

endpackage
