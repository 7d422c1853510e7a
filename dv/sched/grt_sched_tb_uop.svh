// Program entries, micro-ops and execution instances

// Architectural operand
typedef struct packed {
  logic              valid;
  grt_sched_domain_e domain;
  logic [4:0]        index;
} grt_sched_tb_operand_t;

// A renamed register: x0 is never renamed
function automatic bit grt_sched_tb_renamed(grt_sched_tb_operand_t operand);
  return operand.valid && !(operand.domain == GRT_SCHED_INT && operand.index == 0);
endfunction

// One instruction of the stream, in stream order
class grt_sched_tb_inst;
  int pos;
  string name;
  grt_sched_class_e op_class;
  grt_sched_tb_operand_t dest;
  grt_sched_tb_operand_t src[NumSources];
  bit [63:0] hash_id;
  grt_sched_tb_value_t source_value[NumSources];
  grt_sched_tb_value_t expected;

  // Directed controls, each left at its default for the rates to decide
  grt_sched_tb_outcome_e load_plan[$];
  int fill_delay = -1;
  int fill_with = -1;
  int divide_latency = -1;
  bit mispredict;
  bit mispredict_set;
  bit raise_exception;
  bit excepted;

  // Hold presentation until cycle select + present_offset of the stream entry present_after
  int present_after = -1;
  int present_offset;
  bit group_start;

  virtual function grt_sched_tb_value_t compute(grt_sched_tb_value_t values[NumSources]);
    grt_sched_tb_value_t result;
    bit [63:0] hash;
    result = '0;
    hash = grt_sched_tb_mix(hash_id);
    for (int k = 0; k < NumSources; k++)
      if (src[k].valid) begin
        if (values[k].poison) result.poison = 1'b1;
        hash = grt_sched_tb_mix(hash ^ (values[k].data + 64'(k + 1)));
      end
    result.data = hash;
    return result;
  endfunction

  // Execute against the architectural registers in stream order
  function void execute(ref grt_sched_tb_value_t registers[NumDomains][ArchRegisters]);
    for (int k = 0; k < NumSources; k++)
      source_value[k] = src[k].valid ? registers[int'(src[k].domain)][src[k].index] : '0;
    expected = compute(source_value);
    if (!dest.valid) expected = '0;
    if (grt_sched_tb_renamed(dest)) registers[int'(dest.domain)][dest.index] = expected;
  endfunction

  function string describe();
    string text;
    text = $sformatf("pos %0d %s", pos, name);
    if (dest.valid) text = {text, " ", grt_sched_tb_register(dest.domain, int'(dest.index))};
    for (int k = 0; k < NumSources; k++)
      if (src[k].valid) text = {text, k == 0 ? " <- " : ", ", grt_sched_tb_register(src[k].domain, int'(src[k].index))};
    return text;
  endfunction
endclass

typedef class grt_sched_tb_instance;

// One dispatch of a stream entry, with its renamed tags
class grt_sched_tb_uop;
  grt_sched_tb_inst inst;
  longint number;
  grt_rob_t rob;
  grt_sched_dest_t dest;
  grt_sched_tag_t prev_tag;
  grt_sched_src_t src[NumSources];
  grt_sched_tb_uop producer[NumSources];
  int present_cycle;
  int slot;

  // Fetch attributes of this dispatch
  bit mispredict;
  bit raise_exception;

  // Scheduler life
  int queue = -1;
  int first_select = -1;
  int check_from;
  grt_sched_tb_instance instances[$];
  bit squashed;
  int squash_cycle = Never;

  // Completion and retirement
  int completions;
  grt_sched_tb_value_t result;
  int complete_cycle = -1;
  int writeback_cycle = -1;
  bit retired;
  bit resolved;
  bit redirected;
  int wakeups;

  function string describe();
    return $sformatf("rob %s (%s)", grt_sched_tb_rob(rob), inst.describe());
  endfunction

  function bit younger_than(grt_rob_t other);
    return rob_younger(rob, other);
  endfunction
endclass

// One select of a micro-op and its life in execution
class grt_sched_tb_instance;
  grt_sched_tb_uop uop;
  int port;
  int select_cycle;
  grt_spec_t spec;
  int own_bit = -1;
  int latency;
  bit writes;
  int wb_domain;
  int wb_port;
  int wb_cycle;
  int broadcast_cycle;
  int available = Never;
  grt_sched_tb_value_t value;
  bit dropped;
  bit cancelled;
  int drop_cycle = Never;
  bit completed;

  // Cycle from which its micro-op may be selected again, Never while it holds the entry
  int release_cycle = Never;

  // Load pipe
  grt_sched_tb_outcome_e outcome;
  int fill_id = -1;
  int fill_cycle = Never;
  bit status_sent;

  // Divider
  int divider = -1;
  int notice_cycle = Never;
  bit notice_sent;

  bit wakeup_seen;

  function bit alive_at(int cycle);
    return !dropped || drop_cycle > cycle;
  endfunction
endclass
