// Program entries and micro-op records

// One micro-op of the program, shared by every fetch of it
class grt_tb_inst;
  int pos = -1;
  string name;
  grt_decode_uop_t decode;
  bit copy;
  bit [63:0] hash_id;
  bit [63:0] source_value[NumSources];
  bit [63:0] result;
  bit force_mispredict;
  bit force_exception;
  int latency;

  // A move copies its source so that an eliminated move needs no execution.
  function bit [63:0] compute(bit [63:0] values[NumSources]);
    bit [63:0] hash;
    if (copy) return decode.src[0].valid ? values[0] : 64'd0;
    hash = grt_tb_mix(hash_id);
    for (int k = 0; k < NumSources; k++)
      if (decode.src[k].valid) hash = grt_tb_mix(hash ^ (values[k] + 64'(k + 1)));
    return hash;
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
  bit [63:0] result;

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
