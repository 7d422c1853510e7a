// Vector rename map

module grt_vmap
  import grt_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  grt_lookup_t           [       MapReadPorts-1:0] steer_map_lookup_s1,
    input  grt_steer_slot_t       [        DecodeWidth-1:0] steer_map_slot_s1,
    input  logic                                            rename_map_load_s1,
    input  grt_lookup_t           [       MapReadPorts-1:0] rename_map_lookup_s2,
    input  grt_steer_slot_t       [        DecodeWidth-1:0] rename_map_slot_s2,
    input  grt_tag_t              [        DecodeWidth-1:0] rename_map_dest_tag_s2,
    input  logic                                            rename_map_commit_s2,
    output grt_tag_t              [       MapReadPorts-1:0] map_rename_src_tag_s2,
    output grt_tag_t              [        DecodeWidth-1:0] map_rename_old_tag_s2,
    output grt_tag_t              [       MapReadPorts-1:0] map_busy_read_tag_s2,
    output grt_tag_t              [        DecodeWidth-1:0] map_busy_departed_tag_s2,
    input  grt_checkpoint_write_t [CheckpointsPerGroup-1:0] recover_map_checkpoint_s2,
    input  grt_checkpoint_ref_t                             recover_map_restore_ex,
    input  logic                                            recover_map_flush_r2,
    input  grt_rob_entry_t        [          WalkWidth-1:0] recover_map_walk_wk,
    input  grt_map_write_t        [        RetireWidth-1:0] retire_map_write_r1
);

  // Store vector tags without the port's top bits, which are always low
  localparam int unsigned VecTagBits = $clog2(PhysRegs[GRT_DOMAIN_VEC]);

  typedef logic [VecTagBits-1:0] vec_tag_t;

  vec_tag_t [ DecodeWidth-1:0] dest_tag_s2;
  vec_tag_t [MapReadPorts-1:0] source_tag_s2;
  vec_tag_t [ DecodeWidth-1:0] old_tag_s2;
  vec_tag_t [MapReadPorts-1:0] read_tag_s2;
  vec_tag_t [ DecodeWidth-1:0] departed_tag_s2;
  logic                        unused_dest_tag;

  // Narrow the allocated tags
  always_comb begin
    unused_dest_tag = 1'b0;
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      dest_tag_s2[i] = rename_map_dest_tag_s2[i][VecTagBits-1:0];
      unused_dest_tag ^= ^(rename_map_dest_tag_s2[i] >> VecTagBits);
    end
  end

  grt_map_table #(
      .Domain     (GRT_DOMAIN_VEC),
      .FirstIndex (0),
      .store_tag_t(vec_tag_t)
  ) u_grt_map_table (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .steer_map_lookup_s1      (steer_map_lookup_s1),
      .steer_map_slot_s1        (steer_map_slot_s1),
      .rename_map_load_s1       (rename_map_load_s1),
      .rename_map_lookup_s2     (rename_map_lookup_s2),
      .rename_map_slot_s2       (rename_map_slot_s2),
      .rename_map_dest_tag_s2   (dest_tag_s2),
      .rename_map_commit_s2     (rename_map_commit_s2),
      .map_rename_src_tag_s2    (source_tag_s2),
      .map_rename_old_tag_s2    (old_tag_s2),
      .map_busy_read_tag_s2     (read_tag_s2),
      .map_busy_departed_tag_s2 (departed_tag_s2),
      .recover_map_checkpoint_s2(recover_map_checkpoint_s2),
      .recover_map_restore_ex   (recover_map_restore_ex),
      .recover_map_flush_r2     (recover_map_flush_r2),
      .recover_map_walk_wk      (recover_map_walk_wk),
      .retire_map_write_r1      (retire_map_write_r1)
  );

  // Widen the read tags with the top bits low
  always_comb begin
    for (int unsigned p = 0; p < MapReadPorts; p++) begin
      map_rename_src_tag_s2[p] = grt_tag_t'(source_tag_s2[p]);
      map_busy_read_tag_s2[p]  = grt_tag_t'(read_tag_s2[p]);
    end
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      map_rename_old_tag_s2[i]    = grt_tag_t'(old_tag_s2[i]);
      map_busy_departed_tag_s2[i] = grt_tag_t'(departed_tag_s2[i]);
    end
  end

endmodule
