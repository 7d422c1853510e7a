// Issue queue checker

module grt_iq_checker
  import grt_sched_pkg::*;
#(
    parameter grt_sched_port_e Port = GRT_PORT_I0,
    parameter int unsigned Entries = QueueEntries
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input grt_queue_write_t [QueueWrites-1:0]              dispatch_iq_write_qw,
    input grt_entry_count_t                                iq_dispatch_free_qw,
    input grt_class_mask_t                                 wake_iq_class_ready_sl,
    input grt_squash_t                                     sched_iq_squash_ex,
    input grt_select_t                                     iq_wake_select_sl,
    // The source fields of the issue output are checked by the unit testbench
    /* verilator lint_off UNUSEDSIGNAL */
    input grt_sched_issue_t                                iq_exec_issue_is,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             [QueueWrites-1:0]              write_accept_qw,
    input logic             [    Entries-1:0]              entry_write_first_qw,
    input logic             [    Entries-1:0]              entry_write_second_qw,
    input logic             [    Entries-1:0]              entry_valid_q,
    input logic             [    Entries-1:0]              entry_issued_q,
    input logic             [    Entries-1:0]              entry_status_wait_q,
    input logic             [    Entries-1:0]              entry_fill_wait_q,
    input grt_shadow_slot_t [    Entries-1:0]              entry_track_q,
    input logic             [    Entries-1:0]              entry_load,
    input logic             [    Entries-1:0]              entry_ready,
    input logic             [    Entries-1:0]              entry_class_ready,
    input logic             [    Entries-1:0]              entry_cancel_cm,
    input logic             [    Entries-1:0]              entry_squash_ex,
    input logic             [    Entries-1:0]              entry_release,
    input logic             [    Entries-1:0]              entry_request_sl,
    input logic             [    Entries-1:0]              entry_grant_sl,
    input logic             [    Entries-1:0][Entries-1:0] entry_older_qw,
    input grt_rob_t         [    Entries-1:0]              entry_rob
);

  localparam bit IsMem = (Port == GRT_PORT_M0) || (Port == GRT_PORT_M1);
  localparam bit IsFp = (Port == GRT_PORT_F0) || (Port == GRT_PORT_F1);
`ifdef GRT_VECTOR
  localparam bit IsVec = Port == GRT_PORT_V0;
  localparam bit IsVecMem = Port == GRT_PORT_VM0;
`else
  localparam bit IsVec = 1'b0;
  localparam bit IsVecMem = 1'b0;
`endif
  localparam int unsigned EntrySources = queue_sources(Port);
  localparam int unsigned CountBits = $clog2(Entries + 1);

  function automatic logic port_takes(grt_sched_class_e op_class);
    grt_queue_mask_t queues;
    queues = class_queues(op_class);
    return queues[Port];
  endfunction

  // Vector domain and the classes whose destination gives their result domain
  function automatic logic vector_domain(grt_sched_domain_e domain);
    return int'(domain) == 2;
  endfunction

  function automatic logic by_dest(grt_sched_class_e op_class);
    return (int'(op_class) < NumClasses) && ClassByDest[op_class];
  endfunction

  /* verilator lint_off SYNCASYNCNET */

  // ---------------------------------------------------------------------------
  // Reference counts

  logic [CountBits-1:0] valid_count;
  logic [CountBits-1:0] write_count;
  logic [CountBits-1:0] accept_count;
  logic [CountBits-1:0] drop_count;
  logic [CountBits-1:0] occupancy_q;
  logic [  Entries-1:0] entry_written;

  assign entry_written = entry_write_first_qw | entry_write_second_qw;

  always_comb begin
    valid_count  = '0;
    write_count  = '0;
    accept_count = '0;
    drop_count   = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      valid_count += CountBits'(entry_valid_q[i]);
      drop_count += CountBits'(entry_valid_q[i] && (entry_squash_ex[i] || entry_release[i]));
    end
    for (int unsigned k = 0; k < QueueWrites; k++) begin
      write_count += CountBits'(dispatch_iq_write_qw[k].valid);
      accept_count += CountBits'(write_accept_qw[k]);
    end
  end

  // Count entries from writes, frees and squashes alone
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + accept_count - drop_count;
    end
  end

  // Order entries by the cycle and port of their write
  logic [63:0] write_cycle_q;
  logic [63:0] entry_stamp_q[Entries];
  logic [Entries-1:0][Entries-1:0] age_wrong;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_cycle_q <= '0;
    end else begin
      write_cycle_q <= write_cycle_q + 64'd2;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Entries; i++) begin
      if (entry_write_first_qw[i]) entry_stamp_q[i] <= write_cycle_q;
      else if (entry_write_second_qw[i]) entry_stamp_q[i] <= write_cycle_q + 64'd1;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      for (int unsigned j = 0; j < Entries; j++) begin
        age_wrong[i][j] = (i != j) && entry_valid_q[i] && entry_valid_q[j] &&
            ((entry_older_qw[i][j] == entry_older_qw[j][i]) ||
             (entry_older_qw[i][j] != (entry_stamp_q[i] < entry_stamp_q[j])));
      end
    end
  end

  // Find two valid entries of one micro-op
  logic [Entries-1:0][Entries-1:0] rob_twice;

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      for (int unsigned j = 0; j < Entries; j++) begin
        rob_twice[i][j] = (i < j) && entry_valid_q[i] && entry_valid_q[j] &&
            (entry_rob[i] == entry_rob[j]);
      end
    end
  end

  // Select of the last cycle and whether it survived the squash
  logic        select_kept;
  logic        select_kept_q;
  grt_select_t select_q;

  assign select_kept = iq_wake_select_sl.valid && !squashed(
      iq_wake_select_sl.rob, sched_iq_squash_ex
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_kept_q <= 1'b0;
    end else begin
      select_kept_q <= select_kept;
    end
  end

  always_ff @(posedge clk_i) begin
    select_q <= iq_wake_select_sl;
  end

  // Requests older than each entry
  logic [Entries-1:0] older_request;

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      older_request[i] = 1'b0;
      for (int unsigned j = 0; j < Entries; j++) begin
        older_request[i] |= (i != j) && entry_request_sl[j] && entry_older_qw[j][i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Writes

  for (genvar k = 0; k < QueueWrites; k++) begin : g_write
    grt_entry_t entry;
    assign entry = dispatch_iq_write_qw[k].entry;

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_accept_qw[k] |-> (k == 0 ? |entry_write_first_qw : |entry_write_second_qw))
    else $error("write port %0d: accepted write landed in no entry", k);

    // Find the written micro-op among the entries that stay
    logic class_taken;
    logic held;

    always_comb begin
      class_taken = port_takes(entry.op_class);
      held = 1'b0;
      for (int unsigned i = 0; i < Entries; i++) begin
        held |= entry_valid_q[i] && !entry_squash_ex[i] && !entry_release[i] &&
            entry_rob[i] == entry.rob;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) write_accept_qw[k] |-> !held)
    else $error("write port %0d: micro-op already held in the queue", k);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dispatch_iq_write_qw[k].valid |-> class_taken)
    else $error("write port %0d: class %0d does not belong to this queue", k, entry.op_class);

    for (genvar s = EntrySources; s < NumSources; s++) begin : g_extra
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          dispatch_iq_write_qw[k].valid |-> !entry.src[s].valid)
      else $error("write port %0d: source %0d is valid, but this queue keeps no such source", k, s);
    end

    // Domains that the entry does not store must follow the queue kind and class
    for (genvar s = 0; s < EntrySources; s++) begin : g_domain
`ifdef GRT_VECTOR
      localparam bit VectorSource = (IsVec && s < 4) || (IsVecMem && s >= 2);
      localparam bit ScalarSource = IsVec && s == 4;
      localparam bit StrideSource = IsVecMem && s == 1;
`else
      localparam bit VectorSource = 1'b0;
      localparam bit ScalarSource = 1'b0;
`endif
      if (VectorSource) begin : g_vector
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            dispatch_iq_write_qw[k].valid && entry.src[s].valid |-> vector_domain(
            entry.src[s].domain
        ))
        else $error("write port %0d: source %0d of a vector queue is not a vector", k, s);
      end else if (ScalarSource) begin : g_scalar
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            dispatch_iq_write_qw[k].valid && entry.src[s].valid |->
            entry.src[s].domain inside {GRT_SCHED_INT, GRT_SCHED_FP})
        else $error("write port %0d: scalar source %0d is neither integer nor FP", k, s);
`ifdef GRT_VECTOR
      end else if (StrideSource) begin : g_stride
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            dispatch_iq_write_qw[k].valid && entry.src[s].valid |->
            entry.src[s].domain inside {GRT_SCHED_INT, GRT_SCHED_VEC})
        else
          $error("write port %0d: stride or index source %0d is neither integer nor vector", k, s);
`endif
      end else if (IsFp) begin : g_fp
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            dispatch_iq_write_qw[k].valid && entry.src[s].valid |-> entry.src[s].domain == GRT_SCHED_FP)
        else $error("write port %0d: source %0d of an FP queue is not FP", k, s);
      end else if (!(IsMem && s == 1)) begin : g_int
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            dispatch_iq_write_qw[k].valid && entry.src[s].valid |-> entry.src[s].domain == GRT_SCHED_INT)
        else $error("write port %0d: source %0d is not integer", k, s);
      end
    end

    if (IsVec || IsVecMem) begin : g_vector_dest
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          dispatch_iq_write_qw[k].valid && entry.dest.valid |->
          vector_domain(
          entry.dest.domain
      ) == !by_dest(
          entry.op_class
      ))
      else
        $error("write port %0d: destination domain does not follow class %0d", k, entry.op_class);

      // The entry's one domain bit holds the destination's domain for V2S
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          dispatch_iq_write_qw[k].valid && by_dest(
          entry.op_class
      ) |-> !entry.src[4].valid)
      else $error("write port %0d: V2S with a scalar source", k);
    end else if (IsMem) begin : g_data
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          dispatch_iq_write_qw[k].valid && entry.dest.valid && entry.src[1].valid |->
          entry.dest.domain == entry.src[1].domain)
      else $error("write port %0d: memory destination and data source differ in domain", k);
    end else begin : g_dest
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          dispatch_iq_write_qw[k].valid && entry.dest.valid |->
          (entry.dest.domain == GRT_SCHED_FP) ==
          (entry.op_class inside {GRT_CLASS_I2F, GRT_CLASS_FMA, GRT_CLASS_F2F, GRT_CLASS_FDIV}))
      else
        $error("write port %0d: destination domain does not follow class %0d", k, entry.op_class);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_count <= CountBits'(iq_dispatch_free_qw))
  else $error("%0d writes with %0d free entries", write_count, iq_dispatch_free_qw);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (entry_write_first_qw & entry_write_second_qw) == '0)
  else $error("both write ports landed in one entry");

  // ---------------------------------------------------------------------------
  // Entries and counts

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_count == occupancy_q)
  else
    $error("%0d valid entries, but writes, frees and squashes leave %0d", valid_count, occupancy_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      CountBits'(iq_dispatch_free_qw) == CountBits'(Entries) - valid_count)
  else $error("free count %0d with %0d valid entries", iq_dispatch_free_qw, valid_count);

  assert property (@(posedge clk_i) disable iff (!rst_ni) age_wrong == '0)
  else $error("age matrix not antisymmetric or not in write order over valid entries");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rob_twice == '0)
  else $error("two valid entries hold one reorder-buffer index");

  for (genvar i = 0; i < Entries; i++) begin : g_entry
    assert property (@(posedge clk_i) disable iff (!rst_ni) entry_written[i] |-> !entry_valid_q[i])
    else $error("entry %0d: written while valid", i);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_valid_q[i] && !entry_squash_ex[i] && !entry_release[i] |=> entry_valid_q[i])
    else $error("entry %0d: lost without a free or squash", i);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_valid_q[i] && entry_release[i] |->
        entry_issued_q[i] || entry_grant_sl[i])
    else $error("entry %0d: freed before it issued", i);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_valid_q[i] && entry_status_wait_q[i] |->
        entry_issued_q[i] && entry_load[i] && int'(entry_track_q[i]) < ShadowSlots)
    else $error("entry %0d: waits for a status without an issued load and a slot", i);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_valid_q[i] && entry_fill_wait_q[i] |-> !entry_issued_q[i] && entry_load[i])
    else $error("entry %0d: waits for a fill while issued or not a load", i);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_grant_sl[i] |-> entry_valid_q[i] && !entry_issued_q[i] && !entry_fill_wait_q[i] &&
        entry_ready[i] && entry_class_ready[i] && !entry_cancel_cm[i])
    else $error("entry %0d: selected while not eligible", i);

    assert property (@(posedge clk_i) disable iff (!rst_ni) entry_grant_sl[i] |-> !older_request[i])
    else $error("entry %0d: selected over an older eligible entry", i);
  end

  // ---------------------------------------------------------------------------
  // Select and issue

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(entry_grant_sl))
  else $error("more than one select in a cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      iq_wake_select_sl.valid == |entry_grant_sl)
  else $error("select output does not follow the grant");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      iq_wake_select_sl.valid |-> wake_iq_class_ready_sl[iq_wake_select_sl.op_class])
  else $error("selected class %0d is not eligible", iq_wake_select_sl.op_class);

  assert property (@(posedge clk_i) disable iff (!rst_ni) iq_exec_issue_is.valid == select_kept_q)
  else
    $error("issue output valid %0b after a kept select %0b", iq_exec_issue_is.valid, select_kept_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      iq_exec_issue_is.valid |-> select_q.valid && iq_exec_issue_is.rob == select_q.rob &&
      iq_exec_issue_is.op_class == select_q.op_class && iq_exec_issue_is.dest == select_q.dest &&
      iq_exec_issue_is.spec == select_q.spec)
  else $error("issue output differs from the select of the last cycle");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind grt_iq grt_iq_checker #(
    .Port   (Port),
    .Entries(NumEntries)
) u_grt_iq_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .dispatch_iq_write_qw  (dispatch_iq_write_qw),
    .iq_dispatch_free_qw   (iq_dispatch_free_qw),
    .wake_iq_class_ready_sl(wake_iq_class_ready_sl),
    .sched_iq_squash_ex    (sched_iq_squash_ex),
    .iq_wake_select_sl     (iq_wake_select_sl),
    .iq_exec_issue_is      (iq_exec_issue_is),
    .write_accept_qw       (write_accept_qw),
    .entry_write_first_qw  (entry_write_first_qw),
    .entry_write_second_qw (entry_write_second_qw),
    .entry_valid_q         (entry_valid_q),
    .entry_issued_q        (entry_issued_q),
    .entry_status_wait_q   (entry_status_wait_q),
    .entry_fill_wait_q     (entry_fill_wait_q),
    .entry_track_q         (entry_track_q),
    .entry_load            (entry_load),
    .entry_ready           (entry_ready),
    .entry_class_ready     (entry_class_ready),
    .entry_cancel_cm       (entry_cancel_cm),
    .entry_squash_ex       (entry_squash_ex),
    .entry_release         (entry_release),
    .entry_request_sl      (entry_request_sl),
    .entry_grant_sl        (entry_grant_sl),
    .entry_older_qw        (entry_older_qw),
    .entry_rob             (entry_rob)
);
