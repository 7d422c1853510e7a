// Directed test list

function automatic grt_tb_test grt_tb_directed_test(string name);
  grt_tb_dir_chain6 chain6;
  grt_tb_dir_redirect_retire redirect_retire;
  grt_tb_dir_cross_move cross_move;
  grt_tb_dir_fp_dry fp_dry;
  grt_tb_dir_reset reset;
  grt_tb_dir_redirect_resume redirect_resume;
  grt_tb_dir_flush_resume flush_resume;
  grt_tb_dir_back_to_back back_to_back;
  grt_tb_dir_stall_departed stall_departed;
  grt_tb_dir_int_dry int_dry;
  grt_tb_dir_split_withdraw split_withdraw;
  grt_tb_dir_checkpoint_reuse checkpoint_reuse;
  grt_tb_dir_branch_dense branch_dense;
  grt_tb_dir_split_payload split_payload;
  grt_tb_dir_move_forms move_forms;
  grt_tb_dir_elim_consumer elim_consumer;
  grt_tb_dir_shared_root shared_root;
  grt_tb_dir_elim_saturate elim_saturate;
  grt_tb_dir_elim_queue_full elim_queue_full;
  grt_tb_dir_elim_retire_release elim_retire_release;
  grt_tb_dir_walk_empty walk_empty;
  grt_tb_dir_walk_full walk_full;
  grt_tb_perf_walk perf_walk;
  grt_tb_dir_walk_nested walk_nested;
  grt_tb_dir_walk_checkpoint walk_checkpoint;
  grt_tb_dir_walk_flush walk_flush;
  grt_tb_dir_elim_move_release elim_move_release;
  grt_tb_dir_elim_double_move elim_double_move;
  grt_tb_dir_elim_table_full elim_table_full;
  grt_tb_dir_elim_table_recover elim_table_recover;
  grt_tb_dir_restore_repeat restore_repeat;
  grt_tb_dir_restore_walk restore_walk;
  grt_tb_dir_split_checkpoint split_checkpoint;
  case (name)
    "dir_chain6": begin
      chain6 = new();
      return chain6;
    end
    "dir_redirect_retire": begin
      redirect_retire = new();
      return redirect_retire;
    end
    "dir_cross_move": begin
      cross_move = new();
      return cross_move;
    end
    "dir_fp_dry": begin
      fp_dry = new();
      return fp_dry;
    end
    "dir_reset": begin
      reset = new();
      return reset;
    end
    "dir_redirect_resume": begin
      redirect_resume = new();
      return redirect_resume;
    end
    "dir_flush_resume": begin
      flush_resume = new();
      return flush_resume;
    end
    "dir_back_to_back": begin
      back_to_back = new();
      return back_to_back;
    end
    "dir_stall_departed": begin
      stall_departed = new();
      return stall_departed;
    end
    "dir_int_dry": begin
      int_dry = new();
      return int_dry;
    end
    "dir_split_withdraw": begin
      split_withdraw = new();
      return split_withdraw;
    end
    "dir_checkpoint_reuse": begin
      checkpoint_reuse = new();
      return checkpoint_reuse;
    end
    "dir_branch_dense": begin
      branch_dense = new();
      return branch_dense;
    end
    "dir_split_payload": begin
      split_payload = new();
      return split_payload;
    end
    "dir_move_forms": begin
      move_forms = new();
      return move_forms;
    end
    "dir_elim_consumer": begin
      elim_consumer = new();
      return elim_consumer;
    end
    "dir_shared_root": begin
      shared_root = new();
      return shared_root;
    end
    "dir_elim_saturate": begin
      elim_saturate = new();
      return elim_saturate;
    end
    "dir_elim_queue_full": begin
      elim_queue_full = new();
      return elim_queue_full;
    end
    "dir_elim_retire_release": begin
      elim_retire_release = new();
      return elim_retire_release;
    end
    "dir_walk_empty": begin
      walk_empty = new();
      return walk_empty;
    end
    "dir_walk_full": begin
      walk_full = new();
      return walk_full;
    end
    "perf_walk": begin
      perf_walk = new();
      return perf_walk;
    end
    "dir_walk_nested": begin
      walk_nested = new();
      return walk_nested;
    end
    "dir_walk_checkpoint": begin
      walk_checkpoint = new();
      return walk_checkpoint;
    end
    "dir_walk_flush": begin
      walk_flush = new();
      return walk_flush;
    end
    "dir_elim_move_release": begin
      elim_move_release = new();
      return elim_move_release;
    end
    "dir_elim_double_move": begin
      elim_double_move = new();
      return elim_double_move;
    end
    "dir_elim_table_full": begin
      elim_table_full = new();
      return elim_table_full;
    end
    "dir_elim_table_recover": begin
      elim_table_recover = new();
      return elim_table_recover;
    end
    "dir_restore_repeat": begin
      restore_repeat = new();
      return restore_repeat;
    end
    "dir_restore_walk": begin
      restore_walk = new();
      return restore_walk;
    end
    "dir_split_checkpoint": begin
      split_checkpoint = new();
      return split_checkpoint;
    end
    default: return null;
  endcase
endfunction
