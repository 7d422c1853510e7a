// Decoder model

class grt_tb_decoder;
  grt_tb_env env;
  grt_tb_knobs knobs;
  grt_tb_random rng;
  grt_tb_uop group[$];
  grt_decode_uop_t junk[DecodeWidth];
  bit [DecodeWidth-1:0] taken;
  int next_pos;
  bit wrong_path;
  int resume_cycle;
  int hold_until;
  bit force_offer;
  int next_uid;
  bit offered;
  int group_sizes[$];
  bit vector_split;

  function new(grt_tb_env env, grt_tb_knobs knobs);
    this.env = env;
    this.knobs = knobs;
    rng = new(64'(knobs.seed) * 64'd31 + 64'd2);
  endfunction

  function void restart(int cycle);
    group.delete();
    taken = '0;
    next_pos = 0;
    wrong_path = 1'b0;
    resume_cycle = cycle;
    hold_until = -1;
    force_offer = 1'b1;
  endfunction

  function bit [DecodeWidth-1:0] valid_mask();
    bit [DecodeWidth-1:0] mask;
    mask = '0;
    foreach (group[i]) mask[i] = 1'b1;
    return mask;
  endfunction

  // Build the next group from the stream
  function void form_group();
    grt_tb_uop uop;
    bit [63:0] bits;
    int size;
    size = group_sizes.size() != 0 ? group_sizes.pop_front() : rng.pick(knobs.group_size_weight) + 1;
    for (int i = 0; i < size; i++) begin
      if (!wrong_path && env.stream.ended(next_pos)) break;
      uop = new();
      uop.uid = next_uid++;
      uop.slot = i;
      uop.wrong_path = wrong_path;
      if (wrong_path) begin
        uop.inst = env.stream.make_wrong_path(uop.uid);
      end else begin
        uop.inst = env.stream.at(next_pos);
        next_pos++;
      end

      // Mark a correct-path mispredict and follow it with wrong-path micro-ops
      if (!wrong_path && grt_tb_needs_checkpoint(uop.inst.decode) &&
          (uop.inst.force_mispredict || rng.chance(knobs.mispredict_rate))) begin
        uop.mispredict = 1'b1;
        wrong_path = 1'b1;
      end

      // Mark a wrong-path mispredict, whose redirect leaves the decoder on the wrong path
      if (uop.wrong_path && knobs.wrong_mispredict_rate != 0 && grt_tb_needs_checkpoint(uop.inst.decode) &&
          rng.chance(knobs.wrong_mispredict_rate))
        uop.mispredict = 1'b1;
      group.push_back(uop);
    end

    // Fill the unused slots with garbage that rename must ignore
    for (int i = 0; i < DecodeWidth; i++) begin
      bits = knobs.junk_invalid_slots ? rng.next() : 64'd0;
      junk[i] = bits[$bits(grt_decode_uop_t)-1:0];
      junk[i].valid = 1'b0;
    end
    taken = '0;
  endfunction

  function void drive(grt_tb_ports ports, int cycle);
    if (group.size() == 0 && cycle >= resume_cycle && (force_offer || !rng.chance(knobs.bubble_rate)))
      form_group();
    force_offer = 1'b0;
    offered = group.size() != 0;
    ports.decode_valid = offered;
    for (int i = 0; i < DecodeWidth; i++)
      ports.decode_uop[i] = i < group.size() ? group[i].inst.decode : junk[i];
  endfunction

  // Slots of the next part, from the lookup and checkpoint split rules. Integer sources have fixed ports, so only
  // the compacted domains count.
  function bit [DecodeWidth-1:0] expected_part(int free_checkpoints);
    bit [DecodeWidth-1:0] part;
    int lookups[NumDomains];
    int sources[NumDomains];
    int branches;
    bit needs;
    bit over;
    part = '0;
    lookups = '{default: 0};
    branches = 0;
    vector_split = 1'b0;
    foreach (group[i]) begin
      if (taken[i]) continue;
      over = 1'b0;
      for (int d = 1; d < NumDomains; d++) begin
        sources[d] = grt_tb_lookups(group[i].inst.decode, grt_domain_e'(d));
        if (lookups[d] + sources[d] > MapReadPorts) begin
          over = 1'b1;
          if (d == int'(GRT_DOMAIN_VEC)) vector_split = 1'b1;
        end
      end
      needs = grt_tb_needs_checkpoint(group[i].inst.decode);
      if (over) break;
      if (needs && free_checkpoints > CheckpointsPerGroup && branches == CheckpointsPerGroup) break;
      for (int d = 1; d < NumDomains; d++) lookups[d] += sources[d];
      branches += int'(needs);
      part[i] = 1'b1;
    end
    return part;
  endfunction

  function void check(grt_tb_ports ports, int cycle, bit recovery, int free_checkpoints, bit stage2_free);
    bit [DecodeWidth-1:0] part;
    if (!offered) begin
      if (ports.take != '0) grt_tb_log::error($sformatf("take %b with no group offered", ports.take));
      return;
    end

    // Nothing is taken in a recovery cycle or while restored state is awaited
    if (recovery || cycle <= hold_until) begin
      if (ports.take != '0 || ports.decode_ready)
        grt_tb_log::error($sformatf("group taken during recovery (take %b ready %b)", ports.take, ports.decode_ready));
      return;
    end

    if (ports.take != '0) begin
      part = expected_part(free_checkpoints);
      if (ports.take != part)
        grt_tb_log::error($sformatf("take %b, expected %b (group valid %b, taken before %b, free checkpoints %0d)",
                                    ports.take, part, valid_mask(), taken, free_checkpoints));
      if (ports.decode_ready != ((taken | ports.take) == valid_mask()))
        grt_tb_log::error($sformatf("decode ready %b with take %b, taken before %b, valid %b",
                                    ports.decode_ready, ports.take, taken, valid_mask()));
      if (taken != '0 || ports.take != valid_mask()) env.splits++;
      if (vector_split && (taken | ports.take) != valid_mask()) env.vector_splits++;
    end else begin
      if (ports.decode_ready) grt_tb_log::error("decode ready high with nothing taken");
      if (knobs.check_take_stall && stage2_free)
        grt_tb_log::error($sformatf("group offered with S2 free but not taken (valid %b, taken before %b)",
                                    valid_mask(), taken));
    end
  endfunction

  function void update(grt_tb_ports ports, bit recovery);
    if (recovery || !offered) return;
    taken |= ports.take;
    if (ports.decode_ready) begin
      group.delete();
      taken = '0;
    end
  endfunction

  // Drop the group and resume the program at a position
  function void withdraw(int resume_pos, int cycle);
    group.delete();
    taken = '0;
    next_pos = resume_pos;
    wrong_path = 1'b0;
    resume_cycle = cycle + 1;
  endfunction

  // Drop the group after a wrong-path redirect, which resumes on the same wrong path
  function void withdraw_wrong_path(int cycle);
    group.delete();
    taken = '0;
    resume_cycle = cycle + 1;
  endfunction
endclass
