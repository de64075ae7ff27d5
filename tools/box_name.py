#!/usr/bin/env python3
"""Name of a black box that synthesis named by its parameters"""

import argparse
import re
import sys

NOTE = re.compile(r"\[SV-071\].*?(\S+) stands for (\S+) #\((.*)\)\s*$")
ARGUMENT = re.compile(r"\.(\w+)\(([^()]*)\)")
LITERAL = re.compile(r"^(\d+)?'s?([bodh])([0-9a-fA-F_]+)$", re.IGNORECASE)
BASES = {"b": 2, "o": 8, "d": 10, "h": 16}


def value(text):
    """A parameter value as a number where it is one, else as written"""
    text = text.strip()
    literal = LITERAL.match(text)
    if literal:
        return int(literal.group(3).replace("_", ""), BASES[literal.group(2).lower()])
    if re.fullmatch(r"-?\d+", text):
        return int(text)
    return text


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--log", required=True, help="log of the synthesis or reference run")
    parser.add_argument("--module", required=True, help="module of the black box")
    parser.add_argument("parameters", nargs="*", help="its parameters, NAME=VALUE")
    args = parser.parse_args()

    wanted = {}
    for parameter in args.parameters:
        name, _, text = parameter.partition("=")
        wanted[name] = value(text)

    # Collect the names of the module's boxes and the values each stands for
    boxes = {}
    with open(args.log) as log:
        for line in log:
            note = NOTE.search(line)
            if note and note.group(2) == args.module:
                boxes[note.group(1)] = {name: value(text) for name, text in ARGUMENT.findall(note.group(3))}
    if not boxes:
        sys.exit(f"box_name: {args.log} names no black box of {args.module} by its parameters")

    # A box fits only with exactly the parameters given
    names = sorted(name for name, given in boxes.items() if given == wanted)
    if len(names) != 1:
        found = "; ".join(f"{name}: {given}" for name, given in sorted(boxes.items()))
        sys.exit(f"box_name: {len(names)} boxes of {args.module} fit {' '.join(args.parameters)} "
                 f"in {args.log} ({found})")
    print(names[0])


if __name__ == "__main__":
    main()
