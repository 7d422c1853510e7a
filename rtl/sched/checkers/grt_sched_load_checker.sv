// Load shadow checker

module grt_sched_load_checker
  import grt_sched_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input grt_select_t      [NumLoadPorts-1:0] iq_load_select_sl,
    input grt_load_status_t [NumLoadPorts-1:0] load_sched_status_ls,
    input grt_squash_t                         sched_load_squash_ex,
    input grt_shadow_slot_t [NumLoadPorts-1:0] load_all_slot_sl,
    input grt_spec_t                           load_all_cancel_cm,
    input grt_spec_t                           load_all_confirm_cm,
    input grt_load_result_t [NumLoadPorts-1:0] load_iq_result_cm,
    input logic             [    SpecBits-1:0] record_valid_q,
    input logic             [    SpecBits-1:0] record_write,
    input logic             [    SpecBits-1:0] record_live,
    input logic             [NumLoadPorts-1:0] status_take
);

  localparam int unsigned StatusDelay = 4;

  // Loads of the last cycles, kept apart from the unit's own pipeline
  logic [NumLoadPorts-1:0][StatusDelay-1:0] history_valid_q;
  grt_shadow_slot_t [NumLoadPorts-1:0][StatusDelay-1:0] history_slot_q;
  grt_shadow_slot_t [NumLoadPorts-1:0] slot_next;
  logic [NumLoadPorts-1:0] status_due;
  logic [NumLoadPorts-1:0] status_live;
  logic started_q;

  always_comb begin
    for (int unsigned p = 0; p < NumLoadPorts; p++) begin
      automatic int unsigned bit_index = p * ShadowSlots + int'(history_slot_q[p][StatusDelay-1]);
      status_due[p] = history_valid_q[p][StatusDelay-1];
      status_live[p] = status_due[p] && bit_index < SpecBits && record_live[bit_index%SpecBits];
      slot_next[p]   = (int'(load_all_slot_sl[p]) == ShadowSlots - 1) ? '0 : load_all_slot_sl[p] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_valid_q <= '0;
      history_slot_q  <= '0;
      started_q       <= 1'b0;
    end else begin
      started_q <= 1'b1;
      for (int unsigned p = 0; p < NumLoadPorts; p++) begin
        history_valid_q[p] <= {
          history_valid_q[p][StatusDelay-2:0],
          iq_load_select_sl[p].valid && iq_load_select_sl[p].op_class == GRT_CLASS_LOAD
                               && !squashed(
              iq_load_select_sl[p].rob, sched_load_squash_ex
          )
        };
        history_slot_q[p] <= {history_slot_q[p][StatusDelay-2:0], load_all_slot_sl[p]};
      end
    end
  end

  // Waive the reset check
  // The reset is also sampled by disable iff, which is no synchronous use in the design.
  /* verilator lint_off SYNCASYNCNET */

  // Slots
  assert property (@(posedge clk_i) disable iff (!rst_ni) (record_write & record_valid_q) == '0)
  else
    $error(
        "a load takes slots %h while their previous records are live", record_write & record_valid_q
    );

  for (genvar p = 0; p < NumLoadPorts; p++) begin : g_port
    assert property (@(posedge clk_i) disable iff (!rst_ni) int'(load_all_slot_sl[p]) < ShadowSlots)
    else $error("load port %0d: slot %0d out of range", p, load_all_slot_sl[p]);

    assert property (@(posedge clk_i) disable iff (!rst_ni) !started_q |-> load_all_slot_sl[p] == '0)
    else $error("load port %0d: slot counter does not start at zero", p);

    assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 load_all_slot_sl[p] == $past(
        slot_next[p]
    ))
    else $error("load port %0d: slot counter does not step by one", p);

    // Statuses
    assert property (@(posedge clk_i) disable iff (!rst_ni) status_take[p] |-> status_live[p])
    else $error("load port %0d: status acted upon without a live record", p);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        status_live[p] && load_sched_status_ls[p].valid |-> status_take[p])
    else $error("load port %0d: status of a live record ignored", p);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        load_sched_status_ls[p].valid && status_due[p] |->
        load_sched_status_ls[p].kind inside {GRT_LOAD_HIT, GRT_LOAD_MISS, GRT_LOAD_RETRY})
    else $error("load port %0d: status of unknown kind %0d", p, load_sched_status_ls[p].kind);

    // The load pipe owes a status to every load still live in its status cycle
    assert property (@(posedge clk_i) disable iff (!rst_ni) status_live[p] |-> load_sched_status_ls[p].valid)
    else $error("load port %0d: no status for a live load", p);

    // Results match the masks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        load_iq_result_cm[p].valid |->
        (load_iq_result_cm[p].kind == GRT_LOAD_HIT ?
         load_all_confirm_cm[p*ShadowSlots+int'(load_iq_result_cm[p].slot)] :
         load_all_cancel_cm[p*ShadowSlots+int'(load_iq_result_cm[p].slot)]))
    else
      $error(
          "load port %0d: result for slot %0d without its mask bit", p, load_iq_result_cm[p].slot
      );
  end

  // Masks
  assert property (@(posedge clk_i) disable iff (!rst_ni) (load_all_cancel_cm & load_all_confirm_cm) == '0)
  else $error("cancel %h and confirm %h overlap", load_all_cancel_cm, load_all_confirm_cm);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((load_all_cancel_cm | load_all_confirm_cm) & ~record_valid_q) == '0)
  else
    $error(
        "masks %h name slots without a live record %h",
        load_all_cancel_cm | load_all_confirm_cm,
        record_valid_q
    );

  assert property (@(posedge clk_i) !rst_ni |-> load_all_cancel_cm == '0 && load_all_confirm_cm == '0)
  else $error("mask during reset");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind grt_sched_load grt_sched_load_checker u_grt_sched_load_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .iq_load_select_sl   (iq_load_select_sl),
    .load_sched_status_ls(load_sched_status_ls),
    .sched_load_squash_ex(sched_load_squash_ex),
    .load_all_slot_sl    (load_all_slot_sl),
    .load_all_cancel_cm  (load_all_cancel_cm),
    .load_all_confirm_cm (load_all_confirm_cm),
    .load_iq_result_cm   (load_iq_result_cm),
    .record_valid_q      (record_valid_q),
    .record_write        (record_write),
    .record_live         (record_live),
    .status_take         (status_take)
);
