// Directed tests of move elimination

// Moves that are not candidates run as ordinary micro-ops
class grt_tb_dir_move_forms extends grt_tb_directed;
  int rounds = 24;
  int ordinary[string];
  int contrast;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 700;
    knobs.progress_interval = 150;
  endfunction

  // Build rounds of two groups, each form next to a real candidate
  virtual function void build(grt_tb_env env);
    grt_tb_inst inst;
    for (int r = 0; r < rounds; r++) begin
      void'(addi(10, 11 + r % 4));
      void'(li(5));
      void'(mv(0, 10));
      void'(mv(10, 10));
      void'(fmv(3, 3));
      void'(mv(12, 10));
      inst = fmv_x_d(13, 3);
      inst.name = "fmv.x.d move";
      inst.decode.move = 1'b1;
      inst.copy = 1'b1;
      inst = fmv_d_x(4, 12);
      inst.name = "fmv.d.x move";
      inst.decode.move = 1'b1;
      inst.copy = 1'b1;
      void'(add(14, 5, 10));
      void'(fadd(5, 3, 4));
      void'(fmv(6, 5));
      void'(add(15, 13, 12));
    end
  endfunction

  virtual function void review(int previous);
    grt_tb_uop uop;
    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];
      if (uop.wrong_path || uop.inst.pos >= rounds * 12) continue;
      if (uop.inst.name == "mv" || uop.inst.name == "fmv.d") begin
        contrast += int'(uop.renamed.eliminated);
      end else if (uop.inst.decode.move) begin
        if (uop.renamed.eliminated) fail($sformatf("%s: eliminated, but it is not a candidate", uop.describe()));
        if (uop.renamed.dest.valid && uop.renamed.dest.tag == uop.renamed.dest.old_tag)
          fail($sformatf("%s: kept tag %0d instead of allocating", uop.describe(), uop.renamed.dest.tag));
        if (!ordinary.exists(uop.inst.name)) ordinary[uop.inst.name] = 0;
        ordinary[uop.inst.name]++;
      end
    end
  endfunction

  virtual function void conclude();
    string forms[6] = '{"li", "addi x0", "mv self", "fmv.d self", "fmv.x.d move", "fmv.d.x move"};
    foreach (forms[i]) require($sformatf("%s renamed as an ordinary micro-op", forms[i]),
                               ordinary.exists(forms[i]) ? ordinary[forms[i]] : 0, rounds);
    require("candidates next to them eliminated", contrast, 2 * rounds);
  endfunction
endclass

// Consumers of an eliminated move in its own group and in the next
class grt_tb_dir_elim_consumer extends grt_tb_directed;
  int rounds = 30;
  int same_part[2];
  int next_part[2];
  int fresh_roots;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 900;
    knobs.progress_interval = 150;
  endfunction

  // Round r: x1 written with a varied latency, then moves and consumers in the next two groups
  virtual function void build(grt_tb_env env);
    grt_tb_inst inst;
    int latency[5] = '{1, 2, 3, 6, 20};
    for (int r = 0; r < rounds; r++) begin
      inst = addi(1, 9);
      inst.latency = latency[r % 5];
      void'(addi(20, 20));
      void'(addi(21, 21));
      void'(addi(22, 22));
      void'(addi(23, 23));
      void'(addi(24, 24));

      void'(mv(2, 1));
      void'(add(3, 2, 20));
      void'(mv(6, 25 + r % 3));
      void'(add(7, 6, 6));
      void'(addi(8, 9));
      void'(mv(10, 8));

      void'(add(11, 2, 6));
      void'(add(12, 10, 10));
      void'(addi(13, 2));
      void'(addi(14, 13));
      void'(add(15, 10, 3));
      void'(addi(16, 16));
    end
  endfunction

  virtual function void review(int previous);
    grt_tb_uop uop;
    grt_tb_uop producer;
    grt_tb_part part;
    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];
      if (uop.wrong_path || uop.inst.pos >= rounds * 18 || !part_of.exists(uop.uid)) continue;
      part = part_of[uop.uid];
      if (uop.inst.name == "mv" && uop.renamed.eliminated && uop.root >= 1000) fresh_roots++;
      for (int k = 0; k < 2; k++) begin
        if (!grt_tb_renamed(uop.inst.decode.src[k])) continue;
        producer = part.writer(uop.inst.decode.src[k].domain, uop.inst.decode.src[k].index, uop.slot);
        if (producer != null) begin
          if (producer.renamed.eliminated) same_part[uop.renamed.src[k].ready]++;
        end else if (part.prior != null) begin
          producer = part.prior.writer(uop.inst.decode.src[k].domain, uop.inst.decode.src[k].index, DecodeWidth);
          if (producer != null && producer.renamed.eliminated) next_part[uop.renamed.src[k].ready]++;
        end
      end
    end
  endfunction

  virtual function void conclude();
    require("consumers in the move's part, ready", same_part[1], rounds);
    require("consumers in the move's part, not ready", same_part[0], rounds / 2);
    require("consumers in the part behind the move, ready", next_part[1], rounds / 4);
    require("consumers in the part behind the move, not ready", next_part[0], rounds / 4);
    require("moves of a tag allocated earlier in their part", fresh_roots, rounds / 3);
  endfunction
endclass

// x1, x4 and x7 share a tag, so of mv x5,x1 and mv x6,x4 in one group only the first is eliminated
class grt_tb_dir_shared_root extends grt_tb_directed;
  int rounds = 24;
  int round;
  int group_pos[$];
  grt_tb_inst last_sharer[$];
  int variant_seen[3];
  int departed;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 2000;
    knobs.progress_interval = 400;
  endfunction

  // Variant r % 3 keeps the sharers in flight, committed, or in the group right ahead
  virtual function void build(grt_tb_env env);
    grt_tb_inst inst;
    bit fp;
    for (int r = 0; r < rounds; r++) begin
      fp = r >= rounds / 2;
      inst = write(fp, 1, 9);
      if (r % 3 == 0) inst.latency = 40;
      void'(copy(fp, 4, 1));
      last_sharer.push_back(copy(fp, 7, 1));
      pad_to(0);
      group_pos.push_back(env.stream.script.size());
      void'(copy(fp, 5, 1));
      void'(copy(fp, 6, 4));
      pad_to(0);
    end
  endfunction

  // Gate the checked group by variant
  virtual function void stimulate();
    grt_tb_uop sharer;
    if (round >= rounds || env.decoder.group.size() != 0) return;
    if (round + 1 < rounds && env.decoder.next_pos == group_pos[round + 1]) stop_decode();
    if (env.decoder.next_pos != group_pos[round]) return;
    sharer = find(last_sharer[round]);
    case (round % 3)
      0: if (sharer == null || env.cycle < sharer.present_cycle + 3) stop_decode();
      1: if (sharer != null || env.dispatch.busy() || env.model.effects.size() != 0) stop_decode();
      default: ;
    endcase
  endfunction

  virtual function void review(int previous);
    grt_tb_uop uop;
    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];
      if (uop.wrong_path || round >= rounds || uop.inst.pos != group_pos[round] + uop.slot || uop.slot > 1) continue;
      if (uop.slot == 0) begin
        if (!uop.renamed.eliminated) fail($sformatf("%s: first move of the shared tag not eliminated", uop.describe()));
      end else begin
        if (uop.renamed.eliminated)
          fail($sformatf("%s: second move of the shared tag eliminated past the count", uop.describe()));
        if (uop.root_count != 2 || uop.root_sharers != 1)
          fail($sformatf("%s: root count %0d with %0d earlier sharers, expected 2 and 1", uop.describe(),
                         uop.root_count, uop.root_sharers));
        if (round % 3 == 0 && env.model.sharers[int'(uop.renamed.dest.domain)][uop.renamed.src[0].tag] != 0)
          fail($sformatf("round %0d: the sharers were committed before the checked group", round));
        if (round % 3 == 1 && env.model.sharers[int'(uop.renamed.dest.domain)][uop.renamed.src[0].tag] != 2)
          fail($sformatf("round %0d: the sharers were not committed before the checked group", round));
        if (round % 3 == 2 && part_of.exists(uop.uid) && part_of[uop.uid].prior != null &&
            part_of[uop.uid].prior.writer(uop.inst.decode.src[0].domain, 4, DecodeWidth) != null)
          departed++;
        variant_seen[round % 3]++;
        round++;
      end
    end
  endfunction

  virtual function void conclude();
    require("checked groups with the sharers in flight", variant_seen[0], rounds / 3);
    require("checked groups with the sharers committed", variant_seen[1], rounds / 3);
    require("checked groups right behind the sharers", variant_seen[2], rounds / 3);
    require("of them reading x4 from the group that left S2 before", departed, rounds / 3);
  endfunction
endclass

// A squashed move at a saturated sharer count leaves the count exact and the tag freed with its last reference
class grt_tb_dir_elim_saturate extends grt_tb_directed;
  int rounds = 9;
  int round;
  int phase;
  bit armed;
  bit loaded;
  int fired_cycle = -1;
  int round_start[$];
  grt_tb_inst root_write[$];
  grt_tb_inst trigger[$];
  grt_tb_inst saturating[$];
  grt_tb_inst past_limit[$];
  grt_tb_inst again[$];
  grt_tb_inst over[$];
  grt_tb_inst last_release[$];
  grt_tb_inst holders[$];
  grt_tb_inst releasing[$];
  int released_round = -1;
  grt_tb_uop squashed_move;
  grt_tag_t root_tag[int];
  grt_tag_t freed[$];
  int recovered[3];
  int walked_moves;
  int reallocated;
  int early_free;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 1200;
    knobs.progress_interval = 300;
    knobs.min_redirects = 2 * rounds / 3;
    knobs.min_flushes = rounds / 3;
  endfunction

  // Variant r % 3 recovers by a checkpoint, by a walk, or by a flush
  virtual function void build(grt_tb_env env);
    grt_tb_inst inst;
    for (int r = 0; r < rounds; r++) begin
      pad_to(0);
      round_start.push_back(env.stream.script.size());
      if (r % 3 == 1) for (int i = 0; i < NumCheckpoints; i++) holders.push_back(holder());
      pad_to(0);
      root_write.push_back(addi(1, 9));
      void'(mv(2, 1));
      void'(mv(3, 1));
      if (r % 3 != 2) begin
        pad_to(DecodeWidth - 1);
        trigger.push_back(branch(0, 0, 1'b1, 100000));
        saturating.push_back(mv(4, 1));
        past_limit.push_back(mv(8, 1));
        void'(env.stream.script.pop_back());
        void'(env.stream.script.pop_back());
        again.push_back(mv(5, 1));
        over.push_back(mv(6, 1));
      end else begin
        pad_to(0);
        inst = addi(11, 11);
        inst.force_exception = 1'b1;
        inst.latency = 100000;
        trigger.push_back(inst);
        saturating.push_back(mv(4, 1));
        past_limit.push_back(mv(8, 1));
        again.push_back(saturating[r]);
        over.push_back(past_limit[r]);
      end

      // Release the references one by one
      void'(addi(1, 9));
      void'(addi(2, 9));
      void'(addi(3, 9));
      last_release.push_back(addi(r % 3 == 2 ? 4 : 5, 9));
      for (int i = 0; i < 40; i++) void'(addi(12 + i % 6, 12 + (i + 1) % 6));
    end
    for (int i = 0; i < 260; i++) void'(addi(12 + i % 6, 12 + (i + 1) % 6));
  endfunction

  virtual function void stimulate();
    grt_tb_uop uop;
    release_held(releasing);
    if (round >= rounds) return;

    // Start a round once the previous one is done, with its squashed moves on the wrong path
    if (round + 1 < rounds && env.decoder.next_pos == round_start[round + 1] && env.decoder.group.size() == 0)
      stop_decode();
    if (phase == 0 && !loaded) begin
      if (round % 3 != 2) begin
        env.stream.wrong_script.push_back(saturating[round]);
        env.stream.wrong_script.push_back(past_limit[round]);
      end
      loaded = 1'b1;
    end

    // Release the holders after the walk
    if (round % 3 == 1 && phase != 0 && fired_cycle < 0 && !env.dispatch.walking && released_round != round) begin
      for (int i = 0; i < NumCheckpoints; i++) releasing.push_back(holders.pop_front());
      released_round = round;
      release_held(releasing);
    end
    if (phase != 0 || !armed) return;

    // Fire once the squashed moves are renamed
    uop = running(trigger[round]);
    if (uop == null) return;
    if (round % 3 == 0 && !uop.renamed.checkpoint_valid) fail($sformatf("%s got no checkpoint", uop.describe()));
    if (round % 3 == 1 && uop.renamed.checkpoint_valid) fail($sformatf("%s got a checkpoint", uop.describe()));
    trigger[round].latency = 1;
    void'(release_branch(uop));
    fired_cycle = env.cycle;
    armed = 1'b0;
    phase = 1;
  endfunction

  virtual function void review(int previous);
    grt_tb_uop uop;
    bit last;

    // Count reallocations of freed root tags
    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];
      if (uop.renamed.dest.valid && !uop.renamed.eliminated && uop.renamed.dest.domain == GRT_DOMAIN_INT)
        foreach (freed[k])
          if (freed[k] == uop.renamed.dest.tag) begin
            freed.delete(k);
            reallocated++;
            break;
          end
    end
    if (round >= rounds) return;
    if (previous == fired_cycle) begin
      if (round % 3 != 2 && !redirected) fail($sformatf("round %0d: no redirect after firing", round));
      fired_cycle = -1;
    end

    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];

      // Check the squashed path
      if (phase == 0 && uop.inst == saturating[round]) begin
        if (!uop.renamed.eliminated)
          fail($sformatf("%s: not eliminated at a sharer count of %0d", uop.describe(), uop.root_count));
        squashed_move = uop;
      end
      if (phase == 0 && uop.inst == past_limit[round]) begin
        if (uop.renamed.eliminated || uop.root_count + uop.root_sharers != 3)
          fail($sformatf("%s: eliminated %b with %0d sharers, expected 0 and 3", uop.describe(),
                         uop.renamed.eliminated, uop.root_count + uop.root_sharers));
        armed = 1'b1;
      end
      if (uop.inst == root_write[round] && !uop.wrong_path) root_tag[round] = uop.renamed.dest.tag;

      // Check the same moves after the recovery
      if (phase == 1 && uop.inst == again[round] && !uop.wrong_path) begin
        if (!uop.renamed.eliminated || uop.root_count + uop.root_sharers != 2)
          fail($sformatf("%s: eliminated %b with %0d sharers after the recovery, expected 1 and 2", uop.describe(),
                         uop.renamed.eliminated, uop.root_count + uop.root_sharers));
      end
      if (phase == 1 && uop.inst == over[round] && !uop.wrong_path) begin
        if (uop.renamed.eliminated) fail($sformatf("%s: eliminated past the count after the recovery", uop.describe()));
        if (round % 3 == 1) begin
          if (squashed_move == null || !squashed_move.walked) fail("the squashed eliminated move was not walked");
          walked_moves++;
        end
        recovered[round % 3]++;
        phase = 2;
      end
    end

    // Check that the root tag is freed by its last release only, the model having applied the whole group
    last = 1'b0;
    foreach (env.dispatch.retiring[i]) last |= round < rounds && env.dispatch.retiring[i].inst == last_release[round];
    foreach (env.dispatch.retiring[i]) begin
      uop = env.dispatch.retiring[i];
      if (phase != 2 || !root_tag.exists(round)) break;
      if (uop.inst == last_release[round]) begin
        if (env.model.refs[0][root_tag[round]] != 0 || env.model.sharers[0][root_tag[round]] != 0)
          fail($sformatf("round %0d: tag %0d still has %0d references after its last release", round,
                         root_tag[round], env.model.refs[0][root_tag[round]]));
        freed.push_back(root_tag[round]);
        grt_tb_log::info($sformatf("round %0d: tag %0d freed with its last reference", round, root_tag[round]));
        round++;
        phase = 0;
        loaded = 1'b0;
        squashed_move = null;
        break;
      end else if (!last && env.model.refs[0][root_tag[round]] == 0) begin
        early_free++;
      end
    end
  endfunction

  virtual function void conclude();
    require("recoveries by a checkpoint with the count exact afterwards", recovered[0], rounds / 3);
    require("recoveries by a walk with the count exact afterwards", recovered[1], rounds / 3);
    require("recoveries by a flush with the count exact afterwards", recovered[2], rounds / 3);
    require("squashed eliminated moves walked", walked_moves, rounds / 3);
    require("root tags reallocated after their last release", reallocated, rounds);
    if (early_free != 0) fail($sformatf("%0d root tags lost their references before the last release", early_free));
  endfunction
endclass

// A full elimination queue renames candidates as ordinary moves
class grt_tb_dir_elim_queue_full extends grt_tb_directed;
  int rounds = 6;
  int round;
  int phase;
  int round_start[$];
  int check_pos[$];
  int after_pos[$];
  int drained_pos[$];
  int checked[3];
  bit expected[int];

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 1500;
    knobs.progress_interval = 300;
  endfunction

  // Fill the queue with 14 moves on five roots, then cross its depth within a group and at its start
  virtual function void build(grt_tb_env env);
    int dest;
    bit fp;
    for (int r = 0; r < rounds; r++) begin
      fp = r % 2 == 1;
      pad_to(0);
      round_start.push_back(env.stream.script.size());
      for (int i = 1; i <= 6; i++) void'(write(fp, i, 9));
      dest = 10;
      for (int root = 1; root <= 5; root++)
        for (int j = 0; j < (root == 5 ? 2 : 3); j++) void'(copy(fp, dest++, root));
      pad_to(0);
      check_pos.push_back(env.stream.script.size());
      expect_move(copy(fp, 24, 1), 1'b0);
      expect_move(copy(fp, 25, 6), 1'b1);
      expect_move(copy(fp, 26, 6), 1'b0);
      expect_move(copy(fp, 27, 5), 1'b0);
      pad_to(0);
      after_pos.push_back(env.stream.script.size());
      expect_move(copy(fp, 7, 6), 1'b1);
      expect_move(copy(fp, 8, 6), 1'b0);
      pad_to(0);
      drained_pos.push_back(env.stream.script.size());
      expect_move(copy(fp, 10, 6), 1'b1);
      pad_to(0);
    end
    for (int i = 0; i < 30; i++) void'(addi(12 + i % 6, 12 + (i + 1) % 6));
  endfunction

  function void expect_move(grt_tb_inst inst, bit eliminated);
    expected[env.stream.script.size() - 1] = eliminated;
  endfunction

  function bit drained();
    return env.model.elim_queue[0].size() == 0 && env.model.elim_queue[1].size() == 0 && !env.dispatch.busy();
  endfunction

  // Start each round from an empty queue with retirement held, and let it drain before the last move
  virtual function void stimulate();
    int pos;
    if (round >= rounds) return;
    pos = env.decoder.next_pos;
    if (phase == 1) force_retire(0);
    if (env.decoder.group.size() == 0 &&
        ((pos == round_start[round] && !drained()) || (pos == drained_pos[round] && (phase != 2 || !drained())) ||
         (round + 1 < rounds && pos == round_start[round + 1])))
      stop_decode();
    if (phase == 0 && pos > round_start[round]) phase = 1;
  endfunction

  virtual function void review(int previous);
    grt_tb_uop uop;
    int pos;
    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];
      pos = uop.inst.pos;
      if (uop.wrong_path || round >= rounds || !expected.exists(pos)) continue;
      if (uop.renamed.eliminated != expected[pos])
        fail($sformatf("%s: eliminated %b, expected %b (%s)", uop.describe(), uop.renamed.eliminated, expected[pos],
                       env.model.elimination_state(uop)));
      if (pos == check_pos[round] + 2) begin
        if (uop.queue_length != ElimQueueDepth - 2 || uop.earlier_candidates != 2 || uop.earlier_eliminated != 1)
          fail($sformatf("%s: queue %0d with %0d earlier candidates, %0d eliminated, expected %0d, 2 and 1",
                         uop.describe(), uop.queue_length, uop.earlier_candidates, uop.earlier_eliminated,
                         ElimQueueDepth - 2));
        checked[0]++;
      end
      if (pos == after_pos[round] + 1) begin
        if (uop.queue_length != ElimQueueDepth - 1) fail($sformatf("%s: queue %0d, expected %0d", uop.describe(),
                                                                   uop.queue_length, ElimQueueDepth - 1));
        checked[1]++;
        phase = 2;
      end
      if (pos == drained_pos[round]) begin
        if (uop.queue_length != 0) fail($sformatf("%s: queue %0d after draining", uop.describe(), uop.queue_length));
        checked[2]++;
        round++;
        phase = 0;
      end
    end
  endfunction

  virtual function void conclude();
    require("groups crossing the queue depth, counting a candidate that was not eliminated", checked[0], rounds);
    require("groups starting one below the queue depth", checked[1], rounds);
    require("moves eliminated again after the queue drained", checked[2], rounds);
    require("integer moves renamed as ordinary by queue room", env.queue_fallbacks[0], 3 * rounds / 2);
    require("floating-point moves renamed as ordinary by queue room", env.queue_fallbacks[1], 3 * rounds / 2);
  endfunction
endclass

// An eliminated move retires in the same group as the release of its tag
class grt_tb_dir_elim_retire_release extends grt_tb_directed;
  int rounds = 16;
  int round;
  int phase;
  grt_tb_inst moves[$];
  grt_tb_inst first_release[$];
  grt_tb_inst second_release[$];
  grt_tb_uop released_last;
  grt_tag_t pending[$];
  grt_domain_e pending_domain[$];
  int same_group;
  int double_release;
  int reallocated;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 1800;
    knobs.progress_interval = 300;
  endfunction

  // Round r: mv x2,x1 then the releases of x1 and x2, retired in the chunks of variant r % 4
  virtual function void build(grt_tb_env env);
    bit fp;
    for (int r = 0; r < rounds; r++) begin
      fp = r >= rounds / 2;
      pad_to(0);
      void'(write(fp, 1, 9));
      moves.push_back(copy(fp, 2, 1));
      first_release.push_back(write(fp, 1, 10));
      second_release.push_back(write(fp, 2, 11));
      for (int i = 0; i < 30; i++) void'(addi(12 + i % 6, 12 + (i + 1) % 6));
    end
    for (int i = 0; i < 260; i++) void'(addi(12 + i % 6, 12 + (i + 1) % 6));
  endfunction

  // Hold the move at the head until the releases behind it have completed
  virtual function void stimulate();
    int index;
    if (round >= rounds || phase != 0) return;
    index = -1;
    foreach (env.dispatch.rob[i]) if (env.dispatch.rob[i].inst == moves[round]) index = i;
    if (index < 0) return;
    if (index != 0 || env.dispatch.rob.size() < 3 || !env.dispatch.rob[1].completed || !env.dispatch.rob[2].completed) begin
      force_retire(index);
      return;
    end
    if (env.dispatch.rob[1].inst != first_release[round] || env.dispatch.rob[2].inst != second_release[round])
      fail("the releases do not follow the move in the reorder buffer");
    if (!env.dispatch.rob[0].renamed.eliminated) fail($sformatf("%s: not eliminated", env.dispatch.rob[0].describe()));
    case (round % 4)
      0: env.dispatch.retire_pattern = '{3};
      1: env.dispatch.retire_pattern = '{2, 1};
      2: env.dispatch.retire_pattern = '{1, 2};
      default: env.dispatch.retire_pattern = '{1, 1, 1};
    endcase
    phase = 1;
  endfunction

  virtual function void review(int previous);
    grt_tb_uop uop;
    bit has_move;
    int releases;
    int d;

    // Classify the retirement group
    has_move = 1'b0;
    releases = 0;
    foreach (env.dispatch.retiring[i]) begin
      uop = env.dispatch.retiring[i];
      if (round >= rounds) break;
      if (uop.inst == moves[round]) has_move = 1'b1;
      if (uop.inst == first_release[round] || uop.inst == second_release[round]) releases++;
      if (uop.inst == first_release[round] && has_move) same_group++;
      if (uop.inst == second_release[round]) released_last = uop;
    end
    if (releases == 2) double_release++;

    // Check the tag is freed only by the second release
    if (released_last != null) begin
      d = int'(released_last.renamed.dest.domain);
      if (env.model.refs[d][released_last.renamed.dest.old_tag] != 0)
        fail($sformatf("%s: tag %0d still referenced after its last release", released_last.describe(),
                       released_last.renamed.dest.old_tag));
      pending.push_back(released_last.renamed.dest.old_tag);
      pending_domain.push_back(released_last.renamed.dest.domain);
      released_last = null;
      round++;
      phase = 0;
    end

    // Count reallocations
    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];
      if (!uop.renamed.dest.valid || uop.renamed.eliminated) continue;
      foreach (pending[k])
        if (pending[k] == uop.renamed.dest.tag && pending_domain[k] == uop.renamed.dest.domain) begin
          pending.delete(k);
          pending_domain.delete(k);
          reallocated++;
          break;
        end
    end
  endfunction

  virtual function void conclude();
    require("eliminated moves retired with the release of their tag", same_group, rounds / 2);
    require("groups releasing the shared tag twice", double_release, rounds / 2);
    require("rounds", round, rounds);
    require("released tags reallocated", reallocated, rounds / 2);
  endfunction
endclass


// Retire blocks of consecutive entries, each block in one retirement group
// Retirement stops in front of the next block until the whole block has completed.
class grt_tb_elim_block extends grt_tb_directed;
  int block_pos[$];
  int block_size[$];
  int gate_pos[$];
  int gate;
  int block;
  int fired_cycle = -1;
  int fired_block = -1;
  int blocks_retired;

  function void begin_block(int size);
    block_pos.push_back(env.stream.script.size());
    block_size.push_back(size);
  endfunction

  // Decode the next entry only once the elimination queues are empty
  function void wait_for_queues();
    gate_pos.push_back(env.stream.script.size());
  endfunction

  function void filler(int count);
    for (int i = 0; i < count; i++) void'(addi(12 + i % 6, 12 + (i + 1) % 6));
  endfunction

  // A move enters the model's queue when it is presented, so S2 and the output register must be empty too
  function bit queues_empty();
    if (env.dispatch.stage2.size() != 0 || env.dispatch.stage3.size() != 0) return 1'b0;
    for (int d = 0; d < 2; d++) if (env.model.elim_queue[d].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Count the tags of a domain that have a committed sharer count
  function int shared_tags(int d);
    int total;
    total = 0;
    for (int t = 0; t < PhysRegs[d]; t++) total += int'(env.model.sharers[d][t] != 0);
    return total;
  endfunction

  // Entries of the buffer head that must be present, and completed, before the block fires
  virtual function bit ready_to_fire();
    if (env.dispatch.rob.size() < block_size[block]) return 1'b0;
    for (int i = 0; i < block_size[block]; i++)
      if (!env.dispatch.rob[i].completed || env.dispatch.rob[i].wrong_path ||
          env.dispatch.rob[i].inst.pos != block_pos[block] + i)
        return 1'b0;
    return 1'b1;
  endfunction

  virtual function void fire();
    force_retire(block_size[block]);
  endfunction

  // Check the group in the cycle after it retired
  virtual function void check_block(int index);
  endfunction

  virtual function void stimulate();
    int index;

    // Hold the gated group until earlier eliminated moves have retired
    while (gate < gate_pos.size() && env.decoder.next_pos > gate_pos[gate]) gate++;
    if (gate < gate_pos.size() && env.decoder.group.size() == 0 &&
        gate_pos[gate] < env.decoder.next_pos + DecodeWidth && !queues_empty())
      stop_decode();
    if (block >= block_pos.size()) return;

    index = -1;
    foreach (env.dispatch.rob[i])
      if (!env.dispatch.rob[i].wrong_path && env.dispatch.rob[i].inst.pos == block_pos[block]) index = i;
    if (index < 0) return;
    if (index != 0 || !ready_to_fire()) begin
      force_retire(index);
      return;
    end
    fire();
    fired_cycle = env.cycle;
    fired_block = block;
    block++;
  endfunction

  virtual function void review(int previous);
    grt_tb_uop uop;
    if (previous != fired_cycle) return;
    fired_cycle = -1;
    for (int i = 0; i < block_size[fired_block]; i++) begin
      if (i >= env.dispatch.retiring.size()) begin
        fail($sformatf("block %0d: %0d of %0d entries retired together", fired_block, env.dispatch.retiring.size(),
                       block_size[fired_block]));
        return;
      end
      uop = env.dispatch.retiring[i];
      if (uop.inst.decode.move && uop.inst.name != "addi x0" && !uop.renamed.eliminated)
        fail($sformatf("%s: the block needs this move eliminated (%s)", uop.describe(),
                       env.model.elimination_state(uop)));
    end
    blocks_retired++;
    check_block(fired_block);
  endfunction
endclass

// mv a1,a0 and addi a0,a0,1 retire in one group, so a0's old tag has no sharer left
class grt_tb_dir_elim_move_release extends grt_tb_elim_block;
  int rounds = 16;
  grt_tb_inst last_release[$];
  grt_tag_t moved_tag[int];
  grt_tag_t pending[$];
  grt_domain_e pending_domain[$];
  int freed_last;
  int reallocated;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 1600;
    knobs.progress_interval = 400;
  endfunction

  virtual function void build(grt_tb_env env);
    bit fp;
    for (int r = 0; r < rounds; r++) begin
      fp = r >= rounds / 2;
      void'(write(fp, 10, 9));
      filler(6 + r % 3);
      begin_block(2);
      void'(copy(fp, 11, 10));
      void'(write(fp, 10, 10));
      filler(12);
      last_release.push_back(write(fp, 11, 9));
      filler(30);
    end
    filler(260);
  endfunction

  virtual function void check_block(int index);
    grt_tb_uop move;
    int d;
    move = env.dispatch.retiring[0];
    d = int'(move.renamed.dest.domain);
    moved_tag[index] = move.renamed.dest.tag;
    if (env.model.sharers[d][move.renamed.dest.tag] != 0)
      fail($sformatf("%s: tag %0d keeps %0d sharers after its move and release retired together", move.describe(),
                     move.renamed.dest.tag, env.model.sharers[d][move.renamed.dest.tag]));
    grt_tb_log::info($sformatf("round %0d: %s retired with the release of tag %0d", index, move.describe(),
                               move.renamed.dest.tag));
  endfunction

  virtual function void review(int previous);
    grt_tb_uop uop;
    int d;
    super.review(previous);

    // Check that the moved tag is freed by the overwrite of a1
    foreach (env.dispatch.retiring[i]) begin
      uop = env.dispatch.retiring[i];
      for (int r = 0; r < rounds; r++) begin
        if (uop.inst != last_release[r]) continue;
        d = int'(uop.renamed.dest.domain);
        if (!moved_tag.exists(r) || uop.renamed.dest.old_tag != moved_tag[r])
          fail($sformatf("%s: releases tag %0d, not the moved tag", uop.describe(), uop.renamed.dest.old_tag));
        else if (env.model.refs[d][uop.renamed.dest.old_tag] != 0)
          fail($sformatf("%s: tag %0d not freed by its last reference", uop.describe(), uop.renamed.dest.old_tag));
        else begin
          freed_last++;
          pending.push_back(uop.renamed.dest.old_tag);
          pending_domain.push_back(uop.renamed.dest.domain);
        end
      end
    end

    // Count reallocations of the freed tags
    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];
      if (!uop.renamed.dest.valid || uop.renamed.eliminated) continue;
      foreach (pending[k])
        if (pending[k] == uop.renamed.dest.tag && pending_domain[k] == uop.renamed.dest.domain) begin
          pending.delete(k);
          pending_domain.delete(k);
          reallocated++;
          break;
        end
    end
  endfunction

  virtual function void conclude();
    require("moves retired with the release of their tag", blocks_retired, rounds);
    require("moved tags freed by the overwrite of the copy", freed_last, rounds);
    require("of them reallocated", reallocated, rounds / 2);
  endfunction
endclass

// Two moves of one tag retire in one group, alone, with a release of the tag, or onto a shared tag
class grt_tb_dir_elim_double_move extends grt_tb_elim_block;
  int rounds = 18;
  int expected[$];
  grt_tb_inst last_release[$];
  grt_tag_t moved_tag[int];
  int variant_seen[3];
  int freed_last;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 1800;
    knobs.progress_interval = 400;
  endfunction

  // Variant r % 3 moves a fresh tag twice, moves it twice and releases it, or moves a shared tag twice
  virtual function void build(grt_tb_env env);
    bit fp;
    for (int r = 0; r < rounds; r++) begin
      fp = r >= rounds / 2;
      void'(write(fp, 1, 9));
      if (r % 3 == 2) void'(copy(fp, 4, 1));
      filler(6 + r % 4);
      begin_block(r % 3 == 1 ? 3 : 2);
      void'(copy(fp, 2, 1));
      void'(copy(fp, 3, 1));
      if (r % 3 == 1) void'(write(fp, 1, 9));
      expected.push_back(r % 3 == 0 ? 2 : r % 3 == 1 ? 1 : 3);
      filler(8);
      if (r % 3 != 1) void'(write(fp, 1, 10));
      filler(8);
      void'(write(fp, 2, 10));
      if (r % 3 == 2) begin
        filler(8);
        void'(write(fp, 4, 10));
      end
      filler(8);
      last_release.push_back(write(fp, 3, 10));
      filler(20);
    end
    filler(60);
  endfunction

  virtual function void check_block(int index);
    grt_tb_uop move;
    int d;
    move = env.dispatch.retiring[0];
    d = int'(move.renamed.dest.domain);
    moved_tag[index] = move.renamed.dest.tag;
    if (env.dispatch.retiring[1].renamed.dest.tag != move.renamed.dest.tag)
      fail($sformatf("%s: the two moves name tags %0d and %0d", move.describe(), move.renamed.dest.tag,
                     env.dispatch.retiring[1].renamed.dest.tag));
    if (env.model.sharers[d][move.renamed.dest.tag] != expected[index])
      fail($sformatf("round %0d: tag %0d has %0d sharers after the group, expected %0d", index, move.renamed.dest.tag,
                     env.model.sharers[d][move.renamed.dest.tag], expected[index]));
    variant_seen[index % 3]++;
    grt_tb_log::info($sformatf("round %0d: two moves of tag %0d retired together, %0d sharers", index,
                               move.renamed.dest.tag, expected[index]));
  endfunction

  virtual function void review(int previous);
    grt_tb_uop uop;
    int d;
    super.review(previous);
    foreach (env.dispatch.retiring[i]) begin
      uop = env.dispatch.retiring[i];
      for (int r = 0; r < rounds; r++) begin
        if (uop.inst != last_release[r]) continue;
        d = int'(uop.renamed.dest.domain);
        if (!moved_tag.exists(r) || uop.renamed.dest.old_tag != moved_tag[r])
          fail($sformatf("%s: releases tag %0d, not the moved tag", uop.describe(), uop.renamed.dest.old_tag));
        else if (env.model.refs[d][uop.renamed.dest.old_tag] != 0)
          fail($sformatf("%s: tag %0d not freed by its last reference", uop.describe(), uop.renamed.dest.old_tag));
        else freed_last++;
      end
    end
  endfunction

  virtual function void conclude();
    require("two moves of a fresh tag in one group", variant_seen[0], rounds / 3);
    require("two moves and a release of a fresh tag in one group", variant_seen[1], rounds / 3);
    require("two moves of a shared tag in one group", variant_seen[2], rounds / 3);
    require("moved tags freed by their last reference", freed_last, rounds);
  endfunction
endclass

// Every register pair shares a tag, so the table holds its bound, and one group frees four entries and takes four
class grt_tb_table_round extends grt_tb_elim_block;
  int rounds;
  int round_domain[$];
  int shared_before[$];
  int checked[2];

  // Give every register a tag of its own, then share each pair (b, b+1) from the first register b
  function void share_pairs(bit fp);
    int first;
    first = fp ? 0 : 1;
    wait_for_queues();
    for (int r = first; r < 32; r++) void'(write(fp, r, r));
    for (int p = first; p + 1 < 32; p += 2) void'(copy(fp, p + 1, p));
  endfunction

  function int bound(int d);
    return (32 - (d == 0 ? 1 : 0)) / 2;
  endfunction

  virtual function void fire();
    int d;
    d = round_domain[block];
    if (shared_tags(d) != bound(d))
      fail($sformatf("block %0d: %0d shared tags before the group, expected %0d", block, shared_tags(d), bound(d)));
    shared_before.push_back(shared_tags(d));
    super.fire();
  endfunction

  virtual function void check_block(int index);
    int d;
    d = round_domain[index];
    if (shared_tags(d) != bound(d))
      fail($sformatf("block %0d: %0d shared tags after the group, expected %0d", index, shared_tags(d), bound(d)));
    checked[d]++;
    grt_tb_log::info($sformatf("round %0d: %0d of %0d shared %s tags kept across a group that freed four and took four",
                               index, shared_tags(d), shared_before[index], d == 0 ? "integer" : "FP"));
  endfunction
endclass

class grt_tb_dir_elim_table_full extends grt_tb_table_round;
  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    rounds = 8;
    knobs.cycles = 1500;
    knobs.progress_interval = 300;
  endfunction

  // Round r writes the second register of four pairs and moves it into the first, the moves after the
  // writes or each right behind its write
  virtual function void build(grt_tb_env env);
    bit fp;
    int first;
    for (int r = 0; r < rounds; r++) begin
      fp = r % 2 == 1;
      first = fp ? 0 : 1;
      round_domain.push_back(int'(fp));
      share_pairs(fp);
      wait_for_queues();
      begin_block(RetireWidth);
      if (r % 4 < 2) begin
        for (int p = 0; p < 4; p++) void'(write(fp, first + 2 * p + 1, first + 2 * p + 1));
        for (int p = 0; p < 4; p++) void'(copy(fp, first + 2 * p, first + 2 * p + 1));
      end else begin
        for (int p = 0; p < 4; p++) begin
          void'(write(fp, first + 2 * p + 1, first + 2 * p + 1));
          void'(copy(fp, first + 2 * p, first + 2 * p + 1));
        end
      end
      filler(24);
    end
    filler(40);
  endfunction

  virtual function void conclude();
    require("integer groups at the bound", checked[0], rounds / 2);
    require("FP groups at the bound", checked[1], rounds / 2);
  endfunction
endclass

// The same kind of group retires in the cycle of a checkpoint restore or of a flush
class grt_tb_dir_elim_table_recover extends grt_tb_table_round;
  grt_tb_inst trigger[$];
  int recovered[2];

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    rounds = 6;
    knobs.cycles = 1500;
    knobs.progress_interval = 300;
    knobs.min_redirects = rounds / 2;
    knobs.min_flushes = rounds / 2;
  endfunction

  // Seven integer entries free four entries and take four, the eighth redirects or raises the flush.
  // A flush takes at most seven retirements with it, so mv x8,x31 both frees and takes.
  virtual function void build(grt_tb_env env);
    grt_tb_inst inst;
    for (int r = 0; r < rounds; r++) begin
      round_domain.push_back(0);
      share_pairs(1'b0);
      wait_for_queues();
      begin_block(RetireWidth - 1);
      for (int p = 0; p < 3; p++) void'(write(1'b0, 2 * p + 2, 2 * p + 2));
      for (int p = 0; p < 3; p++) void'(copy(1'b0, 2 * p + 1, 2 * p + 2));
      void'(copy(1'b0, 8, 31));
      if (r % 2 == 0) begin
        trigger.push_back(branch(0, 0, 1'b1, 100000));
        void'(wrong(mv(9, 2)));
        void'(wrong(mv(10, 31)));
      end else begin
        inst = addi(12, 12);
        inst.force_exception = 1'b1;
        trigger.push_back(inst);
      end
      filler(24);
    end
    filler(40);
  endfunction

  // Wait for the trigger behind the block, the branch running with its checkpoint or the excepting entry completed
  virtual function bit ready_to_fire();
    grt_tb_uop uop;
    if (!super.ready_to_fire() || env.dispatch.rob.size() <= block_size[block]) return 1'b0;
    uop = env.dispatch.rob[block_size[block]];
    if (uop.inst != trigger[block]) return 1'b0;
    if (block % 2 == 1) return uop.completed;
    uop = running(trigger[block]);
    if (uop != null && !uop.renamed.checkpoint_valid) fail($sformatf("%s got no checkpoint", uop.describe()));
    return uop != null;
  endfunction

  virtual function void fire();
    if (block % 2 == 0) begin
      super.fire();
      void'(release_branch(running(trigger[block])));
    end else begin
      super.fire();
      force_retire(RetireWidth);
    end
  endfunction

  virtual function void check_block(int index);
    super.check_block(index);
    if (index % 2 == 0 && !redirected) fail($sformatf("round %0d: no restore with the group", index));
    if (index % 2 == 1 && !flushed) fail($sformatf("round %0d: no flush with the group", index));
    if (env.dispatch.retiring.size() != RetireWidth - 1)
      fail($sformatf("round %0d: %0d retirements, expected %0d", index, env.dispatch.retiring.size(), RetireWidth - 1));
    recovered[index % 2]++;
  endfunction

  virtual function void conclude();
    require("groups retired in the cycle of a checkpoint restore", recovered[0], rounds / 2);
    require("groups retired in the cycle of a flush", recovered[1], rounds / 2);
  endfunction
endclass
