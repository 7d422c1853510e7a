// Dispatch with a tag allocator and ready-bit table, and the reorder buffer

typedef struct {
  int tag;
  int available;
} grt_sched_tb_free_t;

class grt_sched_tb_dispatch;
  grt_sched_tb_env env;
  grt_sched_tb_knobs knobs;
  grt_sched_tb_random rng;

  // Tag allocator
  int map[NumDomains][ArchRegisters];
  grt_sched_tb_uop owner[NumDomains][2**TagBits];
  bit ready[NumDomains][2**TagBits];
  grt_sched_tb_value_t phys[NumDomains][2**TagBits];
  grt_sched_tb_free_t free_list[NumDomains][$];
  grt_sched_tb_value_t committed[NumDomains][ArchRegisters];

  // Fetch and the reorder buffer, oldest first
  int fetch_pos;
  grt_rob_t rob_next;
  grt_sched_tb_uop rob[$];
  grt_sched_tb_uop by_rob[int][$];
  grt_sched_tb_uop by_pos[int];
  longint number;
  bit stop;
  int presented;
  int retired;
  int last_retire_cycle;
  int ready_low_cycles;
  int groups;
  int short_groups;

  // Flush raised by the reorder buffer for the next cycle
  bit flush_pending;
  grt_sched_tb_uop flush_uop;

  function new(grt_sched_tb_env env, grt_sched_tb_knobs knobs);
    this.env = env;
    this.knobs = knobs;
    rng = new(64'(knobs.seed) * 64'd17 + 64'd3);
    for (int d = 0; d < NumDomains; d++) committed[d] = env.stream.initial_value[d];
  endfunction

  // Return to the reset state: every architectural register in its own tag, holding its committed value
  function void restart(int cycle);
    for (int d = 0; d < NumDomains; d++) begin
      free_list[d].delete();
      for (int t = 0; t < 2 ** TagBits; t++) begin
        owner[d][t] = null;
        ready[d][t] = t < ArchRegisters;
        phys[d][t] = '0;
        if (t >= ArchRegisters) free_list[d].push_back('{tag: t, available: cycle});
      end
      for (int r = 0; r < ArchRegisters; r++) begin
        map[d][r] = r;
        phys[d][r] = committed[d][r];
      end
    end
    foreach (rob[i]) begin
      rob[i].squashed = 1'b1;
      rob[i].squash_cycle = cycle;
    end
    if (rob.size() != 0) fetch_pos = rob[0].inst.pos;
    rob.delete();
    by_rob.delete();
    rob_next = '0;
    flush_pending = 1'b0;
    last_retire_cycle = cycle;
  endfunction

  function int window();
    grt_rob_t head;
    head = rob.size() != 0 ? rob[0].rob : rob_next;
    return int'(9'(rob_next - head));
  endfunction

  function bit tag_available(grt_sched_domain_e domain, int cycle);
    return free_list[int'(domain)].size() != 0 && free_list[int'(domain)][0].available <= cycle;
  endfunction

  // Hold an entry that waits for a select of an earlier entry
  function bit held(grt_sched_tb_inst inst, int cycle);
    grt_sched_tb_uop anchor;
    if (inst.present_after < 0) return 1'b0;
    anchor = null;
    foreach (rob[i]) if (rob[i].inst.pos == inst.present_after) anchor = rob[i];
    if (anchor == null || anchor.instances.size() == 0) return 1'b1;
    return cycle < anchor.instances[0].select_cycle + inst.present_offset;
  endfunction

  // Form the group presented in this cycle, if ready allows one
  function void drive(int cycle, bit allowed);
    grt_sched_tb_inst inst;
    int size;
    int taken;
    env.ports.dispatch_valid = 1'b0;
    env.ports.dispatch_uop = '0;
    if (!allowed || stop) return;
    if (rng.chance(knobs.bubble_rate)) return;

    // A presented group without a valid slot takes nothing
    if (rng.chance(knobs.empty_group_rate)) begin
      env.ports.dispatch_valid = 1'b1;
      return;
    end
    size = rng.pick(knobs.group_size_weight);
    if (size == 0) size = 1;
    taken = 0;
    for (int slot = 0; slot < DispatchWidth && taken < size; slot++) begin
      if (slot != 0 && rng.chance(knobs.hole_rate)) continue;
      inst = env.stream.get(fetch_pos);
      if (inst == null) break;
      if (inst.group_start && taken != 0) break;
      if (held(inst, cycle)) break;
      if (grt_sched_tb_renamed(inst.dest) && !tag_available(inst.dest.domain, cycle)) break;
      if (window() + 2 > RobWindow) break;
      present(inst, slot, cycle);
      taken++;
    end
    if (taken != 0) begin
      env.ports.dispatch_valid = 1'b1;
      groups++;
    end
    if (taken < size && env.stream.get(fetch_pos) != null) short_groups++;
  endfunction

  // Rename one entry into a slot of the group
  function void present(grt_sched_tb_inst inst, int slot, int cycle);
    grt_sched_tb_uop uop;
    grt_sched_uop_t port;
    uop = new();
    uop.inst = inst;
    uop.number = number++;
    uop.present_cycle = cycle;
    uop.check_from = cycle + 2;
    uop.slot = slot;
    if (rng.chance(knobs.rob_skip_rate)) rob_next = grt_sched_tb_rob_next(rob_next);
    uop.rob = rob_next;
    rob_next = grt_sched_tb_rob_next(rob_next);

    // Read the sources before the destination is allocated
    for (int k = 0; k < NumSources; k++) begin
      uop.src[k] = '0;
      uop.producer[k] = null;
      if (grt_sched_tb_renamed(inst.src[k])) begin
        uop.src[k].valid = 1'b1;
        uop.src[k].domain = inst.src[k].domain;
        uop.src[k].tag = grt_sched_tag_t'(map[int'(inst.src[k].domain)][inst.src[k].index]);
        uop.src[k].ready = ready[int'(inst.src[k].domain)][uop.src[k].tag];
        uop.producer[k] = owner[int'(inst.src[k].domain)][uop.src[k].tag];
      end
    end

    // Allocate the destination
    uop.dest = '0;
    if (grt_sched_tb_renamed(inst.dest)) begin
      grt_sched_tb_free_t entry;
      entry = free_list[int'(inst.dest.domain)].pop_front();
      uop.dest.valid = 1'b1;
      uop.dest.domain = inst.dest.domain;
      uop.dest.tag = grt_sched_tag_t'(entry.tag);
      uop.prev_tag = grt_sched_tag_t'(map[int'(inst.dest.domain)][inst.dest.index]);
      map[int'(inst.dest.domain)][inst.dest.index] = entry.tag;
      owner[int'(inst.dest.domain)][entry.tag] = uop;
      ready[int'(inst.dest.domain)][entry.tag] = 1'b0;
    end

    // Fetch attributes
    uop.mispredict = inst.op_class == GRT_CLASS_BRANCH &&
                     (inst.mispredict_set ? inst.mispredict : rng.chance(knobs.mispredict_rate));
    uop.raise_exception = !inst.excepted && (inst.raise_exception || rng.chance(knobs.exception_rate));

    port = '0;
    port.valid = 1'b1;
    port.rob = uop.rob;
    port.op_class = inst.op_class;
    port.dest = uop.dest;
    for (int k = 0; k < NumSources; k++) port.src[k] = uop.src[k];
    env.ports.dispatch_uop[slot] = port;

    rob.push_back(uop);
    by_pos[inst.pos] = uop;
    by_rob[int'(uop.rob)].push_back(uop);
    if (by_rob[int'(uop.rob)].size() > 4) void'(by_rob[int'(uop.rob)].pop_front());
    fetch_pos++;
    presented++;
    env.model.on_present(uop);
    grt_sched_tb_log::trace($sformatf("present slot %0d %s", slot, uop.describe()));
  endfunction

  // Find the micro-op that a select in cycle select names by its index
  function grt_sched_tb_uop lookup(grt_rob_t index, int select);
    if (!by_rob.exists(int'(index))) return null;
    for (int i = by_rob[int'(index)].size() - 1; i >= 0; i--) begin
      grt_sched_tb_uop uop;
      uop = by_rob[int'(index)][i];
      if (uop.present_cycle + 2 <= select && uop.squash_cycle > select) return uop;
    end
    return null;
  endfunction

  // Drop every micro-op after the redirect point, and the flush point itself, at the end of this cycle
  function void squash(grt_sched_tb_uop redirect, grt_sched_tb_uop flush, int cycle);
    grt_sched_tb_uop uop;
    grt_squash_t point;
    int oldest_pos;
    grt_rob_t oldest_rob;
    bit any;
    point = '0;
    if (redirect != null) begin
      point.redirect.valid = 1'b1;
      point.redirect.rob = redirect.rob;
    end
    if (flush != null) begin
      point.flush.valid = 1'b1;
      point.flush.rob = flush.rob;
      flush.inst.excepted = 1'b1;
    end
    any = 1'b0;
    while (rob.size() != 0 && squashed(rob[$].rob, point)) begin
      uop = rob.pop_back();
      uop.squashed = 1'b1;
      uop.squash_cycle = cycle;
      env.model.hidden_select(uop, cycle);
      if (uop.dest.valid) begin
        map[int'(uop.dest.domain)][uop.inst.dest.index] = int'(uop.prev_tag);
        free_list[int'(uop.dest.domain)].push_front('{tag: int'(uop.dest.tag), available: cycle + 1});
      end
      oldest_pos = uop.inst.pos;
      oldest_rob = uop.rob;
      any = 1'b1;
      grt_sched_tb_log::trace($sformatf("squash %s", uop.describe()));
    end
    if (any) begin
      fetch_pos = oldest_pos;
      rob_next = oldest_rob;
    end else if (redirect != null) begin
      fetch_pos = redirect.inst.pos + 1;
    end
  endfunction

  // Retire in order, no earlier than writeback, or raise the flush of an excepting head
  function void retire(int cycle);
    grt_sched_tb_uop uop;
    if (flush_pending || rng.chance(knobs.retire_idle_rate)) return;
    for (int i = 0; i < knobs.retire_width && rob.size() != 0; i++) begin
      uop = rob[0];
      if (uop.completions == 0 || cycle < uop.writeback_cycle || uop.complete_cycle > cycle) break;

      // A mispredicted branch retires only after its redirect
      if (uop.mispredict && !uop.redirected) break;
      if (uop.raise_exception) begin
        flush_pending = 1'b1;
        flush_uop = uop;
        break;
      end
      if (uop.result.poison)
        grt_sched_tb_log::error($sformatf("%s retires a value computed from a source that did not exist yet",
                                          uop.describe()));
      if (uop.inst.dest.valid && uop.result.data != uop.inst.expected.data)
        grt_sched_tb_log::error($sformatf("%s retires %h, expected %h", uop.describe(), uop.result.data,
                                          uop.inst.expected.data));
      void'(rob.pop_front());
      uop.retired = 1'b1;
      if (grt_sched_tb_renamed(uop.inst.dest)) begin
        committed[int'(uop.inst.dest.domain)][uop.inst.dest.index] = uop.result;
        free_list[int'(uop.dest.domain)].push_back('{tag: int'(uop.prev_tag), available: cycle + 3});
      end
      retired++;
      last_retire_cycle = cycle;
      grt_sched_tb_log::trace($sformatf("retire %s", uop.describe()));
    end
  endfunction

  function bit drained();
    return rob.size() == 0;
  endfunction
endclass
