# =============================================================================
# frp_types.py : packed struct layouts read from the package
# =============================================================================

"""Bit layouts of the package's packed types, for flat testbench ports.

The unit wrappers pass every struct port as a plain vector of $bits(type)
bits. The layouts are read from frp_pkg.sv itself, so a field that moves in
the package moves here too:

* The first member of a packed struct is its most significant field, so the
  last member sits at bit 0 and each member above it starts where the one
  below ends.
* A packed array declared [N-1:0] holds element i at bits [i*W +: W] of the
  field, W being the element width. Several packed dimensions nest the same
  way, the rightmost dimension innermost.
* An enum takes the width of its base type.

Example for frp_cfg_t: ``fw`` (16 windows of 107 bits) is the last member and
takes bits [1711:0], ``msi_limit`` takes [1775:1712], and so on up to
``root_id`` at bits [2407:2392]. In ctm_t, ``clear`` is bit 0 and ``active``
bit 1.
"""

import math
import re
from pathlib import Path

PKG = Path(__file__).resolve().parents[3] / "rtl" / "common" / "frp_pkg.sv"


# =============================================================================
# Constant expressions
# =============================================================================

def _clog2(value):
    return max(0, math.ceil(math.log2(value))) if value > 1 else 0


def _evaluate(expr, names):
    text = expr.strip().replace("$clog2", "_clog2")
    text = re.sub(r"\b\d+'[dD](\d+)", r"\1", text)
    text = re.sub(r"\b\d+'[hH]([0-9a-fA-F_]+)", lambda m: str(int(m.group(1).replace("_", ""), 16)), text)
    text = re.sub(r"\b\d+'[bB]([01_]+)", lambda m: str(int(m.group(1).replace("_", ""), 2)), text)
    text = text.replace("/", "//")
    return int(eval(text, {"__builtins__": {}, "_clog2": _clog2}, dict(names)))


def _dims(text, names):
    """Widths of the packed dimensions in a declaration, outermost first."""
    out = []
    for high, low in re.findall(r"\[([^:\]]+):([^\]]+)\]", text):
        out.append(abs(_evaluate(high, names) - _evaluate(low, names)) + 1)
    return out


# =============================================================================
# Layouts
# =============================================================================

class Field:
    def __init__(self, name, offset, width, dims, kind):
        self.name = name
        self.offset = offset
        self.width = width
        self.dims = dims
        self.kind = kind


class Layout:
    """One packed type: a struct with fields, or a plain vector."""

    def __init__(self, name, width, fields=None):
        self.name = name
        self.width = width
        self.fields = fields or {}

    def unpack(self, value):
        if not self.fields:
            return value
        out = {}
        for field in self.fields.values():
            raw = (value >> field.offset) & ((1 << field.width) - 1)
            out[field.name] = _split(raw, field.dims, field.kind)
        return out

    def pack(self, values):
        if not self.fields:
            return values & ((1 << self.width) - 1)
        word = 0
        for name, item in values.items():
            field = self.fields[name]
            raw = _join(item, field.dims, field.kind)
            word |= (raw & ((1 << field.width) - 1)) << field.offset
        return word


def _split(raw, dims, kind):
    if not dims:
        return kind.unpack(raw)
    count = dims[0]
    width = _width_of(dims[1:], kind)
    return [_split((raw >> (i * width)) & ((1 << width) - 1), dims[1:], kind) for i in range(count)]


def _join(item, dims, kind):
    if not dims:
        return kind.pack(item)
    width = _width_of(dims[1:], kind)
    word = 0
    for i, element in enumerate(item):
        word |= (_join(element, dims[1:], kind) & ((1 << width) - 1)) << (i * width)
    return word


def _width_of(dims, kind):
    width = kind.width
    for size in dims:
        width *= size
    return width


# =============================================================================
# Package reader
# =============================================================================

class Package:
    def __init__(self, path=PKG):
        self.constants = {}
        self.types = {"logic": Layout("logic", 1), "bit": Layout("bit", 1)}
        text = re.sub(r"//[^\n]*", "", Path(path).read_text())
        for statement in _statements(text):
            self._read(statement)

    def __getitem__(self, name):
        return self.types[name]

    def _read(self, statement):
        match = re.match(r"localparam\s+int(?:\s+unsigned)?\s+(\w+)\s*=\s*(.+)$", statement, re.S)
        if match:
            self.constants[match.group(1)] = _evaluate(match.group(2), self.constants)
            return
        match = re.match(r"typedef\s+enum\s+(\w+)\s*(\[[^\]]*\])?\s*\{.*\}\s*(\w+)$", statement, re.S)
        if match:
            width = self.types[match.group(1)].width
            for size in _dims(match.group(2) or "", self.constants):
                width *= size
            self.types[match.group(3)] = Layout(match.group(3), width)
            return
        match = re.match(r"typedef\s+struct\s+packed\s*\{(.*)\}\s*(\w+)$", statement, re.S)
        if match:
            self.types[match.group(2)] = self._struct(match.group(2), match.group(1))
            return
        match = re.match(r"typedef\s+(\w+)\s*((?:\[[^\]]*\]\s*)+)\s*(\w+)$", statement, re.S)
        if match:
            base = self.types[match.group(1)]
            width = _width_of(_dims(match.group(2), self.constants), base)
            self.types[match.group(3)] = Layout(match.group(3), width)

    def _struct(self, name, body):
        members = []
        for decl in body.split(";"):
            decl = decl.strip()
            if not decl:
                continue
            match = re.match(r"(\w+)\s*((?:\[[^\]]*\]\s*)*)\s*(\w+)$", decl, re.S)
            if not match:
                raise ValueError(f"{name}: member not understood: {decl}")
            kind = self.types[match.group(1)]
            dims = _dims(match.group(2), self.constants)
            members.append((match.group(3), dims, kind))
        fields = {}
        offset = 0
        for member, dims, kind in reversed(members):
            width = _width_of(dims, kind)
            # the innermost dimension of a bit vector reads as one integer
            if kind.width == 1 and not kind.fields and dims:
                kind, dims = Layout("logic", dims[-1]), dims[:-1]
            fields[member] = Field(member, offset, width, dims, kind)
            offset += width
        return Layout(name, offset, fields)


def _statements(text):
    """Split the package into statements, keeping braces together."""
    depth = 0
    current = []
    for char in text:
        if char == "{":
            depth += 1
        elif char == "}":
            depth -= 1
        if char == ";" and depth == 0:
            yield " ".join("".join(current).split())
            current = []
        else:
            current.append(char)


_PACKAGE = None


def package():
    global _PACKAGE
    if _PACKAGE is None:
        _PACKAGE = Package()
    return _PACKAGE
