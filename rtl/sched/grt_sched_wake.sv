// Wakeup timing and confirmation delay

module grt_sched_wake
  import grt_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Selects and load slots
    input grt_select_t [NumPorts-1:0] iq_wake_select_sl,
    input grt_shadow_slot_t [NumLoadPorts-1:0] load_wake_slot_sl,
    // Variable-latency notices
    input grt_rob_ref_t [NumDividers-1:0] exec_wake_notice_ex,
`ifdef GRT_VECTOR
    input grt_rob_ref_t vmem_wake_notice_ex,
`endif
    // Masks and squash of this cycle
    input grt_spec_t load_wake_cancel_cm,
    input grt_spec_t load_wake_confirm_cm,
    input grt_squash_t sched_wake_squash_ex,
    // Broadcasts, delay line and class eligibility
    output grt_bcast_t [NumDomains-1:0][WbPorts-1:0] wake_all_bcast_bc,
    output grt_bcast_t [DelayStages-1:0][NumDomains-1:0][WbPorts-1:0] wake_dispatch_delay_dl,
    output grt_class_mask_t [NumPorts-1:0] wake_iq_class_ready_sl,
    // Confirmed wakeups
    output grt_sched_wakeup_t [NumDomains-1:0][WbPorts-1:0] sched_rename_wakeup_dl
);

  // Reservation bit k in cycle t stands for the writeback slot t+k
  localparam int unsigned ReserveBits = MaxFixedLatency - 1;
  // Loads broadcast from the last stage of their own pipeline
  localparam int unsigned LoadStages = MaxFixedLatency - 1;
  localparam int unsigned LastDelay = DelayStages - 1;
  // Slots of the loads whose masks apply now, whose status arrives now, and that broadcast now
  localparam int unsigned MaskAhead = 1;
  localparam int unsigned StatusAhead = 2;
  localparam int unsigned BroadcastAhead = 3;

  typedef struct packed {
    grt_sched_tag_t tag;
    grt_rob_t       rob;
  } payload_t;

  typedef struct packed {
    grt_sched_domain_e domain;
    grt_sched_tag_t    tag;
    grt_rob_t          rob;
  } load_payload_t;

  // One bit per load port for the loads of one select cycle
  typedef logic [NumLoadPorts-1:0] port_bits_t;

  typedef logic [SlotBits:0] slot_sum_t;

  typedef struct packed {
    grt_sched_dest_t dest;
    grt_rob_t        rob;
    port_bits_t      source;
  } divide_t;

  typedef logic [ReserveBits:1] reserve_t;

  // Writeback port and latency-pipeline stage of a select
  localparam int unsigned StageBits = $clog2(MaxFixedLatency);

  typedef struct packed {
    logic                  timed;
    logic [DomainBits-1:0] domain;
    logic [WbPortBits-1:0] wb;
    logic [StageBits-1:0]  stage;
  } route_t;

  // Check sizes
  // The live-bit layout below assumes masks in X+5, a broadcast in X+3 and three delay stages.
  if (WbNotice < 2 || WbNotice > ReserveBits + 1 || DelayStages != 3 || MaxFixedLatency != 4
      || ShadowSlots != 6) begin : g_size_check
    $error("grt_sched_wake: unsupported WbNotice, DelayStages, MaxFixedLatency or ShadowSlots");
  end

  // Read a bus table for a generate parameter
  // The read goes through a function, because the simulator does not fold an unpacked package
  // table indexed directly in a parameter.
  typedef int unsigned bus_table_t[NumDomains][WbPorts];

  function automatic int unsigned bus_entry(bus_table_t table_in, int unsigned domain,
                                            int unsigned wb);
    return table_in[domain][wb];
  endfunction

  // True for a class that a port takes and that writes back after a fixed latency
  // Loads write back from their own pipeline below, so they are left out.
  function automatic logic fixed_result(int unsigned port, int unsigned op_class);
    return PortClassWb[port][op_class] != NoWb && ClassLatency[op_class] > 0
        && op_class != int'(GRT_CLASS_LOAD);
  endfunction

  // True for a result that goes to the FP port of a class that follows its destination
  function automatic logic fp_result(int unsigned op_class, grt_sched_dest_t dest);
    return ClassByDest[op_class] && dest.valid && dest.domain == GRT_SCHED_FP;
  endfunction

  // True for a select of the given class
  function automatic logic selected(grt_select_t select, int unsigned op_class);
    return select.valid && select.op_class == grt_sched_class_e'(op_class);
  endfunction

  // Drop a cancelled or squashed entry and clear its confirmed bits
  function automatic logic survives(logic valid, grt_spec_t spec, grt_rob_t rob, grt_spec_t cancel,
                                    grt_squash_t squash);
    return valid && !(|(spec & cancel)) && !squashed(rob, squash);
  endfunction

  function automatic grt_bcast_t age(grt_bcast_t entry, grt_spec_t cancel, grt_spec_t confirm,
                                     grt_squash_t squash);
    age       = entry;
    age.valid = survives(entry.valid, entry.spec, entry.rob, cancel, squash);
    age.spec  = entry.spec & ~confirm;
  endfunction

  // Slot a few cycles after the given one, without a modulo
  function automatic grt_shadow_slot_t slot_after(grt_shadow_slot_t slot, slot_sum_t ahead);
    slot_sum_t sum;
    sum = slot_sum_t'(slot) + ahead;
    if (sum >= slot_sum_t'(ShadowSlots)) begin
      sum = sum - slot_sum_t'(ShadowSlots);
    end
    return grt_shadow_slot_t'(sum);
  endfunction

  // Take the bit of one slot per load port out of a vector, and put it back
  function automatic port_bits_t pick(grt_spec_t spec, grt_shadow_slot_t [NumLoadPorts-1:0] slot);
    port_bits_t bits;
    bits = '0;
    for (int unsigned l = 0; l < NumLoadPorts; l++) begin
      for (int unsigned k = 0; k < ShadowSlots; k++) begin
        if (slot[l] == grt_shadow_slot_t'(k)) begin
          bits[l] = spec[l*ShadowSlots+k];
        end
      end
    end
    return bits;
  endfunction

  function automatic grt_spec_t place(port_bits_t bits, grt_shadow_slot_t [NumLoadPorts-1:0] slot);
    grt_spec_t spec;
    spec = '0;
    for (int unsigned l = 0; l < NumLoadPorts; l++) begin
      for (int unsigned k = 0; k < ShadowSlots; k++) begin
        if (slot[l] == grt_shadow_slot_t'(k)) begin
          spec[l*ShadowSlots+k] = bits[l];
        end
      end
    end
    return spec;
  endfunction

  // ---------------------------------------------------------------------------
  // Live vector bits
  // A select in cycle s holds only bits of loads selected in s-4, because older loads are
  // resolved by the masks of s and younger ones have not broadcast yet. Pipelines and the
  // delay line therefore keep one bit per load port for each load age they can still hold,
  // and the slot of that age follows from the slot counter.

  grt_shadow_slot_t [NumLoadPorts-1:0] mask_slot;
  grt_shadow_slot_t [NumLoadPorts-1:0] status_slot;
  grt_shadow_slot_t [NumLoadPorts-1:0] broadcast_slot;

  // Name the slots of the loads selected in t-5, t-4 and t-3
  always_comb begin
    for (int unsigned l = 0; l < NumLoadPorts; l++) begin
      mask_slot[l]      = slot_after(load_wake_slot_sl[l], slot_sum_t'(MaskAhead));
      status_slot[l]    = slot_after(load_wake_slot_sl[l], slot_sum_t'(StatusAhead));
      broadcast_slot[l] = slot_after(load_wake_slot_sl[l], slot_sum_t'(BroadcastAhead));
    end
  end

  // ---------------------------------------------------------------------------
  // Divider records
  // A record keeps the bits of its sources' loads, which resolve in the cycle after the select.

  logic    [NumDividers-1:0] divide_valid_q;
  logic    [NumDividers-1:0] divide_valid_d;
  logic    [NumDividers-1:0] divide_take;
  logic    [NumDividers-1:0] divide_live;
  logic    [NumDividers-1:0] notice_hit;
  logic    [NumDividers-1:0] notice_valid;
  divide_t [NumDividers-1:0] divide_q;
  divide_t [NumDividers-1:0] divide_d;

  always_comb begin
    for (int unsigned i = 0; i < NumDividers; i++) begin
      automatic grt_select_t select = iq_wake_select_sl[DividerPort[i]];
      automatic grt_spec_t   spec = place(divide_q[i].source, mask_slot);

      // Match the notice
      notice_hit[i] = divide_valid_q[i] && exec_wake_notice_ex[i].valid
          && (exec_wake_notice_ex[i].rob == divide_q[i].rob);
      notice_valid[i] = survives(
        notice_hit[i] && divide_q[i].dest.valid,
        spec,
        divide_q[i].rob,
        load_wake_cancel_cm,
        sched_wake_squash_ex
      );

      // Start, age and end the record
      divide_take[i] = select.valid && (select.op_class == DividerClass[i]) &&
          !squashed(select.rob, sched_wake_squash_ex);
      divide_live[i] = survives(divide_valid_q[i], spec, divide_q[i].rob, load_wake_cancel_cm,
                                sched_wake_squash_ex);
      divide_valid_d[i] = divide_take[i] || (divide_live[i] && !notice_hit[i]);
      divide_d[i] = '{dest: divide_q[i].dest, rob: divide_q[i].rob, source: '0};
      if (divide_take[i]) begin
        divide_d[i] = '{
            dest: select.dest,
            rob: select.rob,
            source: pick(select.spec, status_slot)
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      divide_valid_q <= '0;
    end else begin
      divide_valid_q <= divide_valid_d;
    end
  end

  // Load the records every cycle
  // A record's valid bit alone says whether it holds a divide, and divide_d already holds the
  // record, so an enable would only add a multiplexer to every bit.
  always_ff @(posedge clk_i) begin
    divide_q <= divide_d;
  end

`ifdef GRT_VECTOR
  // ---------------------------------------------------------------------------
  // Vector-load records
  // A record follows the divider rules, and a notice is matched against every record by index.

  localparam int unsigned VecLoadDomain = int'(GRT_SCHED_VEC);
  localparam int unsigned VecLoadWb = result_wb_port(GRT_PORT_VM0, GRT_CLASS_VLOAD, GRT_SCHED_VEC);

  logic        [VecLoadRecords-1:0] vload_valid_q;
  logic        [VecLoadRecords-1:0] vload_valid_d;
  logic        [VecLoadRecords-1:0] vload_free;
  logic        [VecLoadRecords-1:0] vload_take;
  logic        [VecLoadRecords-1:0] vload_hit;
  logic        [VecLoadRecords-1:0] vload_live;
  logic        [VecLoadRecords-1:0] vload_enable;
  divide_t     [VecLoadRecords-1:0] vload_q;
  divide_t     [VecLoadRecords-1:0] vload_d;
  grt_rob_t    [VecLoadRecords-1:0] vload_rob;
  grt_spec_t   [VecLoadRecords-1:0] vload_spec;
  grt_select_t                      vload_select;
  logic                             vload_class;
  logic                             vload_start;
  logic                             vload_notice_valid;
  divide_t                          vload_notice;

  // Take the lowest free record for a vector load selected now
  assign vload_select = iq_wake_select_sl[GRT_PORT_VM0];
  assign vload_class  = selected(vload_select, int'(GRT_CLASS_VLOAD));
  assign vload_start  = vload_class && !squashed(vload_select.rob, sched_wake_squash_ex);
  assign vload_free   = ~vload_valid_q;
  assign vload_take   = {VecLoadRecords{vload_start}} & vload_free & (~vload_free + 1'b1);

  always_comb begin
    vload_notice_valid = 1'b0;
    vload_notice = '0;
    for (int unsigned r = 0; r < VecLoadRecords; r++) begin
      vload_rob[r] = vload_q[r].rob;
      vload_spec[r] = place(vload_q[r].source, mask_slot);

      // Match the notice
      vload_hit[r] = vload_valid_q[r] && vmem_wake_notice_ex.valid
          && (vmem_wake_notice_ex.rob == vload_rob[r]);
      vload_notice_valid |= survives(
          vload_hit[r] && vload_q[r].dest.valid,
          vload_spec[r],
          vload_rob[r],
          load_wake_cancel_cm,
          sched_wake_squash_ex
      );
      vload_notice |= {$bits(divide_t) {vload_hit[r]}} & vload_q[r];

      // Start, age and end the record
      vload_live[r] = survives(vload_valid_q[r], vload_spec[r], vload_rob[r], load_wake_cancel_cm,
                               sched_wake_squash_ex);
      vload_valid_d[r] = vload_take[r] || (vload_live[r] && !vload_hit[r]);
      vload_enable[r] = vload_take[r] || vload_valid_q[r];
      vload_d[r] = '{dest: vload_q[r].dest, rob: vload_q[r].rob, source: '0};
      if (vload_take[r]) begin
        vload_d[r] = '{
            dest: vload_select.dest,
            rob: vload_select.rob,
            source: pick(vload_select.spec, status_slot)
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vload_valid_q <= '0;
    end else begin
      vload_valid_q <= vload_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < VecLoadRecords; r++) begin
      if (vload_enable[r]) begin
        vload_q[r] <= vload_d[r];
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Routes of the selects with a latency above one

  route_t [NumPorts-1:0] route_sl;

  // Look up the writeback port and pipeline stage of each select once
  // The domain comes from the class, so that a micro-op without a destination still
  // reserves its slot on the right port.
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      route_sl[p] = '0;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        if (fixed_result(p, c) && ClassLatency[c] > 1 && selected(iq_wake_select_sl[p], c)) begin
          route_sl[p].timed = 1'b1;
          route_sl[p].stage = StageBits'(ClassLatency[c] - 2);
          if (fp_result(c, iq_wake_select_sl[p].dest)) begin
            route_sl[p].domain = DomainBits'(GRT_SCHED_FP);
            route_sl[p].wb = WbPortBits'(PortFpWb[p]);
          end else begin
            route_sl[p].domain = DomainBits'(ClassDomain[c]);
            route_sl[p].wb = WbPortBits'(PortClassWb[p][c]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Writeback slot reservations

  reserve_t [NumDomains-1:0][WbPorts-1:0] reserve_q;
  reserve_t [NumDomains-1:0][WbPorts-1:0] reserve_d;

  // Reserve each fixed result's slot and each notice's slot
  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned w = 0; w < WbPorts; w++) begin
        reserve_d[d][w] = reserve_t'(reserve_q[d][w][ReserveBits:2]);
      end
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (route_sl[p].timed) begin
        reserve_d[route_sl[p].domain][route_sl[p].wb][route_sl[p].stage+1] = 1'b1;
      end
    end
    for (int unsigned i = 0; i < NumDividers; i++) begin
      if (notice_hit[i]) begin
        reserve_d[ClassDomain[DividerClass[i]]][PortClassWb[DividerPort[i]][DividerClass[i]]][
            WbNotice-1] = 1'b1;
      end
    end
`ifdef GRT_VECTOR
    if (|vload_hit) begin
      reserve_d[VecLoadDomain][VecLoadWb][WbNotice-1] = 1'b1;
    end
`endif
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_q <= '0;
    end else begin
      reserve_q <= reserve_d;
    end
  end

  // Mark the classes whose slot and divider are free
  // Loads and stores need no check, because only a load's own port writes back on its ports.
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        automatic grt_queue_mask_t queues = class_queues(grt_sched_class_e'(c));
        automatic logic fixed = fixed_result(p, c);
        if (!queues[p]) begin
          wake_iq_class_ready_sl[p][c] = 1'b0;
        end else if (ClassDivider[c] != NoDivider) begin
          wake_iq_class_ready_sl[p][c] = !divide_valid_q[ClassDivider[c]];
        end else if (!fixed || ClassLatency[c] > ReserveBits) begin
          wake_iq_class_ready_sl[p][c] = 1'b1;
        end else if (ClassByDest[c]) begin
          wake_iq_class_ready_sl[p][c] =
              !reserve_q[ClassDomain[c]][PortClassWb[p][c]][ClassLatency[c]]
              && !reserve_q[GRT_SCHED_FP][PortFpWb[p]][ClassLatency[c]];
        end else begin
          wake_iq_class_ready_sl[p][c] =
              !reserve_q[ClassDomain[c]][PortClassWb[p][c]][ClassLatency[c]];
        end
      end
    end
`ifdef GRT_VECTOR
    wake_iq_class_ready_sl[GRT_PORT_VM0][GRT_CLASS_VLOAD] = !(&vload_valid_q);
`endif
  end

  // ---------------------------------------------------------------------------
  // Load pipelines

  logic          [NumLoadPorts-1:0][LoadStages-1:0] load_valid_q;
  logic          [NumLoadPorts-1:0][LoadStages-1:0] load_valid_d;
  load_payload_t [NumLoadPorts-1:0][LoadStages-1:0] load_q;
  load_payload_t [NumLoadPorts-1:0][LoadStages-1:0] load_d;
  port_bits_t    [NumLoadPorts-1:0]                 load_source_q;
  port_bits_t    [NumLoadPorts-1:0]                 load_source_d;

  // Age the pipeline
  // The sources' bits resolve in the first stage. The load's own bit is not stored, because
  // it stays set until the load broadcasts and its slot follows from the counter.
  always_comb begin
    for (int unsigned l = 0; l < NumLoadPorts; l++) begin
      automatic grt_select_t select = iq_wake_select_sl[int'(GRT_PORT_M0)+l];

      load_valid_d[l][0] = select.valid && (select.op_class == GRT_CLASS_LOAD) && select.dest.valid
          && !squashed(select.rob, sched_wake_squash_ex);
      load_d[l][0] = '{domain: select.dest.domain, tag: select.dest.tag, rob: select.rob};
      load_source_d[l] = pick(select.spec, status_slot);

      for (int unsigned k = 1; k < LoadStages; k++) begin
        load_valid_d[l][k] = load_valid_q[l][k-1] &&
            !squashed(load_q[l][k-1].rob, sched_wake_squash_ex);
        load_d[l][k] = load_q[l][k-1];
      end
      if (|(place(load_source_q[l], mask_slot) & load_wake_cancel_cm)) begin
        load_valid_d[l][1] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= '0;
    end else begin
      load_valid_q <= load_valid_d;
    end
  end

  // Shift the payload without an enable, as the valid bits name the live stages
  always_ff @(posedge clk_i) begin
    load_q <= load_d;
    load_source_q <= load_source_d;
  end

  // ---------------------------------------------------------------------------
  // Latency pipelines and broadcast buses

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    for (genvar w = 0; w < WbPorts; w++) begin : g_bus
      localparam int unsigned Depth = bus_entry(BusDepth, d, w);
      localparam int unsigned SinglePort = bus_entry(BusSinglePort, d, w);
      localparam int unsigned LoadPort = bus_entry(BusLoadPort, d, w);

      grt_bcast_t timed;

      // Results that reach the bus through a latency pipeline
      // Only a select entering a stage brings live bits. Every other entry holds bits of loads
      // resolved by the masks of its cycle, or none.
      if (Depth > 0) begin : g_pending
        logic       [Depth-1:0] pending_valid_q;
        logic       [Depth-1:0] pending_valid_d;
        payload_t   [Depth-1:0] pending_q;
        payload_t   [Depth-1:0] pending_d;
        port_bits_t [Depth-1:0] pending_source_q;
        port_bits_t [Depth-1:0] pending_source_d;
        grt_bcast_t [  Depth:0] pending_now;

        // Shift toward the bus and enter new results at the stage of their latency
        always_comb begin
          for (int unsigned j = 0; j < Depth; j++) begin
            pending_now[j] = '{
                valid: pending_valid_q[j],
                tag: pending_q[j].tag,
                spec: place(pending_source_q[j], mask_slot),
                rob: pending_q[j].rob
            };
          end
          pending_now[Depth] = '0;
          for (int unsigned j = 0; j < Depth; j++) begin
            automatic
            logic
            entry_valid = survives(
                pending_now[j+1].valid,
                pending_now[j+1].spec,
                pending_now[j+1].rob,
                load_wake_cancel_cm,
                sched_wake_squash_ex
            );
            automatic payload_t entry = '{tag: pending_now[j+1].tag, rob: pending_now[j+1].rob};
            pending_source_d[j] = '0;
            for (int unsigned p = 0; p < NumPorts; p++) begin
              if (route_sl[p].timed && route_sl[p].domain == d && route_sl[p].wb == w
                  && route_sl[p].stage == StageBits'(j) && iq_wake_select_sl[p].dest.valid) begin
                entry_valid = !squashed(iq_wake_select_sl[p].rob, sched_wake_squash_ex);
                entry = '{tag: iq_wake_select_sl[p].dest.tag, rob: iq_wake_select_sl[p].rob};
                pending_source_d[j] = pick(iq_wake_select_sl[p].spec, status_slot);
              end
            end
            for (int unsigned i = 0; i < NumDividers; i++) begin
              if (j + 2 == WbNotice && ClassDomain[DividerClass[i]] == d
                  && PortClassWb[DividerPort[i]][DividerClass[i]] == w && notice_valid[i]) begin
                entry_valid = 1'b1;
                entry = '{tag: divide_q[i].dest.tag, rob: divide_q[i].rob};
              end
            end
`ifdef GRT_VECTOR
            if (j + 2 == WbNotice && d == VecLoadDomain && w == VecLoadWb && vload_notice_valid) begin
              entry_valid = 1'b1;
              entry = '{tag: vload_notice.dest.tag, rob: vload_notice.rob};
            end
`endif
            pending_valid_d[j] = entry_valid;
            pending_d[j] = entry;
          end
        end

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            pending_valid_q <= '0;
          end else begin
            pending_valid_q <= pending_valid_d;
          end
        end

        // Shift the payload without an enable, as the valid bits name the live stages
        always_ff @(posedge clk_i) begin
          pending_q <= pending_d;
          pending_source_q <= pending_source_d;
        end

        assign timed = pending_now[0];
      end else if (LoadPort < NumLoadPorts) begin : g_load
        always_comb begin
          timed = '{
              valid:
              load_valid_q[LoadPort][LoadStages-1]
              && (
              load_q[LoadPort][LoadStages-1].domain == grt_sched_domain_e'(d)
              ),
              tag: load_q[LoadPort][LoadStages-1].tag,
              spec: '0,
              rob: load_q[LoadPort][LoadStages-1].rob
          };
          timed.spec[LoadPort*ShadowSlots+int'(broadcast_slot[LoadPort])] = 1'b1;
        end
      end else begin : g_none
        assign timed = '0;
      end

      // Put a single-cycle select straight on the bus, ahead of the registered results
      // This is the one path of the wakeup loop, so it is kept to the select's valid and
      // destination. A select squashed in this cycle still broadcasts and is dropped on entry
      // to the delay line.
      if (SinglePort < NumPorts) begin : g_single
        logic single_valid;

        if (PortSingle[SinglePort]) begin : g_all
          assign single_valid = iq_wake_select_sl[SinglePort].valid && iq_wake_select_sl[SinglePort].dest.valid;
        end else begin : g_class
          logic single_class;
          assign single_class = class_latency(iq_wake_select_sl[SinglePort].op_class) == 1;
          assign single_valid = iq_wake_select_sl[SinglePort].valid
              && iq_wake_select_sl[SinglePort].dest.valid && single_class;
        end
        assign wake_all_bcast_bc[d][w] = single_valid ?
            '{
                valid: 1'b1,
                tag: iq_wake_select_sl[SinglePort].dest.tag,
                spec: iq_wake_select_sl[SinglePort].spec,
                rob: iq_wake_select_sl[SinglePort].rob
            }
            : timed;
      end else begin : g_timed
        assign wake_all_bcast_bc[d][w] = timed;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Delay line
  // A broadcast of cycle B holds bits of loads selected in B-4 and B-3. The first stage keeps
  // both ages, the second only the younger one, and the last none.

  logic           [DelayStages-1:0][NumDomains-1:0][WbPorts-1:0] delay_valid_q;
  logic           [DelayStages-1:0][NumDomains-1:0][WbPorts-1:0] delay_valid_d;
  grt_bcast_t     [DelayStages-1:0][NumDomains-1:0][WbPorts-1:0] delay_d;
  grt_bcast_t     [DelayStages-1:0][NumDomains-1:0][WbPorts-1:0] delay_now;
  payload_t       [  LastDelay-1:0][NumDomains-1:0][WbPorts-1:0] delay_q;
  port_bits_t     [ NumDomains-1:0][   WbPorts-1:0]              delay_older_q;
  port_bits_t     [ NumDomains-1:0][   WbPorts-1:0]              delay_younger_q;
  port_bits_t     [ NumDomains-1:0][   WbPorts-1:0]              delay_second_q;
  grt_sched_tag_t [ NumDomains-1:0][   WbPorts-1:0]              delay_last_tag_q;

  // Expand the stored bits and age every stage with the masks and squash of this cycle
  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned w = 0; w < WbPorts; w++) begin
        delay_now[0][d][w] = '{
            valid: delay_valid_q[0][d][w],
            tag: delay_q[0][d][w].tag,
            spec:
            place
            (
              delay_older_q[d][w], mask_slot
            ) |
            place
            (
              delay_younger_q[d][w], status_slot
            ),
            rob: delay_q[0][d][w].rob
        };
        delay_now[1][d][w] = '{
            valid: delay_valid_q[1][d][w],
            tag: delay_q[1][d][w].tag,
            spec: place(delay_second_q[d][w], mask_slot),
            rob: delay_q[1][d][w].rob
        };
        delay_now[LastDelay][d][w] = '{
            valid: delay_valid_q[LastDelay][d][w],
            tag: delay_last_tag_q[d][w],
            spec: '0,
            rob: '0
        };
        delay_d[0][d][w] = age(wake_all_bcast_bc[d][w], load_wake_cancel_cm, load_wake_confirm_cm,
                               sched_wake_squash_ex);
        for (int unsigned k = 1; k < DelayStages; k++) begin
          delay_d[k][d][w] = age(delay_now[k-1][d][w], load_wake_cancel_cm, load_wake_confirm_cm,
                                 sched_wake_squash_ex);
        end
        for (int unsigned k = 0; k < DelayStages; k++) begin
          delay_valid_d[k][d][w] = delay_d[k][d][w].valid;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= delay_valid_d;
    end
  end

  // Keep the live bits of each stage, and only the tag in the last one
  // A squash in the cycle a wakeup leaves no longer stops it, so the last stage needs no index.
  // The stages load every cycle without an enable, because an invalid entry is never read. An
  // enable from the aged valid bit would put the cancel and squash match in front of every bit.
  always_ff @(posedge clk_i) begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned w = 0; w < WbPorts; w++) begin
        for (int unsigned k = 0; k < LastDelay; k++) begin
          delay_q[k][d][w] <= '{tag: delay_d[k][d][w].tag, rob: delay_d[k][d][w].rob};
        end
        delay_older_q[d][w]   <= pick(delay_d[0][d][w].spec, status_slot);
        delay_younger_q[d][w] <= pick(delay_d[0][d][w].spec, broadcast_slot);
        delay_second_q[d][w] <= pick(delay_d[1][d][w].spec, status_slot);
        delay_last_tag_q[d][w] <= delay_d[LastDelay][d][w].tag;
      end
    end
  end

  assign wake_dispatch_delay_dl = delay_now;

  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned w = 0; w < WbPorts; w++) begin
        sched_rename_wakeup_dl[d][w] = '{
            valid: delay_valid_q[LastDelay][d][w],
            tag: delay_last_tag_q[d][w]
        };
      end
    end
  end

endmodule
