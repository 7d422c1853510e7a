#!/usr/bin/env python3
"""Spike commit log to rename trace"""

import re
import sys
from fractions import Fraction
from pathlib import Path


def expand(text):
    """Return the words of text with every {a,b} group spelled out."""
    words = text.split()
    while any("{" in word for word in words):
        words = [spelled for word in words for spelled in spell(word)]
    return words


def spell(word):
    group = re.search(r"\{([^{}]*)\}", word)
    if not group:
        return [word]
    return [word[:group.start()] + part + word[group.end():] for part in group[1].split(",")]


# Instructions of the trace format, by Spike's names
SCALAR = set(expand("""
lui auipc jal jalr beq bne blt bge bltu bgeu lb lh lw ld lbu lhu lwu sb sh sw sd
addi slti sltiu xori ori andi slli srli srai add sub sll slt sltu xor srl sra or and
addiw slliw srliw sraiw addw subw sllw srlw sraw fence fence.i ecall ebreak mret wfi
csrr{w,s,c} csrr{w,s,c}i mul mulh mulhsu mulhu div divu rem remu mulw divw divuw remw remuw
{lr,sc,amoswap,amoadd,amoxor,amoand,amoor,amomin,amomax,amominu,amomaxu}.{w,d}
flw fld fsw fsd f{add,sub,mul,div,sqrt,sgnj,sgnjn,sgnjx,min,max,le,lt,eq,class}.{s,d}
f{madd,msub,nmsub,nmadd}.{s,d} fcvt.{w,wu,l,lu}.{s,d} fcvt.{s,d}.{w,wu,l,lu} fcvt.s.d fcvt.d.s
fmv.x.{w,d} fmv.{w,d}.x
c.{addi4spn,fld,lw,ld,fsd,sw,sd,nop,addi,addiw,li,addi16sp,lui,srli,srai,andi,sub,xor,or,and,subw}
c.{addw,j,beqz,bnez,slli,fldsp,lwsp,ldsp,jr,mv,ebreak,jalr,add,fsdsp,swsp,sdsp}
"""))
VECTOR = set(expand("""
v{add,and,or,xor,rgather,mseq,msne,msleu,msle,saddu,sadd,sll,srl,sra,ssrl,ssra}.{vv,vx,vi}
v{sub,minu,min,maxu,max,msltu,mslt,ssubu,ssub,smul,aaddu,aadd,asubu,asub}.{vv,vx}
v{divu,div,remu,rem,mulhu,mul,mulhsu,mulh,madd,nmsub,macc,nmsac}.{vv,vx}
v{rsub,slideup,slidedown,msgtu,msgt}.{vx,vi} vslide1{up,down}.vx vfslide1{up,down}.vf
vred{sum,and,or,xor,minu,min,maxu,max}.vs vfred{usum,osum,min,max}.vs
vm{andn,and,or,xor,orn,nand,nor,xnor}.mm
v{fadd,fsub,fmin,fmax,fsgnj,fsgnjn,fsgnjx,mfeq,mfle,mflt,mfne,fdiv,fmul}.{vv,vf}
v{fmadd,fnmadd,fmsub,fnmsub,fmacc,fnmacc,fmsac,fnmsac}.{vv,vf} v{mfgt,mfge,frdiv,frsub}.vf
v{adc,madc,merge}.{vvm,vxm,vim} v{sbc,msbc}.{vvm,vxm} vmadc.{vv,vx,vi} vmsbc.{vv,vx}
vmv.{v.v,v.x,v.i,x.s,s.x} vmv{1,2,4,8}r.v vfmv.{f.s,s.f,v.f} vfmerge.vfm
v{z,s}ext.vf{2,4,8} v{cpop,first,msbf,msof,msif,iota}.m vid.v vcompress.vm
vfcvt.{xu.f,x.f,f.xu,f.x,rtz.xu.f,rtz.x.f}.v vf{sqrt,rsqrt7,rec7,class}.v
vsetvli vsetivli vsetvl vlm.v vsm.v vs1r.v vl1re{8,16,32,64}.v vle{8,16,32,64}ff.v
v{l,s}{e,se,uxei,oxei}{8,16,32,64}.v
"""))

# Operands of pseudo-instructions and compressed forms, written out in full
# $n stands for the nth printed operand, and a key name/n applies only to n printed operands.
FORMS = {
    "nop": "addi zero zero 0", "li": "addi $0 zero $1", "mv": "addi $0 $1 0",
    "sext.w": "addiw $0 $1 0", "not": "xori $0 $1 -1", "seqz": "sltiu $0 $1 1",
    "snez": "sltu $0 zero $1", "beqz": "beq $0 zero $1", "bnez": "bne $0 zero $1",
    "bltz": "blt $0 zero $1", "bgez": "bge $0 zero $1", "j": "jal zero $0", "jal/1": "jal ra $0",
    "jr": "jalr zero $0 0", "ret": "jalr zero ra 0", "jalr/1": "jalr ra $0 0",
    "csrr": "csrrs $0 $1 zero", "csrw": "csrrw zero $0 $1", "csrs": "csrrs zero $0 $1",
    "csrc": "csrrc zero $0 $1", "csrwi": "csrrwi zero $0 $1", "csrsi": "csrrsi zero $0 $1",
    "csrci": "csrrci zero $0 $1", "c.nop": "c.nop zero zero 0", "c.li": "c.li $0 zero $1",
    "c.j": "c.j zero $0", "c.jr": "c.jr zero $0", "c.ret": "c.jr zero ra", "c.jalr": "c.jalr ra $0",
    "c.beqz": "c.beqz $0 zero $1", "c.bnez": "c.bnez $0 zero $1",
}
for name in expand("c.{addi,addiw,addi16sp,slli,srli,srai,andi,add,sub,xor,or,and,subw,addw}"):
    FORMS[name] = f"{name} $0 $0 $1"

BRANCHES = {"jal": "jal", "c.j": "jal", "jalr": "jalr", "c.jr": "jalr", "c.jalr": "jalr"}
BRANCHES.update(dict.fromkeys(expand("b{eq,ne,lt,ge,ltu,geu} c.b{eq,ne}z"), "cond"))
MOVES = set(expand("c.mv fmv.x.{w,d} fmv.{w,d}.x"))
LOAD = re.compile(r"(c\.)?f?l[bhwd]u?(sp)?|lr\..|vl(e\d+(ff)?|se\d+|[uo]xei\d+|m|1re\d+)\.v")
STORE = re.compile(r"(c\.)?f?s[bhwd](sp)?|vs(e\d+|se\d+|[uo]xei\d+|m|1r)\.v")
MULTIPLY_ADD = re.compile(r"vf?n?m(acc|sac|add|sub)\..*")

X_NAMES = "zero ra sp gp tp t0 t1 t2 s0 s1".split() + [f"a{n}" for n in range(8)] + \
    [f"s{n}" for n in range(2, 12)] + [f"t{n}" for n in range(3, 7)]
F_NAMES = [f"ft{n}" for n in range(8)] + ["fs0", "fs1"] + [f"fa{n}" for n in range(8)] + \
    [f"fs{n}" for n in range(2, 12)] + [f"ft{n}" for n in range(8, 12)]
REGISTERS = {name: f"x{n}" for n, name in enumerate(X_NAMES)}
REGISTERS.update({name: f"f{n}" for n, name in enumerate(F_NAMES)})
REGISTERS.update({f"v{n}": f"v{n}" for n in range(32)})

DISASSEMBLY = re.compile(r"core\s+\d+: 0x([0-9a-f]{16}) \(0x([0-9a-f]{8})\) (\S+)\s*(.*)")
LOG_LINE = re.compile(r"core\s+\d+: \d 0x([0-9a-f]{16}) \(0x([0-9a-f]{4}|[0-9a-f]{8})\)(.*)")
SYMBOL = re.compile(r"core\s+\d+: >>>> .*")
VECTOR_STATE = re.compile(r"e(\d+) m(f?)(\d+) l\d+")
VECTOR_LMUL = {0: Fraction(1), 1: Fraction(2), 2: Fraction(4), 3: Fraction(8),
               5: Fraction(1, 8), 6: Fraction(1, 4), 7: Fraction(1, 2)}


def register(operand):
    """Return the trace name of a register or memory operand, or None for an immediate."""
    base = re.fullmatch(r"-?\d*\((\w+)\)", operand)
    return REGISTERS.get(base[1] if base else operand)


def classify(mnemonic, text, compressed, where):
    """Return (name, branch, move, memory, dest, sources, masked, maskable) of a disassembly."""
    # Spike calls c.jr ra "ret", and suffixes the ordering bits of atomics
    if compressed and not mnemonic.startswith("c."):
        mnemonic = "c." + mnemonic
    name = re.sub(r"\.(aq|rl|aqrl)$", "", mnemonic)
    operands = text.split(", ") if text else []

    # Write out implicit operands
    form = FORMS.get(f"{name}/{len(operands)}") or FORMS.get(name)
    if form:
        words = form.split()
        if any(word[0] == "$" and int(word[1:]) >= len(operands) for word in words):
            sys.exit(f"{where}: cannot parse the operands of {mnemonic} {text}")
        name, *operands = [operands[int(word[1:])] if word[0] == "$" else word for word in words]
    vector = name in VECTOR
    if name not in SCALAR and not vector:
        sys.exit(f"{where}: {mnemonic} is not an instruction of the trace format")

    # Take the mask operand off
    masked = maskable = False
    if vector and operands[-1:] == ["v0.t"]:
        operands.pop()
        masked = maskable = True
    elif re.search(r"\.v[vxif]m$", name) and operands[-1:] == ["v0"]:
        operands.pop()
        masked = True

    # Destination, then sources with the memory base first and the stored value last
    store = STORE.fullmatch(name)
    if store or name in BRANCHES and BRANCHES[name] == "cond":
        dest, others = "-", operands[1:] + operands[:1] if store else operands
    elif operands and register(operands[0]):
        dest, others = register(operands[0]), operands[1:]
    else:
        dest, others = "-", operands
    others = sorted(others, key=lambda operand: "(" not in operand)
    sources = [register(operand) for operand in others if register(operand)]
    in_order = store or LOAD.fullmatch(name) or MULTIPLY_ADD.fullmatch(name)
    if vector and not in_order and not name.startswith("vset"):
        sources.reverse()
    if name.startswith("csrr") and dest == "x0":
        dest = "-"

    move = name in MOVES or name in ("addi", "c.addi", "c.li", "c.nop") and operands[-1] == "0" or \
        name == "fsgnj.d" and sources[0] == sources[1]
    memory = bool(store or LOAD.fullmatch(name) or re.match(r"sc\.|amo", name))
    return name, BRANCHES.get(name, "-"), move, memory, dest, sources, masked, maskable


def vector_kinds(name):
    """Return the group kind of the destination and those of the vector sources in trace order.

    A kind is v for a group of LMUL registers, e for EEW/SEW times LMUL, v/2 to v/8 for a
    fraction of LMUL, 1 to 8 for a fixed group, m for a mask and s for element 0 only."""
    fixed = re.match(r"v(mv|l|s)(\d)r", name)
    if fixed:
        return fixed[2], [fixed[2]]
    if name.endswith(".mm"):
        return "m", ["m", "m"]
    if name.endswith(".vs"):
        return "s", ["s", "v"]
    if name == "vcompress.vm":
        return "v", ["m", "v"]
    if name.endswith(".m"):
        return "v" if name == "viota.m" else "m", ["m"]
    if re.search(r"\.[xf]\.s$", name):
        return "-", ["s"]
    if re.search(r"\.s\.[xf]$", name):
        return "s", []
    if "ext.vf" in name:
        return "v", [f"v/{name[-1]}"]
    if name in ("vlm.v", "vsm.v"):
        return "m", ["m"]
    if re.match(r"v[ls][uo]xei", name):
        return "v", ["e", "v"]
    if re.match(r"v[ls]s?e\d", name):
        return "e", ["e"]
    return "m" if re.match(r"vm(s|f|adc)", name) else "v", ["v", "v"]


def resolve(name, dest, sources, masked, maskable, vtype, where):
    """Return (group size, dest registers, sources, vector) of a vector instruction under vtype."""
    dest_kind, source_kinds = vector_kinds(name)
    dest_kind = dest_kind if dest[0] == "v" else "-"
    kinds = [dest_kind] * (dest_kind != "-") + \
        [source_kinds.pop(0) for source in sources if source[0] == "v"]
    if vtype is None and any(not kind.isdigit() for kind in kinds):
        sys.exit(f"{where}: {name} runs before vtype is set")

    # Group size of every vector operand
    width = int((re.findall(r"\d+", name) or [0])[-1])
    sizes = sorted({group_size(kind, width, vtype) for kind in kinds})
    if len(sizes) > 1:
        sys.exit(f"{where}: {name} has operand groups of {' and '.join(map(str, sizes))} "
                 "registers, which the trace format cannot express")
    group = sizes[0] if sizes else 1

    # A destination that keeps elements is read as well
    keep = MULTIPLY_ADD.fullmatch(name) or re.match(r"vslideup|.*\.s\.[xf]$", name)
    tail_kept = dest_kind in ("v", "e", "s") and not vtype["tail_agnostic"]
    masked_kept = dest_kind in ("v", "e", "m") and maskable and masked and \
        not vtype["mask_agnostic"]
    if dest_kind != "-" and (keep or tail_kept or masked_kept):
        sources = sources + [dest]
    registers = [dest]
    if dest_kind != "-":
        registers = [f"v{int(dest[1:]) + offset}" for offset in range(group)]
    return group, registers, sources, bool(kinds) or masked


def group_size(kind, width, vtype):
    if kind.isdigit():
        return int(kind)
    if kind in ("m", "s"):
        return 1
    if kind == "e":
        return max(1, int(vtype["lmul"] * width / vtype["sew"]))
    return max(1, int(vtype["lmul"] / int(kind[2:] or 1)))


def vector_type(value):
    """Return the vtype fields that the trace needs, or None when vill is set."""
    if value >> 63 or value & 7 == 4:
        return None
    return {"sew": 8 << (value >> 3 & 7), "lmul": VECTOR_LMUL[value & 7],
            "tail_agnostic": bool(value >> 6 & 1), "mask_agnostic": bool(value >> 7 & 1)}


def convert(log_path, trace_path):
    name = Path(trace_path).stem
    written = set()
    vtype = None
    vector_file = {}
    vector_digits = None
    disassembly = None
    counts = {"all": 0, "moves": 0, "branches": 0, "vector": 0, "masked": 0}
    lines = [f"# {name} from {log_path}", "# pc mnemonic branch flags dest src0 src1 src2 result"]

    for number, text in enumerate(Path(log_path).read_text().splitlines(), 1):
        where = f"{log_path}:{number}"
        text = text.rstrip()
        if not text or SYMBOL.fullmatch(text):
            continue

        # Pair each disassembly line with the commit line after it
        shown = DISASSEMBLY.fullmatch(text)
        if shown:
            if disassembly:
                sys.exit(f"{where}: no commit line for the instruction at 0x{disassembly[1]}")
            disassembly = shown
            continue
        parsed = LOG_LINE.fullmatch(text)
        if not parsed:
            sys.exit(f"{where}: not a disassembly or commit line: {text}")
        pc, bits, rest = parsed.groups()
        tokens = rest.split()
        if not disassembly or (disassembly[1], int(disassembly[2], 16)) != (pc, int(bits, 16)):
            sys.exit(f"{where}: commit line without its disassembly line")
        mnemonic, branch, move, memory, dest, sources, masked, maskable = classify(
            disassembly[3], disassembly[4], len(bits) == 4, where)
        disassembly = None

        # Resolve a vector instruction against vtype, which Spike also prints on most vector lines
        group, registers, vector = 1, [dest], False
        if mnemonic in VECTOR:
            state = VECTOR_STATE.search(rest)
            if state and vtype:
                lmul = Fraction(1, int(state[3])) if state[2] else Fraction(int(state[3]))
                if (int(state[1]), lmul) != (vtype["sew"], vtype["lmul"]):
                    sys.exit(f"{where}: Spike logged {state[0]}, which differs from the last "
                             "vtype write")
            group, registers, sources, vector = resolve(mnemonic, dest, sources, masked, maskable,
                                                        vtype, where)
        if len(sources) > 3:
            sys.exit(f"{where}: {mnemonic} has {len(sources)} register sources")
        flags = "m" * move + "l" * memory + "v" * masked + str(group) * (group > 1)

        # Spike reads a never-written FP register as a NaN, not as the zero it holds
        unwritten = [source for source in sources if source[0] == "f" and source not in written]
        if unwritten and not STORE.fullmatch(mnemonic):
            sys.exit(f"{where}: {mnemonic} reads {unwritten[0]} before any write")
        written.add(dest)

        # Take the result from the register write that Spike logged
        writes = {token: tokens[index + 1] for index, token in enumerate(tokens[:-1])
                  if re.fullmatch(r"[xfv]\d+", token)}
        if set(writes) - set(registers):
            sys.exit(f"{where}: {mnemonic} writes {' '.join(writes)}, decoded destination {dest}")
        if dest in ("-", "x0"):
            result = "-" if dest == "-" else "0" * 16
        elif dest[0] == "v":
            # A register of the group that Spike did not log kept its value
            for register_name in registers:
                if register_name in writes:
                    value = writes[register_name]
                    digits = len(value) - 2
                    if not re.fullmatch(r"0x(?:[0-9a-f]{16})+", value) or \
                            digits != (vector_digits or digits):
                        sys.exit(f"{where}: no whole register logged for {register_name} "
                                 f"of {mnemonic}")
                    vector_digits = digits
                    vector_file[register_name] = value[2:]
            if vector_digits is None:
                sys.exit(f"{where}: {mnemonic} comes before any logged vector register, "
                         "so VLEN is unknown")
            result = ",".join(vector_file.get(register_name, "0" * vector_digits)
                              for register_name in registers)
        elif dest in writes and re.fullmatch(r"0x[0-9a-f]{16}", writes[dest]):
            result = writes[dest][2:]
        else:
            sys.exit(f"{where}: no 64-bit value logged for {dest} of {mnemonic}")

        # Follow vtype for the instructions after this one
        for index, token in enumerate(tokens[:-1]):
            if token == "c3105_vtype":
                vtype = vector_type(int(tokens[index + 1], 16))

        operands = (sources + ["-"] * 3)[:3]
        lines.append(" ".join([pc, mnemonic, branch, flags or "-", dest, *operands, result]))
        counts["all"] += 1
        counts["moves"] += move
        counts["branches"] += branch != "-"
        counts["vector"] += vector
        counts["masked"] += masked

    if disassembly:
        sys.exit(f"{log_path}: no commit line for the instruction at 0x{disassembly[1]}")
    if counts["all"] == 0:
        sys.exit(f"{log_path}: no committed instruction")
    Path(trace_path).write_text("\n".join(lines) + "\n")
    total = counts["all"]
    shown = ["moves", "branches"] + ["vector", "masked"] * (counts["vector"] > 0)
    shares = ", ".join(f"{key} {100 * counts[key] / total:.1f}%" for key in shown)
    width = f", VLEN {4 * vector_digits}" if vector_digits else ""
    print(f"{name}: {total} instructions, {shares}{width}")


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: grt_spike_trace.py LOG TRACE")
    convert(sys.argv[1], sys.argv[2])
