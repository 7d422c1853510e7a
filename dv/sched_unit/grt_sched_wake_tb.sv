// Wakeup and load shadow unit testbench

module grt_sched_wake_tb
  import grt_sched_pkg::*;
;

  localparam int ClockPeriod = 10;
  localparam int RandomCycles = 40000;
  localparam int RobSpace = 512;
  localparam int RobWindow = 96;
  localparam int NoticeLead = 3;
  localparam int LoadLatency = 4;
  localparam int StatusCycle = 4;
  localparam int MaskCycle = 5;
  localparam int Delay = 3;

  // Result waiting for its broadcast cycle
  typedef struct {
    int             cycle;
    int             domain;
    int             wb;
    grt_sched_tag_t tag;
    grt_rob_t       rob;
    grt_spec_t      spec;
  } result_t;

  // Divide between its select and its notice
  typedef struct {
    bit              valid;
    int              cycle;
    grt_sched_dest_t dest;
    grt_rob_t        rob;
    grt_spec_t       spec;
  } divide_t;

`ifdef GRT_VECTOR
  localparam int VecPort = 8;
  localparam int VecMemPort = 9;
  localparam int VecDomain = 2;
  localparam int VecLoadWb = 2;
`endif

  // Load between its select and its mask cycle
  typedef struct {
    int             cycle;
    int             port;
    int             slot;
    grt_rob_t       rob;
    grt_spec_t      spec;
    bit             live;
    bit             squashed;
    bit             accepted;
    grt_load_kind_e kind;
    grt_fill_id_t   fill_id;
    bit             filled_early;
  } load_t;

  // Reference model and stimulus planner, written from the timing rules
  class wake_model;

    string                               test_name;
    int                                  seed;
    int                                  cycle;
    int                                  reset_cycle;
    bit                                  in_reset;

    // State as the rules describe it
    result_t                             pending                [          $];
    result_t                             delayed                [          $];
    divide_t                             divider                [NumDividers];
    divide_t                             vector_loads           [          $];
    load_t                               loads                  [          $];
    bit                                  reserved               [ NumDomains] [WbPorts][int];
    int                                  rob_tail;

    // Masks of this cycle
    grt_spec_t                           cancel;
    grt_spec_t                           confirm;

    // Stimulus of this cycle
    grt_select_t      [    NumPorts-1:0] plan_select;
    grt_rob_ref_t     [ NumDividers-1:0] plan_notice;
    grt_load_status_t [NumLoadPorts-1:0] plan_status;
    grt_fill_t        [   FillPorts-1:0] plan_fill;
    grt_squash_t                         plan_squash;
    grt_rob_ref_t                        plan_vector_notice;

    // Traffic knobs
    int                                  knob_select_pct;
    int                                  knob_dest_pct;
    int                                  knob_spec_pct;
    int                                  knob_divide_pct;
    int                                  knob_load_pct;
    int                                  knob_notice_pct;
    int                                  knob_notice_min;
    int                                  knob_junk_notice_pct;
    int                                  knob_hit_pct;
    int                                  knob_miss_pct;
    int                                  knob_fill_pct;
    int                                  knob_redirect_permil;
    int                                  knob_flush_permil;
    int                                  knob_aim_pct;
    int                                  knob_stale_status_pct;

    // Coverage counters
    int                                  stat_single;
    int                                  stat_timed;
    int                                  stat_load_bcast;
    int                                  stat_notice_bcast;
    int                                  stat_wakeups;
    int                                  stat_blocked_alu;
    int                                  stat_blocked_f2i;
    int                                  stat_blocked_f2f;
    int                                  stat_divider_busy;
    int                                  stat_notices;
    int                                  stat_notice_ignored;
    int                                  stat_notice_dropped;
    int                                  stat_divide_cancelled;
    int                                  stat_divide_squashed;
    int                                  stat_hits;
    int                                  stat_misses;
    int                                  stat_retries;
    int                                  stat_status_ignored;
    int                                  stat_status_race;
    int                                  stat_load_cancelled;
    int                                  stat_filled_early;
    int                                  stat_filled_late;
    int                                  stat_delay_cancelled;
    int                                  stat_delay_squashed    [      Delay];
    int                                  stat_flush_survivor;
    int                                  stat_flush_exact;
    int                                  stat_both_squash;
    int                                  stat_pending_cancelled;
    int                                  stat_pending_squashed;
    int                                  stat_resets;
    int                                  stat_reset_access;
    int                                  stat_vector_notices;
    int                                  stat_vector_notice_dropped;
    int                                  stat_vector_loads_full;
    int                                  stat_vector_load_cancelled;
    int                                  stat_vector_load_squashed;
    int                                  stat_blocked_v2s;
    int                                  stat_v2s_fp;

    function void fail(string message);
      $fatal(1, "FAIL %s seed %0d cycle %0d: %s", test_name, seed, cycle, message);
    endfunction

    // -------------------------------------------------------------------------
    // Tables of the timing rules

    function bit takes(int port, grt_sched_class_e op_class);
      case (op_class)
        GRT_CLASS_ALU:    return port <= 3;
        GRT_CLASS_BRANCH: return port <= 1;
        GRT_CLASS_MUL:    return port == 2;
        GRT_CLASS_DIV:    return port == 3;
        GRT_CLASS_I2F:    return port == 3;
        GRT_CLASS_LOAD:   return port == 4 || port == 5;
        GRT_CLASS_STORE:  return port == 4 || port == 5;
        GRT_CLASS_FMA:    return port == 6 || port == 7;
        GRT_CLASS_F2I:    return port == 6;
        GRT_CLASS_F2F:    return port == 7;
        GRT_CLASS_FDIV:   return port == 7;
`ifdef GRT_VECTOR
        GRT_CLASS_VALU, GRT_CLASS_VFMA, GRT_CLASS_V2S: return port == VecPort;
        GRT_CLASS_VLOAD, GRT_CLASS_VSTORE: return port == VecMemPort;
`endif
        default:          return 1'b0;
      endcase
    endfunction

    function int latency(grt_sched_class_e op_class);
      case (op_class)
        GRT_CLASS_ALU, GRT_CLASS_BRANCH: return 1;
        GRT_CLASS_MUL: return 3;
        GRT_CLASS_I2F, GRT_CLASS_F2I, GRT_CLASS_F2F: return 2;
        GRT_CLASS_LOAD, GRT_CLASS_FMA: return 4;
`ifdef GRT_VECTOR
        GRT_CLASS_VALU: return 2;
        GRT_CLASS_V2S: return 3;
        GRT_CLASS_VFMA: return 4;
`endif
        default: return 0;
      endcase
    endfunction

    // Writeback port of a result, domain -1 for none
    function void route(int port, grt_sched_class_e op_class, grt_sched_domain_e dest_domain,
                        output int domain, output int wb);
      domain = -1;
      wb = -1;
      case (op_class)
        GRT_CLASS_ALU, GRT_CLASS_BRANCH: begin
          domain = 0;
          wb = port;
        end
        GRT_CLASS_MUL: begin
          domain = 0;
          wb = 2;
        end
        GRT_CLASS_DIV, GRT_CLASS_F2I: begin
          domain = 0;
          wb = 3;
        end
        GRT_CLASS_I2F: begin
          domain = 1;
          wb = 4;
        end
        GRT_CLASS_LOAD: begin
          if (dest_domain == GRT_SCHED_INT) begin
            domain = 0;
            wb = 4 + port - 4;
          end else if (dest_domain == GRT_SCHED_FP) begin
            domain = 1;
            wb = 2 + port - 4;
          end
        end
        GRT_CLASS_FMA: begin
          domain = 1;
          wb = port - 6;
        end
        GRT_CLASS_F2F: begin
          domain = 1;
          wb = 1;
        end
        GRT_CLASS_FDIV: begin
          domain = 1;
          wb = 5;
        end
`ifdef GRT_VECTOR
        GRT_CLASS_VALU: begin
          domain = VecDomain;
          wb = 0;
        end
        GRT_CLASS_VFMA: begin
          domain = VecDomain;
          wb = 1;
        end
        GRT_CLASS_V2S: begin
          domain = (dest_domain == GRT_SCHED_FP) ? 1 : 0;
          wb = 0;
        end
        GRT_CLASS_VLOAD: begin
          domain = VecDomain;
          wb = VecLoadWb;
        end
`endif
        default: ;
      endcase
    endfunction

    function grt_sched_domain_e dest_domain_of(grt_sched_class_e op_class);
      case (op_class)
        GRT_CLASS_I2F, GRT_CLASS_FMA, GRT_CLASS_F2F, GRT_CLASS_FDIV: return GRT_SCHED_FP;
        GRT_CLASS_LOAD: return 1'($urandom_range(1, 0)) ? GRT_SCHED_FP : GRT_SCHED_INT;
`ifdef GRT_VECTOR
        GRT_CLASS_VALU, GRT_CLASS_VFMA, GRT_CLASS_VLOAD: return GRT_SCHED_VEC;
        GRT_CLASS_V2S: return 1'($urandom_range(1, 0)) ? GRT_SCHED_FP : GRT_SCHED_INT;
`endif
        default: return GRT_SCHED_INT;
      endcase
    endfunction

    // Reorder-buffer age with the lap bit
    function bit younger(grt_rob_t a, grt_rob_t b);
      if (a.lap == b.lap) return a.index > b.index;
      return a.index < b.index;
    endfunction

    function bit dropped(grt_rob_t rob, grt_squash_t squash);
      if (squash.redirect.valid && younger(rob, squash.redirect.rob)) return 1'b1;
      if (squash.flush.valid && (rob == squash.flush.rob || younger(rob, squash.flush.rob)))
        return 1'b1;
      return 1'b0;
    endfunction

    function grt_rob_t rob_at(int value);
      return grt_rob_t'(((value % RobSpace) + RobSpace) % RobSpace);
    endfunction

    function int slot_of(int at);
      return (at - reset_cycle) % ShadowSlots;
    endfunction

    function int spec_bit(int port, int slot);
      return port * ShadowSlots + slot;
    endfunction

    // -------------------------------------------------------------------------
    // Model state

    function void reset();
      pending.delete();
      delayed.delete();
      loads.delete();
      foreach (divider[i]) divider[i] = '{valid: 1'b0, cycle: 0, dest: '0, rob: '0, spec: '0};
      vector_loads.delete();
      foreach (reserved[d, w]) reserved[d][w].delete();
      reset_cycle = cycle;
      rob_tail = $urandom_range(RobSpace - 1, 0);
      cancel = '0;
      confirm = '0;
      plan_quiet();
    endfunction

    // Masks of this cycle from the statuses of the last
    function void begin_cycle();
      cancel  = '0;
      confirm = '0;
      foreach (loads[i]) begin
        if (loads[i].accepted && loads[i].cycle + MaskCycle == cycle) begin
          if (loads[i].kind == GRT_LOAD_HIT) confirm[spec_bit(loads[i].port, loads[i].slot)] = 1'b1;
          else cancel[spec_bit(loads[i].port, loads[i].slot)] = 1'b1;
        end
      end
    endfunction

    function bit killed(grt_spec_t spec, grt_rob_t rob);
      return (spec & cancel) != '0 || dropped(rob, plan_squash);
    endfunction

    function bit class_ready(int port, grt_sched_class_e op_class);
      int domain;
      int wb;
      if (op_class == GRT_CLASS_DIV) return !divider[0].valid;
      if (op_class == GRT_CLASS_FDIV) return !divider[1].valid;
      if (op_class inside {GRT_CLASS_LOAD, GRT_CLASS_STORE}) return 1'b1;
`ifdef GRT_VECTOR
      // V2S needs its slot free on both of its writeback ports, and VLOAD a free record
      if (op_class == GRT_CLASS_VSTORE) return 1'b1;
      if (op_class == GRT_CLASS_VLOAD) return vector_loads.size() < VecLoadRecords;
      if (op_class == GRT_CLASS_V2S) begin
        return !reserved[0][0].exists(cycle + 3) && !reserved[1][0].exists(cycle + 3);
      end
`endif
      route(port, op_class, GRT_SCHED_INT, domain, wb);
      return !reserved[domain][wb].exists(cycle + latency(op_class));
    endfunction

    // Bus of this cycle
    function grt_bcast_t expect_bus(int domain, int wb);
      grt_bcast_t bus = '0;
      int found = 0;
      foreach (plan_select[p]) begin
        int d;
        int w;
        if (!plan_select[p].valid || !plan_select[p].dest.valid || latency(
                plan_select[p].op_class
            ) != 1)
          continue;
        route(p, plan_select[p].op_class, plan_select[p].dest.domain, d, w);
        if (d == domain && w == wb) begin
          bus = '{
              valid: 1'b1,
              tag: plan_select[p].dest.tag,
              spec: plan_select[p].spec,
              rob: plan_select[p].rob
          };
          found++;
        end
      end
      foreach (pending[i]) begin
        if (pending[i].cycle == cycle && pending[i].domain == domain && pending[i].wb == wb) begin
          bus = '{valid: 1'b1, tag: pending[i].tag, spec: pending[i].spec, rob: pending[i].rob};
          found++;
        end
      end
      if (found > 1)
        fail($sformatf("model puts %0d broadcasts on domain %0d bus %0d", found, domain, wb));
      return bus;
    endfunction

    function grt_bcast_t expect_delay(int stage, int domain, int wb);
      foreach (delayed[i]) begin
        if (delayed[i].cycle == cycle - 1 - stage && delayed[i].domain == domain && delayed[i].wb == wb) begin
          return
          '{valid: 1'b1, tag: delayed[i].tag, spec: delayed[i].spec, rob: delayed[i].rob}
          ;
        end
      end
      return '0;
    endfunction

    function grt_load_result_t expect_result(int port);
      foreach (loads[i]) begin
        if (loads[i].port == port && loads[i].accepted && loads[i].cycle + MaskCycle == cycle) begin
          return
          '{
              valid: 1'b1,
              slot: grt_shadow_slot_t'(loads[i].slot),
              kind: loads[i].kind,
              fill_id: loads[i].fill_id,
              filled:
              loads[i].kind
              ==
              GRT_LOAD_MISS
              && (
              loads[i].filled_early || fill_now(loads[i].fill_id)
              )
          }
          ;
        end
      end
      return '0;
    endfunction

    function bit fill_now(grt_fill_id_t fill_id);
      foreach (plan_fill[f]) begin
        if (plan_fill[f].valid && plan_fill[f].fill_id == fill_id) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void reserve(int domain, int wb, int at, string what);
      if (domain < 0) return;
      if (reserved[domain][wb].exists(at)) begin
        fail($sformatf(
             "%s lands on domain %0d writeback port %0d in cycle %0d, which is taken",
             what,
             domain,
             wb,
             at
             ));
      end
      reserved[domain][wb][at] = 1'b1;
    endfunction

    // Apply the cycle that ended at the last edge
    function void update();
      result_t kept[$];
      load_t kept_loads[$];
      divide_t kept_vector_loads[$];

      if (plan_squash.redirect.valid && plan_squash.flush.valid) stat_both_squash++;

      // Age the delay line, then add this cycle's broadcasts
      foreach (delayed[i]) begin
        if (delayed[i].cycle + Delay <= cycle) begin
          continue;
        end
        if ((delayed[i].spec & cancel) != '0) begin
          stat_delay_cancelled++;
          continue;
        end
        if (dropped(delayed[i].rob, plan_squash)) begin
          stat_delay_squashed[cycle-delayed[i].cycle-1]++;
          continue;
        end
        if (plan_squash.flush.valid && !plan_squash.redirect.valid) begin
          stat_flush_survivor++;
        end
        delayed[i].spec &= ~confirm;
        kept.push_back(delayed[i]);
      end
      for (int d = 0; d < NumDomains; d++) begin
        for (int w = 0; w < WbPorts; w++) begin
          grt_bcast_t bus = expect_bus(d, w);
          if (bus.valid && !killed(bus.spec, bus.rob)) begin
            kept.push_back('{cycle: cycle, domain: d, wb: w, tag: bus.tag, rob: bus.rob,
                           spec: bus.spec & ~confirm});
          end
        end
      end
      delayed = kept;
      kept.delete();

      // Age the pending results, dropping those that broadcast now
      foreach (pending[i]) begin
        if (pending[i].cycle <= cycle) continue;
        if ((pending[i].spec & cancel) != '0) begin
          stat_pending_cancelled++;
          continue;
        end
        if (dropped(pending[i].rob, plan_squash)) begin
          stat_pending_squashed++;
          continue;
        end
        pending[i].spec &= ~confirm;
        kept.push_back(pending[i]);
      end
      pending = kept;

      // Take notices, then age the divider records
      foreach (divider[i]) begin
        if (!divider[i].valid) begin
          if (plan_notice[i].valid) stat_notice_ignored++;
          continue;
        end
        if (plan_notice[i].valid && plan_notice[i].rob == divider[i].rob) begin
          int domain;
          int wb;
          stat_notices++;
          route(i == 0 ? 3 : 7, i == 0 ? GRT_CLASS_DIV : GRT_CLASS_FDIV, GRT_SCHED_INT, domain, wb);
          reserve(domain, wb, cycle + NoticeLead, "notice");
          if (divider[i].dest.valid) begin
            if (killed(divider[i].spec, divider[i].rob)) begin
              stat_notice_dropped++;
            end else begin
              pending.push_back('{cycle: cycle + NoticeLead - 1, domain: domain, wb: wb,
                                tag: divider[i].dest.tag, rob: divider[i].rob,
                                spec: divider[i].spec & ~confirm});
              stat_notice_bcast++;
            end
          end
          divider[i].valid = 1'b0;
          continue;
        end
        if (plan_notice[i].valid) stat_notice_ignored++;
        if ((divider[i].spec & cancel) != '0) begin
          stat_divide_cancelled++;
          divider[i].valid = 1'b0;
        end else if (dropped(divider[i].rob, plan_squash)) begin
          stat_divide_squashed++;
          divider[i].valid = 1'b0;
        end
        divider[i].spec &= ~confirm;
      end

`ifdef GRT_VECTOR
      // Take the vector-load notice, then age the records
      foreach (vector_loads[i]) begin
        if (plan_vector_notice.valid && plan_vector_notice.rob == vector_loads[i].rob) begin
          stat_vector_notices++;
          reserve(VecDomain, VecLoadWb, cycle + NoticeLead, "vector-load notice");
          if (vector_loads[i].dest.valid) begin
            if (killed(vector_loads[i].spec, vector_loads[i].rob)) begin
              stat_vector_notice_dropped++;
            end else begin
              pending.push_back('{cycle: cycle + NoticeLead - 1, domain: VecDomain, wb: VecLoadWb,
                                tag: vector_loads[i].dest.tag, rob: vector_loads[i].rob,
                                spec: vector_loads[i].spec & ~confirm});
              stat_notice_bcast++;
            end
          end
          vector_loads[i].valid = 1'b0;
        end else if ((vector_loads[i].spec & cancel) != '0) begin
          stat_vector_load_cancelled++;
          vector_loads[i].valid = 1'b0;
        end else if (dropped(vector_loads[i].rob, plan_squash)) begin
          stat_vector_load_squashed++;
          vector_loads[i].valid = 1'b0;
        end
        vector_loads[i].spec &= ~confirm;
      end
      foreach (vector_loads[i]) if (vector_loads[i].valid) kept_vector_loads.push_back(vector_loads[i]);
      vector_loads = kept_vector_loads;
`endif

      // Age the load records and take the statuses
      foreach (loads[i]) begin
        if (loads[i].cycle + MaskCycle == cycle && loads[i].accepted && loads[i].kind == GRT_LOAD_MISS
            && !loads[i].filled_early && fill_now(
                loads[i].fill_id
            )) begin
          stat_filled_late++;
        end
        if (loads[i].cycle + MaskCycle <= cycle) continue;
        if (loads[i].live && killed(loads[i].spec, loads[i].rob)) begin
          loads[i].live = 1'b0;
          loads[i].squashed = dropped(loads[i].rob, plan_squash);
          if (!loads[i].squashed) stat_load_cancelled++;
          if (loads[i].cycle + StatusCycle == cycle && plan_status[loads[i].port].valid)
            stat_status_race++;
        end
        loads[i].spec &= ~confirm;
        if (loads[i].cycle + StatusCycle == cycle) begin
          grt_load_status_t status = plan_status[loads[i].port];
          if (status.valid && loads[i].live) begin
            loads[i].accepted = 1'b1;
            loads[i].kind = status.kind;
            loads[i].fill_id = status.fill_id;
            loads[i].filled_early = status.kind == GRT_LOAD_MISS && fill_now(status.fill_id);
            case (status.kind)
              GRT_LOAD_HIT:  stat_hits++;
              GRT_LOAD_MISS: stat_misses++;
              default:       stat_retries++;
            endcase
            if (loads[i].filled_early) stat_filled_early++;
          end else if (status.valid) begin
            stat_status_ignored++;
          end
        end
        kept_loads.push_back(loads[i]);
      end
      loads = kept_loads;

      // Take this cycle's selects
      foreach (plan_select[p]) begin
        grt_select_t select = plan_select[p];
        int domain;
        int wb;
        int lat;
        if (!select.valid) continue;
        lat = latency(select.op_class);
        route(p, select.op_class, select.dest.domain, domain, wb);
`ifdef GRT_VECTOR
        // A V2S result without a destination still takes its integer slot
        if (select.op_class == GRT_CLASS_V2S) begin
          route(p, select.op_class, select.dest.valid ? select.dest.domain : GRT_SCHED_INT, domain,
                wb);
          if (domain == 1) stat_v2s_fp++;
        end
        if (select.op_class == GRT_CLASS_VLOAD) begin
          if (vector_loads.size() >= VecLoadRecords)
            fail("vector load selected while every record is held");
          if (!dropped(select.rob, plan_squash)) begin
            vector_loads.push_back('{
                valid: 1'b1,
                cycle: cycle,
                dest: select.dest,
                rob: select.rob,
                spec: select.spec
            });
          end
        end
`endif
        if (lat > 0) reserve(domain, wb, cycle + lat, $sformatf("select on port %0d", p));
        if (select.op_class inside {GRT_CLASS_DIV, GRT_CLASS_FDIV}) begin
          int i = select.op_class == GRT_CLASS_DIV ? 0 : 1;
          if (divider[i].valid)
            fail($sformatf("divide selected on port %0d while its divider is busy", p));
          if (!dropped(select.rob, plan_squash)) begin
            divider[i] = '{
                valid: 1'b1,
                cycle: cycle,
                dest: select.dest,
                rob: select.rob,
                spec: select.spec
            };
          end
        end
        if (select.op_class == GRT_CLASS_LOAD) begin
          int port = p - 4;
          int slot = slot_of(cycle);
          grt_spec_t own = '0;
          own[spec_bit(port, slot)] = 1'b1;
          loads.push_back('{cycle: cycle, port: port, slot: slot, rob: select.rob,
                          spec: select.spec, live: !dropped(select.rob, plan_squash),
                          squashed: dropped(select.rob, plan_squash), accepted: 1'b0,
                          kind: GRT_LOAD_HIT, fill_id: '0, filled_early: 1'b0});
          select.spec |= own;
        end
        if (lat > 1 && select.dest.valid && !dropped(select.rob, plan_squash)) begin
          pending.push_back('{cycle: cycle + lat - 1, domain: domain, wb: wb,
                            tag: select.dest.tag, rob: select.rob, spec: select.spec & ~confirm
                            });
        end
      end

      // Forget past reservations
      foreach (reserved[d, w]) begin
        int at[$];
        foreach (reserved[d][w][c]) if (c <= cycle) at.push_back(c);
        foreach (at[i]) reserved[d][w].delete(at[i]);
      end

      // Move the reorder window
      if (plan_squash.flush.valid) rob_tail = int'(plan_squash.flush.rob);
      if (plan_squash.redirect.valid && !(plan_squash.flush.valid && younger(
              plan_squash.redirect.rob, plan_squash.flush.rob
          ))) begin
        rob_tail = int'(plan_squash.redirect.rob) + 1;
      end
      rob_tail = (rob_tail + $urandom_range(3, 0)) % RobSpace;

      cycle++;
    endfunction

    // -------------------------------------------------------------------------
    // Stimulus

    function void plan_quiet();
      plan_select = '0;
      plan_notice = '0;
      plan_status = '0;
      plan_fill   = '0;
      plan_squash = '0;
      plan_vector_notice = '0;
      foreach (plan_select[p]) begin
        plan_select[p].rob = grt_rob_t'($urandom);
        plan_select[p].dest.tag = grt_sched_tag_t'($urandom);
      end
    endfunction

    // Junk on every input, as during reset
    function void plan_junk();
      plan_select = $bits(
          plan_select
      )'({
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      });
      plan_notice = $bits(plan_notice)'($urandom);
      plan_status = $bits(plan_status)'($urandom);
      plan_fill = $bits(plan_fill)'($urandom);
      plan_squash = $bits(plan_squash)'($urandom);
      plan_vector_notice = $bits(plan_vector_notice)'($urandom);
    endfunction

    function grt_rob_t recent_rob();
      return rob_at(rob_tail - $urandom_range(RobWindow, 1));
    endfunction

    // A reorder-buffer index that something in flight holds, to aim squashes at
    function grt_rob_t aimed_rob();
      grt_rob_t held[$];
      foreach (pending[i]) held.push_back(pending[i].rob);
      foreach (delayed[i]) held.push_back(delayed[i].rob);
      foreach (divider[i]) if (divider[i].valid) held.push_back(divider[i].rob);
      foreach (loads[i]) if (loads[i].live) held.push_back(loads[i].rob);
      foreach (vector_loads[i]) held.push_back(vector_loads[i].rob);
      if (held.size() == 0) return recent_rob();
      return rob_at(int'(held[$urandom_range(held.size()-1, 0)]) - $urandom_range(1, 0));
    endfunction

    function void plan_squashes();
      if ($urandom_range(999, 0) < knob_redirect_permil) begin
        plan_squash.redirect = '{
            valid: 1'b1,
            rob: ($urandom_range(99, 0) < knob_aim_pct) ? aimed_rob() : recent_rob()
        };
      end
      if ($urandom_range(999, 0) < knob_flush_permil) begin
        plan_squash.flush = '{
            valid: 1'b1,
            rob: ($urandom_range(99, 0) < knob_aim_pct) ? aimed_rob() : recent_rob()
        };
      end
      if (plan_squash.flush.valid) begin
        foreach (delayed[i]) if (delayed[i].rob == plan_squash.flush.rob) stat_flush_exact++;
      end
    endfunction

    // Bits of loads whose status is due now, which a select of this cycle may hold
    // A load dropped in this cycle takes its dependents with it, so none is named.
    function grt_spec_t random_spec();
      grt_spec_t spec = '0;
      foreach (loads[i]) begin
        if (loads[i].live && !killed(
                loads[i].spec, loads[i].rob
            ) && loads[i].cycle + StatusCycle == cycle && $urandom_range(
                99, 0
            ) < knob_spec_pct) begin
          spec[spec_bit(loads[i].port, loads[i].slot)] = 1'b1;
        end
      end
      return spec;
    endfunction

    function grt_sched_class_e pick_class(int port);
      grt_sched_class_e choices[$];
      for (int c = 0; c < NumClasses; c++) begin
        grt_sched_class_e op_class = grt_sched_class_e'(c);
        int weight;
        if (!takes(port, op_class)) continue;
        if (!class_ready(port, op_class)) begin
          if (op_class inside {GRT_CLASS_DIV, GRT_CLASS_FDIV}) stat_divider_busy++;
          else if (op_class == GRT_CLASS_ALU) stat_blocked_alu++;
          else if (op_class == GRT_CLASS_F2I) stat_blocked_f2i++;
          else if (op_class == GRT_CLASS_F2F) stat_blocked_f2f++;
`ifdef GRT_VECTOR
          else if (op_class == GRT_CLASS_V2S) stat_blocked_v2s++;
          else if (op_class == GRT_CLASS_VLOAD) stat_vector_loads_full++;
`endif
          continue;
        end
        weight = 10;
        if (op_class inside {GRT_CLASS_DIV, GRT_CLASS_FDIV}) weight = knob_divide_pct;
        if (op_class == GRT_CLASS_LOAD) weight = knob_load_pct;
`ifdef GRT_VECTOR
        if (op_class == GRT_CLASS_VLOAD) weight = 3 * knob_load_pct;
`endif
        repeat (weight) choices.push_back(op_class);
      end
      if (choices.size() == 0) return GRT_CLASS_STORE;
      return choices[$urandom_range(choices.size()-1, 0)];
    endfunction

    function void plan_selects(int select_pct);
      foreach (plan_select[p]) begin
        grt_sched_class_e op_class;
        if ($urandom_range(99, 0) >= select_pct) continue;
        op_class = pick_class(p);
        if (!takes(p, op_class)) continue;
        plan_select[p].valid = 1'b1;
        plan_select[p].op_class = op_class;
        plan_select[p].rob = recent_rob();
`ifdef GRT_VECTOR
        // Keep the index of a vector load apart from those in flight, as the reorder buffer does
        while (op_class == GRT_CLASS_VLOAD && vector_load_held(plan_select[p].rob)) begin
          plan_select[p].rob = recent_rob();
        end
`endif
        plan_select[p].spec = random_spec();
        plan_select[p].dest.tag = grt_sched_tag_t'($urandom);
        plan_select[p].dest.valid = op_class != GRT_CLASS_STORE &&
            $urandom_range(99, 0) < knob_dest_pct;
        if (plan_select[p].dest.valid) plan_select[p].dest.domain = dest_domain_of(op_class);
        else plan_select[p].dest.domain = grt_sched_domain_e'($urandom_range(3, 0));
      end
    endfunction

    function void plan_notices();
      foreach (plan_notice[i]) begin
        if (divider[i].valid && cycle - divider[i].cycle >= knob_notice_min && $urandom_range(
                99, 0
            ) < knob_notice_pct) begin
          plan_notice[i] = '{valid: 1'b1, rob: divider[i].rob};
        end else if ($urandom_range(99, 0) < knob_junk_notice_pct) begin
          grt_rob_t rob = recent_rob();
          if (!(divider[i].valid && rob == divider[i].rob))
            plan_notice[i] = '{valid: 1'b1, rob: rob};
        end
      end
    endfunction

`ifdef GRT_VECTOR
    function bit vector_load_held(grt_rob_t rob);
      foreach (vector_loads[i]) if (vector_loads[i].rob == rob) return 1'b1;
      return 1'b0;
    endfunction

    // Notice of one vector load two or more cycles after its select, or of none in flight
    function void plan_vector_notices();
      int ready[$];
      foreach (vector_loads[i]) begin
        if (cycle - vector_loads[i].cycle >= knob_notice_min) ready.push_back(i);
      end
      if (ready.size() > 0 && $urandom_range(99, 0) < knob_notice_pct) begin
        plan_vector_notice = '{
            valid: 1'b1,
            rob: vector_loads[ready[$urandom_range(ready.size()-1, 0)]].rob
        };
      end else if ($urandom_range(99, 0) < knob_junk_notice_pct) begin
        grt_rob_t rob = recent_rob();
        if (!vector_load_held(rob)) plan_vector_notice = '{valid: 1'b1, rob: rob};
      end
    endfunction
`endif

    // Statuses for the loads of four cycles ago, as the load pipe sends them
    function void plan_statuses();
      foreach (loads[i]) begin
        if (loads[i].cycle + StatusCycle == cycle) begin
          bit send;
          int roll = $urandom_range(99, 0);
          grt_load_status_t status;
          if (loads[i].live && !killed(loads[i].spec, loads[i].rob)) send = 1'b1;
          else if (loads[i].live) send = 1'($urandom_range(1, 0));
          else send = loads[i].squashed && $urandom_range(99, 0) < knob_stale_status_pct;
          if (!send) continue;
          status.valid = 1'b1;
          status.kind = roll < knob_hit_pct ? GRT_LOAD_HIT :
              roll < knob_hit_pct + knob_miss_pct ? GRT_LOAD_MISS : GRT_LOAD_RETRY;
          status.fill_id = grt_fill_id_t'($urandom);
          plan_status[loads[i].port] = status;
        end
      end
    endfunction

    // Fills, often of an identifier that a status names now or named in the last cycle
    function void plan_fills();
      grt_fill_id_t named[$];
      foreach (plan_status[p]) if (plan_status[p].valid) named.push_back(plan_status[p].fill_id);
      foreach (loads[i]) begin
        if (loads[i].accepted && loads[i].cycle + MaskCycle == cycle)
          named.push_back(loads[i].fill_id);
      end
      foreach (plan_fill[f]) begin
        if ($urandom_range(99, 0) < knob_fill_pct) begin
          plan_fill[f].valid = 1'b1;
          if (named.size() > 0 && 1'($urandom_range(1, 0)))
            plan_fill[f].fill_id = named[$urandom_range(named.size()-1, 0)];
          else plan_fill[f].fill_id = grt_fill_id_t'($urandom);
        end else begin
          plan_fill[f].fill_id = grt_fill_id_t'($urandom);
        end
      end
    endfunction

    function void plan_random();
      plan_quiet();
      plan_squashes();
      plan_statuses();
      plan_selects(knob_select_pct);
      plan_notices();
`ifdef GRT_VECTOR
      plan_vector_notices();
`endif
      plan_fills();
    endfunction

    // -------------------------------------------------------------------------
    // Knobs and reports

    function void knobs_default();
      knob_select_pct       = 60;
      knob_dest_pct         = 85;
      knob_spec_pct         = 40;
      knob_divide_pct       = 4;
      knob_load_pct         = 20;
      knob_notice_pct       = 15;
      knob_notice_min       = 2;
      knob_junk_notice_pct  = 3;
      knob_hit_pct          = 60;
      knob_miss_pct         = 25;
      knob_fill_pct         = 30;
      knob_redirect_permil  = 20;
      knob_flush_permil     = 10;
      knob_aim_pct          = 50;
      knob_stale_status_pct = 30;
    endfunction

    function void knobs_phase();
      knob_select_pct      = $urandom_range(100, 20);
      knob_dest_pct        = $urandom_range(100, 50);
      knob_spec_pct        = $urandom_range(90, 0);
      knob_load_pct        = $urandom_range(40, 2);
      knob_notice_pct      = $urandom_range(60, 5);
      knob_hit_pct         = $urandom_range(90, 10);
      knob_miss_pct        = $urandom_range(100 - knob_hit_pct, 0);
      knob_fill_pct        = $urandom_range(80, 0);
      knob_redirect_permil = $urandom_range(60, 0);
      knob_flush_permil    = $urandom_range(30, 0);
    endfunction

    function void report(string phase);
      $display("[%s] %s cycle %0d broadcasts %0d single %0d timed %0d load %0d notice, wakeups %0d",
               test_name, phase, cycle, stat_single, stat_timed, stat_load_bcast,
               stat_notice_bcast, stat_wakeups);
      $display(
          "[%s] %s blocked alu %0d f2i %0d f2f %0d divider busy %0d notices %0d ignored %0d dropped %0d divides cancelled %0d squashed %0d",
          test_name, phase, stat_blocked_alu, stat_blocked_f2i, stat_blocked_f2f,
          stat_divider_busy, stat_notices, stat_notice_ignored, stat_notice_dropped,
          stat_divide_cancelled, stat_divide_squashed);
      $display(
          "[%s] %s loads hit %0d miss %0d retry %0d ignored %0d (status cycle %0d) cancelled %0d filled early %0d late %0d",
          test_name, phase, stat_hits, stat_misses, stat_retries, stat_status_ignored,
          stat_status_race, stat_load_cancelled, stat_filled_early, stat_filled_late);
      $display(
          "[%s] %s delay cancelled %0d squashed %0d/%0d/%0d flush survivors %0d exact %0d both %0d pending cancelled %0d squashed %0d resets %0d",
          test_name, phase, stat_delay_cancelled, stat_delay_squashed[0], stat_delay_squashed[1],
          stat_delay_squashed[2], stat_flush_survivor, stat_flush_exact, stat_both_squash,
          stat_pending_cancelled, stat_pending_squashed, stat_resets);
    endfunction

    function void require(int value, string what);
      if (value == 0) fail($sformatf("no %s seen", what));
    endfunction

  endclass

  // Clock and reset
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #(ClockPeriod / 2) clk_i = ~clk_i;

  // Units under test, wired as in the top
  grt_select_t       [    NumPorts-1:0]                              iq_wake_select_sl;
  grt_select_t       [NumLoadPorts-1:0]                              iq_load_select_sl;
  grt_rob_ref_t      [ NumDividers-1:0]                              exec_sched_notice_ex;
  grt_load_status_t  [NumLoadPorts-1:0]                              load_sched_status_ls;
  grt_fill_t         [   FillPorts-1:0]                              mem_sched_fill_ls;
  grt_squash_t                                                       sched_all_squash_ex;
  grt_shadow_slot_t  [NumLoadPorts-1:0]                              load_all_slot_sl;
  grt_spec_t                                                         load_all_cancel_cm;
  grt_spec_t                                                         load_all_confirm_cm;
  grt_load_result_t  [NumLoadPorts-1:0]                              load_iq_result_cm;
  grt_bcast_t        [  NumDomains-1:0][   WbPorts-1:0]              wake_all_bcast_bc;
  grt_bcast_t        [ DelayStages-1:0][NumDomains-1:0][WbPorts-1:0] wake_dispatch_delay_dl;
  grt_class_mask_t   [    NumPorts-1:0]                              wake_iq_class_ready_sl;
  grt_sched_wakeup_t [  NumDomains-1:0][   WbPorts-1:0]              sched_rename_wakeup_dl;
`ifdef GRT_VECTOR
  grt_rob_ref_t                                                      vmem_sched_notice_ex;
`endif

  for (genvar l = 0; l < NumLoadPorts; l++) begin : g_load_select
    assign iq_load_select_sl[l] = iq_wake_select_sl[GRT_PORT_M0+l];
  end

  grt_sched_wake u_wake (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .iq_wake_select_sl     (iq_wake_select_sl),
      .load_wake_slot_sl     (load_all_slot_sl),
      .exec_wake_notice_ex   (exec_sched_notice_ex),
`ifdef GRT_VECTOR
      .vmem_wake_notice_ex   (vmem_sched_notice_ex),
`endif
      .load_wake_cancel_cm   (load_all_cancel_cm),
      .load_wake_confirm_cm  (load_all_confirm_cm),
      .sched_wake_squash_ex  (sched_all_squash_ex),
      .wake_all_bcast_bc     (wake_all_bcast_bc),
      .wake_dispatch_delay_dl(wake_dispatch_delay_dl),
      .wake_iq_class_ready_sl(wake_iq_class_ready_sl),
      .sched_rename_wakeup_dl(sched_rename_wakeup_dl)
  );

  grt_sched_load u_load (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .iq_load_select_sl   (iq_load_select_sl),
      .load_sched_status_ls(load_sched_status_ls),
      .mem_load_fill_ls    (mem_sched_fill_ls),
      .sched_load_squash_ex(sched_all_squash_ex),
      .load_all_slot_sl    (load_all_slot_sl),
      .load_all_cancel_cm  (load_all_cancel_cm),
      .load_all_confirm_cm (load_all_confirm_cm),
      .load_iq_result_cm   (load_iq_result_cm)
  );

  wake_model                                         model;

  // Outputs of the last cycle, for the directed checks
  grt_bcast_t        [  NumDomains-1:0][WbPorts-1:0] last_bus;
  grt_class_mask_t   [    NumPorts-1:0]              last_ready;
  grt_sched_wakeup_t [  NumDomains-1:0][WbPorts-1:0] last_wakeup;
  grt_shadow_slot_t  [NumLoadPorts-1:0]              last_slot;
  grt_spec_t                                         last_cancel;
  grt_spec_t                                         last_confirm;
  grt_load_result_t  [NumLoadPorts-1:0]              last_result;

  // ---------------------------------------------------------------------------
  // Checks of one cycle

  function automatic string show(grt_bcast_t entry);
    if (!entry.valid) return "none";
    return $sformatf(
        "tag %0d spec %h rob %0d/%0d", entry.tag, entry.spec, entry.rob.lap, entry.rob.index
    );
  endfunction

  function automatic bit same(grt_bcast_t got, grt_bcast_t expected, bit tag_only);
    if (got.valid !== expected.valid) return 1'b0;
    if (!expected.valid) return 1'b1;
    if (got.tag !== expected.tag || got.spec !== expected.spec) return 1'b0;
    return tag_only || got.rob === expected.rob;
  endfunction

  task automatic check_outputs();
    // Eligible classes
    for (int p = 0; p < NumPorts; p++) begin
      for (int c = 0; c < NumClasses; c++) begin
        grt_sched_class_e op_class = grt_sched_class_e'(c);
        if (model.takes(
                p, op_class
            ) && wake_iq_class_ready_sl[p][c] !== model.class_ready(
                p, op_class
            )) begin
          model.fail($sformatf(
                     "port %0d class %0d ready %b, expected %b",
                     p,
                     c,
                     wake_iq_class_ready_sl[p][c],
                     model.class_ready(
                         p, op_class
                     )
                     ));
        end
      end
    end

    // Buses, delay line and confirmed wakeups
    for (int d = 0; d < NumDomains; d++) begin
      for (int w = 0; w < WbPorts; w++) begin
        grt_bcast_t bus = model.expect_bus(d, w);
        if (!same(wake_all_bcast_bc[d][w], bus, 1'b0)) begin
          model.fail(
              $sformatf(
              "domain %0d bus %0d: %s, expected %s", d, w, show(wake_all_bcast_bc[d][w]), show(bus)
              ));
        end
        if (bus.valid) begin
          if (model.plan_select[w].valid && d == 0 && w < 4 && model.latency(
                  model.plan_select[w].op_class
              ) == 1) begin
            model.stat_single++;
          end else if ((d == 0 && w >= 4) || (d == 1 && (w == 2 || w == 3))) begin
            model.stat_load_bcast++;
          end else begin
            model.stat_timed++;
          end
        end
        for (int k = 0; k < Delay; k++) begin
          grt_bcast_t entry = model.expect_delay(k, d, w);
          if (k == Delay - 1 && entry.valid && entry.spec != '0) begin
            model.fail(
                $sformatf(
                "model: domain %0d bus %0d leaves with unresolved vector %h", d, w, entry.spec));
          end
          if (!same(wake_dispatch_delay_dl[k][d][w], entry, k == Delay - 1)) begin
            model.fail($sformatf(
                       "domain %0d delay stage %0d port %0d: %s, expected %s",
                       d,
                       k,
                       w,
                       show(
                           wake_dispatch_delay_dl[k][d][w]
                       ),
                       show(
                           entry
                       )
                       ));
          end
          if (k == Delay - 1) begin
            if (sched_rename_wakeup_dl[d][w].valid !== entry.valid
                || (entry.valid && sched_rename_wakeup_dl[d][w].tag !== entry.tag)) begin
              model.fail($sformatf(
                         "domain %0d wakeup %0d: valid %b tag %0d, expected %s",
                         d,
                         w,
                         sched_rename_wakeup_dl[d][w].valid,
                         sched_rename_wakeup_dl[d][w].tag,
                         show(
                             entry
                         )
                         ));
            end
            if (entry.valid) model.stat_wakeups++;
          end
        end
      end
    end

    // Load shadow
    for (int l = 0; l < NumLoadPorts; l++) begin
      grt_load_result_t result = model.expect_result(l);
      if (int'(load_all_slot_sl[l]) !== model.slot_of(model.cycle)) begin
        model.fail($sformatf(
                   "load port %0d slot %0d, expected %0d",
                   l,
                   load_all_slot_sl[l],
                   model.slot_of(
                       model.cycle
                   )
                   ));
      end
      if (load_iq_result_cm[l].valid !== result.valid
          || (result.valid && load_iq_result_cm[l] !== result)) begin
        model.fail($sformatf("load port %0d result %p, expected %p", l, load_iq_result_cm[l], result
                   ));
      end
    end
    if (load_all_cancel_cm !== model.cancel || load_all_confirm_cm !== model.confirm) begin
      model.fail($sformatf(
                 "masks cancel %h confirm %h, expected %h and %h",
                 load_all_cancel_cm,
                 load_all_confirm_cm,
                 model.cancel,
                 model.confirm
                 ));
    end
  endtask

  // Outputs while the block is held in reset
  task automatic check_idle();
    foreach (sched_rename_wakeup_dl[d, w]) begin
      if (sched_rename_wakeup_dl[d][w].valid !== 1'b0) model.fail("confirmed wakeup during reset");
    end
    if (load_all_cancel_cm != '0 || load_all_confirm_cm != '0) model.fail("mask during reset");
    foreach (load_iq_result_cm[l])
      if (load_iq_result_cm[l].valid) model.fail("load result during reset");
    foreach (load_all_slot_sl[l])
      if (load_all_slot_sl[l] != '0) model.fail("slot counter not at zero during reset");
    foreach (wake_dispatch_delay_dl[k, d, w]) begin
      if (wake_dispatch_delay_dl[k][d][w].valid) model.fail("delay line entry during reset");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle driver

  bit cycle_request;

  task automatic run_cycle();
    cycle_request = 1'b1;
    wait (!cycle_request);
  endtask

  task automatic drive();
    iq_wake_select_sl    = model.plan_select;
    exec_sched_notice_ex = model.plan_notice;
    load_sched_status_ls = model.plan_status;
    mem_sched_fill_ls    = model.plan_fill;
    sched_all_squash_ex  = model.plan_squash;
`ifdef GRT_VECTOR
    vmem_sched_notice_ex = model.plan_vector_notice;
`endif
  endtask

  // Drive at edge plus 1, check, and sample at the next edge
  initial begin
    forever begin
      wait (cycle_request);
      drive();
      #1;
      check_outputs();
      last_bus     = wake_all_bcast_bc;
      last_ready   = wake_iq_class_ready_sl;
      last_wakeup  = sched_rename_wakeup_dl;
      last_slot    = load_all_slot_sl;
      last_cancel  = load_all_cancel_cm;
      last_confirm = load_all_confirm_cm;
      last_result  = load_iq_result_cm;
      @(posedge clk_i);
      #1;
      model.update();
      cycle_request = 1'b0;
    end
  end

  // Hold reset for some cycles with junk on every input, then release after an edge
  task automatic apply_reset(int cycles);
    rst_ni = 1'b0;
    model.in_reset = 1'b1;
    repeat (cycles) begin
      model.plan_junk();
      drive();
      #1;
      check_idle();
      @(posedge clk_i);
      #1;
      model.cycle++;
    end
    rst_ni = 1'b1;
    model.in_reset = 1'b0;
    model.reset();
    model.stat_resets++;
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  task automatic run_random(int cycles);
    repeat (cycles) begin
      model.begin_cycle();
      model.plan_random();
      run_cycle();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed sequences
  // Expected values here are written out from the timing rules, apart from the model.

  // Run quiet cycles, with only the given plan in the first
  task automatic step();
    model.begin_cycle();
    run_cycle();
    model.begin_cycle();
    model.plan_quiet();
  endtask

  task automatic quiet(int cycles);
    repeat (cycles) begin
      model.begin_cycle();
      model.plan_quiet();
      run_cycle();
    end
    model.plan_quiet();
  endtask

  function automatic void expect_bit(logic got, logic expected, string what);
    if (got !== expected)
      model.fail($sformatf("directed: %s is %b, expected %b", what, got, expected));
  endfunction

  function automatic grt_select_t directed_select(
      grt_sched_class_e op_class, grt_sched_domain_e domain, grt_sched_tag_t tag, grt_rob_t rob);
    return
    '{
        valid: 1'b1,
        rob: rob,
        op_class: op_class,
        dest: '{valid: 1'b1, domain: domain, tag: tag},
        spec: '0
    }
    ;
  endfunction

  // A divide, its notice in n, the broadcast in n+2, the slot n+3 and the wakeup in n+5
  task automatic directed_divide(int divider);
    int port = divider == 0 ? int'(GRT_PORT_I3) : int'(GRT_PORT_F1);
    grt_sched_class_e op_class = divider == 0 ? GRT_CLASS_DIV : GRT_CLASS_FDIV;
    int domain = divider == 0 ? 0 : 1;
    int wb = divider == 0 ? 3 : 5;
    grt_sched_tag_t tag = grt_sched_tag_t'($urandom);
    grt_rob_t rob = model.recent_rob();
    int lead = $urandom_range(6, 1);

    quiet(8);
    model.plan_select[port] = directed_select(op_class, grt_sched_domain_e'(domain), tag, rob);
    step();
    expect_bit(last_ready[port][op_class], 1'b1, "divide class before the divide");
    for (int c = 0; c < lead; c++) begin
      step();
      expect_bit(last_ready[port][op_class], 1'b0, "divide class while the divide runs");
    end

    // Notice in n
    model.plan_notice[divider] = '{valid: 1'b1, rob: rob};
    step();
    expect_bit(last_ready[port][op_class], 1'b0, "divide class in the notice cycle");

    // n+1: divider free, slot n+3 reserved for FP-to-int on F0
    step();
    expect_bit(last_ready[port][op_class], 1'b1, "divide class after the notice");
    if (divider == 0) expect_bit(last_ready[GRT_PORT_F0][GRT_CLASS_F2I], 1'b0, "FP-to-int in n+1");
    expect_bit(last_bus[domain][wb].valid, 1'b0, "divide broadcast in n+1");

    // n+2: broadcast, and slot n+3 reserved for alu on I3
    step();
    expect_bit(last_bus[domain][wb].valid, 1'b1, "divide broadcast in n+2");
    if (last_bus[domain][wb].tag !== tag) model.fail("directed: divide broadcasts the wrong tag");
    if (divider == 0) expect_bit(last_ready[GRT_PORT_I3][GRT_CLASS_ALU], 1'b0, "alu on I3 in n+2");
    if (divider == 0) expect_bit(last_ready[GRT_PORT_F0][GRT_CLASS_F2I], 1'b1, "FP-to-int in n+2");

    // n+3 to n+5: the wakeup leaves in n+5
    step();
    expect_bit(last_bus[domain][wb].valid, 1'b0, "divide broadcast in n+3");
    step();
    expect_bit(last_wakeup[domain][wb].valid, 1'b0, "divide wakeup in n+4");
    step();
    expect_bit(last_wakeup[domain][wb].valid, 1'b1, "divide wakeup in n+5");
    if (last_wakeup[domain][wb].tag !== tag)
      model.fail("directed: divide wakeup carries the wrong tag");
  endtask

  // A load on M0 with an FP destination, its status in X+4 and its masks in X+5
  task automatic directed_load(grt_load_kind_e kind);
    grt_sched_tag_t tag = grt_sched_tag_t'($urandom);
    grt_fill_id_t fill_id = grt_fill_id_t'($urandom);
    int slot;

    quiet(8);
    model.plan_select[GRT_PORT_M0] =
        directed_select(GRT_CLASS_LOAD, GRT_SCHED_FP, tag, model.recent_rob());
    step();
    slot = int'(last_slot[0]);
    step();
    step();
    expect_bit(last_bus[1][2].valid, 1'b0, "load broadcast in X+2");

    // X+3: broadcast with the load's own bit
    step();
    expect_bit(last_bus[1][2].valid, 1'b1, "load broadcast in X+3");
    if (last_bus[1][2].tag !== tag || last_bus[1][2].spec !== grt_spec_t'(1) << slot) begin
      model.fail($sformatf(
                 "directed: load broadcast tag %0d spec %h, expected tag %0d slot %0d",
                 last_bus[1][2].tag,
                 last_bus[1][2].spec,
                 tag,
                 slot
                 ));
    end

    // X+4: status
    model.plan_status[0] = '{valid: 1'b1, kind: kind, fill_id: fill_id};
    step();
    expect_bit(last_cancel != '0 || last_confirm != '0, 1'b0, "masks in the status cycle");

    // X+5: masks and the load's own result, with its fill arriving now
    model.plan_fill[0] = '{valid: 1'b1, fill_id: fill_id};
    step();
    expect_bit(last_cancel[slot], kind != GRT_LOAD_HIT, "cancel bit in X+5");
    expect_bit(last_confirm[slot], kind == GRT_LOAD_HIT, "confirm bit in X+5");
    expect_bit(last_result[0].valid, 1'b1, "load result in X+5");
    if (int'(last_result[0].slot) != slot || last_result[0].kind !== kind)
      model.fail("directed: wrong load result");
    expect_bit(last_result[0].filled, kind == GRT_LOAD_MISS, "filled in X+5");

    // X+6: the wakeup leaves only after a hit
    step();
    expect_bit(last_wakeup[1][2].valid, kind == GRT_LOAD_HIT, "load wakeup in X+6");
  endtask

  // An alu result in B, a squash in B+1 to B+3, and the wakeup in B+3
  task automatic directed_squash(int squash_cycle, bit flush, int offset, bit leaves);
    grt_sched_tag_t tag = grt_sched_tag_t'($urandom);
    grt_rob_t rob = model.recent_rob();
    grt_rob_ref_t point = '{valid: 1'b1, rob: model.rob_at(int'(rob) + offset)};

    quiet(8);
    model.plan_select[GRT_PORT_I0] = directed_select(GRT_CLASS_ALU, GRT_SCHED_INT, tag, rob);
    for (int c = 0; c <= Delay; c++) begin
      if (c == squash_cycle) begin
        if (flush) model.plan_squash.flush = point;
        else model.plan_squash.redirect = point;
      end
      step();
      if (c == 0) expect_bit(last_bus[0][0].valid, 1'b1, "alu broadcast in its select cycle");
    end
    expect_bit(last_wakeup[0][0].valid, leaves, $sformatf(
               "wakeup after a %s at offset %0d in B+%0d",
               flush ? "flush" : "redirect",
               offset,
               squash_cycle
               ));
  endtask

  task automatic test_random();
    model.knobs_default();
    directed_load(GRT_LOAD_HIT);
    directed_load(GRT_LOAD_MISS);
    directed_load(GRT_LOAD_RETRY);
    for (int block = 0; block < RandomCycles / 500; block++) begin
      model.knobs_phase();
      run_random(500);
      if (block % 20 == 19) model.report("progress");
    end
    model.require(model.stat_single, "single-cycle broadcast");
    model.require(model.stat_timed, "timed broadcast");
    model.require(model.stat_load_bcast, "load broadcast");
    model.require(model.stat_notices, "matched notice");
    model.require(model.stat_blocked_alu, "alu blocked by a reservation");
    model.require(model.stat_blocked_f2i, "FP-to-int blocked by a reservation");
    model.require(model.stat_blocked_f2f, "FP-to-FP blocked by a reservation");
    model.require(model.stat_misses, "accepted miss");
    model.require(model.stat_retries, "accepted retry");
    model.require(model.stat_hits, "accepted hit");
    model.require(model.stat_delay_cancelled, "delay-line entry dropped by a cancel");
    model.require(model.stat_filled_early, "fill in the status cycle");
    model.require(model.stat_filled_late, "fill in the mask cycle");
    model.require(model.stat_wakeups, "confirmed wakeup");
  endtask

`ifdef GRT_VECTOR
  // Random traffic with the vector ports, checking the V2S slots and the vector-load records
  task automatic test_vector();
    model.knobs_default();
    for (int block = 0; block < RandomCycles / 500; block++) begin
      model.knobs_phase();
      run_random(500);
      if (block % 20 == 19) model.report("progress");
    end
    $display("[%s] vector notices %0d dropped %0d records full %0d cancelled %0d squashed %0d v2s blocked %0d fp %0d",
             model.test_name, model.stat_vector_notices, model.stat_vector_notice_dropped,
             model.stat_vector_loads_full, model.stat_vector_load_cancelled,
             model.stat_vector_load_squashed, model.stat_blocked_v2s, model.stat_v2s_fp);
    model.require(model.stat_vector_notices, "vector-load notice");
    model.require(model.stat_vector_notice_dropped, "vector-load notice of a dropped load");
    model.require(model.stat_vector_loads_full, "vector load blocked by four records");
    model.require(model.stat_vector_load_cancelled, "vector-load record dropped by a cancel");
    model.require(model.stat_vector_load_squashed, "vector-load record dropped by a squash");
    model.require(model.stat_blocked_v2s, "V2S blocked by a reservation");
    model.require(model.stat_v2s_fp, "V2S with an FP destination");
    model.require(model.stat_blocked_alu, "alu blocked by a reservation");
    model.require(model.stat_timed, "timed broadcast");
    model.require(model.stat_wakeups, "confirmed wakeup");
  endtask
`endif

  task automatic test_divider();
    model.knobs_default();
    for (int round = 0; round < 20; round++) begin
      directed_divide(round % NumDividers);
    end
    for (int block = 0; block < RandomCycles / 1000; block++) begin
      model.knobs_phase();
      model.knob_divide_pct = $urandom_range(200, 20);
      model.knob_notice_pct = $urandom_range(80, 10);
      model.knob_notice_min = $urandom_range(3, 1);
      model.knob_junk_notice_pct = $urandom_range(30, 0);
      model.knob_spec_pct = $urandom_range(90, 30);
      run_random(1000);
      if (block % 10 == 9) model.report("progress");
    end
    model.require(model.stat_notices, "matched notice");
    model.require(model.stat_notice_ignored, "ignored notice");
    model.require(model.stat_notice_dropped, "notice of a divide dropped in its notice cycle");
    model.require(model.stat_divider_busy, "busy divider");
    model.require(model.stat_divide_cancelled, "cancelled divide");
    model.require(model.stat_divide_squashed, "squashed divide");
    model.require(model.stat_blocked_alu, "alu blocked by a notice or FP-to-int slot");
    model.require(model.stat_blocked_f2i, "FP-to-int blocked by a notice slot");
  endtask

  task automatic test_delay_squash();
    model.knobs_default();
    for (int round = 0; round < 4; round++) begin
      directed_squash(0, 1'b1, 0, 1'b0);
      directed_squash(1, 1'b1, 0, 1'b0);
      directed_squash(2, 1'b1, 0, 1'b0);
      directed_squash(Delay, 1'b1, 0, 1'b1);
      directed_squash(2, 1'b1, 1, 1'b1);
      directed_squash(2, 1'b1, -1, 1'b0);
      directed_squash(1, 1'b0, 0, 1'b1);
      directed_squash(1, 1'b0, -1, 1'b0);
      directed_squash(Delay, 1'b0, -1, 1'b1);
    end
    for (int block = 0; block < RandomCycles / 500; block++) begin
      model.knobs_phase();
      model.knob_redirect_permil = $urandom_range(300, 50);
      model.knob_flush_permil = $urandom_range(300, 50);
      model.knob_aim_pct = $urandom_range(100, 50);
      model.knob_dest_pct = 100;
      run_random(500);
      if (block % 20 == 19) model.report("progress");
    end
    for (int k = 0; k < Delay - 1; k++)
      model.require(model.stat_delay_squashed[k], $sformatf("squash in delay stage %0d", k));
    model.require(model.stat_flush_survivor, "delay-line entry older than a flush");
    model.require(model.stat_flush_exact, "flush naming a delay-line entry");
    model.require(model.stat_both_squash, "redirect and flush in one cycle");
    model.require(model.stat_pending_squashed, "squashed pending broadcast");
    model.require(model.stat_status_ignored, "status of a squashed load");
  endtask

  task automatic test_load();
    model.knobs_default();
    directed_load(GRT_LOAD_HIT);
    directed_load(GRT_LOAD_MISS);
    directed_load(GRT_LOAD_RETRY);
    for (int block = 0; block < RandomCycles / 500; block++) begin
      model.knobs_phase();
      model.knob_select_pct = $urandom_range(100, 60);
      model.knob_load_pct = $urandom_range(200, 40);
      model.knob_spec_pct = $urandom_range(100, 50);
      model.knob_hit_pct = $urandom_range(60, 0);
      model.knob_miss_pct = $urandom_range(100 - model.knob_hit_pct, 0);
      model.knob_fill_pct = $urandom_range(100, 20);
      model.knob_stale_status_pct = $urandom_range(100, 0);
      run_random(500);
      if (block % 20 == 19) model.report("progress");
    end
    model.require(model.stat_misses, "accepted miss");
    model.require(model.stat_retries, "accepted retry");
    model.require(model.stat_load_cancelled, "load cancelled through a source");
    model.require(model.stat_status_race, "status of a load dropped in its status cycle");
    model.require(model.stat_status_ignored, "ignored status");
    model.require(model.stat_filled_early, "fill in the status cycle");
    model.require(model.stat_filled_late, "fill in the mask cycle");
  endtask

  task automatic test_reset();
    model.knobs_default();
    for (int round = 0; round < 12; round++) begin
      model.knobs_phase();
      run_random($urandom_range(2000, 100));
      model.report($sformatf("reset %0d", round));

      // Assert reset inside a cycle while traffic is still driven
      repeat ($urandom_range(ClockPeriod - 2, 1)) #1;
      apply_reset($urandom_range(4, 1));

      // Select on every port, and send a notice, statuses and fills, in the first cycle
      model.begin_cycle();
      model.plan_quiet();
      model.plan_selects(100);
      model.plan_notice = $bits(model.plan_notice)'($urandom);
      foreach (model.plan_notice[i]) model.plan_notice[i].valid = 1'b1;
      model.plan_status = $bits(model.plan_status)'($urandom);
      foreach (model.plan_status[l]) model.plan_status[l].valid = 1'b1;
      model.plan_fills();
      model.stat_reset_access++;
      run_cycle();
    end
    run_random(1000);
    model.require(model.stat_reset_access, "access in the first cycle after reset");
    model.require(model.stat_wakeups, "confirmed wakeup");
  endtask

  // ---------------------------------------------------------------------------
  // Main

  initial begin
    model = new();
    if (!$value$plusargs("test=%s", model.test_name)) model.test_name = "random";
    if (!$value$plusargs("seed=%d", model.seed)) model.seed = 1;
    void'($urandom(model.seed));
    $display("[%s] seed %0d", model.test_name, model.seed);

    apply_reset(3);
    model.stat_resets = 0;

    case (model.test_name)
      "random":       test_random();
      "divider":      test_divider();
      "delay_squash": test_delay_squash();
      "reset":        test_reset();
      "load":         test_load();
`ifdef GRT_VECTOR
      "vector":       test_vector();
`endif
      default:        model.fail("unknown test");
    endcase

    model.report("done");
    $display("PASS %s seed %0d", model.test_name, model.seed);
    $finish;
  end

  // Stop a hung run
  initial begin
    #(64'd20_000_000);
    $fatal(1, "FAIL timeout");
  end

endmodule
