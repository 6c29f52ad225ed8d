#!/usr/bin/env python3
import re
import sys

USAGE = """usage:
  spike2uops.py LOG OUT [--tohost ADDR]   convert, then check the result
  spike2uops.py --check STREAM            re-execute a stream's ALU subset
  spike2uops.py --selftest                decode the built-in encodings
"""

MASK64 = (1 << 64) - 1

# INSTRUCTION FORMS
# name: (dst class, rs1 class, rs2 class, rs3 class), None = field unused
FORMS = {}


def _form(names, dst, rs1=None, rs2=None, rs3=None):
    for name in names.split():
        FORMS[name] = (dst, rs1, rs2, rs3)


_form("lui auipc jal", "x")
_form("jalr", "x", "x")
_form("beq bne blt bge bltu bgeu", None, "x", "x")
_form("lb lh lw ld lbu lhu lwu", "x", "x")
_form("sb sh sw sd", None, "x", "x")
_form("addi slti sltiu xori ori andi slli srli srai", "x", "x")
_form("addiw slliw srliw sraiw", "x", "x")
_form("add sub sll slt sltu xor srl sra or and", "x", "x", "x")
_form("addw subw sllw srlw sraw", "x", "x", "x")
_form("mul mulh mulhsu mulhu div divu rem remu", "x", "x", "x")
_form("mulw divw divuw remw remuw", "x", "x", "x")
_form("fence fence.i ecall ebreak mret sret wfi", None)
_form("csrrw csrrs csrrc", "x", "x")
_form("csrrwi csrrsi csrrci", "x")
_form("lr.w lr.d", "x", "x")
_form("sc.w sc.d", "x", "x", "x")
for _width in "wd":
    _form(" ".join("amo%s.%s" % (op, _width) for op in
                   "swap add xor and or min max minu maxu".split()),
          "x", "x", "x")
_form("flw fld", "f", "x")
_form("fsw fsd", None, "x", "f")
for _prec in "sd":
    _form(" ".join("%s.%s" % (op, _prec) for op in
                   "fmadd fmsub fnmsub fnmadd".split()), "f", "f", "f", "f")
    _form(" ".join("%s.%s" % (op, _prec) for op in
                   "fadd fsub fmul fdiv fsgnj fsgnjn fsgnjx fmin fmax".split()),
          "f", "f", "f")
    _form("fsqrt.%s" % _prec, "f", "f")
    _form("feq.%s flt.%s fle.%s" % (_prec, _prec, _prec), "x", "f", "f")
    _form("fclass.%s" % _prec, "x", "f")
    _form(" ".join("fcvt.%s.%s" % (ip, _prec) for ip in ("w", "wu", "l", "lu")),
          "x", "f")
    _form(" ".join("fcvt.%s.%s" % (_prec, ip) for ip in ("w", "wu", "l", "lu")),
          "f", "x")
_form("fcvt.s.d fcvt.d.s", "f", "f")
_form("fmv.x.w fmv.x.d", "x", "f")
_form("fmv.w.x fmv.d.x", "f", "x")

BRANCHES = {"beq", "bne", "blt", "bge", "bltu", "bgeu"}


class DecodeError(Exception):
    pass


class Insn:
    """One decoded instruction in its base (uncompressed) form."""

    def __init__(self, name, rd=0, rs1=0, rs2=0, rs3=0, imm=0, size=4):
        if name not in FORMS:
            raise DecodeError("no form for %s" % name)
        self.name = name
        self.rd = rd
        self.rs1 = rs1
        self.rs2 = rs2
        self.rs3 = rs3
        self.imm = imm
        self.size = size

    def dst(self):
        cls = FORMS[self.name][0]
        if cls is None or (cls == "x" and self.rd == 0):
            return None
        return (cls, self.rd)

    def srcs(self):
        _, c1, c2, c3 = FORMS[self.name]
        out = []
        for cls, num in ((c1, self.rs1), (c2, self.rs2), (c3, self.rs3)):
            if cls is not None:
                out.append((cls, num))
        return out


def _sext(value, bits):
    value &= (1 << bits) - 1
    if value >> (bits - 1):
        value -= 1 << bits
    return value


def _bits(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)


# 32-BIT DECODE
OP_IMM = {0: "addi", 2: "slti", 3: "sltiu", 4: "xori", 6: "ori", 7: "andi"}
OP_REG = {
    (0x00, 0): "add", (0x20, 0): "sub", (0x00, 1): "sll", (0x00, 2): "slt",
    (0x00, 3): "sltu", (0x00, 4): "xor", (0x00, 5): "srl", (0x20, 5): "sra",
    (0x00, 6): "or", (0x00, 7): "and",
    (0x01, 0): "mul", (0x01, 1): "mulh", (0x01, 2): "mulhsu", (0x01, 3): "mulhu",
    (0x01, 4): "div", (0x01, 5): "divu", (0x01, 6): "rem", (0x01, 7): "remu",
}
OP_REG_W = {
    (0x00, 0): "addw", (0x20, 0): "subw", (0x00, 1): "sllw", (0x00, 5): "srlw",
    (0x20, 5): "sraw", (0x01, 0): "mulw", (0x01, 4): "divw", (0x01, 5): "divuw",
    (0x01, 6): "remw", (0x01, 7): "remuw",
}
LOADS = {0: "lb", 1: "lh", 2: "lw", 3: "ld", 4: "lbu", 5: "lhu", 6: "lwu"}
STORES = {0: "sb", 1: "sh", 2: "sw", 3: "sd"}
BRANCH_F3 = {0: "beq", 1: "bne", 4: "blt", 5: "bge", 6: "bltu", 7: "bgeu"}
CSR_F3 = {1: "csrrw", 2: "csrrs", 3: "csrrc", 5: "csrrwi", 6: "csrrsi",
          7: "csrrci"}
AMO_F5 = {0x00: "amoadd", 0x01: "amoswap", 0x04: "amoxor", 0x08: "amoor",
          0x0C: "amoand", 0x10: "amomin", 0x14: "amomax", 0x18: "amominu",
          0x1C: "amomaxu"}
FP_FMT = {0: "s", 1: "d"}
FP_ARITH = {0x00: "fadd", 0x01: "fsub", 0x02: "fmul", 0x03: "fdiv"}
FMA_OPS = {0x43: "fmadd", 0x47: "fmsub", 0x4B: "fnmsub", 0x4F: "fnmadd"}
INT_CVT = {0: "w", 1: "wu", 2: "l", 3: "lu"}


def _decode_fp(word, rd, rs1, rs2, f3):
    funct7 = _bits(word, 31, 25)
    fmt = FP_FMT.get(funct7 & 3)
    top = funct7 >> 2
    if fmt is None:
        raise DecodeError("fp format")
    if top in FP_ARITH:
        return Insn("%s.%s" % (FP_ARITH[top], fmt), rd, rs1, rs2)
    if top == 0x0B and rs2 == 0:
        return Insn("fsqrt.%s" % fmt, rd, rs1)
    if top == 0x04 and f3 in (0, 1, 2):
        return Insn("%s.%s" % (("fsgnj", "fsgnjn", "fsgnjx")[f3], fmt),
                    rd, rs1, rs2)
    if top == 0x05 and f3 in (0, 1):
        return Insn("%s.%s" % (("fmin", "fmax")[f3], fmt), rd, rs1, rs2)
    if top == 0x08 and rs2 in (0, 1) and rs2 != (funct7 & 3):
        return Insn("fcvt.%s.%s" % (fmt, FP_FMT[rs2]), rd, rs1)
    if top == 0x14 and f3 in (0, 1, 2):
        return Insn("%s.%s" % (("fle", "flt", "feq")[f3], fmt), rd, rs1, rs2)
    if top == 0x18 and rs2 in INT_CVT:
        return Insn("fcvt.%s.%s" % (INT_CVT[rs2], fmt), rd, rs1)
    if top == 0x1A and rs2 in INT_CVT:
        return Insn("fcvt.%s.%s" % (fmt, INT_CVT[rs2]), rd, rs1)
    if top == 0x1C and rs2 == 0 and f3 == 0:
        return Insn("fmv.x.%s" % ("w" if fmt == "s" else "d"), rd, rs1)
    if top == 0x1C and rs2 == 0 and f3 == 1:
        return Insn("fclass.%s" % fmt, rd, rs1)
    if top == 0x1E and rs2 == 0 and f3 == 0:
        return Insn("fmv.%s.x" % ("w" if fmt == "s" else "d"), rd, rs1)
    raise DecodeError("fp op")


def decode32(word):
    opcode = word & 0x7F
    rd = _bits(word, 11, 7)
    f3 = _bits(word, 14, 12)
    rs1 = _bits(word, 19, 15)
    rs2 = _bits(word, 24, 20)
    funct7 = _bits(word, 31, 25)
    imm_i = _sext(word >> 20, 12)
    if opcode == 0x37:
        return Insn("lui", rd, imm=_sext(word & 0xFFFFF000, 32))
    if opcode == 0x17:
        return Insn("auipc", rd, imm=_sext(word & 0xFFFFF000, 32))
    if opcode == 0x6F:
        return Insn("jal", rd)
    if opcode == 0x67 and f3 == 0:
        return Insn("jalr", rd, rs1, imm=imm_i)
    if opcode == 0x63 and f3 in BRANCH_F3:
        return Insn(BRANCH_F3[f3], 0, rs1, rs2)
    if opcode == 0x03 and f3 in LOADS:
        return Insn(LOADS[f3], rd, rs1, imm=imm_i)
    if opcode == 0x23 and f3 in STORES:
        return Insn(STORES[f3], 0, rs1, rs2)
    if opcode == 0x13:
        if f3 in OP_IMM:
            return Insn(OP_IMM[f3], rd, rs1, imm=imm_i)
        shamt = _bits(word, 25, 20)
        funct6 = _bits(word, 31, 26)
        if f3 == 1 and funct6 == 0:
            return Insn("slli", rd, rs1, imm=shamt)
        if f3 == 5 and funct6 == 0x00:
            return Insn("srli", rd, rs1, imm=shamt)
        if f3 == 5 and funct6 == 0x10:
            return Insn("srai", rd, rs1, imm=shamt)
        raise DecodeError("op-imm")
    if opcode == 0x1B:
        if f3 == 0:
            return Insn("addiw", rd, rs1, imm=imm_i)
        if f3 == 1 and funct7 == 0:
            return Insn("slliw", rd, rs1, imm=rs2)
        if f3 == 5 and funct7 == 0x00:
            return Insn("srliw", rd, rs1, imm=rs2)
        if f3 == 5 and funct7 == 0x20:
            return Insn("sraiw", rd, rs1, imm=rs2)
        raise DecodeError("op-imm-32")
    if opcode == 0x33 and (funct7, f3) in OP_REG:
        return Insn(OP_REG[(funct7, f3)], rd, rs1, rs2)
    if opcode == 0x3B and (funct7, f3) in OP_REG_W:
        return Insn(OP_REG_W[(funct7, f3)], rd, rs1, rs2)
    if opcode == 0x0F:
        return Insn("fence.i" if f3 == 1 else "fence")
    if opcode == 0x73:
        if f3 in CSR_F3:
            return Insn(CSR_F3[f3], rd, rs1)
        if word == 0x00000073:
            return Insn("ecall")
        if word == 0x00100073:
            return Insn("ebreak")
        if word == 0x30200073:
            return Insn("mret")
        if word == 0x10200073:
            return Insn("sret")
        if word == 0x10500073:
            return Insn("wfi")
        raise DecodeError("system")
    if opcode == 0x2F and f3 in (2, 3):
        width = "w" if f3 == 2 else "d"
        funct5 = funct7 >> 2
        if funct5 == 0x02 and rs2 == 0:
            return Insn("lr." + width, rd, rs1)
        if funct5 == 0x03:
            return Insn("sc." + width, rd, rs1, rs2)
        if funct5 in AMO_F5:
            return Insn("%s.%s" % (AMO_F5[funct5], width), rd, rs1, rs2)
        raise DecodeError("amo")
    if opcode == 0x07 and f3 in (2, 3):
        return Insn("flw" if f3 == 2 else "fld", rd, rs1)
    if opcode == 0x27 and f3 in (2, 3):
        return Insn("fsw" if f3 == 2 else "fsd", 0, rs1, rs2)
    if opcode in FMA_OPS:
        fmt = FP_FMT.get(funct7 & 3)
        if fmt is None:
            raise DecodeError("fma format")
        return Insn("%s.%s" % (FMA_OPS[opcode], fmt), rd, rs1, rs2,
                    _bits(word, 31, 27))
    if opcode == 0x53:
        return _decode_fp(word, rd, rs1, rs2, f3)
    raise DecodeError("opcode 0x%02x" % opcode)


# COMPRESSED DECODE
def decode16(half):
    quadrant = half & 3
    f3 = _bits(half, 15, 13)
    rd = _bits(half, 11, 7)
    rs2 = _bits(half, 6, 2)
    rdp = 8 + _bits(half, 4, 2)
    rs1p = 8 + _bits(half, 9, 7)
    imm6 = _sext((_bits(half, 12, 12) << 5) | _bits(half, 6, 2), 6)
    shamt = (_bits(half, 12, 12) << 5) | _bits(half, 6, 2)
    if half == 0:
        raise DecodeError("illegal compressed zero")
    if quadrant == 0:
        if f3 == 0:
            imm = ((_bits(half, 12, 11) << 4) | (_bits(half, 10, 7) << 6)
                   | (_bits(half, 6, 6) << 2) | (_bits(half, 5, 5) << 3))
            if imm == 0:
                raise DecodeError("c.addi4spn zero")
            return Insn("addi", rdp, 2, imm=imm, size=2)
        name = {1: "fld", 2: "lw", 3: "ld", 5: "fsd", 6: "sw", 7: "sd"}.get(f3)
        if name is None:
            raise DecodeError("quadrant 0")
        if f3 < 4:
            return Insn(name, rdp, rs1p, size=2)
        return Insn(name, 0, rs1p, rdp, size=2)
    if quadrant == 1:
        if f3 == 0:
            return Insn("addi", rd, rd, imm=imm6, size=2)
        if f3 == 1:
            if rd == 0:
                raise DecodeError("c.addiw x0")
            return Insn("addiw", rd, rd, imm=imm6, size=2)
        if f3 == 2:
            return Insn("addi", rd, 0, imm=imm6, size=2)
        if f3 == 3:
            if rd == 2:
                imm = ((_bits(half, 12, 12) << 9) | (_bits(half, 6, 6) << 4)
                       | (_bits(half, 5, 5) << 6) | (_bits(half, 4, 3) << 7)
                       | (_bits(half, 2, 2) << 5))
                return Insn("addi", 2, 2, imm=_sext(imm, 10), size=2)
            if imm6 == 0:
                raise DecodeError("c.lui zero")
            return Insn("lui", rd, imm=imm6 << 12, size=2)
        if f3 == 4:
            group = _bits(half, 11, 10)
            if group == 0:
                return Insn("srli", rs1p, rs1p, imm=shamt, size=2)
            if group == 1:
                return Insn("srai", rs1p, rs1p, imm=shamt, size=2)
            if group == 2:
                return Insn("andi", rs1p, rs1p, imm=imm6, size=2)
            op = _bits(half, 6, 5)
            if _bits(half, 12, 12) == 0:
                name = ("sub", "xor", "or", "and")[op]
            elif op < 2:
                name = ("subw", "addw")[op]
            else:
                raise DecodeError("quadrant 1 reserved")
            return Insn(name, rs1p, rs1p, rdp, size=2)
        if f3 == 5:
            return Insn("jal", 0, size=2)
        if f3 == 6:
            return Insn("beq", 0, rs1p, 0, size=2)
        return Insn("bne", 0, rs1p, 0, size=2)
    if quadrant == 2:
        if f3 == 0:
            return Insn("slli", rd, rd, imm=shamt, size=2)
        if f3 == 1:
            return Insn("fld", rd, 2, size=2)
        if f3 == 2:
            return Insn("lw", rd, 2, size=2)
        if f3 == 3:
            return Insn("ld", rd, 2, size=2)
        if f3 == 4:
            if _bits(half, 12, 12) == 0:
                if rs2 == 0:
                    if rd == 0:
                        raise DecodeError("c.jr x0")
                    return Insn("jalr", 0, rd, size=2)
                return Insn("add", rd, 0, rs2, size=2)
            if rd == 0 and rs2 == 0:
                return Insn("ebreak", size=2)
            if rs2 == 0:
                return Insn("jalr", 1, rd, size=2)
            return Insn("add", rd, rd, rs2, size=2)
        if f3 == 5:
            return Insn("fsd", 0, 2, rs2, size=2)
        if f3 == 6:
            return Insn("sw", 0, 2, rs2, size=2)
        return Insn("sd", 0, 2, rs2, size=2)
    raise DecodeError("not compressed")


def decode(word):
    if word & 3 == 3:
        return decode32(word)
    return decode16(word & 0xFFFF)


# MICRO-OP FLAGS
SHIFTS = {"sll", "srl", "sra", "sllw", "srlw", "sraw",
          "slli", "srli", "srai", "slliw", "srliw", "sraiw"}
MULTIPLIES = {"mul", "mulh", "mulhu", "mulhsu", "mulw"}
INT_TO_FP_CVT = {"fcvt.d.w", "fcvt.d.wu", "fcvt.d.l", "fcvt.d.lu"}


def is_zero_idiom(insn):
    """Result is zero whatever the source values are."""
    name, rs1, rs2, imm = insn.name, insn.rs1, insn.rs2, insn.imm
    if insn.dst() is None:
        return False
    if name in ("xor", "sub", "subw", "slt", "sltu") and rs1 == rs2:
        return True
    if name in ("and", "mul", "mulw", "mulh", "mulhu", "mulhsu") and 0 in (rs1, rs2):
        return True
    if name == "andi" and imm == 0:
        return True
    if name in ("addi", "addiw", "ori", "xori") and rs1 == 0 and imm == 0:
        return True
    if name in ("add", "addw", "or", "xor", "sub", "subw") and rs1 == 0 and rs2 == 0:
        return True
    if name in SHIFTS and rs1 == 0:
        return True
    if name in ("sltu", "sltiu") and ((name == "sltu" and rs2 == 0)
                                      or (name == "sltiu" and imm == 0)):
        return True
    if name == "lui" and imm == 0:
        return True
    if (name == "fmv.d.x" or name in INT_TO_FP_CVT) and rs1 == 0:
        return True
    return False


def move_source(insn):
    """The register an exact-copy instruction copies, or None."""
    name, rs1, rs2, imm = insn.name, insn.rs1, insn.rs2, insn.imm
    if insn.dst() is None or is_zero_idiom(insn):
        return None
    if name in ("addi", "ori", "xori", "slli", "srli", "srai") and imm == 0:
        return ("x", rs1)
    if name in ("add", "or", "xor"):
        if rs2 == 0:
            return ("x", rs1)
        if rs1 == 0:
            return ("x", rs2)
    if name in ("or", "and") and rs1 == rs2:
        return ("x", rs1)
    if name == "sub" and rs2 == 0:
        return ("x", rs1)
    if name == "fsgnj.d" and rs1 == rs2:
        return ("f", rs1)
    # bit-exact copies across the files; rename keeps them as real copies
    if name == "fmv.x.d":
        return ("f", rs1)
    if name == "fmv.d.x":
        return ("x", rs1)
    return None


def needs_checkpoint(insn):
    return insn.name in BRANCHES or insn.name == "jalr"


def reg_text(reg):
    return "-" if reg is None else "%s%d" % reg


def uop_fields(insn):
    """Flags, dst and three source fields of one micro-op."""
    dst = insn.dst()
    flags = ""
    move = move_source(insn)
    if move is not None:
        flags += "m"
        srcs = [move]
    else:
        srcs = insn.srcs()
    if is_zero_idiom(insn):
        flags += "z"
    if needs_checkpoint(insn):
        flags += "b"
    srcs = srcs + [None] * (3 - len(srcs))
    return (flags or "-", dst, srcs)


# COMMIT LOG
COMMIT_RE = re.compile(
    r"^core\s+\d+:\s+(\d)\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)$")
DISASM_RE = re.compile(r"^core\s+\d+:\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)\s+(.*)$")
WRITE_RE = re.compile(r"\b([xf])(\d+)\s+0x([0-9a-f]+)")
MEM_RE = re.compile(r"\bmem\s+0x([0-9a-f]+)(\s+0x([0-9a-f]+))?")

ABI_X = ("zero ra sp gp tp t0 t1 t2 s0 s1 a0 a1 a2 a3 a4 a5 a6 a7 "
         "s2 s3 s4 s5 s6 s7 s8 s9 s10 s11 t3 t4 t5 t6").split()
ABI_F = ("ft0 ft1 ft2 ft3 ft4 ft5 ft6 ft7 fs0 fs1 fa0 fa1 fa2 fa3 fa4 fa5 "
         "fa6 fa7 fs2 fs3 fs4 fs5 fs6 fs7 fs8 fs9 fs10 fs11 ft8 ft9 ft10 "
         "ft11").split()
ABI = {}
for _i, _n in enumerate(ABI_X):
    ABI[_n] = ("x", _i)
for _i, _n in enumerate(ABI_F):
    ABI[_n] = ("f", _i)
ABI["fp"] = ("x", 8)
TOKEN_RE = re.compile(r"[a-z][a-z0-9]*")


class ConvertError(Exception):
    pass


def disasm_registers(text):
    """Registers that Spike's disassembly names, minus the mnemonic."""
    tokens = TOKEN_RE.findall(text)
    return {ABI[t] for t in tokens[1:] if t in ABI}


def convert(log_lines, tohost=None):
    """Yield (flags, dst, srcs, value, pc, word) for each retired instruction."""
    disasm = {}
    stopped = False
    for number, line in enumerate(log_lines, 1):
        line = line.rstrip("\n")
        match = DISASM_RE.match(line)
        if match:
            disasm[int(match.group(1), 16)] = (int(match.group(2), 16),
                                               match.group(3))
            continue
        match = COMMIT_RE.match(line)
        if not match:
            continue
        pc = int(match.group(2), 16)
        word = int(match.group(3), 16)
        rest = match.group(4)
        try:
            insn = decode(word)
        except DecodeError as error:
            raise ConvertError("line %d: cannot decode 0x%x (%s)"
                               % (number, word, error))
        flags, dst, srcs = uop_fields(insn)

        # destination value
        writes = [(cls, int(num), int(val, 16))
                  for cls, num, val in WRITE_RE.findall(rest)]
        if dst is None:
            if writes:
                raise ConvertError("line %d: %s writes %s but decodes without "
                                   "destination" % (number, insn.name, writes))
            value = None
        else:
            if len(writes) != 1 or writes[0][:2] != dst:
                raise ConvertError("line %d: %s decodes dst %s, log has %s"
                                   % (number, insn.name, reg_text(dst), writes))
            value = writes[0][2]
            if value > MASK64:
                raise ConvertError("line %d: value wider than 64 bits" % number)

        # operands named by the disassembler
        if pc in disasm and disasm[pc][0] == word:
            named = disasm_registers(disasm[pc][1])
            decoded = set(insn.srcs()) | {("x", 0)}
            if insn.dst() is not None:
                decoded.add(insn.dst())
            if not named <= decoded:
                raise ConvertError("line %d: disassembly '%s' names %s, decoder "
                                   "has %s" % (number, disasm[pc][1],
                                               sorted(named - decoded),
                                               sorted(decoded)))
        yield flags, dst, srcs, value, pc, word

        memory = MEM_RE.search(rest)
        if (tohost is not None and memory and memory.group(2)
                and int(memory.group(1), 16) == tohost):
            stopped = True
            break
    if tohost is not None and not stopped:
        raise ConvertError("the program never stored to tohost")


def format_uop(flags, dst, srcs, value, pc, word):
    digits = 4 if word & 3 != 3 else 8
    return "%-3s %-3s %-3s %-3s %-3s %s  # %x %0*x" % (
        flags, reg_text(dst), reg_text(srcs[0]), reg_text(srcs[1]),
        reg_text(srcs[2]), "-" if value is None else "%016x" % value,
        pc, digits, word)


# SELF-CHECK
def _signed(value):
    return _sext(value, 64)


def _sext32(value):
    return _sext(value, 32) & MASK64


def _div(a, b, signed, bits):
    mask = (1 << bits) - 1
    if signed:
        a, b = _sext(a, bits), _sext(b, bits)
    else:
        a, b = a & mask, b & mask
    if b == 0:
        return mask
    if signed and a == -(1 << (bits - 1)) and b == -1:
        return a & mask
    quotient = abs(a) // abs(b)
    return (-quotient if (a < 0) != (b < 0) else quotient) & mask


def _rem(a, b, signed, bits):
    mask = (1 << bits) - 1
    if signed:
        a, b = _sext(a, bits), _sext(b, bits)
    else:
        a, b = a & mask, b & mask
    if b == 0:
        return a & mask
    if signed and a == -(1 << (bits - 1)) and b == -1:
        return 0
    remainder = abs(a) % abs(b)
    return (-remainder if a < 0 else remainder) & mask


def alu(insn, a, b, pc):
    """Reference result of an integer ALU instruction, or None if not covered."""
    name, imm = insn.name, insn.imm
    immediate = imm & MASK64
    sa, sb = _signed(a), _signed(b)
    table = {
        "lui": lambda: immediate,
        "auipc": lambda: (pc + imm) & MASK64,
        "jal": lambda: (pc + insn.size) & MASK64,
        "jalr": lambda: (pc + insn.size) & MASK64,
        "addi": lambda: (a + imm) & MASK64,
        "slti": lambda: int(sa < imm),
        "sltiu": lambda: int(a < immediate),
        "xori": lambda: a ^ immediate,
        "ori": lambda: a | immediate,
        "andi": lambda: a & immediate,
        "slli": lambda: (a << imm) & MASK64,
        "srli": lambda: a >> imm,
        "srai": lambda: (sa >> imm) & MASK64,
        "addiw": lambda: _sext32(a + imm),
        "slliw": lambda: _sext32(a << imm),
        "srliw": lambda: _sext32((a & 0xFFFFFFFF) >> imm),
        "sraiw": lambda: _sext32(_sext(a, 32) >> imm),
        "add": lambda: (a + b) & MASK64,
        "sub": lambda: (a - b) & MASK64,
        "sll": lambda: (a << (b & 63)) & MASK64,
        "slt": lambda: int(sa < sb),
        "sltu": lambda: int(a < b),
        "xor": lambda: a ^ b,
        "srl": lambda: a >> (b & 63),
        "sra": lambda: (sa >> (b & 63)) & MASK64,
        "or": lambda: a | b,
        "and": lambda: a & b,
        "addw": lambda: _sext32(a + b),
        "subw": lambda: _sext32(a - b),
        "sllw": lambda: _sext32(a << (b & 31)),
        "srlw": lambda: _sext32((a & 0xFFFFFFFF) >> (b & 31)),
        "sraw": lambda: _sext32(_sext(a, 32) >> (b & 31)),
        "mul": lambda: (a * b) & MASK64,
        "mulh": lambda: ((sa * sb) >> 64) & MASK64,
        "mulhsu": lambda: ((sa * b) >> 64) & MASK64,
        "mulhu": lambda: (a * b) >> 64,
        "mulw": lambda: _sext32(a * b),
        "div": lambda: _div(a, b, True, 64),
        "divu": lambda: _div(a, b, False, 64),
        "rem": lambda: _rem(a, b, True, 64),
        "remu": lambda: _rem(a, b, False, 64),
        "divw": lambda: _sext32(_div(a, b, True, 32)),
        "divuw": lambda: _sext32(_div(a, b, False, 32)),
        "remw": lambda: _sext32(_rem(a, b, True, 32)),
        "remuw": lambda: _sext32(_rem(a, b, False, 32)),
    }
    step = table.get(name)
    return None if step is None else step()


REG_FIELD_RE = re.compile(r"^([xf])(\d+)$")


def _parse_reg(text, number):
    if text == "-":
        return None
    match = REG_FIELD_RE.match(text)
    if not match or int(match.group(2)) > 31:
        raise ConvertError("line %d: bad register field '%s'" % (number, text))
    return (match.group(1), int(match.group(2)))


def check_stream(lines):
    """Re-execute the stream on its own values; return (checked, uops)."""
    state = {("x", i): 0 for i in range(32)}
    state.update({("f", i): 0 for i in range(32)})
    checked = 0
    uops = 0
    for number, line in enumerate(lines, 1):
        body, _, comment = line.partition("#")
        fields = body.split()
        if not fields:
            continue
        if len(fields) != 6:
            raise ConvertError("line %d: %d fields" % (number, len(fields)))
        flags, dst_text, s0, s1, s2, value_text = fields
        if flags != "-" and (not flags or set(flags) - set("mzb")):
            raise ConvertError("line %d: bad flags '%s'" % (number, flags))
        dst = _parse_reg(dst_text, number)
        srcs = [_parse_reg(s, number) for s in (s0, s1, s2)]
        if dst == ("x", 0):
            raise ConvertError("line %d: x0 as destination" % number)
        if (dst is None) != (value_text == "-"):
            raise ConvertError("line %d: value without destination or the "
                               "reverse" % number)
        value = None
        if value_text != "-":
            if not re.match(r"^[0-9a-f]{16}$", value_text):
                raise ConvertError("line %d: bad value '%s'" % (number, value_text))
            value = int(value_text, 16)
        uops += 1

        # decode the instruction named in the comment
        where = comment.split()
        if len(where) != 2:
            raise ConvertError("line %d: no pc and encoding" % number)
        pc = int(where[0], 16)
        insn = decode(int(where[1], 16))
        if uop_fields(insn) != ((flags, dst, srcs)):
            raise ConvertError("line %d: fields differ from the decode of %s"
                               % (number, where[1]))

        # flag semantics
        if "z" in flags and value != 0:
            raise ConvertError("line %d: zero idiom wrote %016x" % (number, value))
        if "m" in flags and value != state[srcs[0]]:
            raise ConvertError("line %d: move wrote %016x, source holds %016x"
                               % (number, value, state[srcs[0]]))

        # integer ALU re-execution
        if dst is not None and dst[0] == "x":
            operands = insn.srcs()
            a = state[operands[0]] if len(operands) > 0 else 0
            b = state[operands[1]] if len(operands) > 1 else 0
            expected = alu(insn, a, b, pc)
            if expected is not None:
                checked += 1
                if expected != value:
                    raise ConvertError("line %d: %s gives %016x, stream has %016x"
                                       % (number, insn.name, expected, value))
        state[("x", 0)] = 0
        if dst is not None:
            state[dst] = value
    return checked, uops


# DECODER UNIT CHECK
# encodings written from the ISA manual's tables
SELFTEST = [
    (0x00B50533, "add", "- x10 x10 x11 -"),
    (0x40C58633, "sub", "- x12 x11 x12 -"),
    (0x00058513, "addi", "m x10 x11 - -"),
    (0x00000513, "addi", "z x10 x0 - -"),
    (0x0005051B, "addiw", "- x10 x10 - -"),
    (0x00A54533, "xor", "z x10 x10 x10 -"),
    (0x00B57533, "and", "- x10 x10 x11 -"),
    (0x02B50533, "mul", "- x10 x10 x11 -"),
    (0x0007A703, "lw", "- x14 x15 - -"),
    (0x00E7B023, "sd", "- - x15 x14 -"),
    (0x00B50463, "beq", "b - x10 x11 -"),
    (0x000080E7, "jalr", "b x1 x1 - -"),
    (0x00008067, "jalr", "b - x1 - -"),
    (0x008000EF, "jal", "- x1 - - -"),
    (0x22C58553, "fsgnj.d", "- f10 f11 f12 -"),
    (0x22B58553, "fsgnj.d", "m f10 f11 - -"),
    (0x20B58553, "fsgnj.s", "- f10 f11 f11 -"),
    (0x6AC5F543, "fmadd.d", "- f10 f11 f12 f13"),
    (0xF2000553, "fmv.d.x", "z f10 x0 - -"),
    (0xD2200553, "fcvt.d.l", "z f10 x0 - -"),
    (0xE20505D3, "fmv.x.d", "m x11 f10 - -"),
    (0x0005B507, "fld", "- f10 x11 - -"),
    (0x00A5B027, "fsd", "- - x11 f10 -"),
    (0x852E, "add", "m x10 x11 - -"),
    (0x4501, "addi", "z x10 x0 - -"),
    (0x8082, "jalr", "b - x1 - -"),
    (0x9782, "jalr", "b x1 x15 - -"),
    (0xC119, "beq", "b - x10 x0 -"),
    (0x8D2D, "xor", "- x10 x10 x11 -"),
    (0x8D29, "xor", "z x10 x10 x10 -"),
    (0x8D89, "sub", "- x11 x11 x10 -"),
    (0x9D2D, "addw", "- x10 x10 x11 -"),
    (0x6398, "ld", "- x14 x15 - -"),
    (0xE398, "sd", "- - x15 x14 -"),
    (0x2018, "fld", "- f14 x8 - -"),
    (0x0505, "addi", "- x10 x10 - -"),
    (0x7179, "addi", "- x2 x2 - -"),
    (0x6505, "lui", "- x10 - - -"),
    (0x1502, "slli", "- x10 x10 - -"),
]


def selftest():
    failures = 0
    for word, name, expected in SELFTEST:
        try:
            insn = decode(word)
            flags, dst, srcs = uop_fields(insn)
            got_name = insn.name
            got = " ".join([flags, reg_text(dst)] + [reg_text(s) for s in srcs])
        except DecodeError as error:
            got_name, got = "error", str(error)
        if got_name != name or got != expected:
            failures += 1
            print("FAIL 0x%08x: expected %s '%s', got %s '%s'"
                  % (word, name, expected, got_name, got))

    # ALU spot values
    cases = [
        (decode(0x7179), 0x1000, 0, 0x1000 - 48),
        (decode(0x6505), 0, 0, 0x1000),
        (decode(0x1502), 0x12345678, 0, 0x1234567800000000),
        (Insn("sraiw", 1, 2, imm=4), 0x80000000, 0, 0xFFFFFFFFF8000000),
        (Insn("divw", 1, 2, 3), 0xFFFFFFFF80000000, 0xFFFFFFFFFFFFFFFF,
         0xFFFFFFFF80000000),
        (Insn("remu", 1, 2, 3), 7, 0, 7),
        (Insn("mulhu", 1, 2, 3), MASK64, MASK64, MASK64 - 1),
        (Insn("sltiu", 1, 2, imm=-1), 5, 0, 1),
    ]
    for insn, a, b, expected in cases:
        got = alu(insn, a, b, 0)
        if got != expected:
            failures += 1
            print("FAIL alu %s: expected %016x, got %016x"
                  % (insn.name, expected, got))
    total = len(SELFTEST) + len(cases)
    print("%d passed, %d failed" % (total - failures, failures))
    return failures == 0


def main(argv):
    if argv[1:] == ["--selftest"]:
        return 0 if selftest() else 1
    if len(argv) == 3 and argv[1] == "--check":
        with open(argv[2]) as stream:
            checked, uops = check_stream(stream)
        if checked == 0:
            raise ConvertError("no integer ALU micro-op to check")
        print("%s: %d micro-ops, %d ALU results re-executed"
              % (argv[2], uops, checked))
        return 0
    args = argv[1:]
    tohost = None
    if "--tohost" in args:
        at = args.index("--tohost")
        tohost = int(args[at + 1], 16)
        del args[at:at + 2]
    if len(args) != 2:
        sys.stderr.write(USAGE)
        return 2
    with open(args[0]) as log:
        uops = [format_uop(*uop) for uop in convert(log, tohost)]
    if not uops:
        raise ConvertError("no retired instruction in %s" % args[0])
    with open(args[1], "w") as out:
        out.write("# flags dst src0 src1 src2 value  # pc encoding\n")
        for line in uops:
            out.write(line + "\n")
    with open(args[1]) as stream:
        checked, count = check_stream(stream)
    if checked == 0:
        raise ConvertError("no integer ALU micro-op to check")
    print("%s: %d micro-ops, %d ALU results re-executed"
          % (args[1], count, checked))
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main(sys.argv))
    except (ConvertError, DecodeError, OSError, ValueError) as error:
        sys.stderr.write("spike2uops: %s\n" % error)
        sys.exit(1)
