// Issue queue

module grt_iq
  import grt_sched_pkg::*;
#(
    parameter grt_sched_port_e Port = GRT_PORT_I0
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // Queue writes
    input  grt_queue_write_t [QueueWrites-1:0]              dispatch_iq_write_qw,
    output grt_entry_count_t                                iq_dispatch_free_qw,
    // Wakeup and class readiness
    input  grt_bcast_t       [ NumDomains-1:0][WbPorts-1:0] wake_iq_bcast_bc,
    input  grt_class_mask_t                                 wake_iq_class_ready_sl,
    // Load shadow
    input  grt_spec_t                                       load_iq_cancel_cm,
    input  grt_spec_t                                       load_iq_confirm_cm,
    input  grt_shadow_slot_t                                load_iq_slot_sl,
    input  grt_load_result_t                                load_iq_result_cm,
    input  grt_fill_t        [  FillPorts-1:0]              mem_iq_fill_ls,
    // Redirect and flush
    input  grt_squash_t                                     sched_iq_squash_ex,
    // Select and issue
    output grt_select_t                                     iq_wake_select_sl,
    output grt_sched_issue_t                                iq_exec_issue_is
);

  // ---------------------------------------------------------------------------
  // Queue kind

  localparam bit IsMem = (Port == GRT_PORT_M0) || (Port == GRT_PORT_M1);
  localparam bit IsFp = (Port == GRT_PORT_F0) || (Port == GRT_PORT_F1);
`ifdef GRT_VECTOR
  localparam bit IsVec = Port == GRT_PORT_V0;
  localparam bit IsVecMem = Port == GRT_PORT_VM0;
`else
  localparam bit IsVec = 1'b0;
  localparam bit IsVecMem = 1'b0;
`endif
  localparam bit HasDomainBit = IsMem || IsVec || IsVecMem;
  localparam int unsigned EntrySources = queue_sources(Port);
  localparam int unsigned NumEntries = QueueEntries;

  // Classes this queue takes, in class order
  // Coverage is off over these helpers, because they run only during elaboration.
  // verilator coverage_off
  function automatic logic port_takes(grt_sched_class_e op_class);
    grt_queue_mask_t queues;
    queues = class_queues(op_class);
    return queues[Port];
  endfunction

  function automatic int unsigned port_class_count();
    int unsigned count;
    count = 0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      if (port_takes(grt_sched_class_e'(c))) count++;
    end
    return count;
  endfunction

  localparam int unsigned PortClasses = port_class_count();
  localparam int unsigned CodeBits = (PortClasses > 1) ? $clog2(PortClasses) : 1;
  localparam int unsigned NumCodes = 2 ** CodeBits;

  typedef logic [CodeBits-1:0] class_code_t;
  typedef logic [NumCodes-1:0][3:0] class_list_t;

  function automatic class_list_t port_class_list();
    class_list_t list;
    int unsigned count;
    list  = '0;
    count = 0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      if (port_takes(grt_sched_class_e'(c))) begin
        list[count] = 4'(c);
        count++;
      end
    end
    return list;
  endfunction

  localparam class_list_t PortClassList = port_class_list();

  function automatic class_code_t load_code();
    class_code_t code;
    code = '0;
    for (int unsigned k = 0; k < PortClasses; k++) begin
      if (PortClassList[k] == 4'(GRT_CLASS_LOAD)) code = CodeBits'(k);
    end
    return code;
  endfunction

  localparam class_code_t LoadCode = load_code();
  // verilator coverage_on

  // Classes whose destination domain the entry's domain bit gives
  function automatic logic class_by_dest(grt_sched_class_e op_class);
    return (int'(op_class) < NumClasses) && ClassByDest[op_class];
  endfunction

  // Number a class by its place in the list
  function automatic class_code_t class_encode(grt_sched_class_e op_class);
    class_code_t code;
    code = '0;
    for (int unsigned k = 0; k < PortClasses; k++) begin
      if (op_class == grt_sched_class_e'(PortClassList[k])) code = CodeBits'(k);
    end
    return code;
  endfunction

  // Destination domain of the classes outside the memory queues
  function automatic grt_sched_domain_e class_dest_domain(grt_sched_class_e op_class);
    return (int'(op_class) < NumClasses) ? grt_sched_domain_e'(ClassDomain[op_class]) :
        GRT_SCHED_INT;
  endfunction

`ifdef GRT_VECTOR
  // Source domains by queue kind
  // The memory data source, the vector scalar source and the vector memory stride or index take
  // the entry's domain bit.
  function automatic grt_sched_domain_e source_domain(int unsigned source, logic domain_bit);
    if ((IsVec && source < 4) || (IsVecMem && (source >= 2 || (source == 1 && domain_bit)))) begin
      return GRT_SCHED_VEC;
    end
    return (IsFp || (IsMem && source == 1 && domain_bit) || (IsVec && domain_bit)) ? GRT_SCHED_FP :
        GRT_SCHED_INT;
  endfunction
`else
  // Source domains by queue kind, the memory data source taking the entry's data domain
  function automatic grt_sched_domain_e source_domain(int unsigned source, logic domain_bit);
    return (IsFp || (IsMem && source == 1 && domain_bit)) ? GRT_SCHED_FP : GRT_SCHED_INT;
  endfunction
`endif

  // ---------------------------------------------------------------------------
  // Entry storage

  typedef struct packed {
    logic           valid;
    grt_sched_tag_t tag;
    logic           ready;
    grt_spec_t      spec;
  } source_t;

  typedef source_t [EntrySources-1:0] source_group_t;

  // Written once per entry
  typedef struct packed {
    grt_rob_t       rob;
    class_code_t    code;
    logic           dest_valid;
    grt_sched_tag_t dest_tag;
  } fixed_t;

  // Control
  logic             [    NumEntries-1:0]                 entry_valid_q;
  logic             [    NumEntries-1:0]                 entry_issued_q;
  logic             [    NumEntries-1:0]                 entry_status_wait_q;
  logic             [    NumEntries-1:0]                 entry_fill_wait_q;

  // Payload
  // Payload flops carry no reset, because every field is written with its entry and read only
  // while the entry is valid. A memory entry keeps one domain bit, the load destination's or the
  // store data's, since no memory micro-op has both in different domains. A vector entry keeps
  // it for its scalar source, or for the destination of V2S, which has no scalar source. The track
  // field holds the shadow slot while a load waits for its status and the fill identifier while
  // it waits for its fill.
  fixed_t           [    NumEntries-1:0]                 entry_fixed_q;
  source_group_t    [    NumEntries-1:0]                 entry_source_q;
  logic             [    NumEntries-1:0]                 entry_domain_bit_q;
  grt_shadow_slot_t [    NumEntries-1:0]                 entry_track_q;

  // Age order
  logic             [    NumEntries-1:0][NumEntries-1:0] entry_older_qw;

  // Issue register
  logic                                                  issue_valid_q;
  grt_sched_issue_t                                      issue_payload_q;

  logic             [EntryCountBits-1:0]                 free_count_q;

  // ---------------------------------------------------------------------------
  // Writes

  logic             [   QueueWrites-1:0]                 write_accept_qw;
  fixed_t           [   QueueWrites-1:0]                 write_fixed_qw;
  source_group_t    [   QueueWrites-1:0]                 write_source_qw;
  logic             [   QueueWrites-1:0]                 write_domain_bit_qw;
  logic             [    NumEntries-1:0]                 entry_free_qw;
  logic             [    NumEntries-1:0]                 entry_first_free_qw;
  logic             [    NumEntries-1:0]                 entry_last_free_qw;
  logic             [    NumEntries-1:0]                 entry_write_first_qw;
  logic             [    NumEntries-1:0]                 entry_write_second_qw;
  logic             [    NumEntries-1:0]                 entry_write_qw;
  logic             [    NumEntries-1:0]                 entry_accept_qw;

  // Drop writes of squashed micro-ops
  // Only the entry valid bits and the free count wait for this check. The payload of a dropped
  // write still lands in its free entry, which stays free.
  always_comb begin
    for (int unsigned k = 0; k < QueueWrites; k++) begin
      write_accept_qw[k] = dispatch_iq_write_qw[k].valid &&
          !squashed(dispatch_iq_write_qw[k].entry.rob, sched_iq_squash_ex);
    end
  end

  // Form the entries being written
  // Dispatch has applied this cycle's broadcasts and masks, so the sources are stored as written.
  always_comb begin
    for (int unsigned k = 0; k < QueueWrites; k++) begin
      grt_entry_t entry;
      entry = dispatch_iq_write_qw[k].entry;
      write_fixed_qw[k].rob = entry.rob;
      write_fixed_qw[k].code = class_encode(entry.op_class);
      write_fixed_qw[k].dest_valid = entry.dest.valid;
      write_fixed_qw[k].dest_tag = entry.dest.tag;
      write_domain_bit_qw[k] = entry.dest.valid ? (entry.dest.domain == GRT_SCHED_FP) :
          (entry.src[1].domain == GRT_SCHED_FP);
`ifdef GRT_VECTOR
      if (IsVec) begin
        write_domain_bit_qw[k] = (entry.op_class == GRT_CLASS_V2S) ?
            (entry.dest.valid && entry.dest.domain == GRT_SCHED_FP) :
            (entry.src[4].domain == GRT_SCHED_FP);
      end
      if (IsVecMem) begin
        write_domain_bit_qw[k] = entry.src[1].valid && entry.src[1].domain == GRT_SCHED_VEC;
      end
`endif
      for (int unsigned s = 0; s < EntrySources; s++) begin
        write_source_qw[k][s].valid = entry.src[s].valid;
        write_source_qw[k][s].tag   = entry.src[s].tag;
        write_source_qw[k][s].ready = !entry.src[s].valid || entry.src[s].ready;
        write_source_qw[k][s].spec  = entry.src[s].valid ? entry.src[s].spec : '0;
      end
    end
  end

  // Place port 0 in the lowest free entry and port 1 in the highest
  assign entry_free_qw = ~entry_valid_q;

  always_comb begin
    entry_first_free_qw = '0;
    entry_last_free_qw  = '0;
    for (int i = NumEntries - 1; i >= 0; i--) begin
      if (entry_free_qw[i]) entry_first_free_qw = NumEntries'(1) << i;
    end
    for (int unsigned i = 0; i < NumEntries; i++) begin
      if (entry_free_qw[i]) entry_last_free_qw = NumEntries'(1) << i;
    end
  end

  assign entry_write_first_qw  = {NumEntries{dispatch_iq_write_qw[0].valid}} & entry_first_free_qw;
  assign entry_write_second_qw = {NumEntries{dispatch_iq_write_qw[1].valid}} & entry_last_free_qw;
  assign entry_write_qw        = entry_write_first_qw | entry_write_second_qw;
  assign entry_accept_qw       = ({NumEntries{write_accept_qw[0]}} & entry_first_free_qw) |
      ({NumEntries{write_accept_qw[1]}} & entry_last_free_qw);

  grt_iq_age #(
      .Entries(NumEntries)
  ) u_grt_iq_age (
      .clk_i          (clk_i),
      .iq_age_free_qw (entry_free_qw),
      .age_iq_older_qw(entry_older_qw)
  );

  // ---------------------------------------------------------------------------
  // Entry terms

  logic      [NumEntries-1:0] entry_load;
  logic      [NumEntries-1:0] entry_ready;
  logic      [NumEntries-1:0] entry_class_ready;
  logic      [NumEntries-1:0] entry_cancel_cm;
  logic      [NumEntries-1:0] entry_clear_cm;
  logic      [NumEntries-1:0] entry_squash_ex;
  grt_rob_t  [NumEntries-1:0] entry_rob;
  grt_spec_t [NumEntries-1:0] entry_spec;
  logic      [  NumCodes-1:0] code_ready_sl;

  // Look up each class code's readiness once
  always_comb begin
    code_ready_sl = '0;
    for (int unsigned k = 0; k < PortClasses; k++) begin
      code_ready_sl[k] = wake_iq_class_ready_sl[PortClassList[k]];
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      entry_load[i]  = IsMem && (entry_fixed_q[i].code == LoadCode);
      entry_ready[i] = 1'b1;
      entry_spec[i]  = '0;
      for (int unsigned s = 0; s < EntrySources; s++) begin
        entry_ready[i] &= entry_source_q[i][s].ready;
        entry_spec[i] |= entry_source_q[i][s].spec;
      end
      entry_class_ready[i] = code_ready_sl[entry_fixed_q[i].code];
      entry_cancel_cm[i] = |(entry_spec[i] & load_iq_cancel_cm);
      entry_clear_cm[i] = ~|(entry_spec[i] & ~load_iq_confirm_cm);
      entry_rob[i] = entry_fixed_q[i].rob;
      entry_squash_ex[i] = entry_valid_q[i] && squashed(entry_rob[i], sched_iq_squash_ex);
    end
  end

  // ---------------------------------------------------------------------------
  // Select

  logic              [NumEntries-1:0] entry_request_sl;
  logic              [NumEntries-1:0] entry_grant_sl;
  logic                               select_valid_sl;
  fixed_t                             select_fixed_sl;
  source_group_t                      select_source_sl;
  logic                               select_domain_bit_sl;
  grt_spec_t                          select_spec_sl;
  grt_sched_class_e                   select_class_sl;
  grt_sched_domain_e                  select_bit_domain_sl;
  grt_sched_domain_e                  select_class_domain_sl;
  logic                               select_by_bit_sl;
  grt_sched_domain_e                  select_dest_domain_sl;

  // Every input of the request comes from flops, so the request is ready early in the cycle
  assign entry_request_sl = entry_valid_q & ~entry_issued_q & ~entry_fill_wait_q & entry_ready &
      entry_class_ready & ~entry_cancel_cm;

  // Grant the request that no older request blocks
  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      entry_grant_sl[i] = entry_request_sl[i];
      for (int unsigned j = 0; j < NumEntries; j++) begin
        if (j != i) entry_grant_sl[i] &= !(entry_request_sl[j] && entry_older_qw[j][i]);
      end
    end
  end

  // Read the granted entry
  always_comb begin
    select_fixed_sl   = '0;
    select_source_sl  = '0;
    select_domain_bit_sl = 1'b0;
    select_spec_sl    = '0;
    for (int unsigned i = 0; i < NumEntries; i++) begin
      select_fixed_sl |= {$bits(fixed_t) {entry_grant_sl[i]}} & entry_fixed_q[i];
      select_source_sl |= {$bits(source_group_t) {entry_grant_sl[i]}} & entry_source_q[i];
      select_domain_bit_sl |= entry_grant_sl[i] && entry_domain_bit_q[i];
      select_spec_sl |= {SpecBits{entry_grant_sl[i]}} & entry_spec[i];
    end
    select_spec_sl &= ~load_iq_confirm_cm;
  end

  assign select_valid_sl = |entry_request_sl;
  assign select_class_sl = grt_sched_class_e'(PortClassList[select_fixed_sl.code]);
  assign select_bit_domain_sl = select_domain_bit_sl ? GRT_SCHED_FP : GRT_SCHED_INT;
  assign select_class_domain_sl = class_dest_domain(select_class_sl);
  assign select_by_bit_sl = IsMem || (IsVec && class_by_dest(select_class_sl));
  assign select_dest_domain_sl = select_by_bit_sl ? select_bit_domain_sl : select_class_domain_sl;

  always_comb begin
    iq_wake_select_sl             = '0;
    iq_wake_select_sl.valid       = select_valid_sl;
    iq_wake_select_sl.rob         = select_fixed_sl.rob;
    iq_wake_select_sl.op_class    = select_class_sl;
    iq_wake_select_sl.dest.valid  = select_fixed_sl.dest_valid;
    iq_wake_select_sl.dest.domain = select_dest_domain_sl;
    iq_wake_select_sl.dest.tag    = select_fixed_sl.dest_tag;
    iq_wake_select_sl.spec        = select_spec_sl;
  end

  // ---------------------------------------------------------------------------
  // Issue register

  grt_sched_issue_t issue_payload_d;
  logic             issue_valid_d;

  // Leave a micro-op squashed in its select cycle off the issue output
  assign issue_valid_d = |(entry_grant_sl & ~entry_squash_ex);

  always_comb begin
    issue_payload_d             = '0;
    issue_payload_d.valid       = 1'b1;
    issue_payload_d.rob         = select_fixed_sl.rob;
    issue_payload_d.op_class    = select_class_sl;
    issue_payload_d.dest.valid  = select_fixed_sl.dest_valid;
    issue_payload_d.dest.domain = select_dest_domain_sl;
    issue_payload_d.dest.tag    = select_fixed_sl.dest_tag;
    for (int unsigned s = 0; s < EntrySources; s++) begin
      issue_payload_d.src[s].valid  = select_source_sl[s].valid;
      issue_payload_d.src[s].domain = source_domain(s, select_domain_bit_sl);
      issue_payload_d.src[s].tag    = select_source_sl[s].tag;
    end
    issue_payload_d.spec = select_spec_sl;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= issue_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_valid_sl) begin
      issue_payload_q <= issue_payload_d;
    end
  end

  always_comb begin
    iq_exec_issue_is       = issue_payload_q;
    iq_exec_issue_is.valid = issue_valid_q;
  end

  // ---------------------------------------------------------------------------
  // Entry life

  logic             [NumEntries-1:0] entry_result_cm;
  logic             [NumEntries-1:0] entry_fill_ls;
  logic             [NumEntries-1:0] entry_release;
  logic             [NumEntries-1:0] entry_valid_next;
  logic             [NumEntries-1:0] entry_issued_next;
  logic             [NumEntries-1:0] entry_status_wait_next;
  logic             [NumEntries-1:0] entry_fill_wait_next;
  logic             [NumEntries-1:0] entry_track_enable;
  logic             [NumEntries-1:0] entry_source_enable;
  grt_shadow_slot_t [NumEntries-1:0] entry_track_next;
  source_group_t    [NumEntries-1:0] entry_source_snoop;
  source_group_t    [NumEntries-1:0] entry_source_next;

  // Match the load result and the fills against the waiting loads
  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      entry_result_cm[i] = IsMem && entry_status_wait_q[i] && load_iq_result_cm.valid &&
          (entry_track_q[i] == load_iq_result_cm.slot);
      entry_fill_ls[i] = 1'b0;
      for (int unsigned f = 0; f < FillPorts; f++) begin
        entry_fill_ls[i] |= IsMem && entry_fill_wait_q[i] && mem_iq_fill_ls[f].valid &&
            (grt_fill_id_t'(entry_track_q[i]) == mem_iq_fill_ls[f].fill_id);
      end
    end
  end

  // Free issued entries whose vector has cleared, and loads that hit
  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      entry_release[i] = entry_valid_q[i] && !entry_cancel_cm[i] &&
          (entry_load[i] ? (entry_result_cm[i] && load_iq_result_cm.kind == GRT_LOAD_HIT) :
                           ((entry_issued_q[i] || entry_grant_sl[i]) && entry_clear_cm[i]));
    end
  end

  // Next control state
  // A cancel wins over the load result of the same cycle, since the load pipe sends none for a
  // cancelled load.
  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      entry_valid_next[i] = entry_accept_qw[i] ||
          (entry_valid_q[i] && !entry_squash_ex[i] && !entry_release[i]);

      entry_issued_next[i] = entry_issued_q[i];
      entry_status_wait_next[i] = entry_status_wait_q[i];
      entry_fill_wait_next[i] = entry_fill_wait_q[i] && !entry_fill_ls[i];
      entry_track_enable[i] = 1'b0;
      entry_track_next[i] = load_iq_slot_sl;

      if (entry_write_qw[i]) begin
        entry_issued_next[i] = 1'b0;
        entry_status_wait_next[i] = 1'b0;
        entry_fill_wait_next[i] = 1'b0;
      end else if (entry_cancel_cm[i]) begin
        entry_issued_next[i] = 1'b0;
        entry_status_wait_next[i] = 1'b0;
      end else if (entry_grant_sl[i]) begin
        entry_issued_next[i] = 1'b1;
        entry_status_wait_next[i] = entry_load[i];
        entry_track_enable[i] = entry_load[i];
      end else if (entry_result_cm[i]) begin
        entry_issued_next[i] = 1'b0;
        entry_status_wait_next[i] = 1'b0;
        if (load_iq_result_cm.kind == GRT_LOAD_MISS) begin
          entry_fill_wait_next[i] = !load_iq_result_cm.filled;
          entry_track_enable[i] = 1'b1;
          entry_track_next[i] = grt_shadow_slot_t'(load_iq_result_cm.fill_id);
        end
      end
    end
  end

  // Snoop the stored sources
  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      for (int unsigned s = 0; s < EntrySources; s++) begin
        grt_sched_domain_e domain;
        grt_entry_src_t    held;
        grt_entry_src_t    woken;
        domain = source_domain(s, entry_domain_bit_q[i]);
        held.valid = entry_source_q[i][s].valid;
        held.domain = domain;
        held.tag = entry_source_q[i][s].tag;
        held.ready = entry_source_q[i][s].ready;
        held.spec = entry_source_q[i][s].spec;
        woken = snoop_source(held, wake_iq_bcast_bc, load_iq_cancel_cm, load_iq_confirm_cm);
        entry_source_snoop[i][s].valid = woken.valid;
        entry_source_snoop[i][s].tag = woken.tag;
        entry_source_snoop[i][s].ready = woken.ready;
        entry_source_snoop[i][s].spec = woken.spec;
      end
    end
  end

  // Take the sources from the write port or from the snoop
  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      entry_source_enable[i] = entry_write_qw[i] || entry_valid_q[i];
      if (entry_write_first_qw[i]) begin
        entry_source_next[i] = write_source_qw[0];
      end else if (entry_write_second_qw[i]) begin
        entry_source_next[i] = write_source_qw[1];
      end else begin
        entry_source_next[i] = entry_source_snoop[i];
      end
    end
  end

  // Control flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q  <= '0;
      entry_issued_q <= '0;
    end else begin
      entry_valid_q  <= entry_valid_next;
      entry_issued_q <= entry_issued_next;
    end
  end

  // Payload flops
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      if (entry_write_first_qw[i]) begin
        entry_fixed_q[i] <= write_fixed_qw[0];
      end else if (entry_write_second_qw[i]) begin
        entry_fixed_q[i] <= write_fixed_qw[1];
      end
      if (entry_source_enable[i]) begin
        entry_source_q[i] <= entry_source_next[i];
      end
    end
  end

  // Load state of the memory queues
  if (IsMem) begin : g_load
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_status_wait_q <= '0;
        entry_fill_wait_q   <= '0;
      end else begin
        entry_status_wait_q <= entry_status_wait_next;
        entry_fill_wait_q   <= entry_fill_wait_next;
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned i = 0; i < NumEntries; i++) begin
        if (entry_track_enable[i]) begin
          entry_track_q[i] <= entry_track_next[i];
        end
      end
    end
  end else begin : g_no_load
    logic unused_load;

    assign entry_status_wait_q = '0;
    assign entry_fill_wait_q = '0;
    assign entry_track_q = '0;

    assign unused_load = ^{load_iq_slot_sl, load_iq_result_cm, mem_iq_fill_ls,
                           entry_status_wait_next, entry_fill_wait_next, entry_track_enable,
                           entry_track_next};
  end

  // Domain bit of the memory and vector entries
  if (HasDomainBit) begin : g_domain_bit
    always_ff @(posedge clk_i) begin
      for (int unsigned i = 0; i < NumEntries; i++) begin
        if (entry_write_first_qw[i]) begin
          entry_domain_bit_q[i] <= write_domain_bit_qw[0];
        end else if (entry_write_second_qw[i]) begin
          entry_domain_bit_q[i] <= write_domain_bit_qw[1];
        end
      end
    end
  end else begin : g_no_domain_bit
    logic unused_domain_bit;

    assign entry_domain_bit_q = '0;
    assign unused_domain_bit  = ^write_domain_bit_qw;
  end

  // ---------------------------------------------------------------------------
  // Free count

  // Count the entries left free by issue and squash first, and take this cycle's writes off
  // last, because the write valids arrive late through the queue choice of dispatch. Each
  // accepted write takes a distinct entry that was free in the previous cycle.
  logic [EntryCountBits-1:0]                     free_kept_qw;
  logic [     QueueWrites:0][EntryCountBits-1:0] free_after_qw;
  logic [EntryCountBits-1:0]                     free_count_next;

  always_comb begin
    free_kept_qw = '0;
    for (int unsigned i = 0; i < NumEntries; i++) begin
      free_kept_qw += EntryCountBits'(!entry_valid_q[i] || entry_squash_ex[i] || entry_release[i]);
    end
  end

  // Select the count after zero, one or two writes
  always_comb begin
    for (int unsigned n = 0; n <= QueueWrites; n++) begin
      free_after_qw[n] = free_kept_qw - EntryCountBits'(n);
    end
    free_count_next = free_after_qw[$countones(write_accept_qw)];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= EntryCountBits'(NumEntries);
    end else begin
      free_count_q <= free_count_next;
    end
  end

  assign iq_dispatch_free_qw = free_count_q;

  // ---------------------------------------------------------------------------
  // Unused inputs

  // Source domains follow from the queue kind, and broadcasts carry their index for the delay line
  logic unused_inputs;

  always_comb begin
    unused_inputs = 1'b0;
    for (int unsigned k = 0; k < QueueWrites; k++) begin
      unused_inputs ^= ^dispatch_iq_write_qw[k].entry.dest.domain;
      for (int unsigned s = 0; s < NumSources; s++) begin
        unused_inputs ^= ^dispatch_iq_write_qw[k].entry.src[s].domain;
        if (s >= EntrySources) unused_inputs ^= ^dispatch_iq_write_qw[k].entry.src[s];
      end
    end
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned w = 0; w < WbPorts; w++) begin
        unused_inputs ^= ^wake_iq_bcast_bc[d][w].rob;
      end
    end
  end

endmodule
