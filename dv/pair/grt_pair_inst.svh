// Scheduler view of one renamed micro-op

// Register values of the rename side by the 64-bit data that the scheduler testbench carries.
// A vector value is wider than that data, so the scheduler side carries a fingerprint of it, and this table
// gives the value back. Scalar values fit and pass unchanged.
class grt_pair_values;
  grt_tb_value_t wide[bit [63:0]];
  int lookups;

  function bit [63:0] fingerprint(grt_tb_value_t value);
    bit [63:0] hash;
    hash = 64'h6a09e667f3bcc908;
    for (int w = 0; w < ValueWords; w++) hash = grt_tb_mix(hash ^ value[64 * w+:64]);
    return hash;
  endfunction

  // Give the scheduler's data of a value, recording a vector value under its fingerprint
  function bit [63:0] pack(bit vector, grt_tb_value_t value);
    bit [63:0] key;
    if (!vector) return 64'(value);
    key = fingerprint(value);
    if (wide.exists(key) && wide[key] != value)
      grt_tb_log::error($sformatf("testbench: vector values %h and %h share fingerprint %h", wide[key], value, key));
    wide[key] = value;
    return key;
  endfunction

  // Return the rename side's value of the scheduler's data
  function grt_tb_value_t unpack(bit vector, bit [63:0] data);
    if (!vector) return grt_tb_value_t'(data);
    lookups++;
    if (!wide.exists(data)) grt_tb_log::error($sformatf("testbench: no vector value has fingerprint %h", data));
    return wide[data];
  endfunction
endclass

// Scheduler instruction whose value is the rename testbench's value of the same micro-op.
// The scheduler's source positions follow its class table, so place maps each decode source to the position
// that carries its tag.
class grt_pair_inst extends grt_sched_tb_inst;
  grt_tb_inst rename_inst;
  grt_pair_values wide_values;
  int place[grt_pkg::NumSources];

  virtual function grt_sched_tb_value_t compute(grt_sched_tb_value_t values[grt_sched_pkg::NumSources]);
    grt_tb_value_t decoded[grt_pkg::NumSources];
    grt_sched_tb_value_t result;
    grt_operand_t operand;
    result = '0;
    for (int k = 0; k < grt_pkg::NumSources; k++) begin
      decoded[k] = '0;
      if (place[k] < 0) continue;
      operand = rename_inst.decode.src[k];
      decoded[k] = wide_values.unpack(operand.domain == GRT_DOMAIN_VEC, values[place[k]].data);
      if (values[place[k]].poison) result.poison = 1'b1;
    end
    result.data = wide_values.pack(rename_inst.vector_dest(), rename_inst.compute(decoded));
    return result;
  endfunction
endclass

// Scheduler domain of a rename domain, which has the same encoding
function automatic grt_sched_domain_e grt_pair_domain(grt_domain_e domain);
  return grt_sched_domain_e'(domain);
endfunction

// Scheduler operand of a decode operand, left invalid for x0
function automatic grt_sched_tb_operand_t grt_pair_operand(grt_operand_t operand);
  grt_sched_tb_operand_t result;
  result = '0;
  if (!grt_tb_renamed(operand)) return result;
  result.valid = 1'b1;
  result.domain = grt_pair_domain(operand.domain);
  result.index = operand.index;
  return result;
endfunction

// Mnemonic of a micro-op, the first word of its name
function automatic string grt_pair_mnemonic(grt_tb_uop uop);
  string name;
  name = uop.inst.name;
  for (int i = 0; i < name.len(); i++) if (name[i] == " ") return name.substr(0, i - 1);
  return name;
endfunction

// A micro-op with a vector operand, which goes to a vector queue
function automatic bit grt_pair_vector(grt_decode_uop_t decode);
  bit vector;
  vector = decode.dest.valid && decode.dest.domain == GRT_DOMAIN_VEC;
  for (int k = 0; k < grt_pkg::NumSources; k++) vector |= decode.src[k].valid && decode.src[k].domain == GRT_DOMAIN_VEC;
  return vector;
endfunction
