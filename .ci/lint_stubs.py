#!/usr/bin/env python3
"""Write port-only copies of RTL modules for linting their parent without their contents.

usage: .ci/lint_stubs.py OUT_DIR MODULE...
Writes OUT_DIR/MODULE.v for each module and OUT_DIR/waivers.vlt, which waives what a
module without contents must warn of.
Each copy keeps the header, parameters, localparams, includes and port declarations
of rtl/MODULE.v and drops the rest. The units themselves are linted whole on their own.
"""

import os
import re
import sys

# module-level items only: the formatter indents them by two spaces
KEPT = re.compile(r"^ {0,2}(parameter|localparam|`include|input|output|inout)\b")


def statements(lines):
    """Whole statements that start on a kept line, up to their semicolon."""
    index = 0
    while index < len(lines):
        line = lines[index]
        # functions are kept whole, because localparams may call them
        if re.match(r"^ {0,2}function\b", line):
            text = [line]
            while not re.match(r"^\s*endfunction\b", lines[index]):
                index += 1
                text.append(lines[index])
            yield text
        elif KEPT.match(line):
            text = [line]
            while not text[-1].split("//")[0].rstrip().endswith(";") and not line.lstrip().startswith("`"):
                index += 1
                text.append(lines[index])
            yield text
        index += 1


def stub(module):
    source = open(f"rtl/{module}.v").read()
    start = re.search(rf"^module\s+{module}\b", source, re.M)
    if not start:
        sys.exit(f"lint_stubs: no module {module} in rtl/{module}.v")
    end = source.index("\nendmodule", start.start())

    # the header runs to the semicolon that closes the port list
    depth = 0
    for position in range(start.start(), end):
        character = source[position]
        if character == "(":
            depth += 1
        elif character == ")":
            depth -= 1
        elif character == ";" and depth == 0:
            break
    header = source[start.start():position + 1]
    body = source[position + 1:end].split("\n")

    kept = []
    for text in statements(body):
        kept.extend(re.sub(r"\boutput\s+reg\b", "output wire", line) for line in text)
    return header + "\n" + "\n".join(kept) + "\nendmodule\n"


def main():
    out, modules = sys.argv[1], sys.argv[2:]
    os.makedirs(out, exist_ok=True)
    for module in modules:
        with open(os.path.join(out, module + ".v"), "w") as copy:
            copy.write("`default_nettype none\n" + stub(module) + "`default_nettype wire\n")

    # the copies drive no output and read no input, which their own lint covers
    with open(os.path.join(out, "waivers.vlt"), "w") as waivers:
        waivers.write("`verilator_config\n")
        for rule in ("UNDRIVEN", "UNUSEDSIGNAL", "UNUSEDPARAM"):
            waivers.write(f'lint_off -rule {rule} -file "*{out}/*"\n')


if __name__ == "__main__":
    main()
