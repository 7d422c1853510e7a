// Dispatch and reorder-buffer model

class grt_tb_dispatch;
  grt_tb_env env;
  grt_tb_knobs knobs;
  grt_tb_random rng;

  // Payload shadows of S2 and the output register
  grt_tb_uop stage2[$];
  grt_tb_uop stage3[$];

  grt_tb_uop rob[$];
  grt_tb_uop retiring[$];
  bit flush;
  int flush_resume_pos;
  int last_exception_pos;
  bit dispatch_ready;
  int full_cycles;

  // Walk of squashed entries, youngest first
  grt_tb_uop walk_queue[$];
  bit walking;
  int walk_from;
  bit walk_started;
  grt_tb_uop walk_beat[$];
  bit walk_done;

  // Directed scripts, one entry per cycle
  bit ready_pattern[$];
  int retire_pattern[$];
  int walk_pattern[$];

  function new(grt_tb_env env, grt_tb_knobs knobs);
    this.env = env;
    this.knobs = knobs;
    rng = new(64'(knobs.seed) * 64'd57 + 64'd3);
  endfunction

  function void restart();
    stage2.delete();
    stage3.delete();
    rob.delete();
    retiring.delete();
    flush = 1'b0;
    last_exception_pos = -1;
    end_walk();
    walk_beat.delete();
    walk_done = 1'b0;
  endfunction

  // Pick retirements, exceptions and dispatch ready
  function void drive(grt_tb_ports ports, int cycle);
    grt_tb_uop uop;
    int limit;
    int room;
    retiring.delete();
    flush = 1'b0;
    if (retire_pattern.size() != 0) limit = retire_pattern.pop_front();
    else limit = rng.chance(knobs.retire_idle_rate) ? 0 : rng.range(knobs.retire_min, knobs.retire_max);
    if (limit > RetireWidth) limit = RetireWidth;

    foreach (rob[i]) begin
      uop = rob[i];
      if (retiring.size() >= limit || !uop.completed) break;
      if (uop.wrong_path) grt_tb_log::error($sformatf("testbench: %s reached retirement", uop.describe()));

      // Raise an exception once per position, then replay without it
      if (uop.inst.pos > last_exception_pos && (uop.inst.force_exception || rng.chance(knobs.exception_rate))) begin
        flush = 1'b1;
        flush_resume_pos = uop.inst.pos;
        last_exception_pos = uop.inst.pos;
        break;
      end
      retiring.push_back(uop);
    end

    foreach (retiring[i]) begin
      ports.retire[i].valid = 1'b1;
      ports.retire[i].eliminated = retiring[i].renamed.eliminated;
      ports.retire[i].checkpoint_valid = retiring[i].renamed.checkpoint_valid;
      ports.retire[i].checkpoint = retiring[i].renamed.checkpoint;
      ports.retire[i].dest = retiring[i].renamed.dest;
    end
    ports.flush = flush;
    drive_walk(ports, cycle);

    // Never allow more than the buffer can hold
    room = knobs.rob_entries - rob.size() - stage3.size();
    if (ready_pattern.size() != 0) dispatch_ready = ready_pattern.pop_front();
    else dispatch_ready = rng.chance(knobs.dispatch_ready_rate);
    if (room < DecodeWidth) full_cycles++;
    dispatch_ready = dispatch_ready && room >= DecodeWidth;
    ports.dispatch_ready = dispatch_ready;
  endfunction

  // Present the next beat, or done alone when nothing was squashed
  function void drive_walk(grt_tb_ports ports, int cycle);
    int count;
    walk_beat.delete();
    walk_done = 1'b0;
    if (!walking || cycle < walk_from) return;
    if (walk_queue.size() == 0) begin
      walk_done = 1'b1;
      env.empty_walks++;
      grt_tb_log::trace("walk done with no entry");
    end else begin
      if (walk_pattern.size() != 0) count = walk_pattern.pop_front();
      else if (walk_started && rng.chance(knobs.walk_idle_rate)) count = 0;
      else count = rng.range(knobs.walk_beat_min, knobs.walk_beat_max);
      while (walk_beat.size() < count && walk_queue.size() != 0) walk_beat.push_back(walk_queue.pop_front());
      walk_done = walk_queue.size() == 0;
    end
    walk_started = 1'b1;

    foreach (walk_beat[i]) begin
      if (walk_beat[i].walked) grt_tb_log::error($sformatf("testbench: %s walked twice", walk_beat[i].describe()));
      walk_beat[i].walked = 1'b1;
      grt_tb_log::trace($sformatf("walk %s: elim %b ckpt %b/%0d resolved %b dest %b %0d old %0d%s",
                                  walk_beat[i].describe(), walk_beat[i].renamed.eliminated,
                                  walk_beat[i].renamed.checkpoint_valid, walk_beat[i].renamed.checkpoint,
                                  walk_beat[i].resolved, walk_beat[i].renamed.dest.valid,
                                  walk_beat[i].renamed.dest.tag, walk_beat[i].renamed.dest.old_tag,
                                  walk_done && i == walk_beat.size() - 1 ? " done" : ""));
      ports.walk[i].valid = 1'b1;
      ports.walk[i].eliminated = walk_beat[i].renamed.eliminated;
      ports.walk[i].checkpoint_valid = walk_beat[i].renamed.checkpoint_valid;
      ports.walk[i].checkpoint = walk_beat[i].renamed.checkpoint;
      ports.walk[i].dest = walk_beat[i].renamed.dest;
      env.walked++;
      if (walk_beat[i].renamed.eliminated) env.walked_eliminated++;
      if (walk_beat[i].renamed.checkpoint_valid) env.walked_checkpoints++;
    end
    if (walk_beat.size() != 0) env.walk_beats++;
    ports.walk_done = walk_done;
  endfunction

  // Walk the squashed entries from the next cycle on, after any not yet walked
  function void start_walk(grt_tb_uop squashed[$], int cycle);
    if (walking) env.nested_walks++;
    foreach (squashed[i]) walk_queue.push_back(squashed[i]);
    walking = 1'b1;
    walk_from = cycle + 1;
  endfunction

  function void end_walk();
    walk_queue.delete();
    walking = 1'b0;
    walk_started = 1'b0;
  endfunction

  // Check the presented group against the captured payload
  function void present(grt_tb_ports ports, int cycle);
    bit [DecodeWidth-1:0] expected;
    expected = '0;
    foreach (stage3[i]) expected[stage3[i].slot] = 1'b1;
    if (ports.dispatch_valid != (stage3.size() != 0))
      grt_tb_log::error($sformatf("dispatch valid %b, expected %b", ports.dispatch_valid, stage3.size() != 0));
    if (!ports.dispatch_valid) return;
    for (int i = 0; i < DecodeWidth; i++)
      if (ports.dispatch_uop[i].valid != expected[i])
        grt_tb_log::error($sformatf("presented slot %0d valid %b, expected slots %b", i,
                                    ports.dispatch_uop[i].valid, expected));

    env.model.begin_part();
    foreach (stage3[i]) begin
      stage3[i].renamed = ports.dispatch_uop[stage3[i].slot];
      stage3[i].present_cycle = cycle;
      env.model.present(stage3[i]);
      env.count_presented(stage3[i]);
      env.exec.dispatch(stage3[i], cycle);
      rob.push_back(stage3[i]);
      env.renamed++;
    end
  endfunction

  // Check advance, kill and the stall status of S2
  function void check_stage(grt_tb_ports ports, bit recovery);
    int need[NumDomains];
    bit [NumDomains-1:0] stall;
    bit advance;
    need = '{default: 0};
    foreach (stage2[i])
      if (grt_tb_renamed(stage2[i].inst.decode.dest)) need[int'(stage2[i].inst.decode.dest.domain)]++;
    for (int d = 0; d < NumDomains; d++) stall[d] = stage2.size() != 0 && env.model.available(d) < need[d];

    if (recovery) begin
      if (ports.advance) grt_tb_log::error("S2 advanced in a redirect or flush cycle");
      if (stage2.size() != 0 && !ports.kill) grt_tb_log::error("S2 group not killed by a redirect or flush");
    end else begin
      if (ports.kill) grt_tb_log::error("kill without a redirect or flush");
      for (int d = 0; d < NumDomains; d++) begin
        if (ports.stall[d] != stall[d])
          grt_tb_log::error($sformatf("stall status of domain %0d is %b, expected %b (need %0d, free %0d)",
                                      d, ports.stall[d], stall[d], need[d], env.model.available(d)));
        if (stall[d]) env.stall_cycles[d]++;
        if (stall == NumDomains'(1) << d) env.only_stalls[d]++;
      end
      advance = stage2.size() != 0 && dispatch_ready && stall == '0;
      if (ports.advance != advance)
        grt_tb_log::error($sformatf("advance %b, expected %b (S2 holds %0d, dispatch ready %b, need %s, free %s)",
                                    ports.advance, advance, stage2.size(), dispatch_ready, per_domain(need),
                                    free_text()));
    end
    if (ports.take != '0 && stage2.size() != 0 && !ports.advance)
      grt_tb_log::error("group taken from decode while S2 is held");
  endfunction

  // Join per-domain counts with slashes
  function string per_domain(int values[NumDomains]);
    string text;
    text = $sformatf("%0d", values[0]);
    for (int d = 1; d < NumDomains; d++) text = $sformatf("%s/%0d", text, values[d]);
    return text;
  endfunction

  function string free_text();
    int free[NumDomains];
    for (int d = 0; d < NumDomains; d++) free[d] = env.model.available(d);
    return per_domain(free);
  endfunction

  // Apply this cycle's retirements
  function void retire(int cycle);
    grt_tb_uop uop;
    foreach (retiring[i]) begin
      uop = rob.pop_front();
      env.model.retire(uop, cycle);
      if (uop.mispredict && !uop.resolved)
        grt_tb_log::error($sformatf("testbench: mispredicted %s retired without its redirect", uop.describe()));
      if (!uop.renamed.eliminated && uop.result != uop.inst.result)
        grt_tb_log::error($sformatf("%s: retired result %h, expected %h", uop.describe(), uop.result, uop.inst.result));
      env.stream.release_before(uop.inst.pos + 1);
      env.retired++;
    end
  endfunction

  // Move the payload with advance, kill and take
  function void update(grt_tb_ports ports, bit recovery);
    stage3.delete();
    if (ports.advance) stage3 = stage2;
    if (ports.advance || recovery) stage2.delete();
    if (!recovery && ports.take != '0)
      for (int i = 0; i < DecodeWidth; i++)
        if (ports.take[i]) stage2.push_back(env.decoder.group[i]);
  endfunction

  // Squash younger entries and return them youngest first
  function void squash_younger(int uid, ref grt_tb_uop squashed[$]);
    grt_tb_uop uop;
    squashed.delete();
    while (rob.size() != 0 && rob[rob.size() - 1].uid > uid) begin
      uop = rob.pop_back();
      uop.squashed = 1'b1;
      env.model.squash(uop);
      squashed.push_back(uop);
    end
  endfunction

  function bit busy();
    return rob.size() != 0 || stage2.size() != 0 || stage3.size() != 0;
  endfunction
endclass
