#!/usr/bin/env python3
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))

# header names that differ from REGISTER_FIELD
FIELD_ALIASES = {
    ("ING_IQ_HOST_X", "GAIN"): "LDB_ING_IQ_GAIN",
    ("ING_IQ_HOST_X", "PHASE"): "LDB_ING_IQ_PHASE",
    ("CPR_PHASE_X", "PHASE"): "LDB_CPR_PHASE_PHASE",
    ("CPR_PHASE_Y", "PHASE"): "LDB_CPR_PHASE_PHASE",
    ("ING_SKEW_INT", "DELAY"): None,
}
PMON_SUMS = {"PMON_SIG_X", "PMON_ERR_X", "PMON_SIG_Y", "PMON_ERR_Y"}


def list_tables(text):
    lines = text.splitlines()
    index = 0
    while index < len(lines):
        if lines[index].strip().startswith(".. list-table::"):
            rows = []
            index += 1
            while index < len(lines) and (not lines[index].strip() or lines[index].startswith("   ")):
                line = lines[index].strip()
                if line.startswith("* -"):
                    rows.append([line[3:].strip()])
                elif line.startswith("- ") and rows:
                    rows[-1].append(line[2:].strip())
                elif line == "-" and rows:
                    rows[-1].append("")
                elif line == "*":
                    rows.append([])
                elif rows and rows[-1] and not line.startswith(":"):
                    rows[-1][-1] += " " + line
                index += 1
            yield rows
        else:
            index += 1


def spec_registers(path):
    registers = []
    for rows in list_tables(open(path, encoding="utf-8").read()):
        if not rows or rows[0][:2] not in (["Address", "Name"], ["Offset", "Name"]):
            continue
        header = rows[0]
        offset_table = header[0] == "Offset"
        current = None
        for row in rows[1:]:
            cells = dict(zip(header, row + [""] * (len(header) - len(row))))
            if cells["Name"]:
                address = cells[header[0]]
                current = {"address": address, "name": cells["Name"], "fields": [],
                           "section": offset_table}
                registers.append(current)
            if "Field" in cells:
                current["fields"].append((cells["Bits"], cells["Field"]))
            elif "Bits" in cells:
                current["fields"].append((cells["Bits"], "VALUE"))
    return registers


def parse_address(text):
    text = text.replace("·", "*").replace("`", "")
    match = re.match(r"0x([0-9A-Fa-f]+)(?:\s*\+\s*(.*))?$", text.strip())
    if not match:
        raise ValueError(text)
    return int(match.group(1), 16), match.group(2)


def mask_of(bits):
    match = re.match(r"(\d+)(?::(\d+))?$", bits.strip())
    if not match:
        return None
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) else high
    return ((1 << (high - low + 1)) - 1) << low, low


def header_values(names):
    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "probe.c")
        binary = os.path.join(folder, "probe")
        with open(source, "w", encoding="utf-8") as handle:
            handle.write('#include <stdio.h>\n#include "sw/ldb_regs.h"\nint main(void) {\n')
            for expression in names:
                macro = expression.split("(")[0].split()[0]
                handle.write("#ifdef %s\n" % macro)
                handle.write('  printf("%%ld\\n", (long)(%s));\n' % expression)
                handle.write('#else\n  printf("-1\\n");\n#endif\n')
            handle.write("  return 0;\n}\n")
        subprocess.run(["gcc", "-std=c99", "-Wall", "-Werror", "-I", ROOT, source, "-o", binary],
                       check=True)
        output = subprocess.run([binary], check=True, capture_output=True, text=True).stdout
    return [int(value) for value in output.split()]


def include_addresses(path):
    values = {}
    for match in re.finditer(r"localparam \[15:0\] (ADDR_\w+) = 16'h([0-9A-Fa-f_]+);",
                             open(path, encoding="utf-8").read()):
        values[match.group(1)] = int(match.group(2).replace("_", ""), 16)
    return values


def main():
    registers = spec_registers(os.path.join(ROOT, "doc", "interface.rst"))
    include = include_addresses(os.path.join(ROOT, "rtl", "include", "ldb_regmap.vh"))
    expected = []
    failures = []

    for register in registers:
        name = register["name"]
        base, extra = parse_address(register["address"])
        if register["section"]:
            if extra:
                expected.append(("LDB_%s(5, 12)" % name, 0x0400 + 0x80 * 5 + base + 4 * 12, name))
            else:
                expected.append(("LDB_%s(3)" % name, 0x0400 + 0x80 * 3 + base, name))
        elif extra and "lane" in extra and "tap" in extra:
            expected.append(("LDB_%s(3, 7)" % name, base + 4 * (8 * 3 + 7), name))
        elif extra:
            expected.append(("LDB_%s(3)" % name, base + 4 * 3, name))
        else:
            expected.append(("LDB_%s" % name, base, name))
            if "ADDR_" + name not in include:
                failures.append("ldb_regmap.vh has no ADDR_%s" % name)
            elif "ADDR_" + name in include and include["ADDR_" + name] != base:
                failures.append("ldb_regmap.vh ADDR_%s is 0x%04X, spec 0x%04X"
                                % (name, include["ADDR_" + name], base))

        for bits, field in register["fields"]:
            field_mask = mask_of(bits)
            if field_mask is None or not re.match(r"^[A-Z0-9_]+$", field):
                continue
            key = (name.replace("_Y", "_X") if name.startswith("ING_IQ_HOST") else name, field)
            prefix = FIELD_ALIASES.get(key, "LDB_%s_%s" % key)
            if name in PMON_SUMS:
                prefix = "LDB_PMON_SUM"
            if name.startswith("SEQ_"):
                prefix = "LDB_SEQ_VALUE"
            if prefix is None:
                continue
            expected.append((prefix + "_MASK", field_mask[0], name + "." + field))
            expected.append((prefix + "_SHIFT", field_mask[1], name + "." + field))

    values = header_values([expression for expression, _, _ in expected])
    for (expression, value, what), got in zip(expected, values):
        if got == -1:
            failures.append("%s: %s is missing from the header" % (what, expression))
        elif got != value:
            failures.append("%s: %s is 0x%X, spec 0x%X" % (what, expression, got, value))

    for failure in failures:
        print("FAIL " + failure)
    print("%s regmap checks=%d" % ("FAIL" if failures else "PASS", len(expected)))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
