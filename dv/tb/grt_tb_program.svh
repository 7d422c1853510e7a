// Micro-op stream and architectural model

class grt_tb_program;
  grt_tb_knobs knobs;
  grt_tb_random rng;
  int epoch;
  grt_tb_value_t initial_value[NumDomains][32];
  grt_tb_value_t arch[NumDomains][32];
  grt_tb_inst entries[$];
  int base;
  int burst;
  int vector_burst;
  int last_move_dest[NumDomains];
  grt_tb_inst script[$];
  grt_tb_inst wrong_script[$];
  grt_tb_trace trace;
  int retired_end;

  function new(grt_tb_knobs knobs);
    this.knobs = knobs;
    rng = new(64'(knobs.seed) * 64'd1000003 + 64'd11);
  endfunction

  // Restart the architectural state from fresh register values, or from the trace's
  function void restart();
    epoch++;
    if (knobs.trace_file != "" && trace == null) begin
      trace = new();
      trace.load(knobs.trace_file);
    end
    for (int d = 0; d < NumDomains; d++)
      for (int r = 0; r < 32; r++) begin
        if (trace != null) initial_value[d][r] = trace.initial_value[d][r];
        else initial_value[d][r] = fresh_value(d, r);
        arch[d][r] = initial_value[d][r];
      end
    entries.delete();
    retired_end = 0;
    base = 0;
    burst = 0;
    vector_burst = 0;
    foreach (last_move_dest[d]) last_move_dest[d] = -1;
  endfunction

  // Draw a starting value, every word of it for a vector register
  function grt_tb_value_t fresh_value(int d, int r);
    bit [63:0] hash;
    if (d == 0 && r == 0) return '0;
    hash = grt_tb_mix({32'(epoch), 16'(d), 16'(r)});
    return d == int'(GRT_DOMAIN_VEC) ? grt_tb_inst::spread(hash) : grt_tb_value_t'(hash);
  endfunction

  // Return the correct-path micro-op at a position, generating it in order
  function grt_tb_inst at(int pos);
    grt_tb_inst inst;
    if (trace != null) return trace.entries[pos];
    while (base + entries.size() <= pos) begin
      inst = script.size() != 0 ? script.pop_front() : make_random();
      inst.pos = base + entries.size();
      inst.hash_id = grt_tb_mix({32'(epoch), 32'(inst.pos)});
      inst.execute(arch);
      entries.push_back(inst);
    end
    return entries[pos - base];
  endfunction

  function void release_before(int pos);
    if (pos > retired_end) retired_end = pos;
    while (entries.size() != 0 && base < pos) begin
      void'(entries.pop_front());
      base++;
    end
  endfunction

  // Trace end and progress
  function bit ended(int pos);
    return trace != null && pos >= trace.entries.size();
  endfunction

  function bit trace_retired();
    return trace != null && retired_end >= trace.entries.size();
  endfunction

  function string trace_progress();
    if (trace == null) return "";
    return $sformatf(", %0d of %0d trace entries retired", retired_end, trace.entries.size());
  endfunction

  function grt_tb_inst make_wrong_path(int uid);
    grt_tb_inst inst;
    inst = wrong_script.size() != 0 ? wrong_script.pop_front() : make_random();
    inst.hash_id = grt_tb_mix(~64'(uid));
    return inst;
  endfunction

  // Pick registers, often from a small hot set to build dependencies
  function int pick_register(grt_domain_e domain);
    int first;
    first = domain == GRT_DOMAIN_INT ? 1 : 0;
    if (rng.chance(knobs.hot_register_rate)) return rng.range(first, first + 5);
    return rng.range(first, 31);
  endfunction

  function int int_source();
    if (rng.chance(knobs.x0_source_rate)) return 0;
    return pick_register(GRT_DOMAIN_INT);
  endfunction

  function int int_dest();
    if (rng.chance(knobs.x0_dest_rate)) return 0;
    return pick_register(GRT_DOMAIN_INT);
  endfunction

  // Read the last move's destination to build chains, or one shared register outside the hot set
  function int move_source(grt_domain_e domain);
    int d;
    d = int'(domain);
    if (last_move_dest[d] >= 0 && rng.chance(knobs.move_chain_rate)) return last_move_dest[d];
    if (rng.chance(knobs.move_shared_rate)) return d == 0 ? 7 : 6;
    return pick_register(domain);
  endfunction

  // Vector registers other than v0, which a masked micro-op must not write
  function int vector_register();
    if (rng.chance(knobs.hot_register_rate)) return rng.range(1, 6);
    return rng.range(1, 31);
  endfunction

  // Fill a vector micro-op, with v0 in the last source when masked
  function void make_vector(grt_tb_inst inst, grt_tb_vector_e kind, bit masked);
    int count;
    int dest;
    grt_tb_addressing_e addressing;
    case (kind)
      GRT_TB_V_ARITH: begin
        count = rng.pick(knobs.vector_source_weight) + 1;
        dest = vector_register();
        inst.name = count == 1 ? "vfsqrt.v" : count == 2 ? "vadd.vv" : "vadd.vv tu";
        inst.set_dest(GRT_DOMAIN_VEC, dest);
        for (int k = 0; k < count && k < 2; k++) inst.set_source(k, GRT_DOMAIN_VEC, vector_register());
        if (count == 3) inst.set_source(2, GRT_DOMAIN_VEC, dest);
      end
      GRT_TB_V_MACC: begin
        dest = vector_register();
        inst.name = "vmacc.vv";
        inst.set_dest(GRT_DOMAIN_VEC, dest);
        inst.set_source(0, GRT_DOMAIN_VEC, vector_register());
        inst.set_source(1, GRT_DOMAIN_VEC, vector_register());
        inst.set_source(2, GRT_DOMAIN_VEC, dest);
      end
      GRT_TB_V_LOAD: begin
        addressing = grt_tb_addressing_e'(rng.pick(knobs.vector_addressing_weight));
        inst.name = addressing == GRT_TB_UNIT_STRIDE ? "vle64.v" :
                    addressing == GRT_TB_STRIDED ? "vlse64.v" : "vluxei64.v";
        inst.decode.memory = 1'b1;
        inst.set_dest(GRT_DOMAIN_VEC, vector_register());
        inst.set_source(0, GRT_DOMAIN_INT, int_source());
        if (addressing == GRT_TB_STRIDED) inst.set_source(1, GRT_DOMAIN_INT, int_source());
        if (addressing == GRT_TB_INDEXED) inst.set_source(1, GRT_DOMAIN_VEC, vector_register());
      end
      GRT_TB_V_STORE: begin
        addressing = grt_tb_addressing_e'(rng.pick(knobs.vector_addressing_weight));
        inst.name = addressing == GRT_TB_UNIT_STRIDE ? "vse64.v" :
                    addressing == GRT_TB_STRIDED ? "vsse64.v" : "vsuxei64.v";
        inst.decode.memory = 1'b1;
        inst.set_source(0, GRT_DOMAIN_INT, int_source());
        if (addressing == GRT_TB_STRIDED) inst.set_source(1, GRT_DOMAIN_INT, int_source());
        if (addressing == GRT_TB_INDEXED) inst.set_source(1, GRT_DOMAIN_VEC, vector_register());
        inst.set_source(2, GRT_DOMAIN_VEC, vector_register());
      end
      GRT_TB_V_SCALAR: begin
        count = rng.range(0, 2);
        dest = vector_register();
        inst.name = count == 0 ? "vadd.vx" : count == 1 ? "vfadd.vf" : "vmacc.vx";
        inst.set_dest(GRT_DOMAIN_VEC, dest);
        if (count == 1) inst.set_source(0, GRT_DOMAIN_FP, pick_register(GRT_DOMAIN_FP));
        else inst.set_source(0, GRT_DOMAIN_INT, int_source());
        inst.set_source(1, GRT_DOMAIN_VEC, vector_register());
        if (count == 2) inst.set_source(2, GRT_DOMAIN_VEC, dest);
      end
      GRT_TB_V_MOVE: begin
        masked = 1'b0;
        count = rng.range(0, 3);
        dest = vector_register();
        case (count)
          0: begin
            inst.name = "vmv.x.s";
            inst.set_dest(GRT_DOMAIN_INT, int_dest());
            inst.set_source(0, GRT_DOMAIN_VEC, vector_register());
          end
          // Moves into element 0 keep the other elements, so the destination is a source too
          1: begin
            inst.name = "vmv.s.x";
            inst.set_dest(GRT_DOMAIN_VEC, dest);
            inst.set_source(0, GRT_DOMAIN_INT, int_source());
            inst.set_source(1, GRT_DOMAIN_VEC, dest);
          end
          2: begin
            inst.name = "vfmv.f.s";
            inst.set_dest(GRT_DOMAIN_FP, pick_register(GRT_DOMAIN_FP));
            inst.set_source(0, GRT_DOMAIN_VEC, vector_register());
          end
          default: begin
            inst.name = "vfmv.s.f";
            inst.set_dest(GRT_DOMAIN_VEC, dest);
            inst.set_source(0, GRT_DOMAIN_FP, pick_register(GRT_DOMAIN_FP));
            inst.set_source(1, GRT_DOMAIN_VEC, dest);
          end
        endcase
      end
      GRT_TB_V_COMPARE: begin
        inst.name = "vmslt.vv";
        inst.set_dest(GRT_DOMAIN_VEC, masked ? vector_register() : 0);
        inst.set_source(0, GRT_DOMAIN_VEC, vector_register());
        inst.set_source(1, GRT_DOMAIN_VEC, vector_register());
      end
      default: begin
        masked = 1'b0;
        inst.name = "vsetvli";
        inst.set_dest(GRT_DOMAIN_INT, int_dest());
        inst.set_source(0, GRT_DOMAIN_INT, int_source());
      end
    endcase
    if (masked) begin
      inst.name = {inst.name, " v0.t"};
      inst.set_source(NumSources - 1, GRT_DOMAIN_VEC, 0);
    end
  endfunction

  function grt_tb_inst make_random();
    grt_tb_inst inst;
    grt_tb_kind_e kind;
    int count;
    int variant;
    int index;
    inst = new();
    inst.decode = '0;
    inst.decode.valid = 1'b1;

    // Choose the kind, drawing nothing for the vector mix in the scalar build
    if (VectorBuild && vector_burst == 0 && knobs.vector_burst_rate != 0 && rng.chance(knobs.vector_burst_rate))
      vector_burst = rng.range(4, 9);
    if (vector_burst != 0) begin
      vector_burst--;
      make_vector(inst, GRT_TB_V_MACC, 1'b1);
      return inst;
    end
    if (VectorBuild && knobs.vector_rate != 0 && rng.chance(knobs.vector_rate)) begin
      make_vector(inst, grt_tb_vector_e'(rng.pick(knobs.vector_mix_weight)), rng.chance(knobs.vector_mask_rate));
      return inst;
    end
    if (burst == 0 && knobs.fma_burst_rate != 0 && rng.chance(knobs.fma_burst_rate)) burst = rng.range(4, 9);
    if (burst != 0) begin
      burst--;
      kind = GRT_TB_FMA;
    end else begin
      kind = grt_tb_kind_e'(rng.pick(knobs.mix_weight));
    end

    // Fill the operands
    case (kind)
      GRT_TB_ALU: begin
        count = rng.pick(knobs.int_source_weight);
        inst.name = count == 0 ? "lui" : count == 1 ? "addi" : "add";
        inst.set_dest(GRT_DOMAIN_INT, int_dest());
        for (int k = 0; k < count; k++) inst.set_source(k, GRT_DOMAIN_INT, int_source());
      end
      GRT_TB_LOAD: begin
        inst.name = "ld";
        inst.decode.memory = 1'b1;
        inst.set_dest(GRT_DOMAIN_INT, int_dest());
        inst.set_source(0, GRT_DOMAIN_INT, int_source());
      end
      GRT_TB_STORE: begin
        inst.name = "sd";
        inst.decode.memory = 1'b1;
        inst.set_source(0, GRT_DOMAIN_INT, int_source());
        inst.set_source(1, GRT_DOMAIN_INT, int_source());
      end
      GRT_TB_FP_LOAD: begin
        inst.name = "fld";
        inst.decode.memory = 1'b1;
        inst.set_dest(GRT_DOMAIN_FP, pick_register(GRT_DOMAIN_FP));
        inst.set_source(0, GRT_DOMAIN_INT, int_source());
      end
      GRT_TB_FP_STORE: begin
        inst.name = "fsd";
        inst.decode.memory = 1'b1;
        inst.set_source(0, GRT_DOMAIN_INT, int_source());
        inst.set_source(1, GRT_DOMAIN_FP, pick_register(GRT_DOMAIN_FP));
      end
      GRT_TB_FP_ARITH: begin
        count = rng.range(1, 2);
        inst.name = count == 1 ? "fsqrt.d" : "fadd.d";
        inst.set_dest(GRT_DOMAIN_FP, pick_register(GRT_DOMAIN_FP));
        for (int k = 0; k < count; k++) inst.set_source(k, GRT_DOMAIN_FP, pick_register(GRT_DOMAIN_FP));
      end
      GRT_TB_FMA: begin
        inst.name = "fmadd.d";
        inst.set_dest(GRT_DOMAIN_FP, pick_register(GRT_DOMAIN_FP));
        for (int k = 0; k < 3; k++) inst.set_source(k, GRT_DOMAIN_FP, pick_register(GRT_DOMAIN_FP));
      end
      GRT_TB_CROSS: begin
        variant = rng.range(0, 4);
        case (variant)
          0: inst.name = "fmv.x.d";
          1: inst.name = "fmv.d.x";
          2: inst.name = "fcvt.l.d";
          3: inst.name = "fcvt.d.l";
          default: inst.name = "flt.d";
        endcase
        if (variant == 1 || variant == 3) begin
          inst.set_dest(GRT_DOMAIN_FP, pick_register(GRT_DOMAIN_FP));
          inst.set_source(0, GRT_DOMAIN_INT, int_source());
        end else begin
          inst.set_dest(GRT_DOMAIN_INT, int_dest());
          inst.set_source(0, GRT_DOMAIN_FP, pick_register(GRT_DOMAIN_FP));
          if (variant == 4) inst.set_source(1, GRT_DOMAIN_FP, pick_register(GRT_DOMAIN_FP));
        end
      end
      GRT_TB_MOVE: begin
        inst.decode.move = 1'b1;
        inst.copy = 1'b1;
        case (grt_tb_move_e'(rng.pick(knobs.move_form_weight)))
          GRT_TB_MV: begin
            inst.name = "mv";
            inst.set_source(0, GRT_DOMAIN_INT, move_source(GRT_DOMAIN_INT));
            inst.set_dest(GRT_DOMAIN_INT, pick_register(GRT_DOMAIN_INT));
            last_move_dest[0] = int'(inst.decode.dest.index);
          end
          GRT_TB_LI: begin
            inst.name = "li";
            inst.set_dest(GRT_DOMAIN_INT, pick_register(GRT_DOMAIN_INT));
            inst.set_source(0, GRT_DOMAIN_INT, 0);
          end
          GRT_TB_MV_X0: begin
            inst.name = "addi x0";
            inst.set_dest(GRT_DOMAIN_INT, 0);
            inst.set_source(0, GRT_DOMAIN_INT, pick_register(GRT_DOMAIN_INT));
          end
          GRT_TB_MV_SELF: begin
            index = pick_register(GRT_DOMAIN_INT);
            inst.name = "mv self";
            inst.set_dest(GRT_DOMAIN_INT, index);
            inst.set_source(0, GRT_DOMAIN_INT, index);
          end
          GRT_TB_FMV: begin
            index = move_source(GRT_DOMAIN_FP);
            inst.name = "fmv.d";
            inst.set_dest(GRT_DOMAIN_FP, pick_register(GRT_DOMAIN_FP));
            inst.set_source(0, GRT_DOMAIN_FP, index);
            inst.set_source(1, GRT_DOMAIN_FP, index);
            last_move_dest[1] = int'(inst.decode.dest.index);
          end
          default: begin
            index = pick_register(GRT_DOMAIN_FP);
            inst.name = "fmv.d self";
            inst.set_dest(GRT_DOMAIN_FP, index);
            inst.set_source(0, GRT_DOMAIN_FP, index);
            inst.set_source(1, GRT_DOMAIN_FP, index);
          end
        endcase
      end
      GRT_TB_BRANCH: begin
        inst.name = "beq";
        inst.decode.branch = GRT_BRANCH_COND;
        inst.set_source(0, GRT_DOMAIN_INT, int_source());
        inst.set_source(1, GRT_DOMAIN_INT, int_source());
      end
      GRT_TB_JAL: begin
        inst.name = "jal";
        inst.decode.branch = GRT_BRANCH_JAL;
        inst.set_dest(GRT_DOMAIN_INT, rng.chance(700) ? 1 : 0);
      end
      default: begin
        inst.name = "jalr";
        inst.decode.branch = GRT_BRANCH_JALR;
        inst.set_source(0, GRT_DOMAIN_INT, rng.chance(500) ? 1 : int_source());
        inst.set_dest(GRT_DOMAIN_INT, rng.chance(500) ? 0 : 1);
      end
    endcase
    return inst;
  endfunction
endclass
