// Scheduler view of one renamed micro-op

// Scheduler instruction whose value is the rename testbench's value of the same micro-op.
// The scheduler's source positions follow its class table, so place maps each decode source to the position
// that carries its tag.
class grt_pair_inst extends grt_sched_tb_inst;
  grt_tb_inst rename_inst;
  int place[grt_pkg::NumSources];

  virtual function grt_sched_tb_value_t compute(grt_sched_tb_value_t values[grt_sched_pkg::NumSources]);
    grt_tb_value_t decoded[grt_pkg::NumSources];
    grt_sched_tb_value_t result;
    result = '0;
    for (int k = 0; k < grt_pkg::NumSources; k++) begin
      decoded[k] = '0;
      if (place[k] < 0) continue;
      decoded[k] = grt_tb_value_t'(values[place[k]].data);
      if (values[place[k]].poison) result.poison = 1'b1;
    end
    result.data = 64'(rename_inst.compute(decoded));
    return result;
  endfunction
endclass

function automatic grt_sched_domain_e grt_pair_domain(grt_domain_e domain);
  return domain == GRT_DOMAIN_FP ? GRT_SCHED_FP : GRT_SCHED_INT;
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
