#!/usr/bin/env python3
"""Print the RTL files that a module reads, itself and every module below it.

usage: syn/sources.py MODULE [BOX...]
Boxes are not followed. One module per file is the house rule, so a module is found
as rtl/MODULE.v, or as a macro model in rtl/macros.
"""

import os
import re
import sys

INSTANCE = re.compile(r"^\s*([a-z][a-z0-9_]*)\s*(?:#\s*\(|\s[a-z_][a-z0-9_]*\s*\()", re.M)


def path_of(module):
    for path in (f"rtl/{module}.v", f"rtl/macros/{module}.v", f"syn/{module}.v"):
        if os.path.exists(path):
            return path
    return None


def main():
    top, boxes = sys.argv[1], set(sys.argv[2:])
    seen, pending = set(), [top]
    while pending:
        module = pending.pop()
        path = path_of(module)
        if module in seen or path is None:
            continue
        seen.add(module)
        print(path)
        if module in boxes and module != top:
            continue
        for kind in INSTANCE.findall(open(path).read()):
            if kind not in seen and kind not in boxes and path_of(kind):
                pending.append(kind)
    for name in sorted(os.listdir("rtl/include")):
        print(os.path.join("rtl/include", name))


if __name__ == "__main__":
    main()
