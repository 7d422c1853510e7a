// Issue queue unit testbench

module grt_iq_tb
  import grt_sched_pkg::*;
#(
    parameter int unsigned QueuePort = 3
);

  localparam grt_sched_port_e Port = grt_sched_port_e'(QueuePort);
  localparam int ClockPeriod = 10;
  localparam bit IsMem = (Port == GRT_PORT_M0) || (Port == GRT_PORT_M1);
  localparam bit IsFp = (Port == GRT_PORT_F0) || (Port == GRT_PORT_F1);
`ifdef GRT_VECTOR
  localparam bit IsVec = Port == GRT_PORT_V0;
  localparam bit IsVecMem = Port == GRT_PORT_VM0;
`else
  localparam bit IsVec = 1'b0;
  localparam bit IsVecMem = 1'b0;
`endif
  localparam int OwnLoadPort = IsMem ? int'(QueuePort) - int'(GRT_PORT_M0) : -1;
  localparam int TagPool = 40;
  localparam int RobSpan = 180;

  typedef struct {
    bit                valid;
    grt_sched_domain_e domain;
    grt_sched_tag_t    tag;
    bit                ready;
    grt_spec_t         spec;
  } model_src_t;

  typedef struct {
    grt_rob_t         rob;
    grt_sched_class_e op_class;
    grt_sched_dest_t  dest;
    model_src_t       src[NumSources];
    bit               issued;
    bit               status_wait;
    int               slot;
    bit               fill_wait;
    grt_fill_id_t     fill_id;
  } model_entry_t;

  // Broadcast of a selected micro-op, waiting for its cycle
  typedef struct {
    int                cycle;
    grt_sched_domain_e domain;
    int                wb_port;
    grt_sched_tag_t    tag;
    grt_spec_t         spec;
    grt_rob_t          rob;
    int                own_bit;
  } pending_bcast_t;

  // Load selected from this queue, waiting for its status
  typedef struct {
    grt_rob_t rob;
    int       select_cycle;
    int       slot;
  } own_load_t;

  // Reference model of one queue and the neighbours that drive it
  class iq_model;

    string                                            test_name;
    int                                               seed;
    bit                                               trace;
    int                                               cycle;
    int                                               reset_cycle;

    // Queue contents in age order, oldest first
    model_entry_t                                     entries               [         $];

    // Registered outputs as specified
    grt_sched_issue_t                                 issue_expect;
    int                                               free_expect;

    // Inputs of this cycle
    grt_queue_write_t  [QueueWrites-1:0]              plan_write;
    grt_bcast_t        [ NumDomains-1:0][WbPorts-1:0] plan_bcast;
    grt_class_mask_t                                  plan_class_ready;
    grt_spec_t                                        plan_cancel;
    grt_spec_t                                        plan_confirm;
    grt_shadow_slot_t                                 plan_slot;
    grt_load_result_t                                 plan_result;
    grt_fill_t         [  FillPorts-1:0]              plan_fill;
    grt_squash_t                                      plan_squash;
    bit                                               plan_force_write;

    // Directed writes and a fill at a set cycle
    grt_entry_t                                       plan_uops             [         $];
    int                                               forced_fill_id;
    int                                               forced_fill_cycle;

    // Select of this cycle, and its broadcast when it has a single-cycle latency
    grt_select_t                                      expect_select;
    int                                               select_index;
    bit                                               own_bus               [NumDomains] [WbPorts];
    bit                                               chain_valid;
    grt_sched_domain_e                                chain_domain;
    grt_sched_tag_t                                   chain_tag;

    // Neighbour state
    grt_rob_t                                         next_rob;
    int                                               bit_live_from         [  SpecBits];
    int                                               bit_resolve           [  SpecBits];
    bit                                               bit_cancel            [  SpecBits];
    bit                                               bit_own               [  SpecBits];
    pending_bcast_t                                   pending               [         $];
    own_load_t                                        own_loads             [         $];
    int                                               fill_from             [   FillIds];
    grt_fill_t         [  FillPorts-1:0]              last_fill;

    // Traffic knobs
    int                                               knob_write_pct;
    int                                               knob_ready_pct;
    int                                               knob_bcast_pct;
    int                                               knob_bcast_wait_pct;
    int                                               knob_class_pct;
    int                                               knob_squash_permil;
    int                                               knob_ext_load_pct;
    int                                               knob_ext_cancel_pct;
    int                                               knob_hit_pct;
    int                                               knob_miss_pct;
    int                                               knob_fill_pct;
    int                                               knob_stray_pct;

    // Event counters
    int                                               stat_writes;
    int                                               stat_write_dropped;
    int                                               stat_selects;
    int                                               stat_select_squashed;
    int                                               stat_select_blocked;
    int                                               stat_free_at_select;
    int                                               stat_held;
    int                                               stat_free_held;
    int                                               stat_cancel_issued;
    int                                               stat_wakeups;
    int                                               stat_wake_cancelled;
    int                                               stat_back_to_back;
    int                                               stat_own_wakeups;
    int                                               stat_hits;
    int                                               stat_misses;
    int                                               stat_retries;
    int                                               stat_filled_early;
    int                                               stat_fill_wakes;
    int                                               stat_load_cancelled;
    int                                               stat_stray_results;
    int                                               stat_timing_rounds;
    int                                               stat_squashes;
    int                                               stat_squashed_entries;
    int                                               stat_full;
    int                                               stat_resets;
    int                                               stat_index_wakeups;
    int                                               stat_index_selects;

    function new();
      knobs_default();
    endfunction

    function void fail(string message);
      dump();
      $fatal(1, "FAIL %s seed %0d cycle %0d: %s", test_name, seed, cycle, message);
    endfunction

    // Print the model queue and the inputs of this cycle
    function void dump();
      $display(
          "[%s] cycle %0d cancel %03x confirm %03x class ready %03x slot %0d result %0b/%0d/%0d/%0d/%0b squash %0b/%0d.%0d %0b/%0d.%0d",
          test_name, cycle, plan_cancel, plan_confirm, plan_class_ready, plan_slot,
          plan_result.valid, plan_result.slot, plan_result.kind, plan_result.fill_id,
          plan_result.filled, plan_squash.redirect.valid, plan_squash.redirect.rob.lap,
          plan_squash.redirect.rob.index, plan_squash.flush.valid, plan_squash.flush.rob.lap,
          plan_squash.flush.rob.index);
      foreach (entries[e]) begin
        string line = $sformatf(
            "  entry rob %0d.%0d class %0d issued %0b status %0b/%0d fill %0b/%0d src",
            entries[e].rob.lap,
            entries[e].rob.index,
            entries[e].op_class,
            entries[e].issued,
            entries[e].status_wait,
            entries[e].slot,
            entries[e].fill_wait,
            entries[e].fill_id
        );
        for (int s = 0; s < NumSources; s++) begin
          line = {
            line,
            $sformatf(
                " %0b/%0d/%0d/%0b/%03x",
                entries[e].src[s].valid,
                entries[e].src[s].domain,
                entries[e].src[s].tag,
                entries[e].src[s].ready,
                entries[e].src[s].spec
            )
          };
        end
        $display("%s", line);
      end
    endfunction

    function void require(int value, string what);
      if (value == 0) fail($sformatf("no %s seen", what));
    endfunction

    function void knobs_default();
      knob_write_pct      = 45;
      knob_ready_pct      = 45;
      knob_bcast_pct      = 30;
      knob_bcast_wait_pct = 60;
      knob_class_pct      = 85;
      knob_squash_permil  = 15;
      knob_ext_load_pct   = 50;
      knob_ext_cancel_pct = 30;
      knob_hit_pct        = 50;
      knob_miss_pct       = 35;
      knob_fill_pct       = 25;
      knob_stray_pct      = 3;
      forced_fill_id      = -1;
      forced_fill_cycle   = -1;
    endfunction

    // Vary the traffic from phase to phase
    function void knobs_phase();
      knob_write_pct      = $urandom_range(90, 15);
      knob_ready_pct      = $urandom_range(80, 10);
      knob_bcast_pct      = $urandom_range(50, 5);
      knob_class_pct      = $urandom_range(100, 50);
      knob_squash_permil  = $urandom_range(40, 0);
      knob_ext_load_pct   = $urandom_range(90, 0);
      knob_ext_cancel_pct = $urandom_range(60, 0);
      knob_hit_pct        = $urandom_range(90, 10);
      knob_miss_pct       = $urandom_range(100 - knob_hit_pct, 0);
      knob_fill_pct       = $urandom_range(60, 5);
    endfunction

    // -------------------------------------------------------------------------
    // Helpers

    function bit port_takes(grt_sched_class_e op_class);
      grt_queue_mask_t queues = class_queues(op_class);
      return queues[Port];
    endfunction

    function bit is_load(grt_sched_class_e op_class);
      return op_class == GRT_CLASS_LOAD;
    endfunction

    // Classes that complete by notice from outside the queue
    function bit by_notice(grt_sched_class_e op_class);
`ifdef GRT_VECTOR
      if (op_class == GRT_CLASS_VLOAD) return 1'b1;
`endif
      return class_variable(op_class);
    endfunction

    function grt_spec_t entry_spec(model_entry_t entry);
      grt_spec_t spec = '0;
      foreach (entry.src[s]) spec |= entry.src[s].spec;
      return spec;
    endfunction

    function bit entry_ready(model_entry_t entry);
      foreach (entry.src[s]) if (!entry.src[s].ready) return 1'b0;
      return 1'b1;
    endfunction

    function int rob_distance(grt_rob_t younger, grt_rob_t older);
      logic [8:0] distance = {younger.lap, younger.index} - {older.lap, older.index};
      return int'(distance);
    endfunction

    function grt_rob_t rob_add(grt_rob_t rob, int amount);
      logic [8:0] value = 9'({rob.lap, rob.index}) + 9'(amount);
      grt_rob_t result;
      result.lap   = value[8];
      result.index = value[7:0];
      return result;
    endfunction

    // Bits that a vector may hold in this cycle
    function grt_spec_t live_bits();
      grt_spec_t live = '0;
      for (int b = 0; b < SpecBits; b++) begin
        if (bit_live_from[b] >= 0 && bit_live_from[b] <= cycle && cycle <= bit_resolve[b])
          live[b] = 1'b1;
      end
      return live;
    endfunction

    function grt_spec_t random_spec();
      grt_spec_t live = live_bits();
      grt_spec_t spec = '0;
      if ($urandom_range(99, 0) < 40) begin
        for (int b = 0; b < SpecBits; b++) if (live[b] && $urandom_range(2, 0) == 0) spec[b] = 1'b1;
      end
      return spec;
    endfunction

    // Wake a source from the buses of this cycle, then apply the masks
    function model_src_t snoop(model_src_t source);
      model_src_t next = source;
      if (!source.ready) begin
        bit        hit = 1'b0;
        grt_spec_t spec = '0;
        for (int w = 0; w < WbPorts; w++) begin
          if (plan_bcast[source.domain][w].valid && plan_bcast[source.domain][w].tag == source.tag) begin
            hit = 1'b1;
            spec |= plan_bcast[source.domain][w].spec;
            if (own_bus[int'(source.domain)][w]) stat_own_wakeups++;
          end
        end
        if (hit) begin
          next.ready = 1'b1;
          next.spec  = spec;
          stat_wakeups++;
          if (chain_valid && chain_domain == source.domain && chain_tag == source.tag)
            stat_back_to_back++;
        end
      end
      if ((next.spec & plan_cancel) != '0) begin
        if (next.ready && !source.ready) stat_wake_cancelled++;
        next.ready = 1'b0;
        next.spec  = '0;
      end else begin
        next.spec &= ~plan_confirm;
      end
      return next;
    endfunction

    // -------------------------------------------------------------------------
    // Reset

    function void reset();
      entries.delete();
      pending.delete();
      own_loads.delete();
      issue_expect = '0;
      free_expect = QueueEntries;
      reset_cycle = cycle;
      next_rob = '{lap: 1'($urandom), index: 8'($urandom)};
      for (int b = 0; b < SpecBits; b++) begin
        bit_live_from[b] = -1;
        bit_resolve[b]   = -1;
        bit_cancel[b]    = 1'b0;
        bit_own[b]       = 1'b0;
      end
      foreach (fill_from[f]) fill_from[f] = -1;
      last_fill = '0;
    endfunction

    // -------------------------------------------------------------------------
    // Stimulus

    function grt_sched_class_e random_class();
      grt_sched_class_e list[$];
      for (int c = 0; c < NumClasses; c++) begin
        if (port_takes(grt_sched_class_e'(c))) list.push_back(grt_sched_class_e'(c));
      end
      return list[$urandom_range(list.size()-1, 0)];
    endfunction

    // A micro-op of this queue, with sources and destination by its class
    function grt_entry_t random_uop(grt_rob_t rob);
      grt_entry_t        uop;
      int                used;
      grt_sched_domain_e data_domain;
      uop          = '0;
      uop.rob      = rob;
      uop.op_class = random_class();
      data_domain  = 1'($urandom) ? GRT_SCHED_FP : GRT_SCHED_INT;
      case (uop.op_class)
        GRT_CLASS_I2F, GRT_CLASS_LOAD: used = 1;
        GRT_CLASS_FMA:                 used = 3;
        default:                       used = 2;
      endcase
      uop.dest.valid = (uop.op_class != GRT_CLASS_STORE) &&
          !(uop.op_class == GRT_CLASS_BRANCH && 1'($urandom));
      if (IsMem) uop.dest.domain = data_domain;
      else
        uop.dest.domain = (uop.op_class inside {GRT_CLASS_I2F, GRT_CLASS_FMA, GRT_CLASS_F2F, GRT_CLASS_FDIV}) ?
          GRT_SCHED_FP : GRT_SCHED_INT;
      uop.dest.tag = grt_sched_tag_t'($urandom_range(TagPool - 1, 0));
`ifdef GRT_VECTOR
      // Vector queues: sources by position, a scalar source on V0 and a scalar result for V2S
      if (IsVec || IsVecMem) begin
        used = (uop.op_class == GRT_CLASS_V2S || IsVecMem) ? 4 : 5;
        uop.dest.valid = uop.op_class != GRT_CLASS_VSTORE;
        uop.dest.domain = (uop.op_class == GRT_CLASS_V2S) ? data_domain : GRT_SCHED_VEC;
      end
`endif
      for (int s = 0; s < NumSources; s++) begin
        // Junk in the unused sources, which the queue must ignore
        uop.src[s].tag    = grt_sched_tag_t'($urandom);
        uop.src[s].ready  = 1'($urandom);
        uop.src[s].spec   = grt_spec_t'($urandom);
        uop.src[s].domain = IsFp ? GRT_SCHED_FP : GRT_SCHED_INT;
        if (IsMem && s == 1) uop.src[s].domain = data_domain;
`ifdef GRT_VECTOR
        if ((IsVec && s < 4) || (IsVecMem && s >= 2)) uop.src[s].domain = GRT_SCHED_VEC;
        if (IsVec && s == 4) uop.src[s].domain = data_domain;
        if (IsVecMem && s == 1 && 1'($urandom)) uop.src[s].domain = GRT_SCHED_VEC;
`endif
        uop.src[s].valid = (s < used) && $urandom_range(99, 0) < 85;
        if (uop.src[s].valid) begin
          uop.src[s].tag   = grt_sched_tag_t'($urandom_range(TagPool - 1, 0));
          uop.src[s].ready = $urandom_range(99, 0) < knob_ready_pct;
          uop.src[s].spec  = uop.src[s].ready ? random_spec() : grt_spec_t'(0);
        end
      end
      return uop;
    endfunction

    // Plan every input of the cycle, and predict the select
    function void plan_cycle();
      int writes;
      plan_slot = grt_shadow_slot_t'((cycle - reset_cycle) % ShadowSlots);
      plan_cancel = '0;
      plan_confirm = '0;
      plan_result = '0;
      plan_fill = '0;
      plan_squash = '0;
      plan_write = '0;

      plan_masks();
      plan_fills();
      plan_own_results();

      // Class eligibility
      plan_class_ready = '0;
      for (int c = 0; c < NumClasses; c++)
      plan_class_ready[c] = $urandom_range(99, 0) < knob_class_pct;

      // Writes within the registered free count
      writes = 0;
      if (plan_uops.size() > 0) writes = (plan_uops.size() > 1) ? 2 : 1;
      else if (plan_force_write || $urandom_range(99, 0) < knob_write_pct)
        writes = $urandom_range(2, 1);
      if (writes > free_expect) writes = free_expect;
      if (free_expect == 0) stat_full++;
      for (int k = 0; k < writes; k++) begin
        plan_write[k].valid = 1'b1;
        if (plan_uops.size() > 0) begin
          plan_write[k].entry = plan_uops.pop_front();
          plan_write[k].entry.rob = next_rob;
        end else begin
          plan_write[k].entry = random_uop(next_rob);
        end
        next_rob = rob_add(next_rob, $urandom_range(3, 1));
      end
      // Port 1 alone now and then
      if (writes == 1 && $urandom_range(99, 0) < 10) begin
        plan_write[1] = plan_write[0];
        plan_write[0] = '0;
      end
      plan_force_write = 1'b0;

      plan_squashes();
      predict_select();
      plan_bcasts();
    endfunction

    // Start and resolve the shadow slots of the loads outside this queue
    function void plan_masks();
      int k = int'(plan_slot);
      for (int b = 0; b < SpecBits; b++) begin
        if (!bit_own[b] && bit_resolve[b] == cycle) begin
          if (bit_cancel[b]) plan_cancel[b] = 1'b1;
          else plan_confirm[b] = 1'b1;
        end
      end
      for (int p = 0; p < NumLoadPorts; p++) begin
        int b = p * ShadowSlots + k;
        if (p == OwnLoadPort) continue;
        if ($urandom_range(99, 0) < knob_ext_load_pct) begin
          bit_live_from[b] = cycle + 3;
          bit_resolve[b]   = cycle + 5;
          bit_cancel[b]    = $urandom_range(99, 0) < knob_ext_cancel_pct;
          bit_own[b]       = 1'b0;
        end
      end
    endfunction

    // Fill identifiers of outstanding misses, and now and then one nobody waits for
    function void plan_fills();
      if (forced_fill_cycle == cycle) begin
        plan_fill[0].valid = 1'b1;
        plan_fill[0].fill_id = grt_fill_id_t'(forced_fill_id);
        fill_from[forced_fill_id] = -1;
      end
      for (int f = 0; f < FillPorts; f++) begin
        int ready_ids[$];
        if (plan_fill[f].valid) continue;
        foreach (fill_from[id])
        if (fill_from[id] >= 0 && fill_from[id] <= cycle) ready_ids.push_back(id);
        if (ready_ids.size() > 0 && $urandom_range(99, 0) < knob_fill_pct) begin
          int id = ready_ids[$urandom_range(ready_ids.size()-1, 0)];
          plan_fill[f].valid = 1'b1;
          plan_fill[f].fill_id = grt_fill_id_t'(id);
          fill_from[id] = -1;
        end else if ($urandom_range(99, 0) < knob_stray_pct) begin
          plan_fill[f].valid   = 1'b1;
          plan_fill[f].fill_id = grt_fill_id_t'($urandom);
        end
      end
    endfunction

    function bit filled_by(grt_fill_t [FillPorts-1:0] fills, grt_fill_id_t id);
      foreach (fills[f]) if (fills[f].valid && fills[f].fill_id == id) return 1'b1;
      return 1'b0;
    endfunction

    // Status of this queue's loads selected five cycles ago
    function void plan_own_results();
      own_load_t keep[$];
      foreach (own_loads[n]) begin
        own_load_t load = own_loads[n];
        int b = OwnLoadPort * ShadowSlots + load.slot;
        int index = -1;
        if (load.select_cycle + 5 != cycle) begin
          keep.push_back(load);
          continue;
        end
        foreach (entries[e]) begin
          if (entries[e].rob == load.rob && entries[e].status_wait && entries[e].slot == load.slot)
            index = e;
        end
        if (index >= 0) begin
          int roll = $urandom_range(99, 0);
          plan_result.valid = 1'b1;
          plan_result.slot = grt_shadow_slot_t'(load.slot);
          plan_result.fill_id = grt_fill_id_t'((forced_fill_id >= 0) ? forced_fill_id : $urandom);
          if (roll < knob_hit_pct) begin
            plan_result.kind = GRT_LOAD_HIT;
            plan_confirm[b]  = 1'b1;
          end else if (roll < knob_hit_pct + knob_miss_pct) begin
            plan_result.kind = GRT_LOAD_MISS;
            plan_cancel[b] = 1'b1;
            plan_result.filled = filled_by(last_fill, plan_result.fill_id) ||
                filled_by(plan_fill, plan_result.fill_id);
            if (!plan_result.filled && fill_from[plan_result.fill_id] < 0) begin
              fill_from[plan_result.fill_id] = cycle + 1;
            end
          end else begin
            plan_result.kind = GRT_LOAD_RETRY;
            plan_cancel[b]   = 1'b1;
          end
        end else if (bit_own[b] && bit_live_from[b] >= 0) begin
          // A squashed load that broadcast still has its bit resolved, with no status
          if (1'($urandom)) plan_cancel[b] = 1'b1;
          else plan_confirm[b] = 1'b1;
        end
        bit_own[b] = 1'b0;
        bit_live_from[b] = -1;
        bit_resolve[b] = -1;
      end
      own_loads = keep;

      // Now and then a result for a slot that no entry waits on, which the queue must ignore
      if (IsMem && !plan_result.valid && $urandom_range(99, 0) < knob_stray_pct) begin
        int slot = $urandom_range(ShadowSlots - 1, 0);
        bit waited = 1'b0;
        foreach (entries[e]) if (entries[e].status_wait && entries[e].slot == slot) waited = 1'b1;
        if (!waited) begin
          plan_result.valid = 1'b1;
          plan_result.slot = grt_shadow_slot_t'(slot);
          plan_result.kind = grt_load_kind_e'($urandom_range(2, 0));
          plan_result.fill_id = grt_fill_id_t'($urandom);
          plan_result.filled = 1'($urandom);
          stat_stray_results++;
        end
      end
    endfunction

    // Redirects and flushes, and a flush that keeps the reorder window in range
    function void plan_squashes();
      grt_rob_t points[$];
      foreach (entries[e]) points.push_back(entries[e].rob);
      foreach (plan_write[k]) if (plan_write[k].valid) points.push_back(plan_write[k].entry.rob);
      if (entries.size() > 0 && rob_distance(next_rob, entries[0].rob) > RobSpan) begin
        plan_squash.flush.valid = 1'b1;
        plan_squash.flush.rob   = entries[0].rob;
      end else if (points.size() > 0 && $urandom_range(999, 0) < knob_squash_permil) begin
        int kind = $urandom_range(2, 0);
        if (kind != 1) begin
          plan_squash.redirect.valid = 1'b1;
          plan_squash.redirect.rob   = points[$urandom_range(points.size()-1, 0)];
        end
        if (kind != 0) begin
          plan_squash.flush.valid = 1'b1;
          plan_squash.flush.rob   = points[$urandom_range(points.size()-1, 0)];
        end
      end
    endfunction

    // Oldest eligible entry
    function void predict_select();
      expect_select = '0;
      select_index  = -1;
      foreach (entries[e]) begin
        model_entry_t entry = entries[e];
        if (entry.issued || entry.fill_wait || !entry_ready(entry)) continue;
        if (!plan_class_ready[entry.op_class]) begin
          stat_select_blocked++;
          continue;
        end
        if ((entry_spec(entry) & plan_cancel) != '0) begin
          stat_select_blocked++;
          continue;
        end
        select_index = e;
        expect_select.valid = 1'b1;
        expect_select.rob = entry.rob;
        expect_select.op_class = entry.op_class;
        expect_select.dest = entry.dest;
        expect_select.spec = entry_spec(entry) & ~plan_confirm;
        break;
      end
    endfunction

    function bit place_bcast(grt_sched_domain_e domain, int wb_port, grt_sched_tag_t tag,
                             grt_spec_t spec, grt_rob_t rob);
      int bus = wb_port;
      if (plan_bcast[domain][bus].valid) begin
        bus = -1;
        for (int w = 0; w < WbPorts; w++) if (!plan_bcast[domain][w].valid) bus = w;
        if (bus < 0) return 1'b0;
      end
      plan_bcast[domain][bus] = '{valid: 1'b1, tag: tag, spec: spec, rob: rob};
      own_bus[int'(domain)][bus] = 1'b1;
      return 1'b1;
    endfunction

    // Broadcasts of selected micro-ops, then random ones that often name a waiting source
    function void plan_bcasts();
      grt_sched_tag_t waiting[NumDomains][$];
      plan_bcast = '0;
      own_bus = '{default: 1'b0};
      foreach (pending[n]) begin
        if (pending[n].cycle == cycle) begin
          if (pending[n].own_bit >= 0) begin
            bit_live_from[pending[n].own_bit] = cycle;
            bit_resolve[pending[n].own_bit] = cycle + 2;
            bit_own[pending[n].own_bit] = 1'b1;
          end
          void'(place_bcast(
              pending[n].domain, pending[n].wb_port, pending[n].tag, pending[n].spec, pending[n].rob
          ));
        end
      end
      chain_valid = 1'b0;
      if (expect_select.valid && expect_select.dest.valid && class_latency(
              expect_select.op_class
          ) == 1) begin
        chain_valid = 1'b1;
        chain_domain = expect_select.dest.domain;
        chain_tag = expect_select.dest.tag;
        void'(place_bcast(
            expect_select.dest.domain,
            result_wb_port(
                Port, expect_select.op_class, expect_select.dest.domain
            ),
            expect_select.dest.tag,
            expect_select.spec,
            expect_select.rob
        ));
      end

      foreach (entries[e]) begin
        for (int s = 0; s < NumSources; s++) begin
          if (entries[e].src[s].valid && !entries[e].src[s].ready) begin
            waiting[int'(entries[e].src[s].domain)].push_back(entries[e].src[s].tag);
          end
        end
      end
      for (int d = 0; d < NumDomains; d++) begin
        for (int w = 0; w < WbPorts; w++) begin
          grt_sched_tag_t tag;
          if (plan_bcast[d][w].valid || $urandom_range(99, 0) >= knob_bcast_pct) continue;
          if (waiting[d].size() > 0 && $urandom_range(99, 0) < knob_bcast_wait_pct) begin
            tag = waiting[d][$urandom_range(waiting[d].size()-1, 0)];
          end else begin
            tag = grt_sched_tag_t'($urandom_range(TagPool - 1, 0));
          end
          plan_bcast[d][w] = '{
              valid: 1'b1,
              tag: tag,
              spec: random_spec(),
              rob: grt_rob_t'($urandom)
          };
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // State update at the end of the cycle

    function void commit();
      model_entry_t kept[$];
      pending_bcast_t pending_kept[$];
      grt_sched_issue_t issue_next;
      bit select_squashed;

      // Issue register
      issue_next = '0;
      select_squashed = expect_select.valid && squashed(expect_select.rob, plan_squash);
      if (expect_select.valid && !select_squashed) begin
        model_entry_t entry = entries[select_index];
        issue_next.valid = 1'b1;
        issue_next.rob = entry.rob;
        issue_next.op_class = entry.op_class;
        issue_next.dest = entry.dest;
        for (int s = 0; s < NumSources; s++) begin
          issue_next.src[s].valid = entry.src[s].valid;
          issue_next.src[s].domain = entry.src[s].domain;
          issue_next.src[s].tag = entry.src[s].tag;
        end
        issue_next.spec = expect_select.spec;
`ifdef GRT_VECTOR
        if (entry.src[1].valid && entry.src[1].domain == GRT_SCHED_VEC && IsVecMem) stat_index_selects++;
`endif
      end
      if (expect_select.valid) stat_selects++;
      if (select_squashed) stat_select_squashed++;

      // Stored entries
      foreach (entries[e]) begin
        model_entry_t entry = entries[e];
        bit was_fill_wait = entry.fill_wait;
        bit cancelled = (entry_spec(entry) & plan_cancel) != '0;
        bit cleared = (entry_spec(entry) & ~plan_confirm) == '0;
        bit freed = 1'b0;

        if (squashed(entry.rob, plan_squash)) begin
          stat_squashed_entries++;
          continue;
        end
        foreach (entry.src[s]) begin
          model_src_t woken = snoop(entry.src[s]);
`ifdef GRT_VECTOR
          if (IsVecMem && s == 1 && entry.src[s].domain == GRT_SCHED_VEC && entry.src[s].valid &&
              !entry.src[s].ready && woken.ready)
            stat_index_wakeups++;
`endif
          entry.src[s] = woken;
        end

        if (cancelled) begin
          if (entry.issued) stat_cancel_issued++;
          if (entry.status_wait) stat_load_cancelled++;
          entry.issued = 1'b0;
          entry.status_wait = 1'b0;
        end else if (e == select_index) begin
          if (is_load(entry.op_class)) begin
            entry.issued = 1'b1;
            entry.status_wait = 1'b1;
            entry.slot = int'(plan_slot);
          end else if (cleared) begin
            freed = 1'b1;
            stat_free_at_select++;
          end else begin
            entry.issued = 1'b1;
            stat_held++;
          end
        end else if (entry.status_wait && plan_result.valid && int'(plan_result.slot) == entry.slot) begin
          entry.issued = 1'b0;
          entry.status_wait = 1'b0;
          case (plan_result.kind)
            GRT_LOAD_HIT: begin
              freed = 1'b1;
              stat_hits++;
            end
            GRT_LOAD_MISS: begin
              entry.fill_wait = !plan_result.filled;
              entry.fill_id   = plan_result.fill_id;
              stat_misses++;
              if (plan_result.filled) stat_filled_early++;
            end
            default: stat_retries++;
          endcase
        end else if (entry.issued && !is_load(entry.op_class) && cleared) begin
          freed = 1'b1;
          stat_free_held++;
        end
        if (was_fill_wait && filled_by(plan_fill, entry.fill_id)) begin
          entry.fill_wait = 1'b0;
          stat_fill_wakes++;
        end
        if (!freed) kept.push_back(entry);
      end

      if (trace) dump();

      // Written entries, port 0 first
      for (int k = 0; k < QueueWrites; k++) begin
        model_entry_t entry;
        grt_entry_t   uop = plan_write[k].entry;
        if (!plan_write[k].valid) continue;
        if (squashed(uop.rob, plan_squash)) begin
          stat_write_dropped++;
          continue;
        end
        entry.issued = 1'b0;
        entry.status_wait = 1'b0;
        entry.slot = 0;
        entry.fill_wait = 1'b0;
        entry.fill_id = '0;
        entry.rob = uop.rob;
        entry.op_class = uop.op_class;
        entry.dest = uop.dest;
        foreach (entry.src[s]) begin
          entry.src[s].valid = uop.src[s].valid;
          entry.src[s].domain = uop.src[s].domain;
          entry.src[s].tag = uop.src[s].tag;
          entry.src[s].ready = !uop.src[s].valid || uop.src[s].ready;
          entry.src[s].spec = uop.src[s].valid ? uop.src[s].spec : '0;
        end
        kept.push_back(entry);
        stat_writes++;
        if (trace) $display("  write port %0d rob %0d.%0d", k, uop.rob.lap, uop.rob.index);
      end
      entries = kept;

      // Pending broadcasts follow the masks and squashes
      foreach (pending[n]) begin
        pending_bcast_t item = pending[n];
        if (item.cycle <= cycle) continue;
        if (squashed(item.rob, plan_squash) || (item.spec & plan_cancel) != '0) continue;
        item.spec &= ~plan_confirm;
        pending_kept.push_back(item);
      end
      pending = pending_kept;

      // Time the broadcast of the select
      if (expect_select.valid && !select_squashed) begin
        int latency = class_latency(expect_select.op_class);
        bit load = is_load(expect_select.op_class);
        if (load) begin
          own_loads.push_back('{rob: expect_select.rob, select_cycle: cycle,
                              slot: int'(plan_slot)});
        end
        if (expect_select.dest.valid && (latency > 1 || by_notice(expect_select.op_class))) begin
          pending_bcast_t item;
          item.cycle = by_notice(expect_select.op_class) ? cycle + $urandom_range(12, 4) :
              cycle + latency - 1;
          item.domain = expect_select.dest.domain;
          item.wb_port = result_wb_port(Port, expect_select.op_class, expect_select.dest.domain);
          item.tag = expect_select.dest.tag;
          item.spec = expect_select.spec;
          item.rob = expect_select.rob;
          item.own_bit = -1;
          if (load) begin
            item.own_bit = OwnLoadPort * ShadowSlots + int'(plan_slot);
            item.spec[item.own_bit] = 1'b1;
          end
          pending.push_back(item);
        end
      end

      // Restart the reorder-buffer index after a squash, as the reorder buffer does
      if (plan_squash.redirect.valid || plan_squash.flush.valid) begin
        grt_rob_t restart = plan_squash.redirect.valid ? rob_add(
            plan_squash.redirect.rob, 1
        ) : plan_squash.flush.rob;
        if (plan_squash.flush.valid && plan_squash.redirect.valid && !rob_younger(
                plan_squash.flush.rob, plan_squash.redirect.rob
            )) begin
          restart = plan_squash.flush.rob;
        end
        next_rob = restart;
        stat_squashes++;
      end

      issue_expect = issue_next;
      free_expect = QueueEntries - entries.size();
      last_fill = plan_fill;
      cycle++;
    endfunction

    function void report(string label);
      $display(
          "[%s] %s cycle %0d writes %0d (dropped %0d) full %0d selects %0d (squashed %0d, blocked %0d)",
          test_name, label, cycle, stat_writes, stat_write_dropped, stat_full, stat_selects, stat_select_squashed, stat_select_blocked);
      $display(
          "[%s] %s freed at select %0d held %0d freed held %0d cancelled issued %0d wakeups %0d (cancelled %0d, own %0d, chained %0d)",
          test_name, label, stat_free_at_select, stat_held, stat_free_held, stat_cancel_issued,
          stat_wakeups, stat_wake_cancelled, stat_own_wakeups, stat_back_to_back);
      $display(
          "[%s] %s loads hit %0d miss %0d (filled early %0d) retry %0d fill wakes %0d cancelled %0d stray %0d squashes %0d (entries %0d) resets %0d",
          test_name, label, stat_hits, stat_misses, stat_filled_early, stat_retries,
          stat_fill_wakes, stat_load_cancelled, stat_stray_results, stat_squashes,
          stat_squashed_entries, stat_resets);
      if (IsVecMem)
        $display("[%s] %s vector index sources woken %0d selected %0d", test_name, label, stat_index_wakeups,
                 stat_index_selects);
    endfunction

    // Demand that the run reached the events of its queue kind
    function void require_common();
      require(stat_writes, "write");
      require(stat_write_dropped, "write dropped by a squash");
      require(stat_full, "full queue");
      require(stat_selects, "select");
      require(stat_select_squashed, "select squashed in its cycle");
      require(stat_select_blocked, "entry skipped by class or cancel");
      require(stat_free_at_select, "free at select");
      require(stat_held, "issued entry held for its vector");
      require(stat_free_held, "held entry freed by a confirm");
      require(stat_cancel_issued, "issued entry cancelled");
      require(stat_wake_cancelled, "wakeup cancelled in its cycle");
      require(stat_squashed_entries, "squashed entry");
    endfunction

    function void require_loads();
      require(stat_hits, "load hit");
      require(stat_misses, "load miss");
      require(stat_retries, "load retry");
      require(stat_filled_early, "miss filled by its status cycle");
      require(stat_fill_wakes, "fill wakeup");
      require(stat_load_cancelled, "load cancelled while it waits for its status");
      require(stat_stray_results, "result for a slot that no entry waits on");
    endfunction

  endclass

  // ---------------------------------------------------------------------------
  // Unit under test

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #(ClockPeriod / 2) clk_i = ~clk_i;

  grt_queue_write_t [QueueWrites-1:0]              dispatch_iq_write_qw;
  grt_entry_count_t                                iq_dispatch_free_qw;
  grt_bcast_t       [ NumDomains-1:0][WbPorts-1:0] wake_iq_bcast_bc;
  grt_class_mask_t                                 wake_iq_class_ready_sl;
  grt_spec_t                                       load_iq_cancel_cm;
  grt_spec_t                                       load_iq_confirm_cm;
  grt_shadow_slot_t                                load_iq_slot_sl;
  grt_load_result_t                                load_iq_result_cm;
  grt_fill_t        [  FillPorts-1:0]              mem_iq_fill_ls;
  grt_squash_t                                     sched_iq_squash_ex;
  grt_select_t                                     iq_wake_select_sl;
  grt_sched_issue_t                                iq_exec_issue_is;

  grt_iq #(
      .Port(Port)
  ) u_grt_iq (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .dispatch_iq_write_qw  (dispatch_iq_write_qw),
      .iq_dispatch_free_qw   (iq_dispatch_free_qw),
      .wake_iq_bcast_bc      (wake_iq_bcast_bc),
      .wake_iq_class_ready_sl(wake_iq_class_ready_sl),
      .load_iq_cancel_cm     (load_iq_cancel_cm),
      .load_iq_confirm_cm    (load_iq_confirm_cm),
      .load_iq_slot_sl       (load_iq_slot_sl),
      .load_iq_result_cm     (load_iq_result_cm),
      .mem_iq_fill_ls        (mem_iq_fill_ls),
      .sched_iq_squash_ex    (sched_iq_squash_ex),
      .iq_wake_select_sl     (iq_wake_select_sl),
      .iq_exec_issue_is      (iq_exec_issue_is)
  );

  iq_model  model;

  // Selects seen on the output, for the directed checks
  grt_rob_t select_log_rob  [$];
  int       select_log_cycle[$];

  // ---------------------------------------------------------------------------
  // Cycle driver

  task automatic drive_junk();
    dispatch_iq_write_qw   = $bits(dispatch_iq_write_qw)'({8{$urandom}});
    wake_iq_bcast_bc       = $bits(wake_iq_bcast_bc)'({16{$urandom}});
    wake_iq_class_ready_sl = grt_class_mask_t'($urandom);
    load_iq_cancel_cm      = grt_spec_t'($urandom);
    load_iq_confirm_cm     = grt_spec_t'($urandom);
    load_iq_slot_sl        = grt_shadow_slot_t'($urandom);
    load_iq_result_cm      = grt_load_result_t'($urandom);
    mem_iq_fill_ls         = $bits(mem_iq_fill_ls)'($urandom);
    sched_iq_squash_ex     = grt_squash_t'($urandom);
  endtask

  function automatic string show_issue(grt_sched_issue_t issue);
    return $sformatf(
        "valid %0b rob %0d.%0d class %0d dest %0b/%0d/%0d src %0b/%0d/%0d %0b/%0d/%0d %0b/%0d/%0d spec %03x",
        issue.valid,
        issue.rob.lap,
        issue.rob.index,
        issue.op_class,
        issue.dest.valid,
        issue.dest.domain,
        issue.dest.tag,
        issue.src[0].valid,
        issue.src[0].domain,
        issue.src[0].tag,
        issue.src[1].valid,
        issue.src[1].domain,
        issue.src[1].tag,
        issue.src[2].valid,
        issue.src[2].domain,
        issue.src[2].tag,
        issue.spec
    );
  endfunction

  function automatic string show_select(grt_select_t select);
    return $sformatf(
        "valid %0b rob %0d.%0d class %0d dest %0b/%0d/%0d spec %03x",
        select.valid,
        select.rob.lap,
        select.rob.index,
        select.op_class,
        select.dest.valid,
        select.dest.domain,
        select.dest.tag,
        select.spec
    );
  endfunction

  // Compare the outputs of this cycle with the model
  function automatic void check_outputs();
    grt_select_t expect_select = model.expect_select;
    grt_sched_issue_t expect_issue = model.issue_expect;
    bit select_match;
    bit issue_match;

    if (int'(iq_dispatch_free_qw) != model.free_expect) begin
      model.fail($sformatf("free count %0d, expected %0d", iq_dispatch_free_qw, model.free_expect));
    end

    select_match = iq_wake_select_sl.valid == expect_select.valid;
    if (expect_select.valid) begin
      select_match &= iq_wake_select_sl.rob == expect_select.rob && iq_wake_select_sl.op_class == expect_select.op_class &&
          iq_wake_select_sl.dest.valid == expect_select.dest.valid && iq_wake_select_sl.spec == expect_select.spec;
      if (expect_select.dest.valid) begin
        select_match &= iq_wake_select_sl.dest.domain == expect_select.dest.domain &&
            iq_wake_select_sl.dest.tag == expect_select.dest.tag;
      end
    end
    if (!select_match) begin
      model.fail(
          $sformatf(
          "select %s, expected %s", show_select(iq_wake_select_sl), show_select(expect_select)));
    end

    issue_match = iq_exec_issue_is.valid == expect_issue.valid;
    if (expect_issue.valid) begin
      issue_match &= iq_exec_issue_is.rob == expect_issue.rob && iq_exec_issue_is.op_class == expect_issue.op_class &&
          iq_exec_issue_is.dest.valid == expect_issue.dest.valid && iq_exec_issue_is.spec == expect_issue.spec;
      if (expect_issue.dest.valid) begin
        issue_match &= iq_exec_issue_is.dest.domain == expect_issue.dest.domain &&
            iq_exec_issue_is.dest.tag == expect_issue.dest.tag;
      end
      for (int s = 0; s < NumSources; s++) begin
        issue_match &= iq_exec_issue_is.src[s].valid == expect_issue.src[s].valid;
        if (expect_issue.src[s].valid) begin
          issue_match &= iq_exec_issue_is.src[s].domain == expect_issue.src[s].domain &&
              iq_exec_issue_is.src[s].tag == expect_issue.src[s].tag;
        end
      end
    end
    if (!issue_match) begin
      model.fail($sformatf(
                 "issue %s, expected %s", show_issue(iq_exec_issue_is), show_issue(expect_issue)));
    end
  endfunction

  // Drive at edge plus 1, check at edge plus 2, and update the model before the next edge
  task automatic run_cycle();
    model.plan_cycle();
    dispatch_iq_write_qw   = model.plan_write;
    wake_iq_bcast_bc       = model.plan_bcast;
    wake_iq_class_ready_sl = model.plan_class_ready;
    load_iq_cancel_cm      = model.plan_cancel;
    load_iq_confirm_cm     = model.plan_confirm;
    load_iq_slot_sl        = model.plan_slot;
    load_iq_result_cm      = model.plan_result;
    mem_iq_fill_ls         = model.plan_fill;
    sched_iq_squash_ex     = model.plan_squash;
    #1;
    check_outputs();
    if (iq_wake_select_sl.valid) begin
      select_log_rob.push_back(iq_wake_select_sl.rob);
      select_log_cycle.push_back(model.cycle);
    end
    model.commit();
    @(posedge clk_i);
    #1;
  endtask

  task automatic run_random(int cycles);
    for (int n = 0; n < cycles; n++) begin
      if (n % 2000 == 0) model.knobs_phase();
      run_cycle();
      if (model.cycle % 10000 == 0) model.report("progress");
    end
  endtask

  // Hold reset with junk on the inputs, then release it in a cycle that writes
  task automatic apply_reset(int cycles);
    rst_ni = 1'b0;
    repeat (cycles) begin
      drive_junk();
      @(posedge clk_i);
      #1;
      model.cycle++;
    end
    rst_ni = 1'b1;
    model.reset();
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  task automatic test_random(int cycles);
    run_random(cycles);
    model.require_common();
    if (IsMem) model.require_loads();
    model.require(model.stat_own_wakeups, "wakeup by a micro-op of this queue");
    if (!IsMem && !IsFp && !IsVec && !IsVecMem) begin
      model.require(model.stat_back_to_back, "single-cycle wakeup chain");
    end
    if (IsVecMem) begin
      model.require(model.stat_index_wakeups, "vector index woken in source 1");
      model.require(model.stat_index_selects, "select with a vector index in source 1");
    end
  endtask

  task automatic test_reset();
    for (int round = 0; round < 12; round++) begin
      run_random($urandom_range(4000, 300));
      model.report($sformatf("reset %0d", round));

      // Assert reset inside a cycle while traffic is still driven
      repeat ($urandom_range(ClockPeriod - 3, 1)) #1;
      apply_reset($urandom_range(4, 1));
      model.stat_resets++;

      // Write in the first cycle after reset
      model.plan_force_write = 1'b1;
      run_cycle();
      if (model.stat_writes == 0) model.fail("no write after reset");
    end
    run_random(2000);
    model.require(model.stat_resets, "reset");
    model.require_common();
    if (IsMem) model.require_loads();
  endtask

  // Select cycles of one micro-op from the log
  function automatic string select_cycles(grt_rob_t rob, int from, ref int cycles[$]);
    string text = "";
    cycles.delete();
    foreach (select_log_rob[n]) begin
      if (select_log_rob[n] == rob && select_log_cycle[n] >= from) begin
        cycles.push_back(select_log_cycle[n]);
        text = {text, $sformatf(" %0d", select_log_cycle[n] - from)};
      end
    end
    return text;
  endfunction

  // Check the replay timing of the specification with one load and a dependent store
  // The load hits, misses or retries on its first select and hits on its replay. A dependent
  // must be selected four cycles after the load, a retried load six cycles after its select, and
  // a missed load at the later of six cycles after its select and one cycle after its fill.
  task automatic test_load_timing();
    model.knob_write_pct = 0;
    model.knob_bcast_pct = 0;
    model.knob_squash_permil = 0;
    model.knob_ext_load_pct = 0;
    model.knob_class_pct = 100;
    model.knob_fill_pct = 0;
    model.knob_stray_pct = 0;
    for (int round = 0; round < 63; round++) begin
      int kind = round % 3;
      int delay = (round / 3) % 7;
      grt_entry_t load;
      grt_entry_t store;
      grt_rob_t load_rob;
      grt_rob_t store_rob;
      int load_cycles[$];
      int store_cycles[$];
      int expect_load[$];
      int expect_store[$];
      int first;
      int replay;
      string load_text;
      string store_text;

      // Start from an empty queue
      while (model.entries.size() > 0) run_cycle();
      select_log_rob.delete();
      select_log_cycle.delete();

      // Write the load and its dependent store in one cycle
      load = '0;
      load.op_class = GRT_CLASS_LOAD;
      load.dest = '{valid: 1'b1, domain: GRT_SCHED_INT, tag: grt_sched_tag_t'(100 + round % 50)};
      load.src[0] = '{valid: 1'b1, domain: GRT_SCHED_INT, tag: 8'd1, ready: 1'b1, spec: '0};
      store = '0;
      store.op_class = GRT_CLASS_STORE;
      store.src[0] = '{
          valid: 1'b1,
          domain: GRT_SCHED_INT,
          tag: load.dest.tag,
          ready: 1'b0,
          spec: '0
      };
      load_rob = model.next_rob;
      model.plan_uops = '{load, store};
      model.knob_hit_pct = (kind == 0) ? 100 : 0;
      model.knob_miss_pct = (kind == 1) ? 100 : 0;
      model.forced_fill_id = 5;
      run_cycle();
      store_rob = model.entries[model.entries.size()-1].rob;

      // Place the fill once the select cycle is known
      while (select_log_rob.size() == 0) run_cycle();
      first = select_log_cycle[0];
      model.forced_fill_cycle = (kind == 1) ? first + 4 + delay : -1;
      while (model.cycle <= first + 5) run_cycle();
      model.knob_hit_pct = 100;
      repeat (20) run_cycle();

      // Compare with the specified cycles
      replay = (kind == 1) ? ((first + 6 > first + 4 + delay + 1) ? first + 6 : first + 4 + delay + 1) : first + 6;
      expect_load = '{first};
      expect_store = '{first + 4};
      if (kind != 0) begin
        expect_load.push_back(replay);
        expect_store.push_back(replay + 4);
      end
      load_text  = select_cycles(load_rob, first, load_cycles);
      store_text = select_cycles(store_rob, first, store_cycles);
      if (load_cycles != expect_load || store_cycles != expect_store) begin
        model.fail($sformatf(
                   "round %0d kind %0d fill delay %0d: load selected at%s, store at%s (cycles after the first select)",
                   round,
                   kind,
                   delay,
                   load_text,
                   store_text
                   ));
      end
      if (model.entries.size() != 0)
        model.fail($sformatf("round %0d: queue not empty after the round", round));
      model.forced_fill_id = -1;
      model.forced_fill_cycle = -1;
      model.stat_timing_rounds++;
      $display("[%s] round %0d kind %0d fill delay %0d: load at%s, store at%s", model.test_name,
               round, kind, delay, load_text, store_text);
    end
    model.require(model.stat_timing_rounds, "timing round");
  endtask

  initial begin
    model = new();
    if (!$value$plusargs("test=%s", model.test_name)) model.test_name = "random";
    if (!$value$plusargs("seed=%d", model.seed)) model.seed = 1;
    model.trace = $test$plusargs("trace");
    void'($urandom(model.seed));
    $display("[%s] seed %0d port %0d", model.test_name, model.seed, QueuePort);

    model.cycle = 0;
    model.reset();
    apply_reset(3);

    case (model.test_name)
      "random": begin
        if (IsMem || IsFp || IsVec || IsVecMem) model.fail("random runs on an ALU queue build");
        test_random(80000);
      end
      "random_vec": begin
        if (!IsVec) model.fail("random_vec runs on a vector queue build");
        test_random(80000);
      end
      "random_vmem": begin
        if (!IsVecMem) model.fail("random_vmem runs on a vector memory queue build");
        test_random(80000);
      end
      "random_mem": begin
        if (!IsMem) model.fail("random_mem runs on a memory queue build");
        test_random(80000);
      end
      "random_fp": begin
        if (!IsFp) model.fail("random_fp runs on an FP queue build");
        test_random(80000);
      end
      "reset": test_reset();
      "load_timing": begin
        if (!IsMem) model.fail("load_timing runs on a memory queue build");
        test_load_timing();
      end
      default: model.fail("unknown test");
    endcase

    model.report("done");
    $display("PASS %s seed %0d", model.test_name, model.seed);
    $finish;
  end

  // Stop a hung run
  initial begin
    #(64'd100_000_000);
    $fatal(1, "FAIL timeout");
  end

endmodule
