#!/usr/bin/env python3
"""Check the layout results of each block and print one table of them."""

import argparse
import json
import re
import sys
from pathlib import Path

SIGNOFF_KEYS = ("routed_nets", "unrouted_nets", "setup_wns_WC", "hold_wns_WC",
                "setup_wns_BC", "hold_wns_BC", "clock_gates")
CORNERS = ("WC", "BC")
GATING_CHECKS = ("setup", "hold")
GATING_KEYS = tuple(f"gating_{check}_{corner}" for corner in CORNERS for check in GATING_CHECKS)
GATING_COUNT_KEYS = tuple(f"gating_{check}_checked_{corner}" for corner in CORNERS
                          for check in GATING_CHECKS)
POWER_STATES = ("open", "closed")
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


def read_pairs(path, keys, optional=()):
    """Lines of a name and one value, every name of keys present once and
    those of optional at most once."""
    values = {}
    for number, line in enumerate(read_lines(path), 1):
        words = line.split()
        if len(words) != 2 or words[0] not in keys + optional or not NUMBER.match(words[1]):
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
        if words[0] in values:
            raise ReportError(f"{path}:{number}: {words[0]} given twice")
        values[words[0]] = float(words[1])
    missing = [key for key in keys if key not in values]
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    return values


def read_power(path):
    """Total power of a power report in JSON, in microwatts."""
    if not path.is_file():
        raise ReportError(f"no {path}")
    try:
        total = json.loads(path.read_text())["Total"]["total"]
    except (ValueError, KeyError, TypeError) as error:
        raise ReportError(f"{path}: unparsed power report ({error})") from error
    if not isinstance(total, (int, float)) or total <= 0:
        raise ReportError(f"{path}: total power '{total}' is not a positive number")
    return total * 1e6


def check_gating(signoff, reports, gated):
    """Enable checks of the clock gates at both corners and, for a unit that
    names its enable port, the idle power with the gate open and closed."""
    misses = []
    gates = int(signoff["clock_gates"])
    if gated and gates == 0:
        misses.append("no clock gate")
    if gates == 0:
        stray = [key for key in GATING_KEYS + GATING_COUNT_KEYS if key in signoff]
        if stray:
            misses.append(f"gating figures without a clock gate: {', '.join(stray)}")
        return None, misses

    figures = {}
    for corner in CORNERS:
        for check in GATING_CHECKS:
            checked = signoff.get(f"gating_{check}_checked_{corner}")
            slack = signoff.get(f"gating_{check}_{corner}")
            if checked is None:
                misses.append(f"no count of clock gates with a {check} check at {corner}")
            elif checked != gates:
                misses.append(f"{gates - checked:.0f} of {gates} clock gates without a {check} check at {corner}")
            if slack is None:
                misses.append(f"no {check} slack of a clock gate's enable at {corner}")
            elif slack < 0:
                misses.append(f"gating_{check}_{corner} {slack:.1f} ps")
            figures[f"{check}_{corner}"] = "-" if slack is None else f"{slack:.1f}"

    power = {}
    if gated:
        for state in POWER_STATES:
            try:
                power[state] = read_power(reports / f"idle_power_{state}.json")
            except ReportError as error:
                misses.append(str(error))
        if len(power) == len(POWER_STATES) and power["closed"] >= power["open"]:
            misses.append(f"idle power with the gate closed ({power['closed']:.2f} uW) is not below "
                          f"that with it open ({power['open']:.2f} uW)")
    row = [str(gates)] + [figures[f"{check}_{corner}"] for corner in CORNERS for check in GATING_CHECKS]
    row += [f"{power[state]:.2f}" if state in power else "-" for state in POWER_STATES]
    return row, misses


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


def check_block(build, platform, block, abstract=False, gated=False):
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
    signoff = read_pairs(reports / "signoff.txt", SIGNOFF_KEYS, GATING_KEYS + GATING_COUNT_KEYS)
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
    for key in SIGNOFF_KEYS[2:6]:
        if signoff[key] < 0:
            misses.append(f"{key} {signoff[key]:.1f} ps")
    if equivalent != 1:
        misses.append("not proved equal to the RTL")
    if abstract:
        misses += check_views(block_dir / "flow" / "results" / platform / block / "base", block)
    gating_row, gating_misses = check_gating(signoff, reports, gated)
    misses += gating_misses

    row = [block, config["parameters"], f"{int(columns[1]):,}", columns[3]]
    row += [f"{signoff[key]:.1f}" for key in SIGNOFF_KEYS[2:6]]
    row += [f"{signoff['unrouted_nets']:.0f}", str(drc), "yes" if equivalent == 1 else "no",
            f"{seconds / 60:.1f}", read_source(block_dir, config)]
    if gating_row is not None:
        gating_row = [block] + gating_row
    return row, gating_row, misses


def format_table(rows):
    widths = [max(len(row[column]) for row in rows) for column in range(len(rows[0]))]
    lines = ["  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip() for row in rows]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True, help="folder of the block folders")
    parser.add_argument("--platform", required=True)
    parser.add_argument("--table", type=Path, help="also write the tables to this file")
    parser.add_argument("--abstract", nargs="*", default=[],
                        help="blocks that a parent places, which must also leave abstract views")
    parser.add_argument("--gated", nargs="*", default=[],
                        help="blocks with a clock gate, which must also leave its checks and idle power")
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()

    header = ["block", "configuration", "cells", "macros", "setup_WC", "hold_WC", "setup_BC",
              "hold_BC", "unrouted", "drc", "equivalent", "minutes", "commit"]
    gating_header = ["block", "clock_gates", "gate_setup_WC", "gate_hold_WC", "gate_setup_BC",
                     "gate_hold_BC", "idle_open_uW", "idle_closed_uW"]
    rows = [header]
    gating_rows = [gating_header]
    failures = []
    for block in args.blocks:
        gated = block in args.gated
        try:
            row, gating_row, misses = check_block(args.build, args.platform, block,
                                                  block in args.abstract, gated)
        except ReportError as error:
            row, misses = [block] + ["-"] * (len(header) - 1), [str(error)]
            gating_row = [block] + ["-"] * (len(gating_header) - 1) if gated else None
        rows.append(row)
        if gating_row is not None:
            gating_rows.append(gating_row)
        failures += [f"pnr: {block}: {miss}" for miss in misses]

    text = format_table(rows)
    if len(gating_rows) > 1:
        text += "\n" + format_table(gating_rows)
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
