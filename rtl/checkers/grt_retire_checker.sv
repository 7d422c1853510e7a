// Retirement checker

module grt_retire_checker
  import grt_pkg::*;
(
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input grt_rob_entry_t    [RetireWidth-1:0]                  rob_retire_entry_rt,
    input grt_map_write_t    [ NumDomains-1:0][RetireWidth-1:0] retire_map_write_r1,
    input grt_retire_count_t [ NumDomains-1:0]                  retire_free_advance_r1,
    input grt_release_t      [ NumDomains-1:0][RetireWidth-1:0] retire_mvelim_release_r1,
    input logic              [ NumDomains-1:0][RetireWidth-1:0] mvelim_retire_free_r1,
    input grt_free_push_t    [ NumDomains-1:0]                  retire_free_push_r2,
    input logic              [RetireWidth-1:0]                  entry_release_r1
);

  grt_map_write_t    [ NumDomains-1:0][RetireWidth-1:0] expect_write_rt;
  grt_map_write_t    [ NumDomains-1:0][RetireWidth-1:0] expect_write_r1;
  grt_retire_count_t [ NumDomains-1:0]                  expect_advance_rt;
  grt_retire_count_t [ NumDomains-1:0]                  expect_advance_r1;
  grt_release_t      [ NumDomains-1:0][RetireWidth-1:0] expect_mvelim_rt;
  grt_release_t      [ NumDomains-1:0][RetireWidth-1:0] expect_mvelim_r1;
  grt_free_push_t    [ NumDomains-1:0]                  expect_push_r1;
  grt_free_push_t    [ NumDomains-1:0]                  expect_push_r2;
  logic              [RetireWidth-1:0]                  expect_release_r1;

  // Predict the first stage from the port, one entry at a time
  always_comb begin
    expect_write_rt   = '0;
    expect_advance_rt = '0;
    expect_mvelim_rt  = '0;
    for (int unsigned k = 0; k < RetireWidth; k++) begin
      if (rob_retire_entry_rt[k].valid && rob_retire_entry_rt[k].dest.valid &&
          int'(rob_retire_entry_rt[k].dest.domain) < NumDomains) begin
        automatic int unsigned d = int'(rob_retire_entry_rt[k].dest.domain);
        expect_write_rt[d][k].valid = 1'b1;
        expect_write_rt[d][k].index = rob_retire_entry_rt[k].dest.index;
        expect_write_rt[d][k].tag   = rob_retire_entry_rt[k].dest.tag;
        if (!rob_retire_entry_rt[k].eliminated) begin
          expect_advance_rt[d] += 1'b1;
        end
        expect_mvelim_rt[d][k].valid = 1'b1;
        expect_mvelim_rt[d][k].eliminated = rob_retire_entry_rt[k].eliminated;
        expect_mvelim_rt[d][k].tag = rob_retire_entry_rt[k].dest.tag;
        expect_mvelim_rt[d][k].old_tag = rob_retire_entry_rt[k].dest.old_tag;
      end
    end
  end

  // Predict the push from the freed entries
  always_comb begin
    expect_push_r1    = '0;
    expect_release_r1 = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned k = 0; k < RetireWidth; k++) begin
        if (expect_mvelim_r1[d][k].valid && mvelim_retire_free_r1[d][k]) begin
          expect_release_r1[k] = 1'b1;
          expect_push_r1[d].tag[expect_push_r1[d].count] = expect_mvelim_r1[d][k].old_tag;
          expect_push_r1[d].count += 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_write_r1   <= '0;
      expect_advance_r1 <= '0;
      expect_mvelim_r1  <= '0;
      expect_push_r2    <= '0;
    end else begin
      expect_write_r1   <= expect_write_rt;
      expect_advance_r1 <= expect_advance_rt;
      expect_mvelim_r1  <= expect_mvelim_rt;
      expect_push_r2    <= expect_push_r1;
    end
  end

  // Waive the reset check
  // The reset is also sampled by disable iff, which is no synchronous use in
  // the design.
  /* verilator lint_off SYNCASYNCNET */

  // Retirement port
  for (genvar k = 0; k < RetireWidth; k++) begin : gen_entry
    if (k > 0) begin : gen_prefix
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          rob_retire_entry_rt[k].valid |-> rob_retire_entry_rt[k-1].valid)
      else $error("retire slot %0d valid after an invalid slot", k);
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rob_retire_entry_rt[k].valid && rob_retire_entry_rt[k].dest.valid |->
        int'(rob_retire_entry_rt[k].dest.domain) < NumDomains)
    else $error("retire slot %0d: unknown domain", k);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rob_retire_entry_rt[k].valid && rob_retire_entry_rt[k].dest.valid &&
        rob_retire_entry_rt[k].dest.domain == GRT_DOMAIN_INT |->
        rob_retire_entry_rt[k].dest.index >= grt_reg_t'(FirstReg[GRT_DOMAIN_INT]))
    else $error("retire slot %0d: x0 destination marked as renamed", k);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rob_retire_entry_rt[k].valid && rob_retire_entry_rt[k].eliminated |->
        rob_retire_entry_rt[k].dest.valid)
    else $error("retire slot %0d: eliminated without a destination", k);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rob_retire_entry_rt[k].valid && rob_retire_entry_rt[k].eliminated |->
        rob_retire_entry_rt[k].dest.domain inside {GRT_DOMAIN_INT, GRT_DOMAIN_FP})
    else $error("retire slot %0d: eliminated outside the integer and FP domains", k);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_release_r1[k] == expect_release_r1[k])
    else $error("retire slot %0d: wrong release decision", k);
  end

  // First stage
  for (genvar d = 0; d < NumDomains; d++) begin : gen_domain
    for (genvar k = 0; k < RetireWidth; k++) begin : gen_write
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          retire_map_write_r1[d][k].valid == expect_write_r1[d][k].valid)
      else $error("domain %0d slot %0d: wrong committed-map write enable", d, k);

      assert property (@(posedge clk_i) disable iff (!rst_ni)
          expect_write_r1[d][k].valid |-> retire_map_write_r1[d][k] == expect_write_r1[d][k])
      else $error("domain %0d slot %0d: wrong committed-map write", d, k);

      assert property (@(posedge clk_i) disable iff (!rst_ni)
          retire_mvelim_release_r1[d][k].valid == expect_mvelim_r1[d][k].valid)
      else $error("domain %0d slot %0d: wrong release valid", d, k);

      assert property (@(posedge clk_i) disable iff (!rst_ni)
          expect_mvelim_r1[d][k].valid |-> retire_mvelim_release_r1[d][k] == expect_mvelim_r1[d][k])
      else $error("domain %0d slot %0d: wrong release payload", d, k);
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_free_advance_r1[d] == expect_advance_r1[d])
    else
      $error(
          "domain %0d: advance %0d, expected %0d",
          d,
          retire_free_advance_r1[d],
          expect_advance_r1[d]
      );

    // Second stage
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_free_push_r2[d] == expect_push_r2[d])
    else $error("domain %0d: wrong free-list push", d);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind grt_retire grt_retire_checker u_grt_retire_checker (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .rob_retire_entry_rt     (rob_retire_entry_rt),
    .retire_map_write_r1     (retire_map_write_r1),
    .retire_free_advance_r1  (retire_free_advance_r1),
    .retire_mvelim_release_r1(retire_mvelim_release_r1),
    .mvelim_retire_free_r1   (mvelim_retire_free_r1),
    .retire_free_push_r2     (retire_free_push_r2),
    .entry_release_r1        (entry_release_r1)
);
