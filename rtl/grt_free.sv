// Circular free list of one domain

module grt_free
  import grt_pkg::*;
#(
    parameter int unsigned NumPhys   = 224,
    parameter int unsigned NumMapped = 31
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // S2 allocation
    input  logic                  [        DecodeWidth-1:0] rename_free_need_s2,
    input  logic                  [        DecodeWidth-1:0] rename_free_alloc_s2,
    input  logic                                            rename_free_commit_s2,
    output grt_tag_t              [        DecodeWidth-1:0] free_rename_tag_s2,
    output logic                                            free_rename_stall_s2,
    // Checkpoints and recovery
    input  grt_checkpoint_write_t [CheckpointsPerGroup-1:0] recover_free_checkpoint_s2,
    input  grt_checkpoint_ref_t                             recover_free_restore_ex,
    input  logic                                            recover_free_flush_r2,
    input  grt_retire_count_t                               recover_free_rewind_wk,
    // Retirement
    input  grt_retire_count_t                               retire_free_advance_r1,
    input  grt_free_push_t                                  retire_free_push_r2,
    // Status
    output logic                  [  $clog2(NumPhys+1)-1:0] free_status_count
);

  localparam int unsigned NumRows = NumPhys / NumBanks;
  localparam int unsigned RowBits = $clog2(NumRows);
  localparam int unsigned BankBits = $clog2(NumBanks);
  localparam int unsigned CountBits = $clog2(NumPhys + 1);
  localparam int unsigned StepBits = BankBits + 1;
  localparam int unsigned StoreBits = $clog2(NumPhys);

  typedef logic [RowBits-1:0] row_t;
  typedef logic [BankBits-1:0] bank_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [StepBits-1:0] step_t;

  // Tags are stored in as few bits as the domain needs and widened at the pop
  typedef logic [StoreBits-1:0] store_tag_t;

  // Position {row, bank} with a lap bit
  typedef struct packed {
    logic  lap;
    row_t  row;
    bank_t bank;
  } pointer_t;

  // Check sizes
  if ((NumPhys % NumBanks) != 0 || NumRows < 2 || NumMapped >= NumPhys
      || NumPhys > (1 << TagBits) || DecodeWidth >= NumBanks || RetireWidth > NumBanks)
  begin : g_size_check
    $error("grt_free: unsupported NumPhys or NumMapped");
  end

  // Step to the next row, wrapping at the end of the array
  function automatic row_t row_after(row_t row);
    if (row == row_t'(NumRows - 1)) begin
      return '0;
    end
    return row + 1'b1;
  endfunction

  // Step to the previous row, wrapping at the start of the array
  function automatic row_t row_before(row_t row);
    if (row == '0) begin
      return row_t'(NumRows - 1);
    end
    return row - 1'b1;
  endfunction

  // Move a pointer forward by up to one row of positions
  function automatic pointer_t advance(pointer_t pointer, step_t amount);
    step_t sum;
    sum = {1'b0, pointer.bank} + amount;
    advance = pointer;
    advance.bank = sum[BankBits-1:0];
    if (sum[BankBits]) begin
      advance.row = row_after(pointer.row);
      if (pointer.row == row_t'(NumRows - 1)) begin
        advance.lap = !pointer.lap;
      end
    end
  endfunction

  // Move a pointer back by up to one row of positions
  function automatic pointer_t retreat(pointer_t pointer, step_t amount);
    step_t difference;
    difference = {1'b0, pointer.bank} - amount;
    retreat = pointer;
    retreat.bank = difference[BankBits-1:0];
    if (difference[BankBits]) begin
      retreat.row = row_before(pointer.row);
      if (pointer.row == '0) begin
        retreat.lap = !pointer.lap;
      end
    end
  endfunction

  // Count positions from lower up to upper
  function automatic count_t span(pointer_t upper, pointer_t lower);
    logic [CountBits:0] difference;
    difference = (CountBits + 1)'({upper.row, upper.bank})
               - (CountBits + 1)'({lower.row, lower.bank});
    if (upper.lap != lower.lap) begin
      difference = difference + (CountBits + 1)'(NumPhys);
    end
    return difference[CountBits-1:0];
  endfunction

  // Give the tag a position holds after reset
  // Free tags come first in ascending order, followed by the mapped tags.
  function automatic store_tag_t reset_tag(int unsigned position);
    if (position + NumMapped < NumPhys) begin
      return store_tag_t'(position + NumMapped);
    end
    return store_tag_t'(position + NumMapped - NumPhys);
  endfunction

  // List state
  store_tag_t [NumBanks-1:0][NumRows-1:0] array_q;
  store_tag_t [NumBanks-1:0] window_q;
  store_tag_t [NumBanks-1:0] window_d;
  logic [NumBanks-1:0] window_load;
  logic reload_q;
  pointer_t head_q;
  pointer_t head_d;
  logic head_load;
  pointer_t committed_q;
  pointer_t tail_q;
  count_t count_q;
  count_t count_d;
  pointer_t [NumCheckpoints-1:0] checkpoint_head_q;
  pointer_t [NumCheckpoints-1:0] checkpoint_head_d;
  logic [NumCheckpoints-1:0] checkpoint_load;

  // Allocation counts
  grt_group_count_t [DecodeWidth-1:0] alloc_before;
  grt_group_count_t alloc_count;
  grt_group_count_t pop_count;
  grt_group_count_t need_count;
  grt_group_count_t [CheckpointsPerGroup-1:0] alloc_through;

  // Neighbouring rows
  logic [NumBanks-1:0] head_wrapped;
  logic [NumBanks-1:0] tail_wrapped;
  row_t head_row_next;
  row_t head_row_after_next;
  row_t tail_row_next;

  // Recovery
  logic recover;
  logic rewind;
  pointer_t restore_head;
  pointer_t recover_head;
  pointer_t rewind_head;
  pointer_t pop_head;

  // Mark banks whose window entry lies in the next row
  assign head_wrapped = NumBanks'((1 << head_q.bank) - 1);
  assign tail_wrapped = NumBanks'((1 << tail_q.bank) - 1);

  assign head_row_next = row_after(head_q.row);
  assign head_row_after_next = row_after(head_row_next);
  assign tail_row_next = row_after(tail_q.row);

  // Count allocations ahead of each slot
  for (genvar slot = 0; slot < DecodeWidth; slot++) begin : g_slot
    logic  [DecodeWidth-1:0] earlier;
    bank_t                   select;

    assign earlier = rename_free_alloc_s2 & DecodeWidth'((1 << slot) - 1);
    assign alloc_before[slot] = grt_group_count_t'($countones(earlier));

    // Select the tag for this slot
    assign select = head_q.bank + bank_t'(alloc_before[slot]);
    assign free_rename_tag_s2[slot] = grt_tag_t'(window_q[select]);
  end

  assign alloc_count = grt_group_count_t'($countones(rename_free_alloc_s2));
  assign need_count = grt_group_count_t'($countones(rename_free_need_s2));
  assign pop_count = rename_free_commit_s2 ? alloc_count : '0;

  // Stall on too few free tags
  assign free_rename_stall_s2 = count_q < count_t'(need_count);

  assign free_status_count = count_q;

  // Count allocations up to each checkpoint slot
  for (genvar port = 0; port < CheckpointsPerGroup; port++) begin : g_checkpoint_port
    logic [DecodeWidth-1:0] through;

    always_comb begin
      for (int unsigned slot = 0; slot < DecodeWidth; slot++) begin
        through[slot] = rename_free_alloc_s2[slot]
                        && (grt_slot_t'(slot) <= recover_free_checkpoint_s2[port].slot);
      end
    end

    assign alloc_through[port] = grt_group_count_t'($countones(through));
  end

  // Route checkpoint writes
  always_comb begin
    for (int unsigned checkpoint = 0; checkpoint < NumCheckpoints; checkpoint++) begin
      checkpoint_load[checkpoint]   = 1'b0;
      checkpoint_head_d[checkpoint] = head_q;
      for (int unsigned port = 0; port < CheckpointsPerGroup; port++) begin
        if (rename_free_commit_s2 && recover_free_checkpoint_s2[port].valid
            && (recover_free_checkpoint_s2[port].checkpoint == grt_checkpoint_t'(checkpoint))) begin
          checkpoint_load[checkpoint]   = 1'b1;
          checkpoint_head_d[checkpoint] = advance(head_q, step_t'(alloc_through[port]));
        end
      end
    end
  end

  // Store checkpointed heads
  // No reset is needed, because a checkpoint is always written before it can be restored.
  always_ff @(posedge clk_i) begin
    for (int unsigned checkpoint = 0; checkpoint < NumCheckpoints; checkpoint++) begin
      if (checkpoint_load[checkpoint]) begin
        checkpoint_head_q[checkpoint] <= checkpoint_head_d[checkpoint];
      end
    end
  end

  assign restore_head = checkpoint_head_q[recover_free_restore_ex.checkpoint];
  assign recover = recover_free_flush_r2 || recover_free_restore_ex.valid;
  assign recover_head = recover_free_flush_r2 ? committed_q : restore_head;
  assign rewind = recover_free_rewind_wk != '0;
  assign rewind_head = retreat(head_q, step_t'(recover_free_rewind_wk));
  assign pop_head = advance(head_q, step_t'(pop_count));

  // Select the next head
  // Sources are in priority order.
  always_comb begin
    head_load = 1'b1;
    if (recover) begin
      head_d = recover_head;
    end else if (rewind) begin
      head_d = rewind_head;
    end else if (rename_free_commit_s2) begin
      head_d = pop_head;
    end else begin
      head_load = 1'b0;
      head_d = head_q;
    end
  end

  // Update the free count
  always_comb begin
    if (recover) begin
      count_d = span(tail_q, recover_head);
    end else if (rewind) begin
      count_d = count_q + count_t'(recover_free_rewind_wk);
    end else begin
      count_d = count_q - count_t'(pop_count);
    end
    count_d = count_d + count_t'(retire_free_push_r2.count);
  end

  // Register pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      committed_q <= '0;
      tail_q <= pointer_t'(NumPhys - NumMapped);
      count_q <= count_t'(NumPhys - NumMapped);
      reload_q <= 1'b0;
    end else begin
      if (head_load) begin
        head_q <= head_d;
      end
      if (retire_free_advance_r1 != '0) begin
        committed_q <= advance(committed_q, step_t'(retire_free_advance_r1));
      end
      if (retire_free_push_r2.count != '0) begin
        tail_q <= advance(tail_q, step_t'(retire_free_push_r2.count));
      end
      count_q  <= count_d;
      reload_q <= recover || rewind;
    end
  end

  // Pop, push and refill each bank
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    bank_t      pop_offset;
    bank_t      push_offset;
    logic       popped;
    logic       pushed;
    row_t       window_row;
    row_t       refill_row;
    row_t       read_row;
    row_t       push_row;
    store_tag_t read_tag;
    store_tag_t push_tag;
    logic       push_hits_window;
    logic       push_hits_refill;

    // Find the rows the window holds and refills
    assign window_row = head_wrapped[bank] ? head_row_next : head_q.row;
    assign refill_row = head_wrapped[bank] ? head_row_after_next : head_row_next;

    // Read the array
    // A reload reads the rows the window holds, otherwise the rows that follow them.
    assign read_row = reload_q ? window_row : refill_row;
    assign read_tag = array_q[bank][read_row];

    // Find pops
    assign pop_offset = bank_t'(bank) - head_q.bank;
    assign popped = pop_offset < bank_t'(pop_count);

    // Find pushes
    assign push_offset = bank_t'(bank) - tail_q.bank;
    assign pushed = step_t'(push_offset) < retire_free_push_r2.count;
    assign push_row = tail_wrapped[bank] ? tail_row_next : tail_q.row;
    assign push_tag = retire_free_push_r2.tag[push_offset][StoreBits-1:0];

    // Bypass pushes into the window
    assign push_hits_window = pushed && (push_row == window_row);
    assign push_hits_refill = pushed && (push_row == refill_row);

    // Choose the next window entry
    always_comb begin
      window_load[bank] = 1'b1;
      if (popped) begin
        window_d[bank] = push_hits_refill ? push_tag : read_tag;
      end else if (push_hits_window) begin
        window_d[bank] = push_tag;
      end else begin
        window_load[bank] = reload_q;
        window_d[bank] = read_tag;
      end
    end

    // Write the array bank
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned row = 0; row < NumRows; row++) begin
          array_q[bank][row] <= reset_tag(row * NumBanks + bank);
        end
      end else if (pushed) begin
        array_q[bank][push_row] <= push_tag;
      end
    end
  end

  // Load the window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        window_q[bank] <= reset_tag(bank);
      end
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (window_load[bank]) begin
          window_q[bank] <= window_d[bank];
        end
      end
    end
  end

endmodule
