#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants of dv/mutants/table.tsv.

The rows are deliberate test bugs. Each is applied to a copy of the tracked
tree under build/mutants/, never to the product, and the row's make target
must fail on that copy.
"""

import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
CI_UNITS = ROOT / "dv" / "mutants" / "ci_units.txt"
RESOLVED = ROOT / "dv" / "mutants" / "resolved.txt"
WORK = ROOT / "build" / "mutants"
SEED = "20261220"
FIELDS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test"]

# unit, kind and files of every unit, with the make target that tests it
UNITS = {
    "sbuf": ("control", ["rtl/sbuf/*.v"], "test-sbuf"),
    "ctl": ("control", ["rtl/ctl/mt_reg*.v", "rtl/ctl/mt_sched*.v", "rtl/ctl/mt_out.v"], "test-ctl"),
    "rec": ("control", ["rtl/ctl/mt_rec.v"], "test-rec"),
    "lseq": ("control", ["rtl/dec/mt_lseq*.v"], "test-dec"),
    "det": ("datapath", ["rtl/det/*.v"], "test-det"),
    "cnu": ("datapath", ["rtl/dec/mt_cnu*.v"], "test-dec"),
    "shf": ("datapath", ["rtl/dec/mt_shf*.v"], "test-dec"),
    "synd": ("datapath", ["rtl/dec/mt_synd*.v"], "test-dec"),
    "enc": ("datapath", ["rtl/enc/*.v"], "test-enc"),
}

# fixed operator list, tried in this order from a place set by the row's draw
OPERATORS = [
    ("eq-ne", r" == ", " != "),
    ("ne-eq", r" != ", " == "),
    ("and-or", r" && ", " || "),
    ("or-and", r" \|\| ", " && "),
    ("plus-minus", r" \+ ", " - "),
    ("minus-plus", r" - ", " + "),
    ("lt-le", r" < ", " <= "),
    ("gt-ge", r" > ", " >= "),
    ("ge-gt", r" >= ", " > "),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("not-drop", r"!(?!=)", ""),
    ("invert-drop", r"~(?=[\w(])", ""),
    ("bitand-bitor", r" & ", " | "),
    ("bitor-bitand", r" \| ", " & "),
    ("xor-xnor", r" \^ ", " ~^ "),
]

SKIP = re.compile(r"^\s*(//|`|input|output|inout|wire|reg|integer|genvar|"
                  r"localparam|parameter|module|endmodule|function|endfunction|"
                  r"begin|end\b|else\s*$|\)|\.|generate|endgenerate|case|endcase|default:|for\s*\()")


def candidates(patterns):
    rows = []
    paths = sorted({p for pattern in patterns for p in ROOT.glob(pattern)})
    for path in paths:
        rel = path.relative_to(ROOT).as_posix()
        for number, text in enumerate(path.read_text().splitlines(), 1):
            body = text.split("//")[0]
            if not body.strip() or SKIP.match(text):
                continue
            if any(re.search(op[1], body) for op in OPERATORS):
                rows.append(f"{rel}:{number}")
    return rows


def shuffled(lines):
    source = subprocess.run(["bash", "-c", f"yes {SEED} | head -c 65536"],
                            capture_output=True, check=True).stdout
    seed_file = WORK / "seed"
    WORK.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(source)
    result = subprocess.run(["shuf", f"--random-source={seed_file}"],
                            input="\n".join(lines) + "\n", capture_output=True,
                            text=True, check=True)
    return result.stdout.split()


def mutate(text, salt):
    body = text.split("//")[0]
    for step in range(len(OPERATORS)):
        name, pattern, repl = OPERATORS[(salt + step) % len(OPERATORS)]
        match = re.search(pattern, body)
        if match:
            return name, text[:match.start()] + repl + text[match.end():]
    return None, None


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        values = line.split("\t")
        if values[0] == "id":
            continue
        rows.append(dict(zip(FIELDS, values)))
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    lines = ["# deliberate test bugs, applied one at a time to a copy of the RTL "
             "by scripts/mutants.py",
             "\t".join(FIELDS)]
    for row in rows:
        lines.append("\t".join(str(row[f]) for f in FIELDS))
    TABLE.write_text("\n".join(lines) + "\n")


def draw(args):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    count = {"control": 0, "datapath": 0}
    for r in rows:
        count[r["kind"]] += 1
    units = args.units.split(",")
    for kind in ("control", "datapath"):
        want = args.per_kind - count[kind]
        pool = []
        for unit in units:
            unit_kind, patterns, _ = UNITS[unit]
            if unit_kind == kind:
                pool += [(unit, c) for c in candidates(patterns)]
        order = shuffled([c for _, c in pool])
        unit_of = {c: u for u, c in pool}
        for place in order:
            if want <= 0:
                break
            file, line = place.split(":")
            if (file, line) in taken:
                continue
            text = (ROOT / file).read_text().splitlines()[int(line) - 1]
            name, new = mutate(text, len(rows))
            if name is None:
                continue
            unit = unit_of[place]
            next_id = 1 + max([int(r["id"][1:]) for r in rows] + [0])
            rows.append({"id": f"M{next_id:02d}", "unit": unit, "kind": kind,
                         "file": file, "line": line, "operator": name,
                         "old": text.strip(), "new": new.strip(),
                         "test": UNITS[unit][2]})
            taken.add((file, line))
            want -= 1
    write_table(rows)
    print(f"mutants: {len(rows)} rows in {TABLE.relative_to(ROOT)}")


def run_one(row, jobs):
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    files = subprocess.run(["git", "ls-files"], cwd=ROOT, capture_output=True,
                           text=True, check=True).stdout.split()
    for name in files:
        target = copy / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, target)
    venv = ROOT / "build" / "venv"
    if venv.exists():
        (copy / "build").mkdir(exist_ok=True)
        (copy / "build" / "venv").symlink_to(venv)
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the line may have moved since the draw; a unique copy of it still counts
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "line gone", ""
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    result = subprocess.run(["make", "-j", str(jobs), row["test"]], cwd=copy,
                            capture_output=True, text=True)
    summary = [l for l in result.stdout.splitlines() if re.match(r"^test-\w+: \d+ passed", l)]
    if not summary:
        return row, "no result", result.stdout[-2000:] + result.stderr[-2000:]
    passed, failed = map(int, re.findall(r"(\d+) passed, (\d+) failed", summary[-1])[0])
    if failed > 0:
        return row, "killed", summary[-1]
    return row, "survived", summary[-1]


def run(args):
    rows = read_table()
    if args.ci:
        enabled = {u.strip() for u in CI_UNITS.read_text().split() if u.strip()}
        rows = [r for r in rows if r["unit"] in enabled]
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids.split(",")]
    resolved = {}
    for line in RESOLVED.read_text().splitlines() if RESOLVED.exists() else []:
        if line.strip() and not line.startswith("#"):
            ident, _, how = line.partition(" ")
            resolved[ident] = how
    for row in rows:
        if row["id"] in resolved:
            print(f"{row['id']} {row['unit']} settled without a run: {resolved[row['id']]}")
    rows = [r for r in rows if r["id"] not in resolved]
    if not rows:
        print("mutants: 0 passed, 0 failed")
        return 1
    killed = 0
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(args.parallel) as pool:
        for row, verdict, detail in pool.map(lambda r: run_one(r, args.jobs), rows):
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {verdict}: {detail.strip()}")
            if verdict == "killed":
                killed += 1
            else:
                failed += 1
    print(f"mutants: {killed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw", help="add rows for units not drawn yet")
    d.add_argument("--units", required=True)
    d.add_argument("--per-kind", type=int, default=15)
    r = sub.add_parser("run", help="apply each row to a copy and run its test")
    r.add_argument("--ci", action="store_true", help="only units listed in ci_units.txt")
    r.add_argument("--ids", default="")
    r.add_argument("--parallel", type=int, default=2)
    r.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    sys.exit(draw(args) if args.command == "draw" else run(args))


if __name__ == "__main__":
    main()
