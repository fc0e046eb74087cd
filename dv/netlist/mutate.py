#!/usr/bin/env python3
# Deliberate bugs in netlist copies
"""Write a copy of a netlist with one deliberate bug, to show that a netlist
check can fail. The product's netlist is never edited.

Usage:
  mutate.py noreset gates.v copy.v instance   drop the reset of one flop
  mutate.py invert netlist.v copy.v port bit  invert one bit of an output
"""
import re
import sys

# Reset flop kinds and the same flop without its reset
PLAIN = {
    "DFF_PN0_": "DFF_P_",
    "DFF_PN1_": "DFF_P_",
    "DFFE_PN0P_": "DFFE_PP_",
    "DFFE_PN1P_": "DFFE_PP_",
}


def drop_reset(lines, instance):
    header = re.compile(r"^(\s*)\\\$_(\S+)(\s+)" + re.escape(instance) + r"(\s)")
    for index, line in enumerate(lines):
        match = header.match(line)
        if not match:
            continue
        kind = match.group(2)
        if kind not in PLAIN:
            sys.exit(f"mutate: {instance} is a {kind}, which has no asynchronous reset")
        lines[index] = line.replace(f"\\$_{kind}", f"\\$_{PLAIN[kind]}", 1)

        # Remove the reset pin and the comma left before it
        end = index + 1
        while not lines[end].strip().startswith(");"):
            end += 1
        pins = [pin for pin in lines[index + 1 : end] if not pin.strip().startswith(".R(")]
        if len(pins) != end - index - 2:
            sys.exit(f"mutate: no reset pin on {instance}")
        pins = [pin.rstrip().rstrip(",") + ",\n" for pin in pins]
        pins[-1] = pins[-1].rstrip().rstrip(",") + "\n"
        lines[index + 1 : end] = pins
        return f"{instance}: {kind} made {PLAIN[kind]}, reset pin removed"
    sys.exit(f"mutate: flop {instance} not found")


def invert_output(lines, port, bit):
    declaration = re.compile(r"^\s*output\s+\[(\d+):0\]\s+" + re.escape(port) + r"\s*;")
    target = re.compile(r"^\s*assign\s+" + re.escape(port) + r"\s*=\s*(.*);\s*$")
    width = None
    for index, line in enumerate(lines):
        match = declaration.match(line)
        if match:
            width = int(match.group(1)) + 1
        match = target.match(line)
        if match and width:
            if not 0 <= int(bit) < width:
                sys.exit(f"mutate: {port} has no bit {bit}")

            # Flip the bit in the same assignment and add no net, so that a Verilator build
            # of the copy differs from that of the netlist in as few files as possible
            lines[index] = f"  assign {port} = ({match.group(1)}) ^ {width}'d{1 << int(bit)};\n"
            return f"{port}[{bit}] inverted"
    sys.exit(f"mutate: no assignment to output {port} found")


def main():
    if len(sys.argv) < 5:
        print(__doc__.strip())
        return 1
    mode, source, copy = sys.argv[1:4]
    with open(source) as netlist:
        lines = netlist.readlines()
    if mode == "noreset":
        change = drop_reset(lines, sys.argv[4])
    elif mode == "invert" and len(sys.argv) > 5:
        change = invert_output(lines, sys.argv[4], sys.argv[5])
    else:
        print(__doc__.strip())
        return 1
    with open(copy, "w") as out:
        out.writelines(lines)
    print(f"mutate: {copy}: {change}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
