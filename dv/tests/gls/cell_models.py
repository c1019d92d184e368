#!/usr/bin/env python3
"""Copy the kit's sequential cell models with a clock-to-output delay.

With zero-delay cells a register output and a gated clock change in the same
time step after a clock edge, and the simulator picks their order. The copy
puts a delay on the output buffer of every flip-flop and latch and leaves the
clock gates as they are, so a gated clock edge always comes first. The kit's
files are never changed.
"""

import argparse
import re
import sys

MODULE = re.compile(r"^module\s+(\w+)\s*\(([^)]*)\)")
OUTPUT_BUFFER = re.compile(r"^(\s*)buf \((Q|QN), (int_fwire_\w+)\);\s*$")


def split_modules(lines):
    """Yield (name, ports, first line, last line) for every module."""
    name = None
    for number, line in enumerate(lines):
        match = MODULE.match(line)
        if match:
            if name is not None:
                raise ValueError(f"line {number + 1}: module {match.group(1)} inside {name}")
            name, ports, first = match.group(1), match.group(2), number
        elif line.startswith("endmodule"):
            if name is None:
                raise ValueError(f"line {number + 1}: endmodule outside a module")
            yield name, [port.strip() for port in ports.split(",")], first, number
            name = None
    if name is not None:
        raise ValueError(f"module {name} has no endmodule")


def delay_outputs(lines, delay):
    """Return the new lines and the names of the delayed and the untouched cells."""
    result = list(lines)
    delayed = []
    gates = []
    for name, ports, first, last in split_modules(lines):
        buffers = [number for number in range(first, last) if OUTPUT_BUFFER.match(lines[number])]

        # clock gates keep their zero-delay output
        if "GCLK" in ports:
            if buffers:
                raise ValueError(f"clock gate {name} has an output buffer")
            gates.append(name)
            continue

        if len(buffers) != 1 or not ({"Q", "QN"} & set(ports)):
            raise ValueError(f"{name}: {len(buffers)} output buffers on ports {ports}, expected one")
        match = OUTPUT_BUFFER.match(lines[buffers[0]])
        indent, pin, net = match.groups()
        result[buffers[0]] = f"{indent}buf #({delay}) ({pin}, {net});\n"
        delayed.append(name)
    return result, delayed, gates


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("model", help="the kit's model of the sequential cells")
    parser.add_argument("copy", help="the copy to write")
    parser.add_argument("--delay", required=True, help="clock-to-output delay in the model's time unit")
    args = parser.parse_args()

    if not re.fullmatch(r"[0-9]+(\.[0-9]+)?", args.delay) or float(args.delay) <= 0:
        sys.exit(f"cell_models: the delay must be a positive number, not {args.delay}")
    with open(args.model, encoding="utf-8") as handle:
        lines = handle.readlines()
    try:
        result, delayed, gates = delay_outputs(lines, args.delay)
    except ValueError as error:
        sys.exit(f"cell_models: {args.model}: {error}")
    if not delayed or not gates:
        sys.exit(f"cell_models: {args.model}: {len(delayed)} registers and {len(gates)} clock gates")

    with open(args.copy, "w", encoding="utf-8") as handle:
        handle.writelines(result)
    print(f"cell_models: {len(delayed)} flip-flops and latches with a clock-to-output delay of {args.delay}, "
          f"{len(gates)} clock gates without, in {args.copy}")


if __name__ == "__main__":
    main()
