// Program entries and micro-op records

// Register values, VLEN bits wide in the vector build
// Keep VectorLength equal to SPIKE_VLEN of the Makefile, because the trace reader rejects a vector value of
// any other width.
localparam int unsigned VectorLength = 128;
localparam int unsigned ValueBits = VectorBuild ? VectorLength : 64;
localparam int unsigned ValueWords = ValueBits / 64;

typedef bit [ValueBits-1:0] grt_tb_value_t;

// Inverse of grt_tb_mix
function automatic bit [63:0] grt_tb_unshift(bit [63:0] value, int shift);
  bit [63:0] x;
  x = value;
  for (int i = 0; i < 64 / shift + 1; i++) x = value ^ (x >> shift);
  return x;
endfunction

function automatic bit [63:0] grt_tb_odd_inverse(bit [63:0] value);
  bit [63:0] x;
  x = value;
  for (int i = 0; i < 5; i++) x = x * (64'd2 - value * x);
  return x;
endfunction

function automatic bit [63:0] grt_tb_unmix(bit [63:0] value);
  bit [63:0] x;
  x = grt_tb_unshift(value, 31);
  x = grt_tb_unshift(x * grt_tb_odd_inverse(64'h94d049bb133111eb), 27);
  return grt_tb_unshift(x * grt_tb_odd_inverse(64'hbf58476d1ce4e5b9), 30);
endfunction

// One micro-op of the program, shared by every fetch of it
class grt_tb_inst;
  int pos = -1;
  string name;
  grt_decode_uop_t decode;
  bit copy;
  bit logged;
  bit [63:0] hash_id;
  grt_tb_value_t word_key;
  grt_tb_value_t source_value[NumSources];
  grt_tb_value_t result;
  bit force_mispredict;
  bit force_exception;
  int latency;

  // Fill the upper words of a register value from the hash in word 0
  static function grt_tb_value_t spread(bit [63:0] hash);
    grt_tb_value_t value;
    value = grt_tb_value_t'(hash);
    for (int w = 1; w < ValueWords; w++) value[64 * w+:64] = grt_tb_mix(hash ^ 64'(w));
    return value;
  endfunction

  function bit vector_dest();
    return decode.dest.valid && decode.dest.domain == GRT_DOMAIN_VEC;
  endfunction

  // A move copies its source so that an eliminated move needs no execution.
  // Every word of every source goes into the hash, and a vector result then takes the word keys.
  function grt_tb_value_t compute(grt_tb_value_t values[NumSources]);
    bit [63:0] hash;
    if (copy) return decode.src[0].valid ? values[0] : '0;
    hash = grt_tb_mix(hash_id);
    for (int k = 0; k < NumSources; k++)
      if (decode.src[k].valid)
        for (int w = 0; w < ValueWords; w++) hash = grt_tb_mix(hash ^ (values[k][64 * w+:64] + 64'(k + 1)));
    if (vector_dest()) return spread(hash) ^ word_key;
    return grt_tb_value_t'(hash);
  endfunction

  // Fit the seed and word keys to a logged result, undoing the source steps of compute
  function void fit();
    bit [63:0] hash;
    hash = result[63:0];
    for (int k = NumSources - 1; k >= 0; k--)
      if (decode.src[k].valid)
        for (int w = ValueWords - 1; w >= 0; w--)
          hash = grt_tb_unmix(hash) ^ (source_value[k][64 * w+:64] + 64'(k + 1));
    hash_id = grt_tb_unmix(hash);
    word_key = vector_dest() ? result ^ spread(result[63:0]) : '0;
  endfunction

  // Execute in program order against the architectural registers
  // A logged result is kept, and the seed is fitted to it instead.
  function void execute(ref grt_tb_value_t registers[NumDomains][32]);
    grt_operand_t operand;
    for (int k = 0; k < NumSources; k++) begin
      operand = decode.src[k];
      source_value[k] = grt_tb_renamed(operand) ? registers[int'(operand.domain)][operand.index] : '0;
    end
    if (logged) fit();
    else result = compute(source_value);
    operand = decode.dest;
    if (grt_tb_renamed(operand)) registers[int'(operand.domain)][operand.index] = result;
  endfunction

  function void set_dest(grt_domain_e domain, int index);
    decode.dest.valid = 1'b1;
    decode.dest.domain = domain;
    decode.dest.index = grt_reg_t'(index);
  endfunction

  function void set_source(int k, grt_domain_e domain, int index);
    decode.src[k].valid = 1'b1;
    decode.src[k].domain = domain;
    decode.src[k].index = grt_reg_t'(index);
  endfunction
endclass

// One fetch of a program entry, or a wrong-path micro-op
class grt_tb_uop;
  int uid;
  grt_tb_inst inst;
  bit wrong_path;
  bit mispredict;
  int slot;
  int present_cycle;
  grt_rename_uop_t renamed;
  int head_after[NumDomains];
  int pop_position[NumDomains];
  bit squashed;
  bit walked;
  int retire_cycle = -1;
  bit source_ready[NumSources];
  int done_cycle;
  bit written_back;
  bit resolved;
  bit completed;
  grt_tb_value_t result;

  // Elimination decision as the model made it, the root numbered by tag or by 1000 plus a fresh slot
  bit candidate;
  int root = -1;
  int root_count;
  int root_sharers;
  int queue_length;
  int earlier_candidates;
  int earlier_eliminated;

  function bit has_dest();
    return renamed.dest.valid && !renamed.eliminated;
  endfunction

  function string describe();
    string where;
    where = wrong_path ? $sformatf("wrong path uid %0d", uid) : $sformatf("seq %0d", inst.pos);
    return $sformatf("%s %s slot %0d", where, inst.name, slot);
  endfunction
endclass
