// Vector build tests

`ifdef GRT_VECTOR
// Vector mix with vector-scalar operands and scalar results
class grt_sched_tb_random_vector extends grt_sched_tb_test;
  int class_issues[NumClasses];
  int scalar_consumers;
  int indexed_loads;
  int indexed_stores;

  virtual function void configure();
    knobs.class_weight = '{20, 4, 2, 1, 2, 10, 4, 6, 2, 2, 1, 16, 10, 6, 8, 6};
    knobs.vector_scalar_rate = 500;
    knobs.dependent_rate = 700;
    knobs.uops = 5000;
    knobs.cycles = 80000;
  endfunction

  // Count the scalar consumers of V2S results
  virtual function void on_complete(grt_sched_tb_env env, grt_sched_tb_instance run);
    super.on_complete(env, run);
    class_issues[run.uop.inst.op_class]++;
    if (run.uop.src[1].valid && run.uop.src[1].domain == GRT_SCHED_VEC) begin
      if (run.uop.inst.op_class == GRT_CLASS_VLOAD) indexed_loads++;
      if (run.uop.inst.op_class == GRT_CLASS_VSTORE && run.uop.src[2].valid) indexed_stores++;
    end
    if (run.port < NumScalarPorts)
      for (int k = 0; k < NumSources; k++)
        if (run.uop.producer[k] != null && run.uop.producer[k].inst.op_class == GRT_CLASS_V2S) scalar_consumers++;
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    for (int c = int'(GRT_CLASS_VALU); c < NumClasses; c++) begin
      grt_sched_tb_log::info($sformatf("%s completed %0d", grt_sched_class_e'(c), class_issues[c]));
      check(class_issues[c] >= 50, $sformatf("fewer than 50 completions of %s", grt_sched_class_e'(c)));
    end
    grt_sched_tb_log::info($sformatf("scalar consumers of V2S results %0d, vector selects with a load's bit %0d",
                                     scalar_consumers, env.exec.vector_speculative));
    check(scalar_consumers >= 20, "fewer than 20 scalar consumers of V2S results");
    grt_sched_tb_log::info($sformatf("indexed vector loads completed %0d, indexed stores with data %0d", indexed_loads,
                                     indexed_stores));
    check(indexed_loads >= 20, "fewer than 20 indexed vector loads");
    check(indexed_stores >= 20, "fewer than 20 indexed vector stores");
    check(env.exec.vector_speculative >= 20, "fewer than 20 vector selects under a load's shadow");
    check(env.exec.vector_notices >= 50, "fewer than 50 vector-load notices");
  endfunction
endclass

// The vector mix with frequent redirects and flushes
class grt_sched_tb_random_vector_squash extends grt_sched_tb_random_vector;
  virtual function void configure();
    super.configure();
    knobs.mispredict_rate = 200;
    knobs.exception_rate = 15;
    knobs.miss_rate = 150;
    knobs.vector_load_max = 40;
    knobs.uops = 6000;
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    super.finish(env);
    check(env.exec.redirects >= 50, "fewer than 50 redirects");
    check(env.exec.flushes >= 10, "fewer than 10 flushes");
  endfunction
endclass

// Four vector loads in flight with notices in reverse order, a fifth one held for a record, and their consumers
class grt_sched_tb_dir_vector_notice extends grt_sched_tb_directed;
  grt_sched_tb_inst loads[$];
  grt_sched_tb_inst waiting[$];
  grt_sched_tb_inst dependents[$];
  grt_sched_tb_inst consumers[$];
  int most_held;
  int reversed;

  virtual function void add_program();
    grt_sched_tb_inst load;
    grt_sched_tb_inst scalar;
    for (int round = 0; round < 4; round++) begin
      // Four loads whose notices come last to first, one of them without a destination
      for (int i = 0; i < VecLoadRecords; i++) begin
        load = stream.add(GRT_CLASS_VLOAD, i == 2 ? "-" : $sformatf("v%0d", 4 + i), "x1", i == 1 ? "x2" : "-",
                          i == 3 ? "v20" : "-", i == 3 ? "v0" : "-");
        load.divide_latency = 24 - 3 * i;
        if (i == 0) load.group_start = 1'b1;
        loads.push_back(load);
      end

      // A fifth load, which waits for the first record to free
      load = stream.add(GRT_CLASS_VLOAD, "v8", "x1");
      load.divide_latency = 4;
      waiting.push_back(load);

      // Consumers of the loaded values: vector arithmetic, a store and a scalar result
      for (int i = 0; i < VecLoadRecords; i++)
        if (i != 2) dependents.push_back(stream.add(GRT_CLASS_VALU, $sformatf("v%0d", 10 + i), $sformatf("v%0d", 4 + i),
                                                    "-", "-", "-", "x3"));
      void'(stream.add(GRT_CLASS_VSTORE, "-", "x1", "-", "v10", "v0"));
      void'(stream.add(GRT_CLASS_VSTORE, "-", "x1", "x2", "v8"));
      scalar = stream.add(GRT_CLASS_V2S, "x5", "v8");
      consumers.push_back(stream.add(GRT_CLASS_ALU, "x6", "x5", "x2"));
      scalar = stream.add(GRT_CLASS_V2S, "f5", "v11");
      consumers.push_back(stream.add(GRT_CLASS_FMA, "f6", "f5", "f1"));
    end
  endfunction

  virtual function void on_cycle(grt_sched_tb_env env);
    int held;
    held = env.model.vector_records(env.cycle);
    if (held > most_held) most_held = held;
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    grt_sched_tb_instance run;
    grt_sched_tb_instance producer;
    int first_free;
    for (int round = 0; round < loads.size() / VecLoadRecords; round++) begin
      first_free = Never;
      for (int i = 0; i < VecLoadRecords; i++) begin
        run = last_select(env, loads[round * VecLoadRecords + i]);
        if (run.notice_cycle + 1 < first_free) first_free = run.notice_cycle + 1;
        if (i != 0 && run.notice_cycle < last_select(env, loads[round * VecLoadRecords + i - 1]).notice_cycle)
          reversed++;
      end
      run = last_select(env, waiting[round]);
      grt_sched_tb_log::info($sformatf("round %0d: first record free in %0d, fifth load selected in %0d", round,
                                       first_free, run.select_cycle));
      check(run.select_cycle >= first_free, "fifth vector load selected while four held every record");
      expect_select(env, run, first_free, "vector load waiting for a record");
    end

    // Consumers of vector loads and of V2S results at notice + 3 and select + 3
    foreach (dependents[i]) begin
      run = last_select(env, dependents[i]);
      producer = env.model.source_instance(uop(env, dependents[i]).producer[0], run.select_cycle);
      expect_select(env, run, producer.notice_cycle + WbNotice, "consumer of a vector load");
    end
    foreach (consumers[i]) begin
      run = last_select(env, consumers[i]);
      producer = env.model.source_instance(uop(env, consumers[i]).producer[0], run.select_cycle);
      expect_select(env, run, producer.select_cycle + grt_sched_tb_latency(GRT_CLASS_V2S), "consumer of a V2S result");
    end
    grt_sched_tb_log::info($sformatf("most vector-load records held %0d, notices out of select order %0d", most_held,
                                     reversed));
    check(most_held == VecLoadRecords, "the four vector-load records were never all held");
    check(reversed >= 4, "the notices never came out of select order");
  endfunction
endclass

// Indexed stores whose index and data come from producers of different latency
class grt_sched_tb_dir_vector_indexed_store extends grt_sched_tb_directed;
  grt_sched_tb_inst stores[$];
  int index_later;
  int data_later;

  // Producer of one operand: a vector load by notice, a VFMA or a VALU
  function void add_producer(string dest, int kind);
    grt_sched_tb_inst load;
    case (kind)
      0: begin
        load = stream.add(GRT_CLASS_VLOAD, dest, "x1");
        load.divide_latency = 12;
      end
      1: void'(stream.add(GRT_CLASS_VFMA, dest, "v1", "v2"));
      default: void'(stream.add(GRT_CLASS_VALU, dest, "v1", "v2"));
    endcase
  endfunction

  virtual function void add_program();
    int kinds[4][2];
    kinds = '{'{0, 2}, '{2, 0}, '{1, 2}, '{2, 1}};
    for (int round = 0; round < 16; round++) begin
      // Index in v4 and data in v5, slow and fast in turn
      add_producer("v4", kinds[round % 4][0]);
      add_producer("v5", kinds[round % 4][1]);
      stores.push_back(stream.add(GRT_CLASS_VSTORE, "-", "x1", "v4", "v5", round % 2 == 0 ? "v0" : "-"));

      // Scalar filler between rounds
      for (int i = 0; i < 6; i++) void'(stream.add(GRT_CLASS_ALU, $sformatf("x%0d", 5 + i), "x3", "x4"));
    end
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    grt_sched_tb_instance run;
    grt_sched_tb_instance index;
    grt_sched_tb_instance data;
    grt_sched_tb_uop store;
    int later;
    foreach (stores[i]) begin
      run = last_select(env, stores[i]);
      store = run.uop;
      check(store.src[1].valid && store.src[1].domain == GRT_SCHED_VEC && store.producer[1] != null,
            $sformatf("store %0d has no vector index in source 1", i));
      check(store.src[2].valid && store.src[2].domain == GRT_SCHED_VEC && store.producer[2] != null,
            $sformatf("store %0d has no vector data in source 2", i));
      if (store.producer[1] == null || store.producer[2] == null) continue;

      // Both operands must reach the store by its select
      index = env.model.source_instance(store.producer[1], run.select_cycle);
      data = env.model.source_instance(store.producer[2], run.select_cycle);
      check(index != null, $sformatf("store %0d selected in %0d before its index can reach it", i, run.select_cycle));
      check(data != null, $sformatf("store %0d selected in %0d before its data can reach it", i, run.select_cycle));
      if (index == null || data == null) continue;
      later = index.available > data.available ? index.available : data.available;
      if (index.available > data.available) index_later++;
      if (data.available > index.available) data_later++;
      grt_sched_tb_log::info($sformatf("store %0d: index bypassable in %0d, data in %0d, store selected in %0d", i,
                                       index.available, data.available, run.select_cycle));
      check(run.select_cycle >= later, $sformatf("store %0d selected before the later of its operands", i));
      expect_select(env, run, later, "indexed store");

      // The values read at select are those of the architectural model
      check(run.value == stores[i].compute(stores[i].source_value),
            $sformatf("store %0d read %h, expected %h from its index and data", i, run.value.data,
                      stores[i].compute(stores[i].source_value).data));
    end
    grt_sched_tb_log::info($sformatf("later operand: index in %0d stores, data in %0d", index_later, data_later));
    check(index_later >= 4, "the index was the later operand in fewer than 4 stores");
    check(data_later >= 4, "the data was the later operand in fewer than 4 stores");
  endfunction
endclass
`endif
