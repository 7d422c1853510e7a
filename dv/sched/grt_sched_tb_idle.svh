// Idle issue slots and their causes

// Causes in rising priority: one slot with several waiting entries counts under the highest
typedef enum int {
  GRT_TB_IDLE_EMPTY,
  GRT_TB_IDLE_SOURCES,
  GRT_TB_IDLE_CANCEL,
  GRT_TB_IDLE_DIVIDER,
  GRT_TB_IDLE_WRITEBACK,
  GRT_TB_IDLE_UNEXPLAINED
} grt_sched_tb_idle_e;

localparam int IdleCauses = 6;

class grt_sched_tb_idle;
  grt_sched_tb_env env;

  // Select state of every closed cycle, from the testbench model
  grt_queue_mask_t selected[int];
  grt_class_mask_t blocked[int][NumPorts];
  logic [NumDividers-1:0] divider_busy[int];
  longint youngest[int];

  // Every dispatch, and the cause of each idle slot by cycle and port
  grt_sched_tb_uop uops[$];
  grt_sched_tb_idle_e cause[longint];

  int counts[NumPorts][IdleCauses];
  int slots;
  int idle_slots;

  function new(grt_sched_tb_env env);
    this.env = env;
  endfunction

  static function string cause_name(grt_sched_tb_idle_e kind);
    case (kind)
      GRT_TB_IDLE_EMPTY: return "no entry";
      GRT_TB_IDLE_SOURCES: return "sources not ready";
      GRT_TB_IDLE_CANCEL: return "cancel";
      GRT_TB_IDLE_DIVIDER: return "divider busy";
      GRT_TB_IDLE_WRITEBACK: return "writeback slot taken";
      default: return "unexplained";
    endcase
  endfunction

  // Record the selects and structural blocks of a select cycle once it is closed
  function void close_cycle(int select);
    grt_queue_mask_t ports;
    logic [NumDividers-1:0] busy;
    ports = '0;
    for (int p = 0; p < NumPorts; p++) begin
      ports[p] = env.model.select_tag[p][select % HistoryDepth] == select;
      blocked[select][p] = env.model.writeback_blocked(p, select);
    end
    for (int d = 0; d < NumDividers; d++) busy[d] = env.model.divider_busy(d, select);
    selected[select] = ports;
    divider_busy[select] = busy;
    youngest[select] = env.model.youngest;
  endfunction

  function void on_present(grt_sched_tb_uop uop);
    uops.push_back(uop);
  endfunction

  // Latest select of a producer before a cycle was cancelled and its replay cannot reach the consumer yet
  function bit source_cancelled(grt_sched_tb_uop producer, int cycle);
    for (int i = producer.instances.size() - 1; i >= 0; i--)
      if (producer.instances[i].select_cycle < cycle)
        return producer.instances[i].cancelled && producer.instances[i].drop_cycle <= cycle;
    return 1'b0;
  endfunction

  // Why a waiting micro-op was not selected on its port in a cycle
  function grt_sched_tb_idle_e waiting_cause(grt_sched_tb_uop uop, int cycle);
    int port;
    grt_sched_class_e op_class;
    bit cancelled;
    bit waiting;
    port = uop.queue;
    op_class = uop.inst.op_class;
    cancelled = 1'b0;
    waiting = 1'b0;
    for (int k = 0; k < NumSources; k++) begin
      if (!uop.src[k].valid || uop.producer[k] == null) continue;
      if (env.model.source_instance(uop.producer[k], cycle) != null) continue;
      if (source_cancelled(uop.producer[k], cycle)) cancelled = 1'b1;
      else waiting = 1'b1;
    end
    if (blocked[cycle][port][op_class]) return GRT_TB_IDLE_WRITEBACK;
    if (class_variable(op_class) && divider_busy[cycle][class_divider(op_class)]) return GRT_TB_IDLE_DIVIDER;
    if (cancelled) return GRT_TB_IDLE_CANCEL;
    if (waiting) return GRT_TB_IDLE_SOURCES;
    return GRT_TB_IDLE_UNEXPLAINED;
  endfunction

  // Raise the cause of an idle slot to that of one more waiting entry
  function void mark(int port, int cycle, grt_sched_tb_idle_e kind);
    longint key;
    if (!selected.exists(cycle) || selected[cycle][port]) return;
    key = longint'(cycle) * NumPorts + longint'(port);
    if (!cause.exists(key) || kind > cause[key]) cause[key] = kind;
  endfunction

  // An entry counts from the cycle in which it is known to be in its queue: after an earlier select, or once a
  // younger micro-op has been selected, since queue writes are in order.
  function bit written(grt_sched_tb_uop uop, int cycle);
    if (uop.first_select >= 0 && uop.first_select < cycle) return 1'b1;
    return youngest.exists(cycle) && youngest[cycle] > uop.number;
  endfunction

  // Walk the waiting cycles of every micro-op whose queue is known
  function void classify();
    foreach (uops[u]) begin
      grt_sched_tb_uop uop;
      int start;
      int stop;
      int hold;
      uop = uops[u];
      if (uop.queue < 0) continue;
      start = uop.present_cycle + 2;
      hold = start;
      for (int i = 0; i <= uop.instances.size(); i++) begin
        grt_sched_tb_instance run;
        run = i < uop.instances.size() ? uop.instances[i] : null;
        stop = run != null ? run.select_cycle : uop.squash_cycle + 1;
        for (int cycle = start; cycle < stop && selected.exists(cycle); cycle++) begin
          if (!written(uop, cycle)) continue;
          mark(uop.queue, cycle, cycle < hold ? GRT_TB_IDLE_CANCEL : waiting_cause(uop, cycle));
        end
        if (run == null || !run.cancelled) break;
        start = run.drop_cycle + 1;
        hold = run.release_cycle;
      end
    end
  endfunction

  // Count the causes over the select cycles from first to last
  function void count(int first, int last);
    longint key;
    grt_sched_tb_idle_e kind;
    classify();
    slots = 0;
    idle_slots = 0;
    for (int cycle = first; cycle <= last; cycle++)
      for (int p = 0; p < NumPorts; p++) begin
        slots++;
        if (selected.exists(cycle) && selected[cycle][p]) continue;
        idle_slots++;
        key = longint'(cycle) * NumPorts + longint'(p);
        kind = cause.exists(key) ? cause[key] : GRT_TB_IDLE_EMPTY;
        counts[p][int'(kind)] += 1;
      end
  endfunction

  function void report(int first, int last);
    string line;
    int total[IdleCauses];
    count(first, last);
    grt_sched_tb_log::info($sformatf("idle issue slots %0d of %0d over select cycles %0d to %0d", idle_slots, slots,
                                     first, last));
    total = '{default: 0};
    for (int p = 0; p < NumPorts; p++) begin
      line = $sformatf("idle %s", grt_sched_port_e'(p));
      for (int kind = 0; kind < IdleCauses; kind++) begin
        line = {line, $sformatf(" %s %0d", cause_name(grt_sched_tb_idle_e'(kind)), counts[p][kind])};
        total[kind] += counts[p][kind];
      end
      grt_sched_tb_log::info(line);
    end
    line = "idle total";
    for (int kind = 0; kind < IdleCauses; kind++)
      line = {line, $sformatf(" %s %0d", cause_name(grt_sched_tb_idle_e'(kind)), total[kind])};
    grt_sched_tb_log::info(line);
  endfunction
endclass
