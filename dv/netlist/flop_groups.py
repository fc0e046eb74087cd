#!/usr/bin/env python3
# Flops without reset in a gate netlist
"""Count the flops of a Yosys gate-instance netlist that have no asynchronous
reset, grouped by the RTL register they were mapped from.

Usage: flop_groups.py netlist.v [report.txt]
"""
import collections
import re
import sys

# Yosys internal flop cells, and those among them with an asynchronous reset
FLOP = re.compile(r"^\s*\\\$_(S?DFFC?E?_[A-Z0-9]+_)\s+(\S+)")
ASYNC = re.compile(r"^DFFE?_[PN][PN][01]P?_$")


def register_of(instance):
    # Drop the _reg that Yosys adds to the flop name, which after flattening can land on
    # the generate block of the path instead of the register
    name = re.sub(r"_reg(?=[\[.]|$)", "", instance.lstrip("\\"))
    path, _, leaf = name.rpartition(".")

    # Strip the bit and word indices, and fold generate indices so that every core and
    # slice counts as one group
    leaf = re.sub(r"(\[\d+\])+$", "", leaf)
    path = re.sub(r"\[\d+\]", "[*]", path)
    return f"{path}.{leaf}" if path else leaf


def main():
    if len(sys.argv) < 2:
        print(__doc__.strip())
        return 1
    kinds = collections.Counter()
    groups = collections.Counter()
    synchronous = collections.Counter()
    total = 0
    with open(sys.argv[1]) as netlist:
        for line in netlist:
            match = FLOP.match(line)
            if not match:
                continue
            kind, instance = match.groups()
            total += 1
            kinds[kind] += 1
            if not ASYNC.match(kind):
                groups[register_of(instance)] += 1
                if kind.startswith("SDFF"):
                    synchronous[register_of(instance)] += 1

    if total == 0:
        print("flop_groups: no flop cells found in", sys.argv[1])
        return 1

    # Report the cell kinds, then the register groups by size
    lines = [f"flops: {total}, without asynchronous reset: {sum(groups.values())}", ""]
    lines += [f"{count:8d}  {kind}" for kind, count in sorted(kinds.items())]
    lines += ["", "The sync column counts the flops mapped with a synchronous set or clear.", ""]
    lines.append("   flops      sync  register")
    ordered = sorted(groups.items(), key=lambda item: (-item[1], item[0]))
    lines += [f"{count:8d}  {synchronous[name]:8d}  {name}" for name, count in ordered]
    text = "\n".join(lines) + "\n"
    if len(sys.argv) > 2:
        with open(sys.argv[2], "w") as report:
            report.write(text)
    print(lines[0])
    return 0


if __name__ == "__main__":
    sys.exit(main())
