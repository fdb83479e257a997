"""Register offsets and encodings, read from the shipped header sw/lg_regs.h."""

import os
import re

HEADER = os.path.join(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))),
                      "sw", "lg_regs.h")
DEFINE = re.compile(r"^#define\s+LG_(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$")
ENUM_ITEM = re.compile(r"LG_(\w+)\s*=\s*(\d+)")


def _read():
    names = {}
    with open(HEADER) as header:
        for line in header:
            match = DEFINE.match(line.strip())
            if match:
                names[match.group(1)] = int(match.group(2), 0)
            elif line.startswith("enum"):
                names.update((name, int(value)) for name, value in ENUM_ITEM.findall(line))
            elif line.lstrip().startswith("LG_") and "=" in line:
                names.update((name, int(value)) for name, value in ENUM_ITEM.findall(line))
    if "REG_ID" not in names or "Q_CMD" not in names:
        raise RuntimeError("register offsets not found in %s" % HEADER)
    return names


globals().update(_read())


def _queue_block():
    with open(HEADER) as header:
        match = re.search(r"#define\s+LG_REG_QUEUE\(q\)\s+\((0x[0-9A-Fa-f]+)u\s*\+\s*(0x[0-9A-Fa-f]+)u", header.read())
    if not match:
        raise RuntimeError("LG_REG_QUEUE not found in %s" % HEADER)
    return int(match.group(1), 16), int(match.group(2), 16)


QUEUE_BASE, QUEUE_STRIDE = _queue_block()


def queue_reg(q, offset):
    return QUEUE_BASE + QUEUE_STRIDE * q + offset
