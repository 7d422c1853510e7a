// Program: random stream, Spike trace or directed list, with its architectural model

class grt_sched_tb_program;
  grt_sched_tb_knobs knobs;
  grt_sched_tb_random rng;
  grt_sched_tb_inst entries[$];
  grt_sched_tb_value_t initial_value[NumDomains][ArchRegisters];
  grt_sched_tb_value_t arch[NumDomains][ArchRegisters];

  // Random stream, or a fixed list from a trace or a directed test
  bit fixed;
  int vector_entries;
  int dropped_sources;
  int index_sources;
  int data_sources;
  string path;
  int line_number;

  function new(grt_sched_tb_knobs knobs);
    this.knobs = knobs;
    rng = new(64'(knobs.seed) * 64'd31 + 64'd5);
    for (int d = 0; d < NumDomains; d++)
      for (int r = 0; r < ArchRegisters; r++) begin
        initial_value[d][r] = '0;
        if (!(d == int'(GRT_SCHED_INT) && r == 0))
          initial_value[d][r].data = grt_sched_tb_mix(64'(knobs.seed) ^ 64'(d * 64) + 64'(r) + 64'd1);
      end
    arch = initial_value;
  endfunction

  // Return entry pos, generating the random stream as far as needed, or null past the end of a fixed list
  function grt_sched_tb_inst get(int pos);
    while (!fixed && entries.size() <= pos) append(random_inst());
    if (pos >= entries.size()) return null;
    return entries[pos];
  endfunction

  function int size();
    return entries.size();
  endfunction

  function void append(grt_sched_tb_inst inst);
    inst.pos = entries.size();
    inst.hash_id = grt_sched_tb_mix(64'(knobs.seed) * 64'd1000003 + 64'(inst.pos));
    if (inst.name == "") inst.name = inst.op_class.name();
    inst.execute(arch);
    entries.push_back(inst);
  endfunction

  // Directed entry
  function grt_sched_tb_inst add(grt_sched_class_e op_class, string dest, string src0 = "-", string src1 = "-",
                                 string src2 = "-", string src3 = "-", string src4 = "-");
    grt_sched_tb_inst inst;
    string names[5];
    inst = new();
    fixed = 1'b1;
    inst.op_class = op_class;
    inst.dest = parse_register(dest);
    names = '{src0, src1, src2, src3, src4};
    for (int k = 0; k < NumSources; k++) inst.src[k] = parse_register(names[k]);
    for (int k = NumSources; k < 5; k++) if (names[k] != "-") fail($sformatf("source %0d in the scalar build", k));
    append(inst);
    return inst;
  endfunction

  // Random stream
  function grt_sched_tb_operand_t operand(grt_sched_domain_e domain, int index);
    grt_sched_tb_operand_t result;
    result.valid = 1'b1;
    result.domain = domain;
    result.index = 5'(index);
    return result;
  endfunction

  function grt_sched_tb_operand_t random_dest(grt_sched_domain_e domain);
    int first;
    first = domain == GRT_SCHED_INT && knobs.dest_first < 1 ? 1 : knobs.dest_first;
    return operand(domain, rng.range(first, ArchRegisters - 1));
  endfunction

  // Read the destination of a recent entry of the domain at the dependency rate, else any register
  function grt_sched_tb_operand_t random_source(grt_sched_domain_e domain);
    int distance;
    int pos;
    if (rng.chance(knobs.dependent_rate)) begin
      distance = rng.range(knobs.distance_min, knobs.distance_max);
      for (int back = distance; back <= distance + 8; back++) begin
        pos = entries.size() - back;
        if (pos < 0) break;
        if (grt_sched_tb_renamed(entries[pos].dest) && entries[pos].dest.domain == domain) return entries[pos].dest;
      end
    end
    return operand(domain, rng.range(0, knobs.source_registers - 1));
  endfunction

  function grt_sched_tb_inst random_inst();
    grt_sched_tb_inst inst;
    grt_sched_domain_e data_domain;
    inst = new();
    inst.op_class = grt_sched_class_e'(rng.pick(knobs.class_weight));
    inst.dest = '0;
    inst.src = '{default: '0};
    case (inst.op_class)
      GRT_CLASS_BRANCH: begin
        if (rng.chance(knobs.dest_branch_rate)) inst.dest = random_dest(GRT_SCHED_INT);
        inst.src[0] = random_source(GRT_SCHED_INT);
        if (rng.chance(knobs.second_source_rate)) inst.src[1] = random_source(GRT_SCHED_INT);
      end
      GRT_CLASS_I2F: begin
        inst.dest = random_dest(GRT_SCHED_FP);
        inst.src[0] = random_source(GRT_SCHED_INT);
      end
      GRT_CLASS_LOAD: begin
        data_domain = rng.chance(knobs.fp_load_rate) ? GRT_SCHED_FP : GRT_SCHED_INT;
        inst.dest = random_dest(data_domain);
        inst.src[0] = random_source(GRT_SCHED_INT);
      end
      GRT_CLASS_STORE: begin
        data_domain = rng.chance(knobs.fp_store_rate) ? GRT_SCHED_FP : GRT_SCHED_INT;
        inst.src[0] = random_source(GRT_SCHED_INT);
        inst.src[1] = random_source(data_domain);
      end
      GRT_CLASS_FMA, GRT_CLASS_F2F, GRT_CLASS_FDIV: begin
        inst.dest = random_dest(GRT_SCHED_FP);
        inst.src[0] = random_source(GRT_SCHED_FP);
        if (rng.chance(knobs.second_source_rate)) inst.src[1] = random_source(GRT_SCHED_FP);
        if (inst.op_class == GRT_CLASS_FMA && rng.chance(knobs.third_source_rate))
          inst.src[2] = random_source(GRT_SCHED_FP);
      end
      GRT_CLASS_F2I: begin
        inst.dest = random_dest(GRT_SCHED_INT);
        inst.src[0] = random_source(GRT_SCHED_FP);
        if (rng.chance(knobs.second_source_rate)) inst.src[1] = random_source(GRT_SCHED_FP);
      end
`ifdef GRT_VECTOR
      GRT_CLASS_VALU, GRT_CLASS_VFMA: begin
        inst.dest = random_dest(GRT_SCHED_VEC);
        inst.src[0] = random_source(GRT_SCHED_VEC);
        if (rng.chance(knobs.second_source_rate)) inst.src[1] = random_source(GRT_SCHED_VEC);
        if (rng.chance(knobs.accumulator_rate)) inst.src[2] = inst.dest;
        if (rng.chance(knobs.masked_rate)) inst.src[3] = operand(GRT_SCHED_VEC, 0);
        if (rng.chance(knobs.vector_scalar_rate))
          inst.src[4] = random_source(rng.chance(knobs.fp_scalar_rate) ? GRT_SCHED_FP : GRT_SCHED_INT);
      end
      GRT_CLASS_V2S: begin
        inst.dest = random_dest(rng.chance(knobs.fp_scalar_rate) ? GRT_SCHED_FP : GRT_SCHED_INT);
        inst.src[0] = random_source(GRT_SCHED_VEC);
        if (rng.chance(knobs.masked_rate)) inst.src[3] = operand(GRT_SCHED_VEC, 0);
      end
      GRT_CLASS_VLOAD, GRT_CLASS_VSTORE: begin
        if (inst.op_class == GRT_CLASS_VLOAD) inst.dest = random_dest(GRT_SCHED_VEC);
        inst.src[0] = random_source(GRT_SCHED_INT);
        if (rng.chance(knobs.index_rate)) inst.src[1] = random_source(GRT_SCHED_VEC);
        else if (rng.chance(knobs.stride_rate)) inst.src[1] = random_source(GRT_SCHED_INT);
        if (inst.op_class == GRT_CLASS_VSTORE) inst.src[2] = random_source(GRT_SCHED_VEC);
        if (rng.chance(knobs.masked_rate)) inst.src[3] = operand(GRT_SCHED_VEC, 0);
      end
`endif
      default: begin
        inst.dest = random_dest(GRT_SCHED_INT);
        inst.src[0] = random_source(GRT_SCHED_INT);
        if (rng.chance(knobs.second_source_rate)) inst.src[1] = random_source(GRT_SCHED_INT);
      end
    endcase
    return inst;
  endfunction

  // Trace reader for the commit logs of the Spike cases
  function void fail(string message);
    grt_sched_tb_log::error($sformatf("%s line %0d: %s", path, line_number, message));
  endfunction

  function grt_sched_tb_operand_t parse_register(string text);
    grt_sched_tb_operand_t result;
    int index;
    result = '0;
    if (text == "-") return result;
    if (text.len() < 2 || text.len() > 3 || (text[0] != "x" && text[0] != "f" && text[0] != "v") ||
        (text.len() == 3 && text[1] == "0"))
      fail($sformatf("bad register \"%s\"", text));
    if (text[0] == "v" && !VectorBuild) fail($sformatf("vector register \"%s\" in the scalar build", text));
    index = 0;
    for (int i = 1; i < text.len(); i++) begin
      if (text[i] < "0" || text[i] > "9") fail($sformatf("bad register \"%s\"", text));
      index = index * 10 + int'(text[i]) - int'("0");
    end
    if (index > 31) fail($sformatf("bad register \"%s\"", text));
    result.valid = 1'b1;
    result.domain = text[0] == "f" ? GRT_SCHED_FP : GRT_SCHED_INT;
`ifdef GRT_VECTOR
    if (text[0] == "v") result.domain = GRT_SCHED_VEC;
`endif
    result.index = 5'(index);
    return result;
  endfunction

  function bit [63:0] parse_hex(string text);
    bit [63:0] value;
    int nibble;
    if (text.len() != 16) fail($sformatf("value \"%s\" is not 16 hex digits", text));
    value = '0;
    for (int i = 0; i < 16; i++) begin
      if (text[i] >= "0" && text[i] <= "9") nibble = int'(text[i]) - int'("0");
      else if (text[i] >= "a" && text[i] <= "f") nibble = int'(text[i]) - int'("a") + 10;
      else if (text[i] >= "A" && text[i] <= "F") nibble = int'(text[i]) - int'("A") + 10;
      else fail($sformatf("value \"%s\" is not 16 hex digits", text));
      value = {value[59:0], 4'(nibble)};
    end
    return value;
  endfunction

  function void split(string line, ref string fields[$]);
    int start;
    fields.delete();
    start = 0;
    for (int i = 0; i <= line.len(); i++)
      if (i == line.len() || line[i] == " ") begin
        fields.push_back(line.substr(start, i - 1));
        start = i + 1;
      end
  endfunction

  // Class of a traced instruction from its mnemonic, branch kind, flags and operands
  function grt_sched_class_e trace_class(string mnemonic, string branch, string flags, grt_sched_tb_inst inst);
    bit int_source;
    bit memory;
    memory = 1'b0;
    for (int i = 0; i < flags.len(); i++) if (flags[i] == "l") memory = 1'b1;
    int_source = 1'b0;
    for (int k = 0; k < NumSources; k++)
      if (inst.src[k].valid && inst.src[k].domain == GRT_SCHED_INT) int_source = 1'b1;
    if (branch != "-") return GRT_CLASS_BRANCH;
    if (memory) return inst.dest.valid ? GRT_CLASS_LOAD : GRT_CLASS_STORE;
    if (mnemonic.len() >= 3 && mnemonic.substr(0, 2) == "mul") return GRT_CLASS_MUL;
    if (mnemonic.len() >= 3 && (mnemonic.substr(0, 2) == "div" || mnemonic.substr(0, 2) == "rem"))
      return GRT_CLASS_DIV;
    if (mnemonic.len() >= 4 && (mnemonic.substr(0, 3) == "fdiv" || mnemonic.substr(0, 4) == "fsqrt"))
      return GRT_CLASS_FDIV;
    if (inst.dest.valid && inst.dest.domain == GRT_SCHED_FP && int_source) return GRT_CLASS_I2F;
    if (inst.dest.valid && inst.dest.domain == GRT_SCHED_INT && !int_source &&
        (inst.src[0].valid && inst.src[0].domain == GRT_SCHED_FP))
      return GRT_CLASS_F2I;
    if (inst.dest.valid && inst.dest.domain == GRT_SCHED_FP) begin
      if (mnemonic.len() >= 5 && (mnemonic.substr(0, 4) == "fsgnj" || mnemonic.substr(0, 3) == "fmin" ||
                                  mnemonic.substr(0, 3) == "fmax" || mnemonic.substr(0, 3) == "fcvt" ||
                                  mnemonic.substr(0, 3) == "fmv."))
        return GRT_CLASS_F2F;
      return GRT_CLASS_FMA;
    end
    return GRT_CLASS_ALU;
  endfunction

  // Place the sources where the class table puts them: the address of a memory access first, then the rest in order
  function void arrange_sources(grt_sched_tb_inst inst);
    grt_sched_tb_operand_t ordered[$];
    int limit;
    for (int k = 0; k < NumSources; k++)
      if (inst.src[k].valid && inst.src[k].domain == GRT_SCHED_INT && ordered.size() == 0 &&
          inst.op_class inside {GRT_CLASS_LOAD, GRT_CLASS_STORE})
        ordered.push_back(inst.src[k]);
    for (int k = 0; k < NumSources; k++)
      if (inst.src[k].valid && !(ordered.size() != 0 && inst.src[k] == ordered[0])) ordered.push_back(inst.src[k]);
    case (inst.op_class)
      GRT_CLASS_LOAD, GRT_CLASS_I2F: limit = 1;
      GRT_CLASS_FMA: limit = 3;
      default: limit = 2;
    endcase
    for (int k = 0; k < NumSources; k++) inst.src[k] = k < limit && k < ordered.size() ? ordered[k] : '0;
  endfunction

  function void load_trace(string file_path);
    int fd;
    string line;
    string fields[$];
    grt_sched_tb_inst inst;
    grt_sched_tb_operand_t reg_init;
    int int_sources;
    path = file_path;
    line_number = 0;
    fixed = 1'b1;
    fd = $fopen(path, "r");
    if (fd == 0) grt_sched_tb_log::error($sformatf("cannot open trace file %s", path));
    while ($fgets(line, fd) != 0) begin
      line_number++;
      if (line.len() != 0 && line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
      if (line.len() == 0 || line[0] == "#") continue;
      split(line, fields);
      if (fields.size() == 3 && fields[0] == "init") begin
        if (entries.size() != 0) fail("init line after the first micro-op");
        reg_init = parse_register(fields[1]);
        if (!reg_init.valid) fail("init without a register");
        initial_value[int'(reg_init.domain)][reg_init.index].data = parse_hex(fields[2]);
        arch = initial_value;
        continue;
      end
      if (fields.size() != 9) fail($sformatf("cannot parse \"%s\"", line));
      void'(parse_hex(fields[0]));
      inst = new();
      inst.name = fields[1];
      inst.dest = parse_register(fields[4]);
      if (!grt_sched_tb_renamed(inst.dest)) inst.dest = '0;
      inst.src = '{default: '0};
      int_sources = 0;
      for (int k = 0; k < TraceSources; k++) begin
        inst.src[k] = parse_register(fields[5 + k]);
        if (inst.src[k].valid && inst.src[k].domain == GRT_SCHED_INT && inst.src[k].index == 0) inst.src[k] = '0;
        if (inst.src[k].valid && inst.src[k].domain == GRT_SCHED_INT) int_sources++;
      end
      if (int_sources > 2) fail("more than two integer sources");
      if (read_vector(inst, fields)) continue;
      inst.op_class = trace_class(fields[1], fields[2], fields[3], inst);
      arrange_sources(inst);
      append(inst);
    end
    $fclose(fd);
    if (entries.size() == 0) grt_sched_tb_log::error($sformatf("%s holds no instruction", path));
    grt_sched_tb_log::info($sformatf("loaded %0d micro-ops from %s, %0d of them vector, %0d source operands left out",
                                     entries.size(), path, vector_entries, dropped_sources));
    grt_sched_tb_log::info($sformatf("vector memory sources: %0d indexes in source 1, %0d data or kept destinations in source 2",
                                     index_sources, data_sources));
  endfunction

  // Vector lines: a micro-op per register of the group, sources placed by the queue's positions
  function bit read_vector(grt_sched_tb_inst inst, string fields[$]);
    int group;
    bit masked;
    bit vector;
    string flags;
    flags = fields[3];
    group = 1;
    masked = 1'b0;
    if (flags != "-")
      for (int i = 0; i < flags.len(); i++)
        case (flags[i])
          "m", "l": ;
          "v": masked = 1'b1;
          "2", "4", "8": group = int'(flags[i]) - int'("0");
          default: fail($sformatf("bad flags \"%s\"", flags));
        endcase
    vector = masked || is_vector(inst.dest);
    for (int k = 0; k < TraceSources; k++) if (is_vector(inst.src[k])) vector = 1'b1;
    if (!vector) begin
      if (group != 1) fail("group size without a vector operand");
      return 1'b0;
    end
    if (!VectorBuild) fail("vector instruction in the scalar build");
`ifdef GRT_VECTOR
    if (group != 1 && inst.dest.valid && !is_vector(inst.dest)) fail("group size with a scalar destination");
    inst.op_class = vector_class(fields[1], flags, inst);
    for (int part = 0; part < group; part++) append(place_vector(inst, part, masked, group == 1 ? "" : $sformatf(" part %0d", part)));
    vector_entries += group;
`endif
    return 1'b1;
  endfunction

  function bit is_vector(grt_sched_tb_operand_t operand);
`ifdef GRT_VECTOR
    return operand.valid && operand.domain == GRT_SCHED_VEC;
`else
    return 1'b0;
`endif
  endfunction

`ifdef GRT_VECTOR
  function bit starts(string text, string prefix);
    return text.len() >= prefix.len() && text.substr(0, prefix.len() - 1) == prefix;
  endfunction

  // Vector multiply, FP arithmetic, FMA and convert go to VFMA, FP moves and the rest to VALU
  function grt_sched_class_e vector_class(string mnemonic, string flags, grt_sched_tb_inst inst);
    bit memory;
    memory = 1'b0;
    for (int i = 0; i < flags.len(); i++) if (flags[i] == "l") memory = 1'b1;
    if (memory) return inst.dest.valid ? GRT_CLASS_VLOAD : GRT_CLASS_VSTORE;
    if (inst.dest.valid && !is_vector(inst.dest)) return GRT_CLASS_V2S;
    if (starts(mnemonic, "vfmv") || starts(mnemonic, "vfmerge") || starts(mnemonic, "vfslide")) return GRT_CLASS_VALU;
    if (starts(mnemonic, "vf") || starts(mnemonic, "vmf") || starts(mnemonic, "vmul") || starts(mnemonic, "vmacc") ||
        starts(mnemonic, "vnmsac") || starts(mnemonic, "vmadd") || starts(mnemonic, "vnmsub") ||
        starts(mnemonic, "vsmul") || starts(mnemonic, "vdiv") || starts(mnemonic, "vrem") || starts(mnemonic, "vwmul"))
      return GRT_CLASS_VFMA;
    return GRT_CLASS_VALU;
  endfunction

  // Register part of a vector group, with the mask left on v0
  function grt_sched_tb_operand_t group_part(grt_sched_tb_operand_t operand, int part);
    grt_sched_tb_operand_t result;
    result = operand;
    if (!is_vector(operand)) return result;
    if (int'(operand.index) + part > 31) fail("vector group past v31");
    result.index = 5'(int'(operand.index) + part);
    return result;
  endfunction

  // Put one source into the first free position of a list, counting a source that finds none
  function void place(grt_sched_tb_inst inst, grt_sched_tb_operand_t operand, int first, int last);
    for (int k = first; k <= last; k++)
      if (!inst.src[k].valid) begin
        inst.src[k] = operand;
        return;
      end
    dropped_sources++;
  endfunction

  // Indexed loads and stores, whose first vector source is the index
  function bit indexed(string mnemonic);
    return starts(mnemonic, "vlox") || starts(mnemonic, "vlux") || starts(mnemonic, "vsox") || starts(mnemonic, "vsux");
  endfunction

  function grt_sched_tb_inst place_vector(grt_sched_tb_inst line, int part, bit masked, string suffix);
    grt_sched_tb_inst inst;
    grt_sched_tb_operand_t source;
    bit memory;
    bit index_pending;
    inst = new();
    inst.name = {line.name, suffix};
    inst.op_class = line.op_class;
    inst.dest = group_part(line.dest, part);
    inst.src = '{default: '0};
    memory = line.op_class inside {GRT_CLASS_VLOAD, GRT_CLASS_VSTORE};
    index_pending = memory && indexed(line.name);
    for (int k = 0; k < TraceSources; k++) begin
      source = group_part(line.src[k], part);
      if (!source.valid) continue;
      if (memory) begin
        // Trace order is base, index, then the store data or a kept destination
        if (is_vector(source) && index_pending) begin
          place(inst, source, 1, 1);
          index_pending = 1'b0;
          index_sources++;
        end else if (is_vector(source)) begin
          place(inst, source, 2, 2);
          data_sources++;
        end else if (source.domain == GRT_SCHED_INT) place(inst, source, 0, 1);
        else dropped_sources++;
      end else begin
        if (is_vector(source)) place(inst, source, 0, 2);
        else if (line.op_class != GRT_CLASS_V2S) place(inst, source, 4, 4);
        else dropped_sources++;
      end
    end
    if (masked) inst.src[3] = operand(GRT_SCHED_VEC, 0);
    return inst;
  endfunction
`endif
endclass
