#!/usr/bin/env python3
"""Picks the first operator of a fixed list that applies to a line, outside any bit select.

With a line argument it prints old and new text. With --filter it reads grep -nH lines on
standard input and keeps those that some operator applies to."""

import re
import sys

# Ordered list of one-line faults: pattern, replacement
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=-])>(?![>=])", ">="),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-:])-(?![-:>])", "+"),
    (r"~", ""),
]


def outside_brackets(line):
    depth = 0
    mask = []
    for char in line:
        if char == "[":
            depth += 1
        mask.append(depth == 0)
        if char == "]" and depth > 0:
            depth -= 1
    return mask


def mutate(line):
    line = line.strip()
    code = line.split("//")[0]
    mask = outside_brackets(code)
    for pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            if all(mask[match.start():match.end()]):
                return line, line[: match.start()] + replacement + line[match.end():]
    return line, None


def main():
    if sys.argv[1] == "--filter":
        for entry in sys.stdin:
            text = entry.split(":", 2)[2]
            if mutate(text)[1] is not None:
                sys.stdout.write(entry)
        return
    old, new = mutate(sys.argv[1])
    print(f"{old}\t{new}")


if __name__ == "__main__":
    main()
