#!/usr/bin/env python3
"""Check the layout results of each block and print one table of them."""

import argparse
import re
import sys
from pathlib import Path

SIGNOFF_KEYS = ("routed_nets", "unrouted_nets", "setup_wns_WC", "hold_wns_WC",
                "setup_wns_BC", "hold_wns_BC")
SUMMARY_COLUMNS = 10
DRC_LINE = re.compile(r"^(violation type: .+|\s+srcs:.*|\s+bbox = .+|\s+congestion information:.*|\s*)$")
NUMBER = re.compile(r"^-?[0-9]+(\.[0-9]+)?$")
ROUTER_COUNT = re.compile(r"Number of violations = ([0-9]+)\.")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"no {path}")
    return path.read_text().splitlines()


def read_pairs(path, keys):
    """Lines of a name and one value, every name of keys present once."""
    values = {}
    for number, line in enumerate(read_lines(path), 1):
        words = line.split()
        if len(words) != 2 or words[0] not in keys or not NUMBER.match(words[1]):
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
        if words[0] in values:
            raise ReportError(f"{path}:{number}: {words[0]} given twice")
        values[words[0]] = float(words[1])
    missing = [key for key in keys if key not in values]
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    return values


def read_seconds(path):
    lines = read_lines(path)
    if len(lines) != 1 or not lines[0].isdigit():
        raise ReportError(f"{path}: unparsed line '{' '.join(lines)}'")
    return int(lines[0])


def read_config(path):
    config = {}
    for number, line in enumerate(read_lines(path), 1):
        name, _, value = line.partition(" ")
        if name not in ("block", "list", "parameters", "source") or not value:
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
        config[name] = value
    if len(config) != 4:
        raise ReportError(f"{path} lacks a line")
    return config


def read_source(block_dir, config):
    """Commit of the sources, marked when the work tree held changes to rtl/."""
    if config["source"] != "work tree":
        return config["source"][:10]
    commit = None
    changed = False
    path = block_dir / "syn" / "sources.txt"
    for number, line in enumerate(read_lines(path), 1):
        words = line.split()
        if words and words[0] == "commit" and len(words) == 3:
            commit = words[1][:10]
        elif words and words[0] == "uncommitted":
            changed = True
        else:
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
    if commit is None:
        raise ReportError(f"{path} lacks the commit")
    return commit + ("+changes" if changed else "")


def count_drc(path):
    """Violations of the router's DRC report; an empty report holds none."""
    count = 0
    for number, line in enumerate(read_lines(path), 1):
        if not DRC_LINE.match(line):
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
        if line.startswith("violation type:"):
            count += 1
    return count


def router_count(path):
    """Violations that the router counted after its last iteration."""
    counts = [int(match.group(1)) for line in read_lines(path)
              for match in [ROUTER_COUNT.search(line)] if match]
    if not counts:
        raise ReportError(f"{path} gives no count of violations")
    return counts[-1]


def check_views(results, block):
    """The LEF and the Liberty views of each corner that a parent reads."""
    misses = []
    for name in (f"{block}.lef", f"{block}_WC.lib", f"{block}_BC.lib"):
        path = results / name
        if not path.is_file() or path.stat().st_size == 0:
            misses.append(f"no abstract view {path}")
    return misses


def check_block(build, platform, block, abstract=False):
    block_dir = build / block
    config = read_config(block_dir / "config.txt")
    if config["block"] != block:
        raise ReportError(f"{block_dir / 'config.txt'} names block {config['block']}")

    summary_path = block_dir / "syn" / "summary.tsv"
    summary = read_lines(summary_path)
    if len(summary) != 1 or len(summary[0].split("\t")) != SUMMARY_COLUMNS:
        raise ReportError(f"{summary_path}: unparsed summary")
    columns = summary[0].split("\t")
    if columns[0] != block or not columns[1].isdigit() or not columns[3].isdigit():
        raise ReportError(f"{summary_path}: unparsed line '{summary[0]}'")

    reports = block_dir / "flow" / "reports" / platform / block / "base"
    signoff = read_pairs(reports / "signoff.txt", SIGNOFF_KEYS)
    drc = count_drc(reports / "5_route_drc.rpt")
    route_log = block_dir / "flow" / "logs" / platform / block / "base" / "5_2_route.log"
    if router_count(route_log) != drc:
        raise ReportError(f"{route_log} counts {router_count(route_log)} violations, the report {drc}")
    equivalent = read_pairs(block_dir / "equivalence.txt", ("equivalent",))["equivalent"]
    seconds = sum(read_seconds(block_dir / name) for name in
                  ("syn/seconds", "layout_seconds", "equivalence_seconds"))

    misses = []
    if signoff["routed_nets"] <= 0:
        misses.append("no routed net")
    if signoff["unrouted_nets"] != 0:
        misses.append(f"{signoff['unrouted_nets']:.0f} unrouted nets")
    if drc != 0:
        misses.append(f"{drc} DRC violations")
    for key in SIGNOFF_KEYS[2:]:
        if signoff[key] < 0:
            misses.append(f"{key} {signoff[key]:.1f} ps")
    if equivalent != 1:
        misses.append("not proved equal to the RTL")
    if abstract:
        misses += check_views(block_dir / "flow" / "results" / platform / block / "base", block)

    row = [block, config["parameters"], f"{int(columns[1]):,}", columns[3]]
    row += [f"{signoff[key]:.1f}" for key in SIGNOFF_KEYS[2:]]
    row += [f"{signoff['unrouted_nets']:.0f}", str(drc), "yes" if equivalent == 1 else "no",
            f"{seconds / 60:.1f}", read_source(block_dir, config)]
    return row, misses


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True, help="folder of the block folders")
    parser.add_argument("--platform", required=True)
    parser.add_argument("--table", type=Path, help="also write the table to this file")
    parser.add_argument("--abstract", nargs="*", default=[],
                        help="blocks that a parent places, which must also leave abstract views")
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()

    header = ["block", "configuration", "cells", "macros", "setup_WC", "hold_WC", "setup_BC",
              "hold_BC", "unrouted", "drc", "equivalent", "minutes", "commit"]
    rows = [header]
    failures = []
    for block in args.blocks:
        try:
            row, misses = check_block(args.build, args.platform, block, block in args.abstract)
        except ReportError as error:
            row, misses = [block] + ["-"] * (len(header) - 1), [str(error)]
        rows.append(row)
        failures += [f"pnr: {block}: {miss}" for miss in misses]

    widths = [max(len(row[column]) for row in rows) for column in range(len(header))]
    lines = ["  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip() for row in rows]
    text = "\n".join(lines) + "\n"
    print(text, end="")
    if args.table:
        args.table.write_text(text)
    for failure in failures:
        print(failure)
    if failures:
        sys.exit(1)
    print(f"pnr: {len(args.blocks)} blocks routed, timed and proved equal to the RTL")


if __name__ == "__main__":
    main()
