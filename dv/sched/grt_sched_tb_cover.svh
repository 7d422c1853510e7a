// Cover-point tests

// Every queue full at once behind a long integer and a long FP divide, with the skid buffer full
class grt_sched_tb_dir_queues_full extends grt_sched_tb_directed;
`ifdef GRT_VECTOR
  localparam int VectorUops = 2 * QueueEntries;
`else
  localparam int VectorUops = 0;
`endif
  localparam int FillUops = 2 + 2 * QueueEntries + 2 * QueueEntries + VectorUops + 4 * QueueEntries;
  localparam int SkidGroups = 3;

  grt_sched_tb_inst divides[2];
  int presented_at_notice = -1;

  virtual function void add_program();
    divides[0] = stream.add(GRT_CLASS_DIV, "x5", "x1", "x2");
    divides[1] = stream.add(GRT_CLASS_FDIV, "f5", "f1", "f2");
    foreach (divides[i]) divides[i].divide_latency = 200;

    // Fill MEM0 and MEM1 with loads, FP0 and FP1 with FMAs and the four ALU queues, then hold three groups
    for (int i = 0; i < 2 * QueueEntries; i++)
      void'(stream.add(GRT_CLASS_LOAD, $sformatf("%s%0d", i % 2 == 0 ? "x" : "f", 6 + i % 20), "x5"));
    for (int i = 0; i < 2 * QueueEntries; i++) void'(stream.add(GRT_CLASS_FMA, $sformatf("f%0d", 6 + i % 20), "f5", "f3"));
`ifdef GRT_VECTOR
    // Fill VMEM with vector loads on the quotient as base and VEC with vector-scalar arithmetic on it
    for (int i = 0; i < QueueEntries; i++) void'(stream.add(GRT_CLASS_VLOAD, $sformatf("v%0d", 6 + i % 20), "x5"));
    for (int i = 0; i < QueueEntries; i++)
      void'(stream.add(GRT_CLASS_VALU, $sformatf("v%0d", 6 + i % 20), "v1", "v2", "-", "-", "x5"));
`endif
    for (int i = 0; i < 4 * QueueEntries + SkidGroups * DispatchWidth; i++)
      void'(stream.add(GRT_CLASS_ALU, $sformatf("x%0d", 6 + i % 20), "x5", "x3"));
  endfunction

  virtual function void on_cycle(grt_sched_tb_env env);
    if (env.exec.notices == 0) presented_at_notice = env.dispatch.presented;
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    check(presented_at_notice >= FillUops + SkidGroups,
          $sformatf("%0d micro-ops presented before the first notice, at least %0d expected with every queue and the skid buffer full",
                    presented_at_notice, FillUops + SkidGroups));
    check(env.exec.notices == 2, $sformatf("%0d divider notices, expected 2", env.exec.notices));
    grt_sched_tb_log::info($sformatf("%0d micro-ops presented before the first notice", presented_at_notice));
  endfunction
endclass
