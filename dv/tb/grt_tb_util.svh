// Testbench utilities

typedef class grt_tb_env;

// Stream kinds of the generator
typedef enum int {
  GRT_TB_ALU,
  GRT_TB_LOAD,
  GRT_TB_STORE,
  GRT_TB_FP_LOAD,
  GRT_TB_FP_STORE,
  GRT_TB_FP_ARITH,
  GRT_TB_FMA,
  GRT_TB_CROSS,
  GRT_TB_MOVE,
  GRT_TB_BRANCH,
  GRT_TB_JAL,
  GRT_TB_JALR,
  GRT_TB_KINDS
} grt_tb_kind_e;

// Vector kinds of the generator, drawn only in the vector build
typedef enum int {
  GRT_TB_V_ARITH,
  GRT_TB_V_MACC,
  GRT_TB_V_LOAD,
  GRT_TB_V_STORE,
  GRT_TB_V_SCALAR,
  GRT_TB_V_MOVE,
  GRT_TB_V_COMPARE,
  GRT_TB_VSETVLI,
  GRT_TB_VECTOR_KINDS
} grt_tb_vector_e;

// Vector memory addressing
typedef enum int {
  GRT_TB_UNIT_STRIDE,
  GRT_TB_STRIDED,
  GRT_TB_INDEXED,
  GRT_TB_ADDRESSING
} grt_tb_addressing_e;

// The vector domain exists only in the vector build
localparam bit VectorBuild = NumDomains > int'(GRT_DOMAIN_VEC);

// Move forms of the generator
typedef enum int {
  GRT_TB_MV,
  GRT_TB_LI,
  GRT_TB_MV_X0,
  GRT_TB_MV_SELF,
  GRT_TB_FMV,
  GRT_TB_FMV_SELF,
  GRT_TB_MOVE_FORMS
} grt_tb_move_e;

// Error and progress reports
class grt_tb_log;
  static int cycle;
  static string test_name = "";
  static int unsigned seed;

  static function void error(string message);
    $display("ERROR %s seed %0d cycle %0d: %s", test_name, seed, cycle, message);
    $fatal(1, "%s seed %0d failed", test_name, seed);
  endfunction

  static function void info(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  // Print a trace line when the run has +trace. Match the plusarg whole, because +trace_file starts with the same
  // name, and note that only the first plusarg that starts with trace is seen.
  static function void trace(string message);
    string rest;
    if ($value$plusargs("trace%s", rest) && rest == "") $display("[%0d] %s", cycle, message);
  endfunction
endclass

function automatic bit [63:0] grt_tb_mix(bit [63:0] value);
  bit [63:0] x;
  x = value;
  x = (x ^ (x >> 30)) * 64'hbf58476d1ce4e5b9;
  x = (x ^ (x >> 27)) * 64'h94d049bb133111eb;
  return x ^ (x >> 31);
endfunction

function automatic bit grt_tb_renamed(grt_operand_t operand);
  return operand.valid && !(operand.domain == GRT_DOMAIN_INT && operand.index == 0);
endfunction

function automatic bit grt_tb_needs_checkpoint(grt_decode_uop_t decode);
  return decode.valid && (decode.branch == GRT_BRANCH_COND || decode.branch == GRT_BRANCH_JALR);
endfunction

// A move that the block must consider for elimination
// A move that the block must consider for elimination. The vector domain eliminates no move.
function automatic bit grt_tb_move_candidate(grt_decode_uop_t decode);
  return decode.valid && decode.move && grt_tb_renamed(decode.dest) && grt_tb_renamed(decode.src[0]) &&
         decode.src[0].domain == decode.dest.domain && decode.src[0].index != decode.dest.index &&
         decode.dest.domain != GRT_DOMAIN_VEC;
endfunction

function automatic string grt_tb_register(grt_domain_e domain, int index);
  string prefix;
  case (domain)
    GRT_DOMAIN_FP: prefix = "f";
    GRT_DOMAIN_VEC: prefix = "v";
    default: prefix = "x";
  endcase
  return $sformatf("%s%0d", prefix, index);
endfunction

// Count the sources of a micro-op in one domain, which is its map lookups there
function automatic int grt_tb_lookups(grt_decode_uop_t decode, grt_domain_e domain);
  int count;
  count = 0;
  for (int k = 0; k < NumSources; k++)
    if (decode.src[k].valid && decode.src[k].domain == domain) count++;
  return count;
endfunction

// Seeded random stream, independent of the simulator
class grt_tb_random;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = grt_tb_mix(seed + 64'h9e3779b97f4a7c15);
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

// Port values of one cycle
class grt_tb_ports;
  // Inputs
  logic decode_valid;
  grt_decode_uop_t [DecodeWidth-1:0] decode_uop;
  logic dispatch_ready;
  grt_wakeup_t [NumDomains-1:0][WakeupWidth-1:0] wakeup;
  grt_checkpoint_ref_t [ResolveWidth-1:0] resolve;
  grt_redirect_t redirect;
  grt_rob_entry_t [RetireWidth-1:0] retire;
  logic flush;
  grt_rob_entry_t [WalkWidth-1:0] walk;
  logic walk_done;

  // Outputs
  logic decode_ready;
  logic [DecodeWidth-1:0] take;
  logic advance;
  logic kill;
  logic dispatch_valid;
  grt_rename_uop_t [DecodeWidth-1:0] dispatch_uop;
  logic [NumDomains-1:0] stall;

  function void clear();
    decode_valid = 1'b0;
    decode_uop = '0;
    dispatch_ready = 1'b0;
    wakeup = '0;
    resolve = '0;
    redirect = '0;
    retire = '0;
    flush = 1'b0;
    walk = '0;
    walk_done = 1'b0;
  endfunction

  // Drive garbage while in reset, which rename must not sample
  function void randomize_inputs(grt_tb_random rng);
    bit [63:0] bits;
    decode_valid = rng.chance(500);
    for (int i = 0; i < DecodeWidth; i++) begin
      bits = rng.next();
      decode_uop[i] = bits[$bits(grt_decode_uop_t)-1:0];
    end
    dispatch_ready = rng.chance(500);
    for (int d = 0; d < NumDomains; d++)
      for (int i = 0; i < WakeupWidth; i++) begin
        bits = rng.next();
        wakeup[d][i] = bits[$bits(grt_wakeup_t)-1:0];
      end
    bits = rng.next();
    resolve = bits[$bits(resolve)-1:0];
    bits = rng.next();
    redirect = bits[$bits(grt_redirect_t)-1:0];
    for (int i = 0; i < RetireWidth; i++) begin
      bits = rng.next();
      retire[i] = bits[$bits(grt_rob_entry_t)-1:0];
    end
    flush = rng.chance(300);
  endfunction
endclass
