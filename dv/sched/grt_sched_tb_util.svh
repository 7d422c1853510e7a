// Scheduler testbench utilities

typedef class grt_sched_tb_env;
typedef class grt_sched_tb_uop;

// Register values, with a poison flag for a value that did not exist yet
typedef struct packed {
  logic        poison;
  logic [63:0] data;
} grt_sched_tb_value_t;

// Load outcomes of the load pipe, with none for an outcome left to the rates
typedef enum int {
  GRT_TB_OUTCOME_NONE,
  GRT_TB_OUTCOME_HIT,
  GRT_TB_OUTCOME_MISS,
  GRT_TB_OUTCOME_RETRY
} grt_sched_tb_outcome_e;

localparam int HistoryDepth = 1024;
localparam int Never = 32'h3fff_ffff;
localparam int ArchRegisters = 32;
localparam int RobWindow = 256;
localparam int TraceSources = 3;
localparam int NumScalarPorts = 8;

// Error and progress reports
class grt_sched_tb_log;
  static int cycle;
  static string test_name = "";
  static int unsigned seed;

  static function void error(string message);
    $display("ERROR [%0d] %s", cycle, message);
    $display("FAIL %s seed %0d %s", test_name, seed, message);
    $fatal(1, "%s seed %0d failed", test_name, seed);
  endfunction

  static function void info(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  // Print a trace line when the run has +trace, matched whole because +trace_file starts the same way
  static function void trace(string message);
    string rest;
    if ($value$plusargs("trace%s", rest) && rest == "") $display("[%0d] %s", cycle, message);
  endfunction
endclass

function automatic bit [63:0] grt_sched_tb_mix(bit [63:0] value);
  bit [63:0] x;
  x = value;
  x = (x ^ (x >> 30)) * 64'hbf58476d1ce4e5b9;
  x = (x ^ (x >> 27)) * 64'h94d049bb133111eb;
  return x ^ (x >> 31);
endfunction

// Seeded random stream, independent of the simulator
class grt_sched_tb_random;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = grt_sched_tb_mix(seed + 64'h9e3779b97f4a7c15);
    if (state == 0) state = 64'd1;
  endfunction

  function bit [63:0] next();
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    return state * 64'h2545f4914f6cdd1d;
  endfunction

  function int range(int low, int high);
    if (high <= low) return low;
    return low + int'(next() % (64'(high - low) + 64'd1));
  endfunction

  // Return 1 with a probability given in parts per thousand
  function bit chance(int permille);
    return int'(next() % 64'd1000) < permille;
  endfunction

  function int pick(int weights[$]);
    int total;
    int point;
    total = 0;
    foreach (weights[i]) total += weights[i];
    if (total == 0) return 0;
    point = range(0, total - 1);
    foreach (weights[i]) begin
      if (point < weights[i]) return i;
      point -= weights[i];
    end
    return weights.size() - 1;
  endfunction
endclass

function automatic string grt_sched_tb_register(grt_sched_domain_e domain, int index);
  string prefix;
  prefix = domain == GRT_SCHED_FP ? "f" : "x";
`ifdef GRT_VECTOR
  if (domain == GRT_SCHED_VEC) prefix = "v";
`endif
  return $sformatf("%s%0d", prefix, index);
endfunction

function automatic string grt_sched_tb_rob(grt_rob_t rob);
  return $sformatf("%0d.%0d", rob.lap, rob.index);
endfunction

function automatic grt_rob_t grt_sched_tb_rob_next(grt_rob_t rob);
  return grt_rob_t'(9'(rob + 9'd1));
endfunction

// Latency to the first dependent select, with loads at their hit latency
function automatic int grt_sched_tb_latency(grt_sched_class_e op_class);
  return int'(class_latency(op_class));
endfunction

// Vector build
`ifdef GRT_VECTOR
localparam bit VectorBuild = 1'b1;
localparam int VectorLoadRecords = VecLoadRecords;
`else
localparam bit VectorBuild = 1'b0;
localparam int VectorLoadRecords = 0;
`endif

// Classes that complete by a vector-load notice
function automatic bit grt_sched_tb_vector_load(grt_sched_class_e op_class);
`ifdef GRT_VECTOR
  return op_class == GRT_CLASS_VLOAD;
`else
  return 1'b0;
`endif
endfunction

// Classes that neither write back at a fixed latency nor reserve a slot
function automatic bit grt_sched_tb_memory(grt_sched_class_e op_class);
`ifdef GRT_VECTOR
  return op_class inside {GRT_CLASS_LOAD, GRT_CLASS_STORE, GRT_CLASS_VLOAD, GRT_CLASS_VSTORE};
`else
  return op_class inside {GRT_CLASS_LOAD, GRT_CLASS_STORE};
`endif
endfunction

function automatic bit grt_sched_tb_store(grt_sched_class_e op_class);
`ifdef GRT_VECTOR
  return op_class inside {GRT_CLASS_STORE, GRT_CLASS_VSTORE};
`else
  return op_class == GRT_CLASS_STORE;
`endif
endfunction

// Result domain of a class: its destination's for loads and V2S, the integer domain when such a class has none
function automatic int grt_sched_tb_result_domain(grt_sched_class_e op_class, grt_sched_dest_t dest);
  if (ClassByDest[op_class]) return dest.valid ? int'(dest.domain) : int'(GRT_SCHED_INT);
  return int'(ClassDomain[op_class]);
endfunction

// A V2S select needs its slot free on int WB0 and FP WB0, whatever its destination
function automatic bit grt_sched_tb_both_wb0(grt_sched_class_e op_class);
`ifdef GRT_VECTOR
  return op_class == GRT_CLASS_V2S;
`else
  return 1'b0;
`endif
endfunction

// Port values of one cycle
class grt_sched_tb_ports;
  // Inputs
  logic dispatch_valid;
  grt_sched_uop_t [DispatchWidth-1:0] dispatch_uop;
  grt_load_status_t [NumLoadPorts-1:0] status;
  grt_fill_t [FillPorts-1:0] fill;
  grt_rob_ref_t [NumDividers-1:0] notice;
  grt_rob_ref_t vector_notice;
  grt_rob_ref_t redirect;
  grt_rob_ref_t flush;

  // Outputs
  logic dispatch_ready;
  grt_sched_issue_t [NumPorts-1:0] issue;
  grt_spec_t cancel;
  grt_spec_t confirm;
  grt_sched_wakeup_t [NumDomains-1:0][WbPorts-1:0] wakeup;
  grt_entry_count_t [NumQueues-1:0] free;

  function void clear();
    dispatch_valid = 1'b0;
    dispatch_uop = '0;
    status = '0;
    fill = '0;
    notice = '0;
    vector_notice = '0;
    redirect = '0;
    flush = '0;
  endfunction

  // Drive garbage while in reset, which the block must ignore
  function void randomize_inputs(grt_sched_tb_random rng);
    bit [63:0] bits;
    dispatch_valid = rng.chance(500);
    for (int i = 0; i < DispatchWidth; i++) begin
      bits = rng.next();
      dispatch_uop[i] = {bits, bits}[$bits(grt_sched_uop_t)-1:0];
    end
    bits = rng.next();
    status = bits[$bits(status)-1:0];
    bits = rng.next();
    fill = bits[$bits(fill)-1:0];
    bits = rng.next();
    notice = bits[$bits(notice)-1:0];
    bits = rng.next();
    vector_notice = bits[$bits(grt_rob_ref_t)-1:0];
    bits = rng.next();
    redirect = bits[$bits(grt_rob_ref_t)-1:0];
    bits = rng.next();
    flush = bits[$bits(grt_rob_ref_t)-1:0];
  endfunction
endclass
