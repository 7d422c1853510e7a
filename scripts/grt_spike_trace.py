#!/usr/bin/env python3
"""Spike commit log to rename trace"""

import re
import sys
from pathlib import Path

# Bit fields of 32-bit and compressed encodings
FIELDS = {
    "op": (6, 0), "rd": (11, 7), "f3": (14, 12), "rs1": (19, 15), "rs2": (24, 20), "rs3": (31, 27),
    "f7": (31, 25), "f6": (31, 26), "f5": (31, 27), "fmt": (26, 25), "word": (31, 0),
    "cop": (1, 0), "cf3": (15, 13), "b12": (12, 12), "cr": (11, 7), "cr2": (6, 2),
    "cp1": (9, 7), "cp2": (4, 2), "cf2": (11, 10), "cf2b": (6, 5),
}
FIXED_REGISTERS = {"zero": 0, "ra": 1, "sp": 2}

# Families whose funct3 is the position in the name list
FAMILIES = [
    ("beq bne - - blt bge bltu bgeu", "- x.rs1 x.rs2", "op=0x63"),
    ("lb lh lw ld lbu lhu lwu", "x.rd x.rs1", "op=0x03"),
    ("sb sh sw sd", "- x.rs1 x.rs2", "op=0x23"),
    ("addi - slti sltiu xori - ori andi", "x.rd x.rs1", "op=0x13"),
    ("add sll slt sltu xor srl or and", "x.rd x.rs1 x.rs2", "op=0x33 f7=0x00"),
    ("mul mulh mulhsu mulhu div divu rem remu", "x.rd x.rs1 x.rs2", "op=0x33 f7=0x01"),
    ("addw sllw - - - srlw", "x.rd x.rs1 x.rs2", "op=0x3b f7=0x00"),
    ("mulw - - - divw divuw remw remuw", "x.rd x.rs1 x.rs2", "op=0x3b f7=0x01"),
    ("- csrrw csrrs csrrc", "x.rd x.rs1", "op=0x73"),
    ("- - - - - csrrwi csrrsi csrrci", "x.rd", "op=0x73"),
]

# Other 32-bit instructions, {p} and {i} expanded for single (s, w) and double (d, d)
TABLE_32 = """
lui          x.rd                       op=0x37
auipc        x.rd                       op=0x17
jal          x.rd                       op=0x6f
jalr         x.rd x.rs1                 op=0x67 f3=0
slli         x.rd x.rs1                 op=0x13 f3=1 f6=0x00
srli         x.rd x.rs1                 op=0x13 f3=5 f6=0x00
srai         x.rd x.rs1                 op=0x13 f3=5 f6=0x10
addiw        x.rd x.rs1                 op=0x1b f3=0
slliw        x.rd x.rs1                 op=0x1b f3=1 f7=0x00
srliw        x.rd x.rs1                 op=0x1b f3=5 f7=0x00
sraiw        x.rd x.rs1                 op=0x1b f3=5 f7=0x20
sub          x.rd x.rs1 x.rs2           op=0x33 f3=0 f7=0x20
sra          x.rd x.rs1 x.rs2           op=0x33 f3=5 f7=0x20
subw         x.rd x.rs1 x.rs2           op=0x3b f3=0 f7=0x20
sraw         x.rd x.rs1 x.rs2           op=0x3b f3=5 f7=0x20
fence        -                          op=0x0f f3=0
fence.i      -                          op=0x0f f3=1
ecall        -                          word=0x00000073
ebreak       -                          word=0x00100073
mret         -                          word=0x30200073
wfi          -                          word=0x10500073
flw          f.rd x.rs1                 op=0x07 f3=2
fld          f.rd x.rs1                 op=0x07 f3=3
fsw          - x.rs1 f.rs2              op=0x27 f3=2
fsd          - x.rs1 f.rs2              op=0x27 f3=3
fmadd.{p}    f.rd f.rs1 f.rs2 f.rs3     op=0x43 fmt={fmt}
fmsub.{p}    f.rd f.rs1 f.rs2 f.rs3     op=0x47 fmt={fmt}
fnmsub.{p}   f.rd f.rs1 f.rs2 f.rs3     op=0x4b fmt={fmt}
fnmadd.{p}   f.rd f.rs1 f.rs2 f.rs3     op=0x4f fmt={fmt}
fadd.{p}     f.rd f.rs1 f.rs2           op=0x53 fmt={fmt} f5=0x00
fsub.{p}     f.rd f.rs1 f.rs2           op=0x53 fmt={fmt} f5=0x01
fmul.{p}     f.rd f.rs1 f.rs2           op=0x53 fmt={fmt} f5=0x02
fdiv.{p}     f.rd f.rs1 f.rs2           op=0x53 fmt={fmt} f5=0x03
fsqrt.{p}    f.rd f.rs1                 op=0x53 fmt={fmt} f5=0x0b rs2=0
fsgnj.{p}    f.rd f.rs1 f.rs2           op=0x53 fmt={fmt} f5=0x04 f3=0
fsgnjn.{p}   f.rd f.rs1 f.rs2           op=0x53 fmt={fmt} f5=0x04 f3=1
fsgnjx.{p}   f.rd f.rs1 f.rs2           op=0x53 fmt={fmt} f5=0x04 f3=2
fmin.{p}     f.rd f.rs1 f.rs2           op=0x53 fmt={fmt} f5=0x05 f3=0
fmax.{p}     f.rd f.rs1 f.rs2           op=0x53 fmt={fmt} f5=0x05 f3=1
fle.{p}      x.rd f.rs1 f.rs2           op=0x53 fmt={fmt} f5=0x14 f3=0
flt.{p}      x.rd f.rs1 f.rs2           op=0x53 fmt={fmt} f5=0x14 f3=1
feq.{p}      x.rd f.rs1 f.rs2           op=0x53 fmt={fmt} f5=0x14 f3=2
fcvt.w.{p}   x.rd f.rs1                 op=0x53 fmt={fmt} f5=0x18 rs2=0
fcvt.wu.{p}  x.rd f.rs1                 op=0x53 fmt={fmt} f5=0x18 rs2=1
fcvt.l.{p}   x.rd f.rs1                 op=0x53 fmt={fmt} f5=0x18 rs2=2
fcvt.lu.{p}  x.rd f.rs1                 op=0x53 fmt={fmt} f5=0x18 rs2=3
fcvt.{p}.w   f.rd x.rs1                 op=0x53 fmt={fmt} f5=0x1a rs2=0
fcvt.{p}.wu  f.rd x.rs1                 op=0x53 fmt={fmt} f5=0x1a rs2=1
fcvt.{p}.l   f.rd x.rs1                 op=0x53 fmt={fmt} f5=0x1a rs2=2
fcvt.{p}.lu  f.rd x.rs1                 op=0x53 fmt={fmt} f5=0x1a rs2=3
fmv.x.{i}    x.rd f.rs1                 op=0x53 fmt={fmt} f5=0x1c rs2=0 f3=0
fclass.{p}   x.rd f.rs1                 op=0x53 fmt={fmt} f5=0x1c rs2=0 f3=1
fmv.{i}.x    f.rd x.rs1                 op=0x53 fmt={fmt} f5=0x1e rs2=0 f3=0
fcvt.s.d     f.rd f.rs1                 op=0x53 f7=0x20 rs2=1
fcvt.d.s     f.rd f.rs1                 op=0x53 f7=0x21 rs2=0
"""

# Compressed instructions in the registers of their expansion, except that c.mv lists
# only the register it copies. The first match wins.
TABLE_16 = """
c.addi4spn   x.cp2 x.sp                 cop=0 cf3=0
c.fld        f.cp2 x.cp1                cop=0 cf3=1
c.lw         x.cp2 x.cp1                cop=0 cf3=2
c.ld         x.cp2 x.cp1                cop=0 cf3=3
c.fsd        - x.cp1 f.cp2              cop=0 cf3=5
c.sw         - x.cp1 x.cp2              cop=0 cf3=6
c.sd         - x.cp1 x.cp2              cop=0 cf3=7
c.nop        x.zero x.zero              cop=1 cf3=0 cr=0
c.addi       x.cr x.cr                  cop=1 cf3=0
c.addiw      x.cr x.cr                  cop=1 cf3=1
c.li         x.cr x.zero                cop=1 cf3=2
c.addi16sp   x.sp x.sp                  cop=1 cf3=3 cr=2
c.lui        x.cr                       cop=1 cf3=3
c.srli       x.cp1 x.cp1                cop=1 cf3=4 cf2=0
c.srai       x.cp1 x.cp1                cop=1 cf3=4 cf2=1
c.andi       x.cp1 x.cp1                cop=1 cf3=4 cf2=2
c.sub        x.cp1 x.cp1 x.cp2          cop=1 cf3=4 cf2=3 b12=0 cf2b=0
c.xor        x.cp1 x.cp1 x.cp2          cop=1 cf3=4 cf2=3 b12=0 cf2b=1
c.or         x.cp1 x.cp1 x.cp2          cop=1 cf3=4 cf2=3 b12=0 cf2b=2
c.and        x.cp1 x.cp1 x.cp2          cop=1 cf3=4 cf2=3 b12=0 cf2b=3
c.subw       x.cp1 x.cp1 x.cp2          cop=1 cf3=4 cf2=3 b12=1 cf2b=0
c.addw       x.cp1 x.cp1 x.cp2          cop=1 cf3=4 cf2=3 b12=1 cf2b=1
c.j          x.zero                     cop=1 cf3=5
c.beqz       - x.cp1 x.zero             cop=1 cf3=6
c.bnez       - x.cp1 x.zero             cop=1 cf3=7
c.slli       x.cr x.cr                  cop=2 cf3=0
c.fldsp      f.cr x.sp                  cop=2 cf3=1
c.lwsp       x.cr x.sp                  cop=2 cf3=2
c.ldsp       x.cr x.sp                  cop=2 cf3=3
c.jr         x.zero x.cr                cop=2 cf3=4 b12=0 cr2=0
c.mv         x.cr x.cr2                 cop=2 cf3=4 b12=0
c.ebreak     -                          cop=2 cf3=4 b12=1 cr2=0 cr=0
c.jalr       x.ra x.cr                  cop=2 cf3=4 b12=1 cr2=0
c.add        x.cr x.cr x.cr2            cop=2 cf3=4 b12=1
c.fsdsp      - x.sp f.cr2               cop=2 cf3=5
c.swsp       - x.sp x.cr2               cop=2 cf3=6
c.sdsp       - x.sp x.cr2               cop=2 cf3=7
"""

AMO_FUNCTIONS = {"lr": 0x02, "sc": 0x03, "amoswap": 0x01, "amoadd": 0x00, "amoxor": 0x04,
                 "amoand": 0x0c, "amoor": 0x08, "amomin": 0x10, "amomax": 0x14,
                 "amominu": 0x18, "amomaxu": 0x1c}

BRANCHES = {"beq": "cond", "bne": "cond", "blt": "cond", "bge": "cond", "bltu": "cond",
            "bgeu": "cond", "c.beqz": "cond", "c.bnez": "cond", "jal": "jal", "c.j": "jal",
            "jalr": "jalr", "c.jr": "jalr", "c.jalr": "jalr"}
CROSS_MOVES = {"fmv.x.d", "fmv.d.x", "fmv.x.w", "fmv.w.x"}
MEMORY_OPCODES = {0x03, 0x07, 0x23, 0x27, 0x2f}
FP_STORES = {"fsw", "fsd", "c.fsd", "c.fsdsp"}
MEMORY_COMPRESSED = {"c.fld", "c.lw", "c.ld", "c.fsd", "c.sw", "c.sd", "c.fldsp", "c.lwsp",
                     "c.ldsp", "c.fsdsp", "c.swsp", "c.sdsp"}

LOG_LINE = re.compile(r"core\s+\d+: \d 0x([0-9a-f]{16}) \(0x([0-9a-f]{4}|[0-9a-f]{8})\)(.*)")
REGISTER = re.compile(r"[xf]\d+")


def field(word, name):
    high, low = FIELDS[name]
    return (word >> low) & ((1 << (high - low + 1)) - 1)


def make_entry(name, tokens):
    """Turn register operands and field=value tokens into (mask, match, name, operands)."""
    operands = [token for token in tokens if "=" not in token]
    mask = match = 0
    for constraint in (token for token in tokens if "=" in token):
        key, value = constraint.split("=")
        high, low = FIELDS[key]
        field_mask = ((1 << (high - low + 1)) - 1) << low
        mask |= field_mask
        match |= (int(value, 0) << low) & field_mask
    return mask, match, name, operands


def build_tables():
    wide = []

    # Expand the funct3 families
    for names, operands, constraints in FAMILIES:
        for funct3, name in enumerate(names.split()):
            if name != "-":
                wide.append(make_entry(name, f"{operands} {constraints} f3={funct3}".split()))

    # Expand the atomics for both widths
    for suffix, funct3 in (("w", 2), ("d", 3)):
        for name, funct5 in AMO_FUNCTIONS.items():
            tokens = f"x.rd x.rs1 x.rs2 op=0x2f f3={funct3} f5={funct5}"
            if name == "lr":
                tokens = tokens.replace("x.rs2", "rs2=0")
            wide.append(make_entry(f"{name}.{suffix}", tokens.split()))

    # Expand the single and double forms of the listed instructions
    for line in TABLE_32.strip().splitlines():
        forms = [("s", "w", 0), ("d", "d", 1)] if "{fmt}" in line else [("", "", 0)]
        for precision, integer, fmt in forms:
            name, *tokens = line.format(p=precision, i=integer, fmt=fmt).split()
            wide.append(make_entry(name, tokens))

    narrow = []
    for line in TABLE_16.strip().splitlines():
        name, *tokens = line.split()
        narrow.append(make_entry(name, tokens))
    return wide, narrow


TABLE_WIDE, TABLE_NARROW = build_tables()


def register(word, operand):
    domain, name = operand.split(".")
    if name in FIXED_REGISTERS:
        number = FIXED_REGISTERS[name]
    elif name in ("cp1", "cp2"):
        number = 8 + field(word, name)
    else:
        number = field(word, name)
    return f"{domain}{number}"


def decode(word, compressed):
    """Return (mnemonic, branch, flags, dest, sources) of one instruction word."""
    for mask, match, name, operands in TABLE_NARROW if compressed else TABLE_WIDE:
        if word & mask == match:
            break
    else:
        return None

    # Reject the all-zero word and the other reserved c.addi4spn encodings
    if name == "c.addi4spn" and (word >> 5) & 0xff == 0:
        return None

    # Registers
    dest = "-" if operands[0] == "-" else register(word, operands[0])
    sources = [register(word, operand) for operand in operands[1:]]
    if name.startswith("csrr") and dest == "x0":
        dest = "-"

    # Flags
    if name == "addi":
        move = word >> 20 == 0
    elif name in ("c.addi", "c.li", "c.nop"):
        move = field(word, "b12") == 0 and field(word, "cr2") == 0
    elif name == "fsgnj.d":
        move = sources[0] == sources[1]
    else:
        move = name in CROSS_MOVES or name == "c.mv"
    memory = name in MEMORY_COMPRESSED if compressed else field(word, "op") in MEMORY_OPCODES
    flags = ("m" if move else "") + ("l" if memory else "")
    return name, BRANCHES.get(name, "-"), flags or "-", dest, sources


def convert(log_path, trace_path):
    name = Path(trace_path).stem
    decoded = {}
    written = set()
    counts = {"all": 0, "moves": 0, "branches": 0}
    lines = [f"# {name} from {log_path}", "# pc mnemonic branch flags dest src0 src1 src2 result"]

    for number, text in enumerate(Path(log_path).read_text().splitlines(), 1):
        where = f"{log_path}:{number}"
        if not text.strip():
            continue
        parsed = LOG_LINE.fullmatch(text.rstrip())
        if not parsed:
            sys.exit(f"{where}: not a commit line: {text}")
        pc, bits, rest = parsed.groups()

        # Decode once per instruction word
        if bits not in decoded:
            decoded[bits] = decode(int(bits, 16), len(bits) == 4)
        if decoded[bits] is None:
            sys.exit(f"{where}: cannot decode 0x{bits}")
        mnemonic, branch, flags, dest, sources = decoded[bits]

        # Spike reads a never-written FP register as a NaN, not as the zero it holds
        unwritten = [source for source in sources if source[0] == "f" and source not in written]
        if unwritten and mnemonic not in FP_STORES:
            sys.exit(f"{where}: {mnemonic} reads {unwritten[0]} before any write")
        written.add(dest)

        # Take the result from the register write that Spike logged
        tokens = rest.split()
        writes = {token: tokens[index + 1] for index, token in enumerate(tokens[:-1])
                  if REGISTER.fullmatch(token)}
        if set(writes) - {dest}:
            sys.exit(f"{where}: {mnemonic} writes {' '.join(writes)}, decoded destination {dest}")
        if dest in ("-", "x0"):
            result = "-" if dest == "-" else "0" * 16
        elif dest in writes and re.fullmatch(r"0x[0-9a-f]{16}", writes[dest]):
            result = writes[dest][2:]
        else:
            sys.exit(f"{where}: no 64-bit value logged for {dest} of {mnemonic}")

        operands = (sources + ["-"] * 3)[:3]
        lines.append(" ".join([pc, mnemonic, branch, flags, dest, *operands, result]))
        counts["all"] += 1
        counts["moves"] += "m" in flags
        counts["branches"] += branch != "-"

    if counts["all"] == 0:
        sys.exit(f"{log_path}: no committed instruction")
    Path(trace_path).write_text("\n".join(lines) + "\n")
    total = counts["all"]
    print(f"{name}: {total} instructions, moves {100 * counts['moves'] / total:.1f}%, "
          f"branches {100 * counts['branches'] / total:.1f}%")


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: grt_spike_trace.py LOG TRACE")
    convert(sys.argv[1], sys.argv[2])
