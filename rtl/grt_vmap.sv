// Vector rename map

module grt_vmap
  import grt_pkg::*;
(
  input  logic                                            clk_i,
  input  logic                                            rst_ni,
  input  grt_lookup_t           [MapReadPorts-1:0]        steer_map_lookup_s1,
  input  grt_steer_slot_t       [ DecodeWidth-1:0]        steer_map_slot_s1,
  input  logic                                            rename_map_load_s1,
  input  grt_lookup_t           [MapReadPorts-1:0]        rename_map_lookup_s2,
  input  grt_steer_slot_t       [ DecodeWidth-1:0]        rename_map_slot_s2,
  input  grt_tag_t              [ DecodeWidth-1:0]        rename_map_dest_tag_s2,
  input  logic                                            rename_map_commit_s2,
  output grt_tag_t              [MapReadPorts-1:0]        map_rename_src_tag_s2,
  output grt_tag_t              [ DecodeWidth-1:0]        map_rename_old_tag_s2,
  output grt_tag_t              [MapReadPorts-1:0]        map_busy_read_tag_s2,
  output grt_tag_t              [ DecodeWidth-1:0]        map_busy_departed_tag_s2,
  input  grt_checkpoint_write_t [CheckpointsPerGroup-1:0] recover_map_checkpoint_s2,
  input  grt_checkpoint_ref_t                             recover_map_restore_ex,
  input  logic                                            recover_map_flush_r2,
  input  grt_rob_entry_t        [WalkWidth-1:0]          recover_map_walk_wk,
  input  grt_map_write_t        [ RetireWidth-1:0]        retire_map_write_r1
);

  grt_map_table #(
    .Domain    (GRT_DOMAIN_VEC),
    .FirstIndex(0)
  ) u_grt_map_table (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .steer_map_lookup_s1      (steer_map_lookup_s1),
    .steer_map_slot_s1        (steer_map_slot_s1),
    .rename_map_load_s1       (rename_map_load_s1),
    .rename_map_lookup_s2     (rename_map_lookup_s2),
    .rename_map_slot_s2       (rename_map_slot_s2),
    .rename_map_dest_tag_s2   (rename_map_dest_tag_s2),
    .rename_map_commit_s2     (rename_map_commit_s2),
    .map_rename_src_tag_s2    (map_rename_src_tag_s2),
    .map_rename_old_tag_s2    (map_rename_old_tag_s2),
    .map_busy_read_tag_s2     (map_busy_read_tag_s2),
    .map_busy_departed_tag_s2 (map_busy_departed_tag_s2),
    .recover_map_checkpoint_s2(recover_map_checkpoint_s2),
    .recover_map_restore_ex   (recover_map_restore_ex),
    .recover_map_flush_r2     (recover_map_flush_r2),
    .recover_map_walk_wk      (recover_map_walk_wk),
    .retire_map_write_r1      (retire_map_write_r1)
  );

endmodule
