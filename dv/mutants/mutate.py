#!/usr/bin/env python3
"""Print one mutant of a line of RTL: the operator's name and the new line.

The operators are tried in the order drawn by the caller (argv[2:]); the first that
applies to the right-hand side of the line is used.
"""

import re
import sys

OPERATORS = {
    "add_to_sub": (r"(?<=\w|\)|\]) \+ (?=[\w(\{])", " - "),
    "sub_to_add": (r"(?<=\w|\)|\]) - (?=[\w(\{])", " + "),
    "eq_to_ne": (r"==", "!="),
    "ne_to_eq": (r"!=", "=="),
    "lt_to_le": (r" < ", " <= "),
    "ge_to_gt": (r" >= ", " > "),
    "gt_to_ge": (r" > ", " >= "),
    "and_to_or": (r"&&", "||"),
    "or_to_and": (r"\|\|", "&&"),
    "bitand_to_bitor": (r"(?<![&|]) & (?![&])", " | "),
    "not_dropped": (r"!(?=[\w(])", ""),
    "invert_dropped": (r"~(?=[\w(])", ""),
    "one_to_zero": (r"1'b1", "1'b0"),
    "zero_to_one": (r"1'b0", "1'b1"),
    "shift_less": (r">>>? ?(\d+)", None),
}


def split_assignment(line):
    """Left side and right side; the right side starts after the first assignment."""
    for token in ("<=", "="):
        index = line.find(token)
        if index >= 0 and not line.lstrip().startswith(("if", "else")):
            cut = index + len(token)
            return line[:cut], line[cut:]
    return "", line


def apply(name, line):
    pattern, replacement = OPERATORS[name]
    head, tail = split_assignment(line)
    match = re.search(pattern, tail)
    if not match:
        return None
    if name == "shift_less":
        amount = int(match.group(1))
        if amount < 2:
            return None
        new_tail = tail[:match.start()] + match.group(0).replace(str(amount), str(amount - 1)) + tail[match.end():]
    else:
        new_tail = tail[:match.start()] + replacement + tail[match.end():]
    return head + new_tail


def main():
    line = sys.argv[1]
    for name in sys.argv[2:]:
        new = apply(name, line)
        if new is not None and new != line:
            print(name)
            print(new)
            return
    sys.exit(1)


if __name__ == "__main__":
    main()
