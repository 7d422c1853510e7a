// Rename reference model

class grt_tb_model;
  typedef struct {
    int cycle;
    int domain;
    grt_tag_t tag;
  } push_t;

  // Change of the elimination state that S2 sees, from the first retirement stage
  typedef struct {
    int cycle;
    int domain;
    grt_tag_t tag;
    int delta;
    grt_tb_uop popped;
  } effect_t;

  grt_tb_env env;
  grt_tb_knobs knobs;

  // Maps
  grt_tag_t speculative_map[NumDomains][32];
  grt_tag_t committed_map[NumDomains][32];

  // Free lists in allocation order, with absolute head and tail counts
  grt_tag_t free_tag[NumDomains][256];
  int head[NumDomains];
  int tail[NumDomains];
  int committed_head[NumDomains];
  push_t pushes[$];
  int flush_copy_cycle;

  // Registers and in-flight micro-ops that name each tag, and tags freed but not yet pushed
  int refs[NumDomains][256];
  bit unpushed[NumDomains][256];

  // Committed sharer counts in retirement order, for the release rule
  int sharers[NumDomains][256];

  // Sharer counts and queue of eliminated moves as S2 sees them
  int elim_count[NumDomains][256];
  grt_tb_uop elim_queue[NumDomains][$];
  effect_t effects[$];

  // Part being presented
  grt_tb_uop part_writer[NumDomains][32];
  grt_tb_uop part_candidates[$];
  int part_checkpoints;
  bit part_checkpoint_gap;

  // Checkpoints
  bit [NumCheckpoints-1:0] held;
  bit [NumCheckpoints-1:0] held_at_start;
  int checkpoint_age[NumCheckpoints];
  int next_age;

  function new(grt_tb_env env, grt_tb_knobs knobs);
    this.env = env;
    this.knobs = knobs;
  endfunction

  function int size(int domain);
    return PhysRegs[domain];
  endfunction

  // Apply the reset mapping
  function void restart();
    int count;
    for (int d = 0; d < NumDomains; d++) begin
      for (int t = 0; t < 256; t++) begin
        refs[d][t] = 0;
        unpushed[d][t] = 1'b0;
        sharers[d][t] = 0;
        elim_count[d][t] = 0;
      end
      for (int r = 0; r < 32; r++) begin
        speculative_map[d][r] = d == 0 ? grt_tag_t'(r == 0 ? 0 : r - 1) : grt_tag_t'(r);
        committed_map[d][r] = speculative_map[d][r];
        if (!(d == 0 && r == 0)) refs[d][speculative_map[d][r]] = 1;
      end
      count = 0;
      for (int t = 0; t < size(d); t++)
        if (refs[d][t] == 0) free_tag[d][count++] = grt_tag_t'(t);
      head[d] = 0;
      tail[d] = count;
      committed_head[d] = 0;
      elim_queue[d].delete();
    end
    pushes.delete();
    effects.delete();
    flush_copy_cycle = -1;
    held = '0;
    held_at_start = '0;
    next_age = 0;
  endfunction

  function int available(int domain);
    return tail[domain] - head[domain];
  endfunction

  function int free_checkpoints();
    return NumCheckpoints - $countones(held_at_start);
  endfunction

  function void snapshot();
    held_at_start = held;
  endfunction

  // Count queue entries as S2 saw them, without the part being presented
  function int queued(int domain, int tag, int cycle);
    int count;
    count = 0;
    foreach (elim_queue[domain][i])
      if (elim_queue[domain][i].present_cycle != cycle && (tag < 0 || elim_queue[domain][i].renamed.dest.tag == grt_tag_t'(tag)))
        count++;
    return count;
  endfunction

  // Start a presented group part
  function void begin_part();
    for (int d = 0; d < NumDomains; d++) for (int r = 0; r < 32; r++) part_writer[d][r] = null;
    part_candidates.delete();
    part_checkpoints = 0;
    part_checkpoint_gap = 1'b0;
  endfunction

  // Decide elimination from the same history the block has seen
  function bit expect_eliminated(grt_tb_uop uop);
    grt_decode_uop_t decode;
    grt_tb_uop producer;
    int d;
    int index;
    decode = uop.inst.decode;
    uop.candidate = grt_tb_move_candidate(decode);
    if (!uop.candidate) return 1'b0;
    d = int'(decode.dest.domain);
    index = int'(decode.src[0].index);

    // Find the root of the chain
    producer = part_writer[d][index];
    if (producer == null) uop.root = int'(speculative_map[d][index]);
    else if (producer.candidate) uop.root = producer.root;
    else uop.root = 1000 + producer.slot;
    uop.root_count = uop.root >= 1000 ? 0 : elim_count[d][uop.root] + queued(d, uop.root, uop.present_cycle);

    // Count earlier candidates of the part in this domain
    uop.root_sharers = 0;
    uop.earlier_candidates = 0;
    uop.earlier_eliminated = 0;
    foreach (part_candidates[i])
      if (int'(part_candidates[i].inst.decode.dest.domain) == d) begin
        uop.earlier_candidates++;
        uop.earlier_eliminated += int'(part_candidates[i].renamed.eliminated);
        if (part_candidates[i].root == uop.root) uop.root_sharers++;
      end
    uop.queue_length = queued(d, -1, uop.present_cycle);
    return uop.root_count + uop.root_sharers < 3 && uop.queue_length + uop.earlier_candidates < ElimQueueDepth;
  endfunction

  // Describe the state of the decision, and what it would be with the last two cycles of retirement applied
  function string elimination_state(grt_tb_uop uop);
    int d;
    int count;
    int length;
    d = int'(uop.inst.decode.dest.domain);
    if (!uop.candidate) return "not a candidate";
    count = 0;
    length = 0;
    foreach (elim_queue[d][i])
      if (elim_queue[d][i].retire_cycle < 0 && elim_queue[d][i].present_cycle != uop.present_cycle) begin
        length++;
        if (uop.root < 1000 && elim_queue[d][i].renamed.dest.tag == grt_tag_t'(uop.root)) count++;
      end
    if (uop.root < 1000) count += sharers[d][uop.root];
    return $sformatf({"root %s, root count %0d, earlier sharers %0d, queue %0d, earlier candidates %0d ",
                      "(%0d eliminated); with retirement up to the previous cycle: root count %0d, queue %0d"},
                     uop.root >= 1000 ? $sformatf("fresh from slot %0d", uop.root - 1000) :
                                        $sformatf("tag %0d", uop.root),
                     uop.root_count, uop.root_sharers, uop.queue_length, uop.earlier_candidates,
                     uop.earlier_eliminated, count, length);
  endfunction

  // Check one presented slot and apply it in slot order
  function void present(grt_tb_uop uop);
    grt_decode_uop_t decode;
    grt_rename_uop_t renamed;
    bit crossing;
    bit dest_renamed;
    bit eliminate;
    int d;
    int index;
    grt_tag_t expected;
    bit ready;
    decode = uop.inst.decode;
    renamed = uop.renamed;
    dest_renamed = grt_tb_renamed(decode.dest);

    // Check flags
    eliminate = expect_eliminated(uop);
    grt_tb_log::trace($sformatf("present %s: elim %b ckpt %b/%0d dest %b %0d old %0d src %0d/%b %0d/%b %0d/%b%s%s",
                                uop.describe(), renamed.eliminated, renamed.checkpoint_valid, renamed.checkpoint,
                                renamed.dest.valid, renamed.dest.tag, renamed.dest.old_tag,
                                renamed.src[0].tag, renamed.src[0].ready, renamed.src[1].tag, renamed.src[1].ready,
                                renamed.src[2].tag, renamed.src[2].ready,
                                NumSources > 3 ? $sformatf(" %0d/%b", renamed.src[NumSources - 1].tag,
                                                           renamed.src[NumSources - 1].ready) : "",
                                uop.candidate ? {", ", elimination_state(uop)} : ""));
    if (renamed.eliminated != eliminate)
      grt_tb_log::error($sformatf("%s: eliminated %b, expected %b (%s)", uop.describe(), renamed.eliminated,
                                  eliminate, elimination_state(uop)));
    crossing = 1'b0;
    for (int k = 0; k < NumSources; k++)
      if (grt_tb_renamed(decode.src[k]) && decode.src[k].domain != decode.dest.domain) crossing = 1'b1;
    crossing = crossing && dest_renamed && !decode.memory;
    if (renamed.crossing != crossing)
      grt_tb_log::error($sformatf("%s: crossing %b, expected %b", uop.describe(), renamed.crossing, crossing));

    // Check sources against the speculative map
    for (int k = 0; k < NumSources; k++) begin
      if (renamed.src[k].valid != grt_tb_renamed(decode.src[k]))
        grt_tb_log::error($sformatf("%s: source %0d valid %b, expected %b", uop.describe(), k,
                                    renamed.src[k].valid, grt_tb_renamed(decode.src[k])));
      if (!renamed.src[k].valid) continue;
      d = int'(decode.src[k].domain);
      index = int'(decode.src[k].index);
      expected = speculative_map[d][index];
      if (renamed.src[k].domain != decode.src[k].domain || renamed.src[k].tag != expected)
        grt_tb_log::error($sformatf("%s: source %0d %s has domain %0d tag %0d, expected tag %0d",
                                    uop.describe(), k, grt_tb_register(decode.src[k].domain, index),
                                    renamed.src[k].domain, renamed.src[k].tag, expected));
      ready = env.exec.written[d][expected];
      if (renamed.src[k].ready && !ready)
        grt_tb_log::error($sformatf("%s: source %0d %s tag %0d reported ready before its producer wrote it",
                                    uop.describe(), k, grt_tb_register(decode.src[k].domain, index), expected));
      if (renamed.src[k].ready && !uop.wrong_path && env.exec.value[d][expected] != uop.inst.source_value[k])
        grt_tb_log::error($sformatf("%s: source %0d %s tag %0d is ready but holds %h, expected %h",
                                    uop.describe(), k, grt_tb_register(decode.src[k].domain, index), expected,
                                    env.exec.value[d][expected], uop.inst.source_value[k]));
      if (!renamed.src[k].ready && ready)
        grt_tb_log::error($sformatf("%s: source %0d %s tag %0d not ready, but it was written back before",
                                    uop.describe(), k, grt_tb_register(decode.src[k].domain, index), expected));
    end

    // Check and allocate the destination
    if (renamed.dest.valid != dest_renamed)
      grt_tb_log::error($sformatf("%s: dest valid %b, expected %b", uop.describe(), renamed.dest.valid, dest_renamed));
    if (dest_renamed) begin
      d = int'(decode.dest.domain);
      index = int'(decode.dest.index);
      if (renamed.dest.domain != decode.dest.domain || renamed.dest.index != decode.dest.index)
        grt_tb_log::error($sformatf("%s: dest names domain %0d index %0d", uop.describe(),
                                    renamed.dest.domain, renamed.dest.index));
      if (renamed.dest.old_tag != speculative_map[d][index])
        grt_tb_log::error($sformatf("%s: dest %s old tag %0d, expected %0d", uop.describe(),
                                    grt_tb_register(decode.dest.domain, index), renamed.dest.old_tag,
                                    speculative_map[d][index]));
      if (renamed.eliminated) begin
        if (renamed.dest.tag != renamed.src[0].tag)
          grt_tb_log::error($sformatf("%s: eliminated move tag %0d differs from its source tag %0d",
                                      uop.describe(), renamed.dest.tag, renamed.src[0].tag));
        elim_queue[d].push_back(uop);
        env.eliminated[d]++;
      end else begin
        allocate(uop, d, renamed.dest.tag);
        if (uop.candidate) begin
          if (uop.root_count + uop.root_sharers >= 3) env.count_fallbacks[d]++;
          else env.queue_fallbacks[d]++;
        end
      end
      refs[d][renamed.dest.tag]++;
      speculative_map[d][index] = renamed.dest.tag;
      part_writer[d][index] = uop;
    end
    if (uop.candidate) part_candidates.push_back(uop);
    uop.head_after = head;

    // Check checkpoint allocation in slot order
    if (renamed.checkpoint_valid) begin
      if (!grt_tb_needs_checkpoint(decode))
        grt_tb_log::error($sformatf("%s: checkpoint on a micro-op that takes none", uop.describe()));
      if (part_checkpoint_gap)
        grt_tb_log::error($sformatf("%s: checkpoint given after an earlier branch went without", uop.describe()));
      if (part_checkpoints == CheckpointsPerGroup)
        grt_tb_log::error($sformatf("%s: more than %0d checkpoints in one group", uop.describe(), CheckpointsPerGroup));
      if (held_at_start[renamed.checkpoint] || held[renamed.checkpoint])
        grt_tb_log::error($sformatf("%s: checkpoint %0d allocated while still held", uop.describe(),
                                    renamed.checkpoint));
      held[renamed.checkpoint] = 1'b1;
      checkpoint_age[renamed.checkpoint] = next_age++;
      part_checkpoints++;
    end else if (grt_tb_needs_checkpoint(decode)) begin
      if (part_checkpoints < CheckpointsPerGroup && part_checkpoints < free_checkpoints())
        grt_tb_log::error($sformatf("%s: branch got no checkpoint with %0d free", uop.describe(),
                                    free_checkpoints()));
      part_checkpoint_gap = 1'b1;
      env.checkpointless++;
    end
  endfunction

  function void allocate(grt_tb_uop uop, int d, grt_tag_t tag);
    grt_tag_t expected;
    if (int'(tag) >= size(d))
      grt_tb_log::error($sformatf("%s: tag %0d out of range", uop.describe(), tag));
    if (refs[d][tag] != 0 || unpushed[d][tag])
      grt_tb_log::error($sformatf("%s: allocated tag %0d of domain %0d is still named by %0d registers or micro-ops%s",
                                  uop.describe(), tag, d, refs[d][tag],
                                  unpushed[d][tag] ? " and not yet pushed" : ""));
    if (available(d) <= 0)
      grt_tb_log::error($sformatf("%s: allocated tag %0d of domain %0d from an empty free list",
                                  uop.describe(), tag, d));
    expected = free_tag[d][head[d] % size(d)];
    if (knobs.check_tag_order && tag != expected)
      grt_tb_log::error($sformatf("%s: allocated tag %0d of domain %0d, expected %0d from the free list",
                                  uop.describe(), tag, d, expected));
    uop.pop_position[d] = head[d];
    head[d]++;
    env.exec.allocate(d, tag);
  endfunction

  function void squash(grt_tb_uop uop);
    int d;
    d = int'(uop.renamed.dest.domain);
    if (uop.renamed.dest.valid) refs[d][uop.renamed.dest.tag]--;
    if (uop.renamed.dest.valid && uop.renamed.eliminated)
      foreach (elim_queue[d][i])
        if (elim_queue[d][i] == uop) begin
          elim_queue[d].delete(i);
          break;
        end
    if (uop.renamed.checkpoint_valid && !uop.resolved) held[uop.renamed.checkpoint] = 1'b0;
  endfunction

  // Check the old tag against the committed map and release it by the sharer count
  function void retire(grt_tb_uop uop, int cycle);
    int d;
    int index;
    grt_tag_t old_tag;
    bit freed;
    uop.retire_cycle = cycle;
    grt_tb_log::trace($sformatf("retire %s: elim %b dest %b %0d old %0d", uop.describe(), uop.renamed.eliminated,
                                uop.renamed.dest.valid, uop.renamed.dest.tag, uop.renamed.dest.old_tag));
    if (!uop.renamed.dest.valid) return;
    d = int'(uop.renamed.dest.domain);
    index = int'(uop.renamed.dest.index);
    old_tag = uop.renamed.dest.old_tag;
    if (old_tag != committed_map[d][index])
      grt_tb_log::error($sformatf("%s: retired old tag %0d, but %s held tag %0d", uop.describe(),
                                  old_tag, grt_tb_register(uop.renamed.dest.domain, index),
                                  committed_map[d][index]));
    committed_map[d][index] = uop.renamed.dest.tag;

    // Count an eliminated move as a sharer, else advance the committed head
    if (uop.renamed.eliminated) begin
      if (!env.exec.written[d][uop.renamed.dest.tag] || env.exec.value[d][uop.renamed.dest.tag] != uop.inst.result)
        grt_tb_log::error($sformatf("%s: eliminated move retired with tag %0d holding %h (written %b), expected %h",
                                    uop.describe(), uop.renamed.dest.tag,
                                    env.exec.value[d][uop.renamed.dest.tag],
                                    env.exec.written[d][uop.renamed.dest.tag], uop.inst.result));
      sharers[d][uop.renamed.dest.tag]++;
      if (sharers[d][uop.renamed.dest.tag] > 3)
        grt_tb_log::error($sformatf("%s: tag %0d has %0d sharers, more than a 2-bit count holds", uop.describe(),
                                    uop.renamed.dest.tag, sharers[d][uop.renamed.dest.tag]));
      effects.push_back('{cycle: cycle + 2, domain: d, tag: uop.renamed.dest.tag, delta: 1, popped: uop});
    end else begin
      committed_head[d] = uop.pop_position[d] + 1;
    end

    // Release the old tag, freed only with no sharer left
    refs[d][old_tag]--;
    freed = sharers[d][old_tag] == 0;
    if (freed != (refs[d][old_tag] == 0))
      grt_tb_log::error($sformatf("%s: old tag %0d has sharer count %0d but %0d references", uop.describe(),
                                  old_tag, sharers[d][old_tag], refs[d][old_tag]));
    if (freed) begin
      pushes.push_back('{cycle: cycle + 2, domain: d, tag: old_tag});
      unpushed[d][old_tag] = 1'b1;
    end else begin
      sharers[d][old_tag]--;
      effects.push_back('{cycle: cycle + 2, domain: d, tag: old_tag, delta: -1, popped: null});
      env.shared_releases[d]++;
    end
  endfunction

  function void release_checkpoint(grt_checkpoint_t checkpoint);
    held[checkpoint] = 1'b0;
  endfunction

  // Restore from the redirecting branch, by its checkpoint or by the walk
  function void redirect(grt_tb_uop branch, grt_tb_uop rob[$]);
    int age;
    if (branch.renamed.checkpoint_valid) begin
      age = checkpoint_age[branch.renamed.checkpoint];
      for (int k = 0; k < NumCheckpoints; k++)
        if (held[k] && checkpoint_age[k] >= age) held[k] = 1'b0;
    end
    head = branch.head_after;
    speculative_map = committed_map;
    foreach (rob[i])
      if (rob[i].renamed.dest.valid)
        speculative_map[int'(rob[i].renamed.dest.domain)][rob[i].renamed.dest.index] = rob[i].renamed.dest.tag;
  endfunction

  function void flush(int cycle);
    held = '0;
    speculative_map = committed_map;
    flush_copy_cycle = cycle + 2;
  endfunction

  // Apply releases, elimination updates and the flush head copy at the end of a cycle
  function void end_cycle(int cycle);
    push_t push;
    effect_t effect;
    while (pushes.size() != 0 && pushes[0].cycle <= cycle) begin
      push = pushes.pop_front();
      free_tag[push.domain][tail[push.domain] % size(push.domain)] = push.tag;
      tail[push.domain]++;
      unpushed[push.domain][push.tag] = 1'b0;
    end
    while (effects.size() != 0 && effects[0].cycle <= cycle) begin
      effect = effects.pop_front();
      elim_count[effect.domain][effect.tag] += effect.delta;
      if (effect.popped != null) begin
        if (elim_queue[effect.domain].size() == 0 || elim_queue[effect.domain][0] != effect.popped)
          grt_tb_log::error($sformatf("testbench: %s is not at the head of the elimination queue",
                                      effect.popped.describe()));
        void'(elim_queue[effect.domain].pop_front());
      end
    end
    if (flush_copy_cycle == cycle) begin
      head = committed_head;
      flush_copy_cycle = -1;
    end
  endfunction
endclass
