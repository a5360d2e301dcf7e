"""Widths and field ranges read from the shared Verilog include."""
import os
import re

_DEFINE = re.compile(r"^\s*`define\s+(\w+)\s+(.*?)\s*(//.*)?$")
_SIZED = re.compile(r"^(\d+)'([bdh])([0-9a-fA-F_]+)$")
_RANGE = re.compile(r"^(\d+):(\d+)$")


def _default_path():
    here = os.path.dirname(os.path.abspath(__file__))
    return os.path.normpath(os.path.join(here, "..", "..", "..", "rtl", "cpg_defs.vh"))


class Defs:
    def __init__(self, path=None):
        self.values = {}
        self.ranges = {}
        with open(path or _default_path()) as handle:
            for line in handle:
                match = _DEFINE.match(line)
                if not match:
                    continue
                name, text = match.group(1), match.group(2).strip()
                if name.startswith("CPG_"):
                    name = name[4:]
                parsed = _RANGE.match(text)
                if parsed:
                    self.ranges[name] = (int(parsed.group(1)), int(parsed.group(2)))
                    continue
                parsed = _SIZED.match(text)
                if parsed:
                    base = {"b": 2, "d": 10, "h": 16}[parsed.group(2)]
                    self.values[name] = int(parsed.group(3).replace("_", ""), base)
                    continue
                if re.match(r"^\d+$", text):
                    self.values[name] = int(text)

    def __getitem__(self, name):
        return self.values[name]

    def field(self, name):
        if name in self.ranges:
            return self.ranges[name]
        bit = self.values[name]
        return (bit, bit)

    def pack(self, prefix, **fields):
        """Pack keyword fields (named as in the include after the prefix) into an int."""
        word = 0
        for key, value in fields.items():
            high, low = self.field(prefix + "_" + key.upper())
            width = high - low + 1
            word |= (int(value) & ((1 << width) - 1)) << low
        return word

    def unpack(self, prefix, word, name, signed=False):
        high, low = self.field(prefix + "_" + name.upper())
        width = high - low + 1
        value = (word >> low) & ((1 << width) - 1)
        if signed and value >> (width - 1):
            value -= 1 << width
        return value


DEFS = Defs()
