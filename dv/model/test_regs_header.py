import ast
import pathlib
import re

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
C_HEADER = ROOT / "include" / "prs_regs.h"
RTL_TABLE = ROOT / "rtl" / "include" / "prs_regs.vh"
RTL_REGS = ROOT / "rtl" / "seq" / "prs_reg.v"

# The C header sections that describe the register file. The descriptor,
# record and error code sections describe memory, not registers.
REGISTER_SECTIONS = ("REGISTER OFFSETS", "FIXED VALUES", "FIELDS")

# NAMES ONLY THE C HEADER HAS
# The RTL table has no field widths. The register file builds BUILD from its
# parameters and declares each register at its width, so these names are
# checked against the field or register of prs_reg.v named here.
BUILD_FIELDS = {"PRS_BUILD_R": "BUILD_R", "PRS_BUILD_LANES": "LANES", "PRS_BUILD_ADDR_W": "ADDR_W"}
FIELD_MASKS = {
    "PRS_RING_BASE_LO_MASK": ["base_lo"],
    "PRS_RING_INDEX_MASK": ["prs_reg_ring_size", "prs_reg_ring_head", "prs_reg_ring_tail",
                            "prs_reg_ring_done"],
    "PRS_ERR_CODE_MASK": ["err_code"],
}

MASK32 = 0xFFFF_FFFF


# C PARSING

def c_value(text, argument=None, parameter=None):
    """Value of an integer constant expression of the header, as a 32-bit unsigned int."""
    text = re.sub(r"\b(0[xX][0-9a-fA-F]+|[0-9]+)[uUlL]*\b", r"\1", text)
    tree = ast.parse(text, mode="eval")

    def walk(node):
        if isinstance(node, ast.Expression):
            return walk(node.body)
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name) and node.id == parameter:
            return argument
        if isinstance(node, ast.UnaryOp) and isinstance(node.op, ast.Invert):
            return ~walk(node.operand) & MASK32
        if isinstance(node, ast.BinOp):
            ops = {ast.LShift: lambda a, b: a << b, ast.RShift: lambda a, b: a >> b,
                   ast.BitAnd: lambda a, b: a & b, ast.BitOr: lambda a, b: a | b}
            if type(node.op) in ops:
                return ops[type(node.op)](walk(node.left), walk(node.right)) & MASK32
        raise ValueError(f"cannot evaluate {ast.dump(node)} in '{text}'")

    return walk(tree)


def read_c_header():
    """Register macros of the C header: object macros as values, function macros as (parameter, body)."""
    macros, section = {}, None
    for number, line in enumerate(C_HEADER.read_text().splitlines(), 1):
        line = line.strip()
        title = re.fullmatch(r"/\*\s*(.*?)\s*\*/", line)
        if title:
            section = title.group(1)
            continue
        if section not in REGISTER_SECTIONS or not line:
            continue
        match = re.fullmatch(r"#define\s+(\w+)(?:\((\w+)\))?\s+(.+)", line)
        assert match, f"prs_regs.h line {number} is not a macro: {line}"
        name, parameter, body = match.groups()
        assert name not in macros, f"prs_regs.h defines {name} twice"
        macros[name] = (parameter, body) if parameter else c_value(body)
    assert macros, "no register macros found in prs_regs.h"
    return macros


# VERILOG PARSING

def verilog_number(text):
    text = text.replace("_", "")
    match = re.fullmatch(r"(?:\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(2), {"h": 16, "d": 10, "b": 2}[match.group(1)])
    return int(text)


def read_rtl_table():
    """Localparams of the RTL table: name -> (kind, value), kind 'sized' or 'integer'."""
    params = {}
    for number, line in enumerate(RTL_TABLE.read_text().splitlines(), 1):
        line = line.split("//")[0].strip()
        if not line:
            continue
        match = re.fullmatch(r"localparam\s+(integer|\[\s*\d+\s*:\s*0\s*\])\s+(\w+)\s*=\s*([\w']+)\s*;", line)
        assert match, f"prs_regs.vh line {number} is not a localparam: {line}"
        kind, name, value = match.groups()
        assert name not in params, f"prs_regs.vh defines {name} twice"
        params[name] = ("integer" if kind == "integer" else "sized", verilog_number(value))
    assert params, "no localparams found in prs_regs.vh"
    return params


def rtl_build_fields():
    """Bit positions of each parameter in the BUILD word of the register file."""
    match = re.search(r"localparam\s+\[31:0\]\s+BUILD_VALUE\s*=\s*\{([^}]*)\}\s*;", RTL_REGS.read_text())
    assert match, "BUILD_VALUE not found in prs_reg.v"
    fields, position = {}, 32
    for part in [p.strip() for p in match.group(1).split(",")]:
        zero = re.fullmatch(r"(\d+)'d0", part)
        slice_ = re.fullmatch(r"(\w+)\[(\d+)(?::(\d+))?\]", part)
        if zero:
            position -= int(zero.group(1))
        elif slice_:
            high = int(slice_.group(2))
            low = int(slice_.group(3)) if slice_.group(3) else high
            position -= high - low + 1
            fields[slice_.group(1)] = set(range(position, position + high - low + 1))
        else:
            raise AssertionError(f"BUILD_VALUE part '{part}' not understood")
    assert position == 0, f"BUILD_VALUE parts cover {32 - position} bits, not 32"
    return fields


def rtl_register_bits(name):
    text = RTL_REGS.read_text()
    pattern = r"\breg\s*\[\s*(\d+)\s*:\s*(\d+)\s*\]\s*" + name + r"\s*[;,]"
    found = re.findall(pattern, text)
    assert len(found) == 1, f"register {name} declared {len(found)} times in prs_reg.v"
    high, low = (int(v) for v in found[0])
    return set(range(low, high + 1))


def mask_bits(mask):
    return {bit for bit in range(32) if mask >> bit & 1}


def mask_for(bits):
    return sum(1 << bit for bit in bits)


# TESTS

HEADER = read_c_header()
TABLE = read_rtl_table()


def test_every_name_has_a_counterpart():
    header_only = set(BUILD_FIELDS) | set(FIELD_MASKS)
    assert header_only <= set(HEADER), f"mapped names missing from prs_regs.h: {header_only - set(HEADER)}"
    assert not header_only & set(TABLE), f"mapped names also in prs_regs.vh: {header_only & set(TABLE)}"
    assert sorted(set(HEADER) - header_only - set(TABLE)) == [], "names only in prs_regs.h"
    assert sorted(set(TABLE) - set(HEADER)) == [], "names only in prs_regs.vh"


@pytest.mark.parametrize("name", sorted(TABLE))
def test_value_agrees(name):
    kind, value = TABLE[name]
    macro = HEADER.get(name)
    assert isinstance(macro, int), f"{name} is not an object macro in prs_regs.h"
    if kind == "sized":
        assert macro == value, f"{name}: prs_regs.h {macro:#x}, prs_regs.vh {value:#x}"
    else:
        # The RTL gives a bit position and the C header the mask of that bit.
        assert macro == 1 << value, f"{name}: prs_regs.h mask {macro:#x}, prs_regs.vh bit {value}"


@pytest.mark.parametrize("name", sorted(BUILD_FIELDS))
def test_build_field_agrees(name):
    parameter, body = HEADER[name]
    fields = rtl_build_fields()
    rtl_name = BUILD_FIELDS[name]
    assert rtl_name in fields, f"{rtl_name} is not part of BUILD_VALUE in prs_reg.v"
    bits = {bit for bit in range(32) if c_value(body, 1 << bit, parameter)}
    assert bits == fields[rtl_name], f"{name} reads bits {sorted(bits)}, prs_reg.v places {rtl_name} at {sorted(fields[rtl_name])}"
    low = min(bits)
    for value in (0, 1, (1 << len(bits)) - 1, 0x5A & ((1 << len(bits)) - 1)):
        assert c_value(body, (value << low) | ~mask_for(bits) & MASK32, parameter) == value, \
            f"{name} does not return the field value right-aligned"


@pytest.mark.parametrize("name", sorted(FIELD_MASKS))
def test_field_mask_agrees(name):
    for register in FIELD_MASKS[name]:
        bits = rtl_register_bits(register)
        assert mask_bits(HEADER[name]) == bits, \
            f"{name} {HEADER[name]:#x} differs from {register} bits {min(bits)} to {max(bits)} in prs_reg.v"
