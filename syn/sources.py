#!/usr/bin/env python3
"""Print the RTL files that a module reads, itself, every module below it and their includes.

usage: syn/sources.py MODULE [BOX...]
Boxes are not followed. One module per file is the house rule, so a module is found
as rtl/MODULE.v, or as a macro model in rtl/macros.
"""

import os
import re
import sys

INSTANCE = re.compile(r"^\s*([a-z][a-z0-9_]*)\s*(?:#\s*\(|\s[a-z_][a-z0-9_]*\s*\()", re.M)
INCLUDE = re.compile(r'^\s*`include\s+"([^"]+)"', re.M)


def path_of(module):
    for path in (f"rtl/{module}.v", f"rtl/macros/{module}.v", f"syn/{module}.v"):
        if os.path.exists(path):
            return path
    return None


def main():
    top, boxes = sys.argv[1], set(sys.argv[2:])
    seen, pending, includes = set(), [top], set()
    while pending:
        module = pending.pop()
        path = path_of(module)
        if module in seen or path is None:
            continue
        seen.add(module)
        print(path)
        text = open(path).read()
        includes.update(INCLUDE.findall(text))
        if module in boxes and module != top:
            continue
        for kind in INSTANCE.findall(text):
            if kind not in seen and kind not in boxes and path_of(kind):
                pending.append(kind)

    # an include may include another
    pending = sorted(includes)
    while pending:
        name = pending.pop()
        path = os.path.join("rtl/include", name)
        if not os.path.exists(path):
            continue
        for inner in INCLUDE.findall(open(path).read()):
            if inner not in includes:
                includes.add(inner)
                pending.append(inner)
    for name in sorted(includes):
        path = os.path.join("rtl/include", name)
        if os.path.exists(path):
            print(path)


if __name__ == "__main__":
    main()
