// Commit-log trace reader

class grt_tb_trace;
  string path;
  int line_number;
  grt_tb_value_t initial_value[NumDomains][32];
  bit initialized[NumDomains][32];
  grt_tb_value_t arch[NumDomains][32];
  grt_tb_inst entries[$];

  function void fail(string message);
    grt_tb_log::error($sformatf("%s line %0d: %s", path, line_number, message));
  endfunction

  // Read the whole file and execute it in program order
  function void load(string file_path);
    int fd;
    string line;
    string fields[$];
    path = file_path;
    line_number = 0;
    entries.delete();
    initial_value = '{default: '0};
    initialized = '{default: '0};
    fd = $fopen(path, "r");
    if (fd == 0) grt_tb_log::error($sformatf("cannot open trace file %s", path));
    while ($fgets(line, fd) != 0) begin
      line_number++;
      if (line.len() != 0 && line[line.len() - 1] == "\n") line = line.substr(0, line.len() - 2);
      if (line.len() != 0 && line[0] == "#") continue;
      split(line, fields);
      if (fields.size() == 3 && fields[0] == "init") read_init(fields);
      else if (fields.size() == 9) read_entry(fields);
      else fail($sformatf("cannot parse \"%s\"", line));
    end
    $fclose(fd);
    if (entries.size() == 0) grt_tb_log::error($sformatf("%s holds no micro-op", path));
    grt_tb_log::info($sformatf("loaded %0d micro-ops from %s", entries.size(), path));
  endfunction

  // Split on single spaces, keeping empty fields so that a double space fails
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

  // Return a digit's value, or -1 when it is none
  function int digit(byte c, bit hex);
    if (c >= "0" && c <= "9") return int'(c) - int'("0");
    if (hex && c >= "a" && c <= "f") return int'(c) - int'("a") + 10;
    if (hex && c >= "A" && c <= "F") return int'(c) - int'("A") + 10;
    return -1;
  endfunction

  // Parse exactly bits / 4 hex digits, most significant first
  function grt_tb_value_t parse_hex(string text, string what, int bits = 64);
    grt_tb_value_t value;
    int nibble;
    if (text.len() != bits / 4) fail($sformatf("%s \"%s\" is not %0d hex digits", what, text, bits / 4));
    value = '0;
    for (int i = 0; i < bits / 4; i++) begin
      nibble = digit(text[i], 1'b1);
      if (nibble < 0) fail($sformatf("%s \"%s\" is not %0d hex digits", what, text, bits / 4));
      value = {value[ValueBits-5:0], 4'(nibble)};
    end
    return value;
  endfunction

  // A vector register holds VLEN bits, every other register 64
  function int value_bits(grt_operand_t operand);
    return operand.valid && operand.domain == GRT_DOMAIN_VEC ? VectorLength : 64;
  endfunction

  // Parse x<n>, f<n> or v<n>, n in decimal without leading zeros
  function grt_operand_t parse_register(string text);
    grt_operand_t operand;
    int index;
    int value;
    operand = '0;
    if (text == "-") return operand;
    if (text.len() < 2 || text.len() > 3 || (text[0] != "x" && text[0] != "f" && text[0] != "v") ||
        (text.len() == 3 && text[1] == "0"))
      fail($sformatf("bad register \"%s\"", text));
    if (text[0] == "v" && !VectorBuild) fail($sformatf("vector register \"%s\" in the scalar build", text));
    index = 0;
    for (int i = 1; i < text.len(); i++) begin
      value = digit(text[i], 1'b0);
      if (value < 0) fail($sformatf("bad register \"%s\"", text));
      index = index * 10 + value;
    end
    if (index > 31) fail($sformatf("bad register \"%s\"", text));
    operand.valid = 1'b1;
    operand.domain = text[0] == "f" ? GRT_DOMAIN_FP : text[0] == "v" ? GRT_DOMAIN_VEC : GRT_DOMAIN_INT;
    operand.index = grt_reg_t'(index);
    return operand;
  endfunction

  function void read_init(string fields[$]);
    grt_operand_t operand;
    grt_tb_value_t value;
    int d;
    if (entries.size() != 0) fail("init line after the first micro-op");
    operand = parse_register(fields[1]);
    value = parse_hex(fields[2], "value", value_bits(operand));
    if (!operand.valid) fail("init without a register");
    d = int'(operand.domain);
    if (initialized[d][operand.index]) fail($sformatf("second init of %s", fields[1]));
    if (!grt_tb_renamed(operand) && value != 0) fail("x0 initialized to a nonzero value");
    initialized[d][operand.index] = 1'b1;
    initial_value[d][operand.index] = value;
  endfunction

  // Split a vector result on commas, one value per register of the group
  function void parse_results(string text, int bits, ref grt_tb_value_t results[$]);
    int start;
    results.delete();
    start = 0;
    for (int i = 0; i <= text.len(); i++)
      if (i == text.len() || text[i] == ",") begin
        results.push_back(parse_hex(text.substr(start, i - 1), "result", bits));
        start = i + 1;
      end
  endfunction

  // Crack a line into one micro-op per register of its group, in program order
  function void read_entry(string fields[$]);
    grt_decode_uop_t decode;
    grt_tb_value_t results[$];
    int group_size;
    bit masked;
    bit vector;
    int int_sources;
    if (entries.size() == 0) arch = initial_value;
    void'(parse_hex(fields[0], "pc"));
    decode = '0;
    decode.valid = 1'b1;

    // Decode fields
    case (fields[2])
      "-": decode.branch = GRT_BRANCH_NONE;
      "cond": decode.branch = GRT_BRANCH_COND;
      "jal": decode.branch = GRT_BRANCH_JAL;
      "jalr": decode.branch = GRT_BRANCH_JALR;
      default: fail($sformatf("bad branch kind \"%s\"", fields[2]));
    endcase
    group_size = 1;
    masked = 1'b0;
    if (fields[3] != "-")
      for (int i = 0; i < fields[3].len(); i++)
        case (fields[3][i])
          "m": decode.move = 1'b1;
          "l": decode.memory = 1'b1;
          "v": masked = 1'b1;
          "2", "4", "8": begin
            if (group_size != 1) fail($sformatf("bad flags \"%s\"", fields[3]));
            group_size = digit(fields[3][i], 1'b0);
          end
          default: fail($sformatf("bad flags \"%s\"", fields[3]));
        endcase
    decode.dest = parse_register(fields[4]);
    vector = decode.dest.valid && decode.dest.domain == GRT_DOMAIN_VEC;
    int_sources = 0;
    for (int k = 0; k < 3; k++) begin
      decode.src[k] = parse_register(fields[5 + k]);
      if (decode.src[k].valid && decode.src[k].domain == GRT_DOMAIN_INT) int_sources++;
      if (decode.src[k].valid && decode.src[k].domain == GRT_DOMAIN_VEC) vector = 1'b1;
    end
    if (int_sources > 2) fail("more than two integer sources");

    // Mask v0 in the last source
    if (masked) begin
      if (!VectorBuild) fail("masked instruction in the scalar build");
      decode.src[NumSources - 1].valid = 1'b1;
      decode.src[NumSources - 1].domain = GRT_DOMAIN_VEC;
      decode.src[NumSources - 1].index = '0;
      vector = 1'b1;
    end
    if (vector && decode.move) fail("move flag on a vector instruction");
    if (group_size != 1 && !vector) fail("group size without a vector operand");
    if (group_size != 1 && decode.dest.valid && decode.dest.domain != GRT_DOMAIN_VEC)
      fail("group size with a scalar destination");

    // Logged results, one per register of a vector destination
    if (fields[8] == "-") begin
      if (decode.dest.valid) fail("destination without a result");
      for (int i = 0; i < group_size; i++) results.push_back('0);
    end else begin
      if (!decode.dest.valid) fail("result without a destination");
      parse_results(fields[8], value_bits(decode.dest), results);
      if (results.size() != group_size)
        fail($sformatf("%0d results for a group of %0d registers", results.size(), group_size));
    end

    for (int i = 0; i < group_size; i++) add_entry(fields, crack(decode, i), results[i], group_size == 1 ? -1 : i);
  endfunction

  // Name register i of every vector group, leaving the mask on v0
  function grt_decode_uop_t crack(grt_decode_uop_t decode, int part);
    grt_decode_uop_t cracked;
    cracked = decode;
    if (decode.dest.valid && decode.dest.domain == GRT_DOMAIN_VEC) begin
      if (int'(decode.dest.index) + part > 31) fail("destination group past v31");
      cracked.dest.index = grt_reg_t'(int'(decode.dest.index) + part);
    end
    for (int k = 0; k < 3; k++)
      if (decode.src[k].valid && decode.src[k].domain == GRT_DOMAIN_VEC) begin
        if (int'(decode.src[k].index) + part > 31) fail($sformatf("source %0d group past v31", k));
        cracked.src[k].index = grt_reg_t'(int'(decode.src[k].index) + part);
      end
    return cracked;
  endfunction

  // Execute one micro-op against the architectural state
  function void add_entry(string fields[$], grt_decode_uop_t decode, grt_tb_value_t result, int part);
    grt_tb_inst inst;
    inst = new();
    inst.name = $sformatf("%s pc %s line %0d%s", fields[1], fields[0], line_number,
                          part < 0 ? "" : $sformatf(" part %0d", part));
    inst.pos = entries.size();
    inst.decode = decode;
    inst.result = result;
    inst.logged = 1'b1;
    if (!grt_tb_renamed(inst.decode.dest) && inst.decode.dest.valid && inst.result != 0)
      fail("x0 written with a nonzero result");
    inst.execute(arch);

    // Moves within a domain copy their source, which an eliminated move relies on
    if (inst.decode.move) begin
      if (!inst.decode.dest.valid || !inst.decode.src[0].valid) fail("move without a destination and a source");
      if (grt_tb_renamed(inst.decode.dest) && inst.decode.dest.domain == inst.decode.src[0].domain) begin
        if (inst.result != inst.source_value[0])
          fail($sformatf("move result %h differs from its source %s, which holds %h", inst.result, fields[5],
                         inst.source_value[0]));
        inst.copy = 1'b1;
      end
    end

    // The execution model must compute exactly the logged result
    if (inst.compute(inst.source_value) != inst.result) fail("testbench: no hash seed gives the logged result");
    entries.push_back(inst);
  endfunction
endclass
