#!/usr/bin/env python3
"""Writes the reset value of every register of doc/interface.rst into build/cases/regmap, one file per LANES."""

import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "regs"))
import check_regmap  # noqa: E402

OUT = os.path.join(ROOT, "build", "cases", "regmap")
SEC_BASE = 0x0400
SEC_STRIDE = 0x80
SECTIONS = 6
SEC_COEF_WORDS = 13


def reset_value(text, lanes, index):
    """A field's reset from its table cell, or None where the cell gives no number."""
    text = text.replace("·", "*").strip()
    if text == "LANES":
        return lanes
    if text == "2*LANES":
        return 2 * lanes
    match = re.match(r"^(\d+) (?:at tap|for j =) (\d+), else 0$", text)
    if match:
        return int(match.group(1)) if index == int(match.group(2)) else 0
    if re.match(r"^(0x[0-9A-Fa-f]+|\d+)$", text):
        return int(text, 0)
    return None


def addresses(cell):
    """Every address of a table cell with the index that selects a per-index reset."""
    base, extra = check_regmap.parse_address(cell)
    if not extra:
        return [(base, 0)]
    extra = extra.replace(" ", "")
    if extra == "4*lane":
        return [(base + 4 * lane, lane) for lane in range(4)]
    if extra == "4*(8*lane+tap)":
        return [(base + 4 * (8 * lane + tap), tap) for lane in range(4) for tap in range(8)]
    if extra == "4*j":
        return [(base + 4 * j, j) for j in range(SEC_COEF_WORDS)]
    raise ValueError("no rule for the address %s" % cell)


def write_rule(types):
    """1 when writing the reset value back must be taken, 2 when it must be refused, 0 when the tables leave it open."""
    if types and all(kind == "RO" for kind in types):
        return 2
    if types and all(kind in ("RW", "SH", "SEQ", "W1C", "CNT", "WO") for kind in types):
        return 1
    return 0


def registers(lanes):
    """(address, mask, value, write rule) of every register whose reset the tables give."""
    text = open(os.path.join(ROOT, "doc", "interface.rst"), encoding="utf-8").read()
    out = {}
    for rows in check_regmap.list_tables(text):
        if not rows or rows[0][:2] not in (["Address", "Name"], ["Offset", "Name"]):
            continue
        header = rows[0]
        per_section = header[0] == "Offset"
        current = None
        for row in rows[1:]:
            cells = dict(zip(header, row + [""] * (len(header) - len(row))))
            if cells[header[0]]:
                current = {"cell": cells[header[0]], "fields": []}
                for offset in [SEC_BASE + SEC_STRIDE * s for s in range(SECTIONS)] if per_section else [0]:
                    for address, index in addresses(current["cell"]):
                        out.setdefault(address + offset, [0xFFFFFFFF, 0, []])[2].append((current, index))
            current["fields"].append(cells)

    table = []
    for address in sorted(out):
        mask, value, owners = out[address]
        types = set()
        for current, index in owners:
            for cells in current["fields"]:
                # counters have one field of 32 bits and reset to zero
                types.add(cells.get("Type", "CNT"))
                bits = cells.get("Bits", "31:0")
                field_mask, low = check_regmap.mask_of(bits) or (None, None)
                if field_mask is None:
                    mask = 0
                    continue
                reset = reset_value(cells.get("Reset", "0"), lanes, index)
                if reset is None:
                    mask &= ~field_mask & 0xFFFFFFFF
                else:
                    value |= (reset << low) & field_mask
        if mask:
            table.append((address, mask, value & mask, write_rule(types) if mask == 0xFFFFFFFF else 0))
    return table


def main():
    os.makedirs(OUT, exist_ok=True)
    for lanes in (16, 64, 256):
        path = os.path.join(OUT, "regmap_l%d.txt" % lanes)
        with open(path + ".tmp", "w") as handle:
            for address, mask, value, rule in registers(lanes):
                handle.write("%04x %08x %08x %d\n" % (address, mask, value, rule))
        os.replace(path + ".tmp", path)


if __name__ == "__main__":
    main()
