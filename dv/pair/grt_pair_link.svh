// Dispatch stage between the blocks, and the records that tie their testbenches together

typedef class grt_pair_link;

// Scheduler test that hands every completion on to the rename side
class grt_pair_sched_test extends grt_sched_tb_test;
  grt_pair_link link;

  virtual function void on_complete(grt_sched_tb_env env, grt_sched_tb_instance run);
    super.on_complete(env, run);
    link.complete(run);
  endfunction
endclass

class grt_pair_link;
  grt_pair_env env;
  grt_sched_tb_env sched;
  grt_pair_test test;
  grt_tb_random rng;
  grt_pair_values wide_values;

  // Scheduler record of every renamed micro-op by uid, and the rename record by scheduler number
  grt_sched_tb_uop partner[int];
  grt_tb_uop origin[longint];
  bit poisoned[int];
  grt_rob_t rob_next;

  // Completed micro-ops waiting for their branch resolution, and eliminated moves waiting for their tag
  grt_tb_uop finishing[$];
  grt_tb_uop moves[$];

  // Correct resolutions not yet sent with the cycle each may go by uid, and those sent in this cycle
  grt_tb_uop resolve_queue[$];
  int resolve_cycle[int];
  grt_tb_uop resolutions[$];

  // Statistics
  int sent;
  int skipped;
  int empty_groups;
  int wakeups;
  int class_count[NumClasses];
  int vector_squashed;
  int scalar_consumers;

  function new(grt_pair_env env, grt_sched_tb_env sched, grt_pair_test test);
    this.env = env;
    this.sched = sched;
    this.test = test;
    rng = new(64'(env.knobs.seed) * 64'd71 + 64'd13);
    wide_values = new();
    restart();
  endfunction

  // Give the scheduler's register file the reset tags and values of the rename block
  function void restart();
    partner.delete();
    origin.delete();
    poisoned.delete();
    finishing.delete();
    moves.delete();
    resolve_queue.delete();
    resolve_cycle.delete();
    resolutions.delete();
    rob_next = '0;
    for (int r = 1; r < ArchRegisters; r++) sched.dispatch.phys[0][r - 1] = '{poison: 1'b0, data: 64'(env.stream.initial_value[0][r])};
    for (int d = 1; d < grt_pkg::NumDomains; d++)
      for (int r = 0; r < ArchRegisters; r++)
        sched.dispatch.phys[d][r] = '{poison: 1'b0,
                                      data: wide_values.pack(d == int'(GRT_DOMAIN_VEC), env.stream.initial_value[d][r])};
  endfunction

  // Pick the class from the mnemonic as the scheduler's trace reader does, and run some random integer operations
  // on the multiplier and divider
  function grt_sched_class_e op_class(grt_tb_uop uop, grt_pair_inst inst);
    grt_decode_uop_t decode;
    grt_sched_class_e result;
    string mnemonic;
    decode = uop.inst.decode;
    mnemonic = grt_pair_mnemonic(uop);
`ifdef GRT_VECTOR
    if (grt_pair_vector(decode)) return vector_class(uop, inst);
`endif
    result = sched.stream.trace_class(mnemonic, decode.branch == GRT_BRANCH_NONE ? "-" : "b", decode.memory ? "l" : "-",
                                      inst);
    // An FP compare or move into x0 has no destination left, and still runs on the FP-to-integer path
    if (result == GRT_CLASS_ALU && inst.src[0].valid && inst.src[0].domain == GRT_SCHED_FP) result = GRT_CLASS_F2I;
    if (!uop.inst.logged && result == GRT_CLASS_ALU && inst.dest.valid) begin
      if (rng.chance(test.div_rate)) result = GRT_CLASS_DIV;
      else if (rng.chance(test.mul_rate)) result = GRT_CLASS_MUL;
    end
    return result;
  endfunction

  // Place the sources where the class table puts them: the address of a load or store first, then the rest in
  // decode order. A load or store without an integer source leaves position 0 empty, because that position takes
  // only the address. A source past the class's count must repeat a placed register, so that its tag is covered.
  function void arrange(grt_tb_uop uop, grt_pair_inst inst, ref int order[grt_sched_pkg::NumSources]);
    grt_decode_uop_t decode;
    int sources[$];
    bit memory;
    int first;
    int limit;
    int position;
    int k;
    decode = uop.inst.decode;
    foreach (order[j]) order[j] = -1;
    foreach (inst.place[i]) inst.place[i] = -1;
`ifdef GRT_VECTOR
    if (grt_pair_vector(decode)) begin
      arrange_vector(uop, inst, order);
      return;
    end
`endif
    memory = inst.op_class inside {GRT_CLASS_LOAD, GRT_CLASS_STORE};
    first = -1;
    if (memory)
      for (k = 0; k < grt_pkg::NumSources; k++)
        if (first < 0 && grt_tb_renamed(decode.src[k]) && decode.src[k].domain == GRT_DOMAIN_INT) first = k;
    for (k = 0; k < grt_pkg::NumSources; k++) if (k != first && grt_tb_renamed(decode.src[k])) sources.push_back(k);
    case (inst.op_class)
      GRT_CLASS_LOAD, GRT_CLASS_I2F: limit = 1;
      GRT_CLASS_FMA: limit = 3;
      default: limit = 2;
    endcase

    // Address
    position = 0;
    if (first >= 0) begin
      order[0] = first;
      inst.place[first] = 0;
    end
    if (memory) position = 1;

    // Other sources in order
    foreach (sources[i]) begin
      k = sources[i];
      if (position < limit) begin
        order[position] = k;
        inst.place[k] = position;
        position++;
        continue;
      end
      for (int j = 0; j < limit; j++)
        if (order[j] >= 0 && decode.src[order[j]].domain == decode.src[k].domain &&
            decode.src[order[j]].index == decode.src[k].index)
          inst.place[k] = j;
      if (inst.place[k] < 0)
        grt_tb_log::error($sformatf("%s has more sources than class %s takes", uop.describe(), inst.op_class.name()));
    end
  endfunction

`ifdef GRT_VECTOR
  // Class of a micro-op with a vector operand: memory by its destination, a scalar destination (x0 included)
  // for V2S, and the scheduler trace reader's mnemonic rule for the rest
  function grt_sched_class_e vector_class(grt_tb_uop uop, grt_pair_inst inst);
    grt_decode_uop_t decode;
    decode = uop.inst.decode;
    if (decode.memory) return decode.dest.valid ? GRT_CLASS_VLOAD : GRT_CLASS_VSTORE;
    if (decode.dest.valid && decode.dest.domain != GRT_DOMAIN_VEC) return GRT_CLASS_V2S;
    return sched.stream.vector_class(grt_pair_mnemonic(uop), "-", inst);
  endfunction

  // Place one decode source at a position, or share the position of a placed source that names the same register
  function void place_at(grt_tb_uop uop, grt_pair_inst inst, int k, int position,
                         ref int order[grt_sched_pkg::NumSources]);
    grt_decode_uop_t decode;
    decode = uop.inst.decode;
    if (position >= 0 && order[position] < 0) begin
      order[position] = k;
      inst.place[k] = position;
      return;
    end
    for (int j = 0; j < grt_sched_pkg::NumSources; j++)
      if (order[j] >= 0 && decode.src[order[j]].domain == decode.src[k].domain &&
          decode.src[order[j]].index == decode.src[k].index)
        inst.place[k] = j;
    if (inst.place[k] < 0)
      grt_tb_log::error($sformatf("%s has no position for source %0d in class %s", uop.describe(), k,
                                  inst.op_class.name()));
  endfunction

  // Place the sources of a vector micro-op by the VEC and VMEM columns of the source table. The mask is the last
  // decode source. A VMEM micro-op takes its base and then its stride from the integer sources in decode order, and
  // an indexed one takes its first vector source as the index. Every other vector source is the store data or the
  // destination that a load keeps.
  function void arrange_vector(grt_tb_uop uop, grt_pair_inst inst, ref int order[grt_sched_pkg::NumSources]);
    grt_decode_uop_t decode;
    bit memory;
    bit index_pending;
    int integers;
    int position;
    decode = uop.inst.decode;
    memory = inst.op_class inside {GRT_CLASS_VLOAD, GRT_CLASS_VSTORE};
    index_pending = memory && sched.stream.indexed(grt_pair_mnemonic(uop));
    integers = 0;

    // Mask
    if (grt_tb_renamed(decode.src[grt_pkg::NumSources - 1])) place_at(uop, inst, grt_pkg::NumSources - 1, 3, order);

    // Other sources in decode order
    for (int k = 0; k < grt_pkg::NumSources - 1; k++) begin
      if (!decode.src[k].valid) continue;
      position = -1;
      if (memory && decode.src[k].domain == GRT_DOMAIN_INT) begin
        position = integers;
        integers++;
      end else if (memory && decode.src[k].domain == GRT_DOMAIN_VEC) begin
        position = index_pending ? 1 : 2;
        index_pending = 1'b0;
      end else if (!memory && decode.src[k].domain == GRT_DOMAIN_VEC) begin
        for (int j = 2; j >= 0; j--) if (order[j] < 0) position = j;
      end else if (inst.op_class != GRT_CLASS_V2S && decode.src[k].domain != GRT_DOMAIN_VEC) begin
        position = 4;
      end
      if (grt_tb_renamed(decode.src[k])) place_at(uop, inst, k, position, order);
    end
  endfunction
`endif

  // Convert one renamed slot, keeping a record of an eliminated move without sending it
  function bit build(grt_tb_uop uop, grt_rename_uop_t renamed, int cycle);
    grt_pair_inst inst;
    grt_sched_tb_uop op;
    grt_sched_uop_t port;
    int order[grt_sched_pkg::NumSources];
    grt_sched_tb_uop same_index[$];
    int index;
    int k;
    int d;

    // Instruction, class and source places
    inst = new();
    inst.rename_inst = uop.inst;
    inst.wide_values = wide_values;
    inst.pos = uop.uid;
    inst.name = uop.describe();
    inst.dest = grt_pair_operand(uop.inst.decode.dest);
    for (int j = 0; j < grt_sched_pkg::NumSources; j++)
      inst.src[j] = j < grt_pkg::NumSources ? grt_pair_operand(uop.inst.decode.src[j]) : '0;
    inst.op_class = op_class(uop, inst);
    arrange(uop, inst, order);
    for (int j = 0; j < grt_sched_pkg::NumSources; j++)
      inst.src[j] = order[j] < 0 ? '0 : grt_pair_operand(uop.inst.decode.src[order[j]]);
    inst.expected.data = wide_values.pack(uop.inst.vector_dest(), uop.inst.result);

    // Reorder-buffer index in rename order, eliminated moves included
    op = new();
    op.inst = inst;
    op.number = sched.dispatch.number++;
    op.present_cycle = cycle;
    op.check_from = cycle + 2;
    op.slot = uop.slot;
    op.rob = rob_next;
    rob_next = grt_sched_tb_rob_next(rob_next);
    op.mispredict = uop.mispredict;

    // Sources with the rename block's tags and ready bits
    for (int j = 0; j < grt_sched_pkg::NumSources; j++) begin
      op.src[j] = '0;
      op.producer[j] = null;
      k = order[j];
      if (k < 0) continue;
      d = int'(grt_pair_domain(renamed.src[k].domain));
      op.src[j].valid = 1'b1;
      op.src[j].domain = grt_sched_domain_e'(d);
      op.src[j].tag = renamed.src[k].tag;
      op.src[j].ready = renamed.src[k].ready;
      op.producer[j] = sched.dispatch.owner[d][renamed.src[k].tag];
`ifdef GRT_VECTOR
      if (op.producer[j] != null && op.producer[j].inst.op_class == GRT_CLASS_V2S && inst.op_class < GRT_CLASS_VALU)
        scalar_consumers++;
`endif
    end

    // Destination, which an eliminated move shares with its source
    op.dest = '0;
    if (renamed.dest.valid && !renamed.eliminated) begin
      d = int'(grt_pair_domain(renamed.dest.domain));
      op.dest.valid = 1'b1;
      op.dest.domain = grt_sched_domain_e'(d);
      op.dest.tag = renamed.dest.tag;
      op.prev_tag = renamed.dest.old_tag;
      sched.dispatch.owner[d][renamed.dest.tag] = op;
      sched.dispatch.ready[d][renamed.dest.tag] = 1'b0;
    end
    partner[uop.uid] = op;
    origin[op.number] = uop;
    if (renamed.eliminated) begin
      skipped++;
      return 1'b0;
    end

    // Send it
    port = '0;
    port.valid = 1'b1;
    port.rob = op.rob;
    port.op_class = inst.op_class;
    port.dest = op.dest;
    for (int j = 0; j < grt_sched_pkg::NumSources; j++) port.src[j] = op.src[j];
    sched.ports.dispatch_uop[uop.slot] = port;
    sched.dispatch.rob.push_back(op);
    index = int'(op.rob);
    same_index.delete();
    if (sched.dispatch.by_rob.exists(index)) same_index = sched.dispatch.by_rob[index];
    same_index.push_back(op);
    if (same_index.size() > 4) void'(same_index.pop_front());
    sched.dispatch.by_rob[index] = same_index;
    sched.dispatch.presented++;
    sched.model.on_present(op);
    class_count[inst.op_class]++;
    sent++;
    grt_sched_tb_log::trace($sformatf("dispatch slot %0d rob %s class %s", uop.slot, grt_sched_tb_rob(op.rob),
                                      inst.op_class.name()));
    return 1'b1;
  endfunction

  // Pass the presented group to the scheduler in its own cycle
  function void present(int cycle);
    bit any;
    sched.ports.dispatch_valid = env.ports.dispatch_valid;
    sched.ports.dispatch_uop = '0;
    if (!env.ports.dispatch_valid) return;
    any = 1'b0;
    foreach (env.dispatch.stage3[i])
      if (build(env.dispatch.stage3[i], env.ports.dispatch_uop[env.dispatch.stage3[i].slot], cycle)) any = 1'b1;
    if (!any) empty_groups++;
  endfunction

  // Drive the scheduler's neighbours, then the redirect, resolutions and flush of both blocks
  function void drive(int cycle);
    grt_tb_uop uop;
    grt_tb_uop waiting[$];
    grt_sched_tb_uop op;
    present(cycle);
    sched.exec.drive(cycle);

    // Redirect on the oldest mispredicted branch that has completed
    env.exec.redirect_branch = null;
    if (sched.exec.redirect_now != null) begin
      uop = origin[sched.exec.redirect_now.number];
      env.exec.redirect_branch = uop;
      env.ports.redirect.valid = 1'b1;
      env.ports.redirect.checkpoint_valid = uop.renamed.checkpoint_valid;
      env.ports.redirect.checkpoint = uop.renamed.checkpoint_valid ? uop.renamed.checkpoint :
                                      grt_checkpoint_t'(rng.next());
    end

    // Correct resolutions whose hold has passed, oldest completion first, up to the port count
    resolutions.delete();
    waiting.delete();
    foreach (resolve_queue[i]) begin
      uop = resolve_queue[i];
      if (uop.squashed || uop.resolved) begin
        resolve_cycle.delete(uop.uid);
        continue;
      end
      if (resolutions.size() == ResolveWidth || resolve_cycle[uop.uid] > cycle) begin
        waiting.push_back(uop);
        continue;
      end
      env.ports.resolve[resolutions.size()].valid = 1'b1;
      env.ports.resolve[resolutions.size()].checkpoint = uop.renamed.checkpoint;
      resolutions.push_back(uop);
      resolve_cycle.delete(uop.uid);
    end
    resolve_queue = waiting;

    // Exception flush of the oldest micro-op that does not retire
    if (env.ports.flush) begin
      uop = env.dispatch.rob[env.dispatch.retiring.size()];
      op = partner[uop.uid];
      sched.exec.flush_now = op;
      sched.ports.flush.valid = 1'b1;
      sched.ports.flush.rob = op.rob;
      sched.exec.flushes++;
      grt_sched_tb_log::trace($sformatf("flush on %s", op.describe()));
    end
  endfunction

  // Hold each presented eliminated move until its tag is woken, because it retires with the tag's value
  function void presented();
    foreach (env.dispatch.stage3[i])
      if (env.dispatch.stage3[i].renamed.eliminated) begin
        env.dispatch.stage3[i].completed = 1'b0;
        moves.push_back(env.dispatch.stage3[i]);
      end
    env.exec.waiting.delete();
  endfunction

  // Issues, masks, squash, confirmed wakeups and completions of the scheduler's cycle
  function void schedule(int cycle);
    grt_sched_tb_uop window[$];
    for (int p = 0; p < NumPorts; p++)
      if (sched.ports.issue[p].valid) sched.exec.take_issue(p, sched.ports.issue[p], cycle);
    sched.model.close_cycle(cycle - 1);
    sched.exec.apply_masks(cycle);
    if (sched.exec.redirect_now != null || sched.exec.flush_now != null) begin
      window = sched.dispatch.rob;
      sched.dispatch.squash(sched.exec.redirect_now, sched.exec.flush_now, cycle);
      for (int i = sched.dispatch.rob.size(); i < window.size(); i++)
        if (grt_pair_vector(origin[window[i].number].inst.decode)) vector_squashed++;
      sched.exec.squash(cycle);

      // Reuse the squashed entries, as a reorder buffer does, so that the window stays within 256 indices
      if (sched.exec.flush_now != null) rob_next = sched.exec.flush_now.rob;
      else rob_next = grt_sched_tb_rob_next(sched.exec.redirect_now.rob);
    end
    sched.model.check_wakeups(cycle);
    wake(cycle);
    sched.exec.complete(cycle);
  endfunction

  // Write the confirmed wakeups into the rename side's register file, as the rename block sees them
  function void wake(int cycle);
    grt_sched_wakeup_t wakeup;
    for (int d = 0; d < grt_sched_pkg::NumDomains; d++)
      for (int w = 0; w < WbPorts; w++) begin
        wakeup = sched.ports.wakeup[d][w];
        if (!wakeup.valid) continue;
        env.exec.value[d][wakeup.tag] = wide_values.unpack(d == int'(GRT_DOMAIN_VEC),
                                                           sched.dispatch.phys[d][wakeup.tag].data);
        env.exec.written[d][wakeup.tag] = 1'b1;
        env.exec.wake_cycle[d][wakeup.tag] = cycle;
        wakeups++;
      end
  endfunction

  // Take a completion from the scheduler side
  function void complete(grt_sched_tb_instance run);
    grt_tb_uop uop;
    if (!origin.exists(run.uop.number))
      grt_tb_log::error($sformatf("testbench: completion of %s, which rename never presented", run.uop.describe()));
    uop = origin[run.uop.number];
    uop.result = wide_values.unpack(uop.inst.vector_dest(), run.value.data);
    if (run.value.poison) poisoned[uop.uid] = 1'b1;
    finishing.push_back(uop);
    if (grt_tb_needs_checkpoint(uop.inst.decode) && uop.renamed.checkpoint_valid && !uop.mispredict) begin
      resolve_queue.push_back(uop);
      resolve_cycle[uop.uid] = env.cycle;
      if (env.knobs.branch_latency_max != 0)
        resolve_cycle[uop.uid] += rng.range(env.knobs.branch_latency_min, env.knobs.branch_latency_max);
    end
  endfunction

  // Apply the resolutions sent in this cycle
  function void resolve();
    foreach (resolutions[i]) begin
      resolutions[i].resolved = 1'b1;
      env.model.release_checkpoint(resolutions[i].renamed.checkpoint);
    end
  endfunction

  // Retire the scheduler records of this cycle's retirements, in the same order
  function void retire(int cycle);
    grt_tb_uop uop;
    grt_sched_tb_uop op;
    foreach (env.dispatch.retiring[i]) begin
      uop = env.dispatch.retiring[i];
      op = partner[uop.uid];
      if (poisoned.exists(uop.uid))
        grt_tb_log::error($sformatf("%s retires a value computed from a source that did not exist yet", uop.describe()));
      if (!uop.renamed.eliminated) begin
        if (sched.dispatch.rob.size() == 0 || sched.dispatch.rob[0] != op)
          grt_tb_log::error($sformatf("testbench: %s is not the oldest micro-op in the scheduler", uop.describe()));
        if (cycle < op.writeback_cycle)
          grt_tb_log::error($sformatf("testbench: %s retires before its writeback slot", uop.describe()));
        void'(sched.dispatch.rob.pop_front());
        op.retired = 1'b1;
        sched.dispatch.retired++;
        sched.dispatch.last_retire_cycle = cycle;
      end
      partner.delete(uop.uid);
      origin.delete(op.number);
    end
  endfunction

  function bit woken(grt_tb_uop uop);
    return env.exec.written[int'(uop.renamed.dest.domain)][uop.renamed.dest.tag];
  endfunction

  // Mark completed what no longer waits for a resolution or for the wakeup of its tag in the rename block.
  // The rename block's checker takes a wakeup only for a tag whose micro-op has not retired.
  function void step();
    grt_tb_uop keep[$];
    foreach (finishing[i]) begin
      if (finishing[i].squashed) continue;
      if (((finishing[i].renamed.checkpoint_valid || finishing[i].mispredict) && !finishing[i].resolved) ||
          (finishing[i].has_dest() && !woken(finishing[i]))) begin
        keep.push_back(finishing[i]);
        continue;
      end
      finishing[i].completed = 1'b1;
    end
    finishing = keep;
    keep.delete();
    foreach (moves[i]) begin
      if (moves[i].squashed) continue;
      if (!woken(moves[i])) begin
        keep.push_back(moves[i]);
        continue;
      end
      moves[i].completed = 1'b1;
    end
    moves = keep;
  endfunction
endclass
