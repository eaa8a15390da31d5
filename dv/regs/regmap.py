"""Register map read from the C header sw/glg_mss_regs.h."""

import re
from dataclasses import dataclass, field

ACCESS_NAMES = {0: "RO", 1: "RW", 2: "W1C", 3: "W1S", 4: "WC", 5: "WO"}

# per-instance blocks: name prefix, base macro, instance count macro
BLOCKS = (
    ("GLG_MSS_PORT_", "GLG_MSS_PORT_BASE", "GLG_MSS_NUM_PORTS"),
    ("GLG_MSS_CHAN_", "GLG_MSS_CHAN_BASE", "GLG_MSS_NUM_CHANS"),
    ("GLG_MSS_PART_", "GLG_MSS_PART_BASE", "GLG_MSS_NUM_PARTS"),
)

INT_SUFFIX = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]+\b")
IDENT = re.compile(r"\b[A-Za-z_]\w*\b")


class HeaderError(Exception):
    pass


@dataclass
class Register:
    name: str
    addr: int
    access: str
    reset: int
    fields: dict = field(default_factory=dict)
    instance: tuple = ()

    @property
    def mask(self):
        bits = 0
        for _, mask in self.fields.values():
            bits |= mask
        return bits


class Header:
    """Object-like and one-parameter macros of the header, with #ifdef handling."""

    def __init__(self, path, defines=()):
        self.objects = {}
        self.functions = {}
        self._parse(path, set(defines))

    def _parse(self, path, defines):
        with open(path) as f:
            text = f.read().replace("\\\n", " ")
        text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
        active = [True]
        for raw in text.splitlines():
            line = raw.strip()
            if not line.startswith("#"):
                continue
            words = line[1:].split(None, 1)
            if not words:
                continue
            directive, rest = words[0], (words[1] if len(words) > 1 else "")
            if directive == "ifdef":
                active.append(active[-1] and rest.strip() in defines)
            elif directive == "ifndef":
                active.append(active[-1] and rest.strip() not in defines)
            elif directive == "else":
                active[-1] = active[-2] and not active[-1]
            elif directive == "endif":
                active.pop()
            elif directive == "define" and active[-1]:
                m = re.match(r"(\w+)\((\w+)\)\s+(.*)", rest)
                if m:
                    self.functions[m.group(1)] = (m.group(2), m.group(3))
                    continue
                parts = rest.split(None, 1)
                self.objects[parts[0]] = parts[1] if len(parts) > 1 else ""
        if len(active) != 1:
            raise HeaderError("unbalanced #if")

    def value(self, expr, depth=0):
        if depth > 20:
            raise HeaderError(f"macro nesting too deep in {expr}")
        expr = INT_SUFFIX.sub(r"\1", expr)
        for name, (param, body) in self.functions.items():
            pattern = re.compile(rf"\b{name}\(([^()]*)\)")
            while pattern.search(expr):
                expr = pattern.sub(lambda m: "(" + re.sub(rf"\b{param}\b", "(" + m.group(1) + ")", body) + ")", expr)

        def substitute(m):
            word = m.group(0)
            if word in self.objects:
                return "(" + str(self.value(self.objects[word], depth + 1)) + ")"
            raise HeaderError(f"unknown name {word}")

        expr = INT_SUFFIX.sub(r"\1", IDENT.sub(substitute, expr))
        return int(eval(expr, {"__builtins__": {}}))

    def has(self, name):
        return name in self.objects

    def get(self, name):
        return self.value(self.objects[name])


def load(path, reduced):
    """All register instances of the build, each with its absolute address."""
    hdr = Header(path, ["GLG_REDUCED"] if reduced else [])
    names = sorted(n[: -len("_OFFSET")] for n in hdr.objects if n.endswith("_OFFSET"))
    for n in names:
        for suffix in ("_ACCESS", "_RESET"):
            if not hdr.has(n + suffix):
                raise HeaderError(f"{n} has no {suffix[1:]}")

    # each field macro belongs to the register with the longest matching name
    fields = {n: {} for n in names}
    for macro in hdr.objects:
        if not macro.endswith("_SHIFT"):
            continue
        stem = macro[: -len("_SHIFT")]
        owners = [n for n in names if stem.startswith(n + "_")]
        if not owners:
            raise HeaderError(f"field {stem} has no register")
        owner = max(owners, key=len)
        if not hdr.has(stem + "_MASK"):
            raise HeaderError(f"field {stem} has no MASK")
        fields[owner][stem[len(owner) + 1 :]] = (hdr.get(macro), hdr.get(stem + "_MASK"))

    for block in BLOCKS:
        if not hdr.has(block[2]):
            raise HeaderError(f"{block[2]} is not defined")

    regs = []
    for n in names:
        offset = hdr.get(n + "_OFFSET")
        access = ACCESS_NAMES[hdr.get(n + "_ACCESS")]
        reset = hdr.get(n + "_RESET")
        count = hdr.get(n + "_COUNT") if hdr.has(n + "_COUNT") else 1
        stride = hdr.get(n + "_STRIDE") if hdr.has(n + "_STRIDE") else 0
        block = next((b for b in BLOCKS if n.startswith(b[0])), None)
        bases = [(None, 0)]
        if block is not None:
            bases = [(i, hdr.value(f"{block[1]}({i})")) for i in range(hdr.get(block[2]))]
        for index, base in bases:
            for e in range(count):
                addr = base + offset + e * stride
                inst = tuple(x for x in (index, e if count > 1 else None) if x is not None)
                regs.append(Register(n, addr, access, reset, fields[n], inst))
                if n.startswith("GLG_MSS_PART_"):
                    regs.append(
                        Register(n + "@ACTIVE", addr + hdr.get("GLG_MSS_PART_ACTIVE_DELTA"), "RO", reset, fields[n], inst)
                    )
    return hdr, regs
