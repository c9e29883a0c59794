#!/usr/bin/env python3
"""Write a copy of the synthesized netlist with one planted fault of dv/gate/faults.tsv."""

import argparse
import re
import sys

CELL = re.compile(r"^  (\w+) (\\\S+ |\w+) \(\n(.*?)\n  \);", re.MULTILINE | re.DOTALL)
PIN = re.compile(r"\.(\w+)\(([^()]*)\)")


def read_row(table, name):
    with open(table) as handle:
        lines = [line.rstrip("\n") for line in handle if not line.startswith("#")]
    header = lines[0].split("\t")
    for line in lines[1:]:
        row = dict(zip(header, line.split("\t")))
        if row["name"] == name:
            return row
    sys.exit(f"{table}: no fault named {name}")


def module_span(text, name):
    starts = [match.start() for match in re.finditer(rf"^module \\?{re.escape(name)}[$( ]", text, re.MULTILINE)]
    if len(starts) != 1:
        sys.exit(f"module {name} found {len(starts)} times in the netlist")
    end = text.find("\nendmodule", starts[0])
    return starts[0], end


def find_cells(body, test):
    return [match for match in CELL.finditer(body) if test(match)]


def pins(cell):
    return [(name, net.strip()) for name, net in PIN.findall(cell.group(3))]


def pin_net(cell, pin):
    nets = [net for name, net in pins(cell) if name == pin]
    if len(nets) != 1:
        sys.exit(f"cell {cell.group(2).strip()} has no single pin {pin}")
    return nets[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("table")
    parser.add_argument("name")
    parser.add_argument("netlist")
    parser.add_argument("output")
    args = parser.parse_args()

    row = read_row(args.table, args.name)
    with open(args.netlist) as handle:
        text = handle.read()
    start, end = module_span(text, row["module"])
    body = text[start:end]

    instance = row["instance"]
    cells = find_cells(body, lambda match: match.group(2).strip().lstrip("\\") == instance)
    if len(cells) != 1:
        sys.exit(f"instance {instance} found {len(cells)} times in module {row['module']}")
    cell = cells[0]

    edit = row["edit"].split()

    # a pin of the instance tied to a constant
    if edit[0] == "tie" and len(edit) == 3:
        pin, value = edit[1], edit[2]
        old = cell.group(0)
        new, count = re.subn(rf"\.{pin}\([^()]*\)", f".{pin}({value})", old)
        if count != 1:
            sys.exit(f"instance {instance} has no pin {pin}")
        position = cell.start()
        print(f"{args.name}: {instance} pin {pin} from {pin_net(cell, pin)} to {value}")

    # the driver of a pin of the instance given another cell type
    elif edit[0] == "swap" and len(edit) == 4:
        pin, old_type, new_type = edit[1:]
        net = pin_net(cell, pin)
        drivers = find_cells(body, lambda match: ("Y", net) in pins(match))
        if len(drivers) != 1:
            sys.exit(f"net {net} on {instance}.{pin} has {len(drivers)} drivers on a Y pin")
        driver = drivers[0]
        if driver.group(1) != old_type:
            sys.exit(f"{driver.group(2).strip()} driving {instance}.{pin} is {driver.group(1)}, not {old_type}")
        old = driver.group(0)
        new = "  " + new_type + old[len("  " + old_type):]
        position = driver.start()
        print(f"{args.name}: {driver.group(2).strip()} driving {instance}.{pin} ({net}) from {old_type} to {new_type}")

    else:
        sys.exit(f"unknown edit: {row['edit']}")

    body = body[:position] + new + body[position + len(old):]
    with open(args.output, "w") as handle:
        handle.write(text[:start] + body + text[end:])


if __name__ == "__main__":
    main()
