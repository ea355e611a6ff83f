"""Register map read from the software header, for the top-level tests."""

import re
from dataclasses import dataclass, field
from functools import lru_cache
from pathlib import Path

HEADER = Path(__file__).resolve().parents[2] / "sw" / "include" / "mtp_dfe_regs.h"
PREFIX = "MTP_DFE_"


@dataclass
class Field:
    name: str
    shift: int
    mask: int
    reset: int
    access: str


@dataclass
class Register:
    name: str
    offset: int
    stride: int
    reset: int
    fields: dict = field(default_factory=dict)

    def address(self, chain=0):
        if chain and not self.stride:
            raise ValueError(f"{self.name} is not a per-chain register")
        return self.offset + chain * self.stride

    @property
    def mask(self):
        total = 0
        for item in self.fields.values():
            total |= item.mask
        return total

    def mask_of(self, *accesses):
        total = 0
        for item in self.fields.values():
            if item.access in accesses:
                total |= item.mask
        return total

    @property
    def read_only(self):
        return all(item.access == "RO" for item in self.fields.values())

    def encode(self, **values):
        word = 0
        for name, value in values.items():
            item = self.fields[name.upper()]
            if value << item.shift & ~item.mask:
                raise ValueError(f"{self.name}.{item.name} = {value:#x} does not fit")
            word |= value << item.shift
        return word

    def decode(self, word, name):
        item = self.fields[name.upper()]
        return (word & item.mask) >> item.shift


def _number(text):
    return int(text.rstrip("uU"), 0)


@lru_cache(maxsize=None)
def load(path=HEADER):
    text = Path(path).read_text()
    defines = {}
    for match in re.finditer(r"^#define[ \t]+(\w+)(\([^)]*\))?[ \t]+(.+?)[ \t]*$", text, re.MULTILINE):
        defines[match.group(1)] = (match.group(2), match.group(3))

    access_codes = {}
    for name, (_, value) in defines.items():
        if name.startswith(PREFIX + "ACCESS_"):
            access_codes[name] = name[len(PREFIX + "ACCESS_") :]

    registers = {}
    for name, (args, value) in defines.items():
        if not name.endswith("_OFFSET") or not name.startswith(PREFIX):
            continue
        reg_name = name[len(PREFIX) : -len("_OFFSET")]
        if args:
            match = re.match(r"\((0x[0-9a-fA-F]+)u\s*\+\s*(0x[0-9a-fA-F]+)u\s*\*\s*\(n\)\)", value)
            if not match:
                raise ValueError(f"cannot parse {name}: {value}")
            offset, stride = _number(match.group(1)), _number(match.group(2))
        else:
            offset, stride = _number(value), 0
        reset = _number(defines[f"{PREFIX}{reg_name}_RESET"][1])
        registers[reg_name] = Register(reg_name, offset, stride, reset)

    # Field names may contain underscores, so match each against the register names,
    # longest register name first.
    ordered = sorted(registers, key=len, reverse=True)
    for name, (_, value) in defines.items():
        if not name.endswith("_SHIFT") or not name.startswith(PREFIX):
            continue
        stem = name[len(PREFIX) : -len("_SHIFT")]
        owner = next((reg for reg in ordered if stem.startswith(reg + "_")), None)
        if owner is None:
            raise ValueError(f"field {name} has no register")
        field_name = stem[len(owner) + 1 :]
        base = f"{PREFIX}{owner}_{field_name}"
        access = defines[f"{base}_ACCESS"][1]
        registers[owner].fields[field_name] = Field(
            field_name,
            _number(value),
            _number(defines[f"{base}_MASK"][1]),
            _number(defines[f"{base}_RESET"][1]),
            access_codes.get(access, access),
        )
    max_chains = _number(defines[PREFIX + "MAX_CHAINS"][1])
    return registers, max_chains


def registers():
    return load()[0]


def writable_mask(register, chains):
    """Bits a RW register holds in a build of this many chains: PAIR_CTRL keeps the bits of
    the pairs the build has and reads 0 in the others."""
    if register.name == "PAIR_CTRL":
        return register.mask & ((1 << (chains // 2)) - 1)
    return register.mask


def reg(name):
    return registers()[name]
