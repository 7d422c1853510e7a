// Scheduler formal harness definitions

package grt_sched_formal_pkg;
  import grt_sched_pkg::*;

  // Tags of each domain that the harness hands out, and how far back a squash may reach
  localparam int unsigned FormalTags = 8;
  localparam int unsigned FormalTagBits = $clog2(FormalTags);
  localparam int unsigned BackBits = 3;

  // Harness tag states, as the rename block's free list and ready bits see a tag
  typedef enum logic [1:0] {
    TAG_FREE    = 2'd0,
    TAG_PENDING = 2'd1,
    TAG_READY   = 2'd2,
    TAG_COOL    = 2'd3
  } tag_state_e;

  // Life of the watched micro-op
  typedef enum logic [1:0] {
    WATCH_IDLE = 2'd0,
    WATCH_LIVE = 2'd1,
    WATCH_DONE = 2'd2,
    WATCH_OVER = 2'd3
  } watch_state_e;

  typedef logic [FormalTagBits-1:0] formal_tag_t;

  typedef struct packed {
    logic        valid;
    formal_tag_t tag;
  } choice_source_t;

  typedef struct packed {
    logic                            valid;
    logic [3:0]                      op_class;
    logic                            dest_valid;
    logic                            dest_fp;
    formal_tag_t                     dest_tag;
    logic                            data_fp;
    choice_source_t [NumSources-1:0] src;
  } choice_slot_t;

  typedef struct packed {
    logic         send_dropped;
    logic [1:0]   kind;
    grt_fill_id_t fill_id;
  } choice_status_t;

  // Free choices of one cycle
  typedef struct packed {
    logic                              dispatch_valid;
    choice_slot_t [DispatchWidth-1:0]  slot;
    choice_status_t [NumLoadPorts-1:0] status;
    grt_fill_t [FillPorts-1:0]         fill;
    logic [NumDividers-1:0]            notice;
    logic                              redirect_valid;
    logic [BackBits-1:0]               redirect_back;
    logic                              flush_valid;
    logic [BackBits-1:0]               flush_back;
    logic [NumDomains-1:0]             retire_valid;
    formal_tag_t [NumDomains-1:0]      retire_tag;
    logic                              watch;
    logic [2:0]                        watch_slot;
    logic                              unwatch;
  } grt_sched_choice_t;

  // Source positions and domains of each class
  function automatic logic class_source(grt_sched_class_e op_class, int unsigned source);
    case (op_class)
      GRT_CLASS_ALU, GRT_CLASS_BRANCH, GRT_CLASS_MUL, GRT_CLASS_DIV, GRT_CLASS_STORE,
          GRT_CLASS_F2I, GRT_CLASS_F2F, GRT_CLASS_FDIV:
      return source < 2;
      GRT_CLASS_I2F, GRT_CLASS_LOAD: return source == 0;
      GRT_CLASS_FMA: return source < 3;
      default: return 1'b0;
    endcase
  endfunction

  function automatic grt_sched_domain_e source_domain(grt_sched_class_e op_class,
                                                      int unsigned source, logic data_fp);
    if (op_class inside {GRT_CLASS_FMA, GRT_CLASS_F2I, GRT_CLASS_F2F, GRT_CLASS_FDIV}) begin
      return GRT_SCHED_FP;
    end
    return (op_class == GRT_CLASS_STORE && source == 1 && data_fp) ? GRT_SCHED_FP : GRT_SCHED_INT;
  endfunction

  // Domain of a result, which follows the destination for loads
  function automatic grt_sched_domain_e result_domain(grt_sched_class_e op_class, logic dest_fp);
    if (ClassByDest[op_class]) begin
      return dest_fp ? GRT_SCHED_FP : GRT_SCHED_INT;
    end
    return grt_sched_domain_e'(ClassDomain[op_class]);
  endfunction

endpackage
