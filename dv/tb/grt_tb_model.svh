// Rename reference model

class grt_tb_model;
  typedef struct {
    int cycle;
    int domain;
    grt_tag_t tag;
  } push_t;

  grt_tb_env env;
  grt_tb_knobs knobs;

  // Maps
  grt_tag_t speculative_map[2][32];
  grt_tag_t committed_map[2][32];

  // Free lists in allocation order, with absolute head and tail counts
  grt_tag_t free_tag[2][256];
  int head[2];
  int tail[2];
  int committed_head[2];
  push_t pushes[$];
  int flush_copy_cycle;

  // Tags that must not be allocated
  int live[2][256];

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
    for (int d = 0; d < 2; d++) begin
      for (int t = 0; t < 256; t++) live[d][t] = 0;
      for (int r = 0; r < 32; r++) begin
        speculative_map[d][r] = d == 0 ? grt_tag_t'(r == 0 ? 0 : r - 1) : grt_tag_t'(r);
        committed_map[d][r] = speculative_map[d][r];
        if (!(d == 0 && r == 0)) live[d][speculative_map[d][r]] = 1;
      end
      count = 0;
      for (int t = 0; t < size(d); t++)
        if (live[d][t] == 0) free_tag[d][count++] = grt_tag_t'(t);
      head[d] = 0;
      tail[d] = count;
      committed_head[d] = 0;
    end
    pushes.delete();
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

  // Check one presented slot and apply it in slot order
  function void present(grt_tb_uop uop, ref int checkpoints, ref bit checkpoint_gap);
    grt_decode_uop_t decode;
    grt_rename_uop_t renamed;
    bit crossing;
    bit dest_renamed;
    int d;
    int index;
    grt_tag_t expected;
    bit ready;
    decode = uop.inst.decode;
    renamed = uop.renamed;
    dest_renamed = grt_tb_renamed(decode.dest);

    // Check flags
    if (renamed.eliminated && !knobs.elimination_built)
      grt_tb_log::error($sformatf("%s: eliminated is set, but elimination is not built", uop.describe()));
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
        if (!decode.move || !renamed.src[0].valid || decode.src[0].domain != decode.dest.domain ||
            decode.src[0].index == decode.dest.index)
          grt_tb_log::error($sformatf("%s: eliminated, but not a move candidate", uop.describe()));
        if (renamed.dest.tag != renamed.src[0].tag)
          grt_tb_log::error($sformatf("%s: eliminated move tag %0d differs from its source tag %0d",
                                      uop.describe(), renamed.dest.tag, renamed.src[0].tag));
      end else begin
        allocate(uop, d, renamed.dest.tag);
      end
      live[d][renamed.dest.tag]++;
      speculative_map[d][index] = renamed.dest.tag;
    end
    uop.head_after = head;

    // Check checkpoint allocation in slot order
    if (renamed.checkpoint_valid) begin
      if (!grt_tb_needs_checkpoint(decode))
        grt_tb_log::error($sformatf("%s: checkpoint on a micro-op that takes none", uop.describe()));
      if (checkpoint_gap)
        grt_tb_log::error($sformatf("%s: checkpoint given after an earlier branch went without", uop.describe()));
      if (checkpoints == CheckpointsPerGroup)
        grt_tb_log::error($sformatf("%s: more than %0d checkpoints in one group", uop.describe(), CheckpointsPerGroup));
      if (held_at_start[renamed.checkpoint] || held[renamed.checkpoint])
        grt_tb_log::error($sformatf("%s: checkpoint %0d allocated while still held", uop.describe(),
                                    renamed.checkpoint));
      held[renamed.checkpoint] = 1'b1;
      checkpoint_age[renamed.checkpoint] = next_age++;
      checkpoints++;
    end else if (grt_tb_needs_checkpoint(decode)) begin
      if (checkpoints < CheckpointsPerGroup && checkpoints < free_checkpoints())
        grt_tb_log::error($sformatf("%s: branch got no checkpoint with %0d free", uop.describe(),
                                    free_checkpoints()));
      checkpoint_gap = 1'b1;
      env.checkpointless++;
    end
  endfunction

  function void allocate(grt_tb_uop uop, int d, grt_tag_t tag);
    grt_tag_t expected;
    if (int'(tag) >= size(d))
      grt_tb_log::error($sformatf("%s: tag %0d out of range", uop.describe(), tag));
    if (live[d][tag] != 0)
      grt_tb_log::error($sformatf("%s: allocated tag %0d of domain %0d is still live", uop.describe(), tag, d));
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
    if (uop.renamed.dest.valid) live[int'(uop.renamed.dest.domain)][uop.renamed.dest.tag]--;
  endfunction

  // Check the old tag against the committed map and queue the release
  function void retire(grt_tb_uop uop, int cycle);
    int d;
    int index;
    if (!uop.renamed.dest.valid) return;
    d = int'(uop.renamed.dest.domain);
    index = int'(uop.renamed.dest.index);
    if (uop.renamed.dest.old_tag != committed_map[d][index])
      grt_tb_log::error($sformatf("%s: retired old tag %0d, but %s held tag %0d", uop.describe(),
                                  uop.renamed.dest.old_tag, grt_tb_register(uop.renamed.dest.domain, index),
                                  committed_map[d][index]));
    committed_map[d][index] = uop.renamed.dest.tag;
    if (uop.renamed.eliminated) return;
    pushes.push_back('{cycle: cycle + 2, domain: d, tag: uop.renamed.dest.old_tag});
    committed_head[d] = uop.pop_position[d] + 1;
  endfunction

  function void release_checkpoint(grt_checkpoint_t checkpoint);
    held[checkpoint] = 1'b0;
  endfunction

  // Restore from the redirecting branch
  function void redirect(grt_tb_uop branch, grt_tb_uop rob[$]);
    int age;
    age = checkpoint_age[branch.renamed.checkpoint];
    for (int k = 0; k < NumCheckpoints; k++)
      if (held[k] && checkpoint_age[k] >= age) held[k] = 1'b0;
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

  // Apply releases and the flush head copy at the end of a cycle
  function void end_cycle(int cycle);
    push_t push;
    while (pushes.size() != 0 && pushes[0].cycle <= cycle) begin
      push = pushes.pop_front();
      free_tag[push.domain][tail[push.domain] % size(push.domain)] = push.tag;
      tail[push.domain]++;
      live[push.domain][push.tag]--;
    end
    if (flush_copy_cycle == cycle) begin
      head = committed_head;
      flush_copy_cycle = -1;
    end
  endfunction
endclass
