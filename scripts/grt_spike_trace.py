#!/usr/bin/env python3
"""Spike commit log to rename trace"""

import re
import sys
from fractions import Fraction
from pathlib import Path

# Bit fields of 32-bit and compressed encodings
FIELDS = {
    "op": (6, 0), "rd": (11, 7), "f3": (14, 12), "rs1": (19, 15), "rs2": (24, 20), "rs3": (31, 27),
    "f7": (31, 25), "f6": (31, 26), "f5": (31, 27), "fmt": (26, 25), "word": (31, 0),
    "cop": (1, 0), "cf3": (15, 13), "b12": (12, 12), "cr": (11, 7), "cr2": (6, 2),
    "cp1": (9, 7), "cp2": (4, 2), "cf2": (11, 10), "cf2b": (6, 5),
    "vd": (11, 7), "vs1": (19, 15), "vs2": (24, 20), "vs3": (11, 7), "vm": (25, 25),
    "mop": (27, 26), "mew": (28, 28), "nf": (31, 29), "b31": (31, 31), "b30": (30, 30),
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

# Vector arithmetic by funct6. The forms pick funct3 and the operands, and a marker
# turns the destination into one mask register (mask) or makes it a source too (keep).
VECTOR_FAMILIES = """
int 0x00 vadd         vv vx vi
int 0x02 vsub         vv vx
int 0x03 vrsub        vx vi
int 0x04 vminu        vv vx
int 0x05 vmin         vv vx
int 0x06 vmaxu        vv vx
int 0x07 vmax         vv vx
int 0x09 vand         vv vx vi
int 0x0a vor          vv vx vi
int 0x0b vxor         vv vx vi
int 0x0c vrgather     vv vx vi
int 0x0e vslideup     vx vi       keep
int 0x0f vslidedown   vx vi
int 0x18 vmseq        vv vx vi    mask
int 0x19 vmsne        vv vx vi    mask
int 0x1a vmsltu       vv vx       mask
int 0x1b vmslt        vv vx       mask
int 0x1c vmsleu       vv vx vi    mask
int 0x1d vmsle        vv vx vi    mask
int 0x1e vmsgtu       vx vi       mask
int 0x1f vmsgt        vx vi       mask
int 0x20 vsaddu       vv vx vi
int 0x21 vsadd        vv vx vi
int 0x22 vssubu       vv vx
int 0x23 vssub        vv vx
int 0x25 vsll         vv vx vi
int 0x27 vsmul        vv vx
int 0x28 vsrl         vv vx vi
int 0x29 vsra         vv vx vi
int 0x2a vssrl        vv vx vi
int 0x2b vssra        vv vx vi
mul 0x00 vredsum      vs
mul 0x01 vredand      vs
mul 0x02 vredor       vs
mul 0x03 vredxor      vs
mul 0x04 vredminu     vs
mul 0x05 vredmin      vs
mul 0x06 vredmaxu     vs
mul 0x07 vredmax      vs
mul 0x08 vaaddu       vv vx
mul 0x09 vaadd        vv vx
mul 0x0a vasubu       vv vx
mul 0x0b vasub        vv vx
mul 0x0e vslide1up    vx
mul 0x0f vslide1down  vx
mul 0x18 vmandn       mm
mul 0x19 vmand        mm
mul 0x1a vmor         mm
mul 0x1b vmxor        mm
mul 0x1c vmorn        mm
mul 0x1d vmnand       mm
mul 0x1e vmnor        mm
mul 0x1f vmxnor       mm
mul 0x20 vdivu        vv vx
mul 0x21 vdiv         vv vx
mul 0x22 vremu        vv vx
mul 0x23 vrem         vv vx
mul 0x24 vmulhu       vv vx
mul 0x25 vmul         vv vx
mul 0x26 vmulhsu      vv vx
mul 0x27 vmulh        vv vx
mul 0x29 vmadd        vv vx       keep
mul 0x2b vnmsub       vv vx       keep
mul 0x2d vmacc        vv vx       keep
mul 0x2f vnmsac       vv vx       keep
fp  0x00 vfadd        vv vf
fp  0x01 vfredusum    vs
fp  0x02 vfsub        vv vf
fp  0x03 vfredosum    vs
fp  0x04 vfmin        vv vf
fp  0x05 vfredmin     vs
fp  0x06 vfmax        vv vf
fp  0x07 vfredmax     vs
fp  0x08 vfsgnj       vv vf
fp  0x09 vfsgnjn      vv vf
fp  0x0a vfsgnjx      vv vf
fp  0x0e vfslide1up   vf
fp  0x0f vfslide1down vf
fp  0x18 vmfeq        vv vf       mask
fp  0x19 vmfle        vv vf       mask
fp  0x1b vmflt        vv vf       mask
fp  0x1c vmfne        vv vf       mask
fp  0x1d vmfgt        vf          mask
fp  0x1f vmfge        vf          mask
fp  0x20 vfdiv        vv vf
fp  0x21 vfrdiv       vf
fp  0x24 vfmul        vv vf
fp  0x27 vfrsub       vf
fp  0x28 vfmadd       vv vf       keep
fp  0x29 vfnmadd      vv vf       keep
fp  0x2a vfmsub       vv vf       keep
fp  0x2b vfnmsub      vv vf       keep
fp  0x2c vfmacc       vv vf       keep
fp  0x2d vfnmacc      vv vf       keep
fp  0x2e vfmsac       vv vf       keep
fp  0x2f vfnmsac      vv vf       keep
"""

VECTOR_FORMS = {
    ("int", "vv"): "v.vd v.vs1 v.vs2 f3=0", ("int", "vx"): "v.vd x.rs1 v.vs2 f3=4",
    ("int", "vi"): "v.vd v.vs2 f3=3",
    ("mul", "vv"): "v.vd v.vs1 v.vs2 f3=2", ("mul", "vx"): "v.vd x.rs1 v.vs2 f3=6",
    ("mul", "vs"): "s.vd s.vs1 v.vs2 f3=2", ("mul", "mm"): "m.vd m.vs1 m.vs2 f3=2 vm=1",
    ("fp", "vv"): "v.vd v.vs1 v.vs2 f3=1", ("fp", "vf"): "v.vd f.rs1 v.vs2 f3=5",
    ("fp", "vs"): "s.vd s.vs1 v.vs2 f3=1",
}

# Other vector instructions. Operand kinds: v a group of LMUL registers, e a group of
# EEW/SEW times LMUL, v/2 to v/8 a fraction of LMUL, 1 to 8 a fixed group, m a mask
# register and s a register of which only element 0 counts.
TABLE_VECTOR = """
vsetvli          x.rd x.rs1             op=0x57 f3=7 b31=0
vsetivli         x.rd                   op=0x57 f3=7 b31=1 b30=1
vsetvl           x.rd x.rs1 x.rs2       op=0x57 f3=7 f7=0x40
vadc.vvm         v.vd v.vs1 v.vs2       op=0x57 f3=0 f6=0x10 vm=0
vadc.vxm         v.vd x.rs1 v.vs2       op=0x57 f3=4 f6=0x10 vm=0
vadc.vim         v.vd v.vs2             op=0x57 f3=3 f6=0x10 vm=0
vmadc.vvm        m.vd v.vs1 v.vs2       op=0x57 f3=0 f6=0x11 vm=0
vmadc.vxm        m.vd x.rs1 v.vs2       op=0x57 f3=4 f6=0x11 vm=0
vmadc.vim        m.vd v.vs2             op=0x57 f3=3 f6=0x11 vm=0
vmadc.vv         m.vd v.vs1 v.vs2       op=0x57 f3=0 f6=0x11 vm=1
vmadc.vx         m.vd x.rs1 v.vs2       op=0x57 f3=4 f6=0x11 vm=1
vmadc.vi         m.vd v.vs2             op=0x57 f3=3 f6=0x11 vm=1
vsbc.vvm         v.vd v.vs1 v.vs2       op=0x57 f3=0 f6=0x12 vm=0
vsbc.vxm         v.vd x.rs1 v.vs2       op=0x57 f3=4 f6=0x12 vm=0
vmsbc.vvm        m.vd v.vs1 v.vs2       op=0x57 f3=0 f6=0x13 vm=0
vmsbc.vxm        m.vd x.rs1 v.vs2       op=0x57 f3=4 f6=0x13 vm=0
vmsbc.vv         m.vd v.vs1 v.vs2       op=0x57 f3=0 f6=0x13 vm=1
vmsbc.vx         m.vd x.rs1 v.vs2       op=0x57 f3=4 f6=0x13 vm=1
vmerge.vvm       v.vd v.vs1 v.vs2       op=0x57 f3=0 f6=0x17 vm=0
vmerge.vxm       v.vd x.rs1 v.vs2       op=0x57 f3=4 f6=0x17 vm=0
vmerge.vim       v.vd v.vs2             op=0x57 f3=3 f6=0x17 vm=0
vmv.v.v          v.vd v.vs1             op=0x57 f3=0 f6=0x17 vm=1 vs2=0
vmv.v.x          v.vd x.rs1             op=0x57 f3=4 f6=0x17 vm=1 vs2=0
vmv.v.i          v.vd                   op=0x57 f3=3 f6=0x17 vm=1 vs2=0
vmv1r.v          1.vd 1.vs2             op=0x57 f3=3 f6=0x27 vm=1 vs1=0
vmv2r.v          2.vd 2.vs2             op=0x57 f3=3 f6=0x27 vm=1 vs1=1
vmv4r.v          4.vd 4.vs2             op=0x57 f3=3 f6=0x27 vm=1 vs1=3
vmv8r.v          8.vd 8.vs2             op=0x57 f3=3 f6=0x27 vm=1 vs1=7
vmv.x.s          x.rd s.vs2             op=0x57 f3=2 f6=0x10 vm=1 vs1=0x00
vcpop.m          x.rd m.vs2             op=0x57 f3=2 f6=0x10 vs1=0x10
vfirst.m         x.rd m.vs2             op=0x57 f3=2 f6=0x10 vs1=0x11
vmv.s.x          s.vd x.rs1 keep        op=0x57 f3=6 f6=0x10 vm=1 vs2=0
vzext.vf8        v.vd v/8.vs2           op=0x57 f3=2 f6=0x12 vs1=2
vsext.vf8        v.vd v/8.vs2           op=0x57 f3=2 f6=0x12 vs1=3
vzext.vf4        v.vd v/4.vs2           op=0x57 f3=2 f6=0x12 vs1=4
vsext.vf4        v.vd v/4.vs2           op=0x57 f3=2 f6=0x12 vs1=5
vzext.vf2        v.vd v/2.vs2           op=0x57 f3=2 f6=0x12 vs1=6
vsext.vf2        v.vd v/2.vs2           op=0x57 f3=2 f6=0x12 vs1=7
vmsbf.m          m.vd m.vs2             op=0x57 f3=2 f6=0x14 vs1=0x01
vmsof.m          m.vd m.vs2             op=0x57 f3=2 f6=0x14 vs1=0x02
vmsif.m          m.vd m.vs2             op=0x57 f3=2 f6=0x14 vs1=0x03
viota.m          v.vd m.vs2             op=0x57 f3=2 f6=0x14 vs1=0x10
vid.v            v.vd                   op=0x57 f3=2 f6=0x14 vs1=0x11 vs2=0
vcompress.vm     v.vd m.vs1 v.vs2       op=0x57 f3=2 f6=0x17 vm=1
vfmv.f.s         f.rd s.vs2             op=0x57 f3=1 f6=0x10 vm=1 vs1=0
vfmv.s.f         s.vd f.rs1 keep        op=0x57 f3=5 f6=0x10 vm=1 vs2=0
vfmerge.vfm      v.vd f.rs1 v.vs2       op=0x57 f3=5 f6=0x17 vm=0
vfmv.v.f         v.vd f.rs1             op=0x57 f3=5 f6=0x17 vm=1 vs2=0
vfcvt.xu.f.v     v.vd v.vs2             op=0x57 f3=1 f6=0x12 vs1=0
vfcvt.x.f.v      v.vd v.vs2             op=0x57 f3=1 f6=0x12 vs1=1
vfcvt.f.xu.v     v.vd v.vs2             op=0x57 f3=1 f6=0x12 vs1=2
vfcvt.f.x.v      v.vd v.vs2             op=0x57 f3=1 f6=0x12 vs1=3
vfcvt.rtz.xu.f.v v.vd v.vs2             op=0x57 f3=1 f6=0x12 vs1=6
vfcvt.rtz.x.f.v  v.vd v.vs2             op=0x57 f3=1 f6=0x12 vs1=7
vfsqrt.v         v.vd v.vs2             op=0x57 f3=1 f6=0x13 vs1=0x00
vfrsqrt7.v       v.vd v.vs2             op=0x57 f3=1 f6=0x13 vs1=0x04
vfrec7.v         v.vd v.vs2             op=0x57 f3=1 f6=0x13 vs1=0x05
vfclass.v        v.vd v.vs2             op=0x57 f3=1 f6=0x13 vs1=0x10
vlm.v            m.vd x.rs1             op=0x07 f3=0 nf=0 mew=0 mop=0 vm=1 rs2=0x0b
vsm.v            - x.rs1 m.vs3          op=0x27 f3=0 nf=0 mew=0 mop=0 vm=1 rs2=0x0b
vl1re{w}.v       1.vd x.rs1             op=0x07 f3={f3} nf=0 mew=0 mop=0 vm=1 rs2=0x08
vs1r.v           - x.rs1 1.vs3          op=0x27 f3=0 nf=0 mew=0 mop=0 vm=1 rs2=0x08
vle{w}.v         e.vd x.rs1             op=0x07 f3={f3} nf=0 mew=0 mop=0 rs2=0x00
vle{w}ff.v       e.vd x.rs1             op=0x07 f3={f3} nf=0 mew=0 mop=0 rs2=0x10
vlse{w}.v        e.vd x.rs1 x.rs2       op=0x07 f3={f3} nf=0 mew=0 mop=2
vluxei{w}.v      v.vd x.rs1 e.vs2       op=0x07 f3={f3} nf=0 mew=0 mop=1
vloxei{w}.v      v.vd x.rs1 e.vs2       op=0x07 f3={f3} nf=0 mew=0 mop=3
vse{w}.v         - x.rs1 e.vs3          op=0x27 f3={f3} nf=0 mew=0 mop=0 rs2=0x00
vsse{w}.v        - x.rs1 x.rs2 e.vs3    op=0x27 f3={f3} nf=0 mew=0 mop=2
vsuxei{w}.v      - x.rs1 e.vs2 v.vs3    op=0x27 f3={f3} nf=0 mew=0 mop=1
vsoxei{w}.v      - x.rs1 e.vs2 v.vs3    op=0x27 f3={f3} nf=0 mew=0 mop=3
"""
VECTOR_WIDTHS = {0: 8, 5: 16, 6: 32, 7: 64}
VECTOR_LMUL = {0: Fraction(1), 1: Fraction(2), 2: Fraction(4), 3: Fraction(8),
               5: Fraction(1, 8), 6: Fraction(1, 4), 7: Fraction(1, 2)}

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
REGISTER = re.compile(r"[xfv]\d+")
VECTOR_STATE = re.compile(r"e(\d+) m(f?)(\d+) l\d+")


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


class VectorEntry:
    """Vector instruction or vsetvl form, resolved against vtype at every commit."""

    def __init__(self, name, tokens, width):
        self.keep = "keep" in tokens
        self.mask, self.match, self.name, self.operands = make_entry(
            name, [token for token in tokens if token != "keep"])
        self.width = width
        self.maskable = not self.mask & (1 << FIELDS["vm"][1])

    def resolve(self, word, vtype, where):
        """Return (mnemonic, flags, dest, dest registers, sources, vector) under vtype."""
        kinds = [operand.split(".")[0] for operand in self.operands]
        vector = [kind not in ("-", "x", "f") for kind in kinds]
        if vtype is None and any(kind in ("v", "e", "m", "s") or "/" in kind for kind in kinds):
            sys.exit(f"{where}: {self.name} runs before vtype is set")
        config = field(word, "op") == 0x57 and field(word, "f3") == 7
        uses_mask = not config and field(word, "vm") == 0

        # Group size of every vector operand
        sizes = sorted({self.registers(kind, vtype) for kind, wide in zip(kinds, vector) if wide})
        if len(sizes) > 1:
            sys.exit(f"{where}: {self.name} has operand groups of {' and '.join(map(str, sizes))} "
                     "registers, which the trace format cannot express")
        group = sizes[0] if sizes else 1

        # Registers, with a destination that keeps elements read as well
        names = [self.register_name(word, operand, kind)
                 for operand, kind in zip(self.operands, kinds)]
        dest, sources = names[0], names[1:]
        tail_kept = kinds[0] in ("v", "e", "s") and not vtype["tail_agnostic"]
        masked_kept = kinds[0] in ("v", "e", "m") and self.maskable and uses_mask and \
            not vtype["mask_agnostic"]
        if self.keep or tail_kept or masked_kept:
            sources.append(dest)
        if len(sources) > 3:
            sys.exit(f"{where}: {self.name} has {len(sources)} register sources")
        if vector[0]:
            registers = [f"v{int(dest[1:]) + offset}" for offset in range(group)]
        else:
            registers = [dest]

        memory = field(word, "op") in MEMORY_OPCODES
        flags = ("l" if memory else "") + ("v" if uses_mask else "") + (str(group) * (group > 1))
        return self.name, flags or "-", dest, registers, sources, any(vector) or uses_mask

    def registers(self, kind, vtype):
        if kind in ("1", "2", "4", "8"):
            return int(kind)
        if kind in ("m", "s"):
            return 1
        if kind == "e":
            emul = vtype["lmul"] * self.width / vtype["sew"]
        else:
            emul = vtype["lmul"] / int(kind[2:] or 1)
        return max(1, int(emul))

    @staticmethod
    def register_name(word, operand, kind):
        if operand == "-":
            return "-"
        if kind in ("x", "f"):
            return register(word, operand)
        return f"v{field(word, operand.split('.')[1])}"


def build_vector_table():
    entries = []
    for line in TABLE_VECTOR.strip().splitlines():
        widths = VECTOR_WIDTHS.items() if "{w}" in line else [(0, 0)]
        for funct3, width in widths:
            name, *tokens = line.format(w=width, f3=funct3).split()
            entries.append(VectorEntry(name, tokens, width))

    # Expand the arithmetic families
    for line in VECTOR_FAMILIES.strip().splitlines():
        category, funct6, base, *forms = line.split()
        marker = forms.pop() if forms[-1] in ("keep", "mask") else ""
        for form in forms:
            operands = VECTOR_FORMS[category, form]
            if marker == "mask":
                operands = operands.replace("v.vd", "m.vd", 1)
            tokens = f"{operands} op=0x57 f6={funct6}".split() + ["keep"] * (marker == "keep")
            entries.append(VectorEntry(f"{base}.{form}", tokens, 0))
    return entries


TABLE_VECTOR_ENTRIES = build_vector_table()


def vector_exclusion(word):
    """Name the class of a vector instruction that the trace format leaves out, if it is one."""
    opcode, funct3, funct6 = field(word, "op"), field(word, "f3"), field(word, "f6")
    if opcode in (0x07, 0x27):
        if field(word, "nf") == 0:
            return None
        whole = field(word, "mop") == 0 and field(word, "rs2") == 0x08
        return "whole-register load or store of a group" if whole else "segment load or store"
    if funct3 in (0, 3, 4) and 0x2c <= funct6 <= 0x31 or funct3 in (1, 2, 5, 6) and funct6 >= 0x30:
        return "widening or narrowing instruction"
    if funct3 == 1 and funct6 == 0x12 and 0x08 <= field(word, "vs1") <= 0x17:
        return "widening or narrowing conversion"
    return None


def vector_type(value):
    """Return the vtype fields that the trace needs, or None when vill is set."""
    if value >> 63 or value & 7 == 4:
        return None
    return {"sew": 8 << (value >> 3 & 7), "lmul": VECTOR_LMUL[value & 7],
            "tail_agnostic": bool(value >> 6 & 1), "mask_agnostic": bool(value >> 7 & 1)}


def logged_type(state):
    """Return SEW and LMUL of the e<sew> m<lmul> prefix of a Spike vector line."""
    lmul = Fraction(1, int(state[3])) if state[2] else Fraction(int(state[3]))
    return int(state[1]), lmul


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
    opcode = field(word, "op")
    vector_memory = opcode in (0x07, 0x27) and field(word, "f3") in VECTOR_WIDTHS
    if not compressed and (opcode == 0x57 or vector_memory):
        return decode_vector(word)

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


def decode_vector(word):
    """Return the VectorEntry of a vector word, the class of a left-out one, or None."""
    excluded = vector_exclusion(word)
    if excluded:
        return excluded
    for entry in TABLE_VECTOR_ENTRIES:
        if word & entry.mask == entry.match:
            return entry
    return None


def convert(log_path, trace_path):
    name = Path(trace_path).stem
    decoded = {}
    written = set()
    vtype = None
    vector_file = {}
    vector_digits = None
    counts = {"all": 0, "moves": 0, "branches": 0, "vector": 0, "masked": 0}
    lines = [f"# {name} from {log_path}", "# pc mnemonic branch flags dest src0 src1 src2 result"]

    for number, text in enumerate(Path(log_path).read_text().splitlines(), 1):
        where = f"{log_path}:{number}"
        if not text.strip():
            continue
        parsed = LOG_LINE.fullmatch(text.rstrip())
        if not parsed:
            sys.exit(f"{where}: not a commit line: {text}")
        pc, bits, rest = parsed.groups()
        tokens = rest.split()

        # Decode once per instruction word
        if bits not in decoded:
            decoded[bits] = decode(int(bits, 16), len(bits) == 4)
        entry = decoded[bits]
        if entry is None:
            sys.exit(f"{where}: cannot decode 0x{bits}")
        if isinstance(entry, str):
            sys.exit(f"{where}: 0x{bits} is a {entry}, which the trace format leaves out")

        # Resolve a vector instruction against vtype, which Spike also prints on most vector lines
        vector = False
        if isinstance(entry, VectorEntry):
            state = VECTOR_STATE.search(rest)
            if state and vtype and logged_type(state) != (vtype["sew"], vtype["lmul"]):
                sys.exit(f"{where}: Spike logged {state[0]}, which differs from the last vtype "
                         "write")
            resolved = entry.resolve(int(bits, 16), vtype, where)
            mnemonic, flags, dest, registers, sources, vector = resolved
            branch = "-"
        else:
            mnemonic, branch, flags, dest, sources = entry
            registers = [dest]

        # Spike reads a never-written FP register as a NaN, not as the zero it holds
        unwritten = [source for source in sources if source[0] == "f" and source not in written]
        if unwritten and mnemonic not in FP_STORES:
            sys.exit(f"{where}: {mnemonic} reads {unwritten[0]} before any write")
        written.add(dest)

        # Take the result from the register write that Spike logged
        writes = {token: tokens[index + 1] for index, token in enumerate(tokens[:-1])
                  if REGISTER.fullmatch(token)}
        if set(writes) - set(registers):
            sys.exit(f"{where}: {mnemonic} writes {' '.join(writes)}, decoded destination {dest}")
        if dest in ("-", "x0"):
            result = "-" if dest == "-" else "0" * 16
        elif dest[0] == "v":
            # A register of the group that Spike did not log kept its value
            for register_name in registers:
                if register_name in writes:
                    value = writes[register_name]
                    whole = re.fullmatch(r"0x(?:[0-9a-f]{16})+", value)
                    digits = len(value) - 2
                    if not whole or digits != (vector_digits or digits):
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
        lines.append(" ".join([pc, mnemonic, branch, flags, dest, *operands, result]))
        counts["all"] += 1
        counts["moves"] += "m" in flags
        counts["branches"] += branch != "-"
        counts["vector"] += vector
        counts["masked"] += "v" in flags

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
