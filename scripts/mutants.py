#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants of dv/mutants/table.tsv.

The rows are deliberate test bugs. Each is applied to a copy of the tracked
tree, never to the product. A row names the one test that kills it, as
suite:test:seed, and passes only when that test fails on the copy by an
assertion, a mismatch or the testbench's cycle watchdog. A build error or a
wall-clock time-out is no kill.
"""

import argparse
import bisect
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
CI_UNITS = ROOT / "dv" / "mutants" / "ci_units.txt"
RESOLVED = ROOT / "dv" / "mutants" / "resolved.txt"
SEED = "20261220"
FIELDS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test"]
SURVEY_SEEDS = ("1", "2")
SUITE_ORDER = ("top", "dec", "det", "ctl", "sbuf", "enc", "rec", "oec", "reg", "lms", "sched")

# C++ optimization of the mutant builds, empty for the simulator's own choice
OPTIMIZE = os.environ.get("MUTANT_OPT", "")

# a moved line is looked for this many lines either side of the stored one
NEAR = 60

# unit, kind and files of every unit, with the test suite that holds its tests
UNITS = {
    "sbuf": ("control", ["rtl/sbuf/*.v"], "sbuf"),
    "ctl": ("control", ["rtl/ctl/mt_reg*.v", "rtl/ctl/mt_sched*.v", "rtl/ctl/mt_out*.v"], "ctl"),
    "rec": ("control", ["rtl/ctl/mt_rec.v"], "rec"),
    "lseq": ("control", ["rtl/dec/mt_lseq*.v"], "dec"),
    "det": ("datapath", ["rtl/det/*.v"], "det"),
    "cnu": ("datapath", ["rtl/dec/mt_cnu*.v"], "dec"),
    "shf": ("datapath", ["rtl/dec/mt_shf*.v"], "dec"),
    "synd": ("datapath", ["rtl/dec/mt_synd*.v"], "dec"),
    "enc": ("datapath", ["rtl/enc/*.v"], "enc"),
    "oec": ("control", ["rtl/ctl/mt_oec*.v"], "oec"),
    "lms": ("datapath", ["rtl/ctl/mt_lms*.v"], "lms"),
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

# Operators never applied inside the count of a replication {N{...}}. A larger
# count only widens a sign or zero extension that the assignment truncates
# back, so such a row is equivalent by construction and tests nothing.
OUTSIDE_COUNTS = {"minus-plus"}

SKIP = re.compile(r"^\s*(//|`|input|output|inout|wire|reg|integer|genvar|"
                  r"localparam|parameter|module|endmodule|function|endfunction|"
                  r"begin|end\b|else\s*$|\)|\.|generate|endgenerate|case|endcase|default:|for\s*\()")

# a checker's message in a simulator log, but not the stop that follows it
CHECKER = re.compile(r"^.*%(Error|Fatal)\b(?!.*Verilog \$(stop|finish)).*$", re.MULTILINE)

# cocotb's failure when the simulator stops under a test
SIM_STOPPED = "SimFailure"


# test suites

class Suite:
    """How one runner runs one test with one seed, and where it leaves the outcome."""

    def __init__(self, command, results, logs, binary, names):
        self.command = command
        self.results = results
        self.logs = logs
        self.binary = binary
        self.names = names


def cocotb_names(module):
    text = module.read_text()
    return re.findall(r"@cocotb\.test\([^)]*\)\s*\nasync def (\w+)\(", text)


def top_names(module):
    return re.findall(r"@pyuvm\.test\(\)\nclass (\w+)\(", module.read_text())


def suite(name, copy, build, test, seed):
    """Command, environment, results file, logs and binary of a run of one test (or all, test None)."""
    python = sys.executable
    unit = copy / "dv" / "tests" / "unit"
    env = {}
    if name == "ctl":
        if test:
            env["CTL_TESTCASE"] = test
        return Suite(([python, unit / "ctl" / "run_ctl.py", build / "sim", build / "test.result", seed], env),
                     build / "sim" / f"results_seed{seed}.xml",
                     [build / "sim" / f"test_seed{seed}.log"], build / "sim" / "tb_mt_ctl",
                     cocotb_names(unit / "ctl" / "test_mt_ctl.py"))
    if name in ("dec", "det"):
        env[f"{name.upper()}_BUILD"] = str(build)
        env["RANDOM_SEED"] = seed
        top = "mt_dec" if name == "dec" else "tb_mt_det"
        return Suite(([python, unit / name / "run.py"] + ([test] if test else []), env),
                     build / "results.xml", [], build / "sim" / top,
                     cocotb_names(unit / name / f"test_mt_{name}.py"))
    if name in ("enc", "rec", "oec", "reg", "lms"):
        return Suite(([python, unit / name / f"run_{name}.py", "--build-dir", build, "--seeds", seed,
                       "--result", build / "unit.result"] + (["--testcase", test] if test else []), env),
                     build / f"seed{seed}" / "results.xml", [build / f"seed{seed}" / "sim.log"],
                     build / "sim" / f"mt_{name}",
                     [test for module in sorted((unit / name).glob(f"test_mt_{name}*.py"))
                      for test in cocotb_names(module)])
    if name == "sbuf":
        return Suite(([python, unit / "sbuf" / "run.py", "--build", build, "--seeds", seed,
                       "--result", build / "cocotb.result"] + (["--testcase", test] if test else []), env),
                     build / f"results_seed{seed}.xml", [build / f"test_seed{seed}.log"],
                     build / "sim" / "mt_sbuf", cocotb_names(unit / "sbuf" / "test_mt_sbuf.py"))
    if name == "sched":
        return Suite(([python, unit / "sched" / "run.py", "--build", build, "--seeds", seed,
                       "--result", build / "cocotb.result"] + (["--testcase", test] if test else []), env),
                     build / f"results_seed{seed}.xml", [build / f"test_seed{seed}.log"],
                     build / "sim" / "mt_sched", cocotb_names(unit / "sched" / "test_mt_sched.py"))
    if name == "top":
        top = copy / "dv" / "tests" / "top"
        tests = [test] if test else top_names(top / "test_top.py")
        return Suite(([python, top / "run.py", "--build-dir", build, "--seed", seed, "--jobs", "2",
                       "--tests", ",".join(tests), "--result", build / "top.result"], env),
                     build / "run" / test / "results.xml" if test else None,
                     [build / "run" / test / "sim.log"] if test else [], build / "obj" / "mt_top", tests)
    raise SystemExit(f"mutants: no test suite {name}")


def parse_test(text):
    parts = text.split(":")
    if len(parts) != 3 or not all(parts) or not parts[2].isdigit():
        return None
    return parts


def read_cases(path):
    """Outcome of every test case of a results file: name to (failure type or None, message, seconds)."""
    cases = {}
    if path is None or not path.exists():
        return cases
    try:
        root = ElementTree.parse(path).getroot()
    except ElementTree.ParseError:
        return cases
    for case in root.iter("testcase"):
        problem = case.find("failure")
        if problem is None:
            problem = case.find("error")
        message = ""
        kind = None
        if problem is not None:
            kind = problem.get("type") or problem.tag
            message = (problem.get("message") or problem.text or problem.tag).strip().splitlines()[0]
        cases[case.get("name")] = (kind, message, float(case.get("time") or 0))
    return cases


def checker_message(paths):
    for path in paths:
        if path.exists():
            match = CHECKER.search(path.read_text(errors="replace"))
            if match:
                return match.group(0).strip()[:300]
    return None


def run_logged(command, env, log, cwd, timeout):
    """Runs a command in a process group of its own; None when it ran past the time-out."""
    environment = dict(os.environ)
    environment.update({key: str(value) for key, value in env.items()})
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL"):
        environment.pop(name, None)
    if OPTIMIZE:
        # the simulator's own make takes these as if given on its command line
        environment["MAKEFLAGS"] = " ".join(f"{name}={OPTIMIZE}" for name in ("OPT_FAST", "OPT_SLOW", "OPT_GLOBAL"))
    # A process group, not a session: where the kernel shares the processor out
    # by session, each row in a session of its own would take as much of it as
    # the whole of the rest of make test.
    with open(log, "w") as handle:
        process = subprocess.Popen([str(part) for part in command], cwd=cwd, env=environment, stdout=handle,
                                   stderr=subprocess.STDOUT, process_group=0)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


# table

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


def set_test(ident, test):
    """Rewrites the test column of one row in place, on the table as it is now."""
    lines = TABLE.read_text().splitlines(keepends=True)
    hits = [i for i, line in enumerate(lines) if line.split("\t")[0] == ident]
    if len(hits) != 1:
        raise SystemExit(f"mutants: row {ident} found {len(hits)} times in {TABLE.relative_to(ROOT)}")
    values = lines[hits[0]].rstrip("\n").split("\t")
    if len(values) != len(FIELDS):
        raise SystemExit(f"mutants: row {ident} has {len(values)} columns")
    values[FIELDS.index("test")] = test
    lines[hits[0]] = "\t".join(values) + "\n"
    TABLE.write_text("".join(lines))


def read_resolved():
    resolved = {}
    for line in RESOLVED.read_text().splitlines() if RESOLVED.exists() else []:
        if line.strip() and not line.startswith("#"):
            ident, _, how = line.partition(" ")
            resolved[ident] = how
    return resolved


# drawing

def changed_lines(since):
    """Line numbers of every line added or changed in rtl/ since a commit, by file."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", "rtl"], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    changed = {}
    file = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            file = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and file:
            start, _, length = re.match(r"@@ -\S+ \+(\d+)(,(\d+))? @@", text).groups()
            count = 1 if length is None else int(length)
            changed.setdefault(file, set()).update(range(int(start), int(start) + count))
    return changed


def blank_comments(source):
    """The source with comments and strings turned into spaces, every offset kept."""
    def spaces(match):
        return re.sub(r"[^\n]", " ", match.group(0))
    return re.sub(r'//[^\n]*|/\*.*?\*/|"(\\.|[^"\\\n])*"', spaces, source, flags=re.DOTALL)


def replication_counts(source):
    """Offsets of every character inside the count of a replication {N{...}} of a source text."""
    text = blank_comments(source)
    inside = set()
    for start in (m.start() for m in re.finditer(r"\{", text)):
        depth = 0
        for position in range(start + 1, len(text)):
            char = text[position]
            if char in "([":
                depth += 1
            elif char in ")]":
                depth -= 1
                if depth < 0:
                    break
            elif depth == 0 and char in ",};":
                break
            elif depth == 0 and char == "{":
                # a concatenation that opens on a nested one has no count
                if text[start + 1:position].strip():
                    inside.update(range(start + 1, position))
                break
    return inside


def count_columns(source):
    """Columns inside replication counts, for each line of a source text by its index."""
    columns = {}
    line_starts = [0] + [m.end() for m in re.finditer(r"\n", source)]
    for offset in replication_counts(source):
        index = bisect.bisect_right(line_starts, offset) - 1
        columns.setdefault(index, set()).add(offset - line_starts[index])
    return columns


def operator_match(operator, body, counts):
    """First place of an operator on a line body, outside replication counts where the operator asks."""
    name, pattern, _ = operator
    for match in re.finditer(pattern, body):
        if name not in OUTSIDE_COUNTS or not counts.intersection(range(match.start(), match.end())):
            return match
    return None


def candidates(patterns, changed=None):
    rows = []
    paths = sorted({p for pattern in patterns for p in ROOT.glob(pattern)})
    for path in paths:
        rel = path.relative_to(ROOT).as_posix()
        source = path.read_text()
        columns = count_columns(source)
        for number, text in enumerate(source.splitlines(), 1):
            body = text.split("//")[0]
            if not body.strip() or SKIP.match(text):
                continue
            if changed is not None and number not in changed.get(rel, ()):
                continue
            counts = columns.get(number - 1, set())
            if any(operator_match(op, body, counts) for op in OPERATORS):
                rows.append(f"{rel}:{number}")
    return rows


def shuffled(lines, work):
    source = subprocess.run(["bash", "-c", f"yes {SEED} | head -c 65536"],
                            capture_output=True, check=True).stdout
    seed_file = work / "seed"
    work.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(source)
    result = subprocess.run(["shuf", f"--random-source={seed_file}"],
                            input="\n".join(lines) + "\n", capture_output=True,
                            text=True, check=True)
    return result.stdout.split()


def mutate(text, salt, counts=None):
    """Operator and mutated text of a line; counts holds its columns inside replication counts,
    found on the line alone when not given."""
    body = text.split("//")[0]
    if counts is None:
        counts = count_columns(text).get(0, set())
    for step in range(len(OPERATORS)):
        operator = OPERATORS[(salt + step) % len(OPERATORS)]
        match = operator_match(operator, body, counts)
        if match:
            return operator[0], text[:match.start()] + operator[2] + text[match.end():]
    return None, None


def draw(args):
    """Adds rows at the end of the table; their test is found by a survey."""
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    count = {"control": 0, "datapath": 0}
    for r in rows:
        count[r["kind"]] += 1
    units = args.units.split(",")
    changed = changed_lines(args.since) if args.since else None
    added = []
    for kind in ("control", "datapath"):
        # a draw on changed lines adds its own count, half of it in control logic
        want = (args.add + (kind == "control")) // 2 if args.since else args.per_kind - count[kind]
        pool = []
        for unit in units:
            unit_kind, patterns, _ = UNITS[unit]
            if unit_kind == kind:
                pool += [(unit, c) for c in candidates(patterns, changed)]
        order = shuffled([c for _, c in pool], args.work)
        unit_of = {c: u for u, c in pool}
        for place in order:
            if want <= 0:
                break
            file, line = place.split(":")
            if (file, line) in taken:
                continue
            source = (ROOT / file).read_text()
            text = source.splitlines()[int(line) - 1]
            counts = count_columns(source).get(int(line) - 1, set())
            name, new = mutate(text, len(rows) + len(added), counts)
            if name is None:
                continue
            unit = unit_of[place]
            next_id = 1 + max([int(r["id"][1:]) for r in rows + added] + [0])
            added.append({"id": f"M{next_id:02d}", "unit": unit, "kind": kind,
                          "file": file, "line": line, "operator": name,
                          "old": text.strip(), "new": new.strip(), "test": "-"})
            taken.add((file, line))
            want -= 1
    if not TABLE.exists():
        TABLE.parent.mkdir(parents=True, exist_ok=True)
        TABLE.write_text("# deliberate test bugs, applied one at a time to a copy of the RTL "
                         "by scripts/mutants.py\n" + "\t".join(FIELDS) + "\n")
    with open(TABLE, "a") as handle:
        for row in added:
            handle.write("\t".join(str(row[f]) for f in FIELDS) + "\n")
    print(f"mutants: {len(added)} rows added to {TABLE.relative_to(ROOT)}, survey them for their tests")
    return 0


# applying a row

def locate(lines, row):
    """Index of the row's old text: at the stored line, else the nearest copy close to it, else its only copy."""
    old = row["old"]
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and lines[index].strip() == old:
        return index, None
    matches = [i for i, text in enumerate(lines) if text.strip() == old]
    near = sorted((abs(i - index), i) for i in matches if abs(i - index) <= NEAR)
    if near and (len(near) == 1 or near[0][0] != near[1][0]):
        return near[0][1], f"moved to line {near[0][1] + 1}"
    if len(matches) == 1:
        return matches[0], f"moved to line {matches[0] + 1}"
    if matches:
        return None, f"old text found {len(matches)} times, none close to line {row['line']}"
    return None, "line gone"


def make_copy(row, work, rev=""):
    """A copy of the tree, or of a commit, with the row applied; the copy, or None and the reason."""
    copy = work / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    if rev:
        archive = subprocess.run(["git", "archive", rev], cwd=ROOT, capture_output=True, check=True).stdout
        subprocess.run(["tar", "-x", "-C", copy], input=archive, check=True)
    else:
        # tracked files and new ones not yet added, as make test sees them
        files = subprocess.run(["git", "ls-files", "-z", "--cached", "--others", "--exclude-standard"], cwd=ROOT,
                               capture_output=True, text=True, check=True).stdout.split("\0")
        for name in files:
            if not name or not (ROOT / name).is_file():
                continue
            target = copy / name
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(ROOT / name, target)
    path = copy / row["file"]
    if not path.exists():
        return None, f"no file {row['file']}"
    lines = path.read_text().splitlines(keepends=True)
    index, note = locate(lines, row)
    if index is None:
        return None, note
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return copy, note


def run_test(copy, name, test, seed, build, timeout, since=None):
    """Runs one test of a suite on the copy; its verdict and what was seen.

    The testbench must have been built since the copy was made, so a build
    left from another copy never stands in for this one.
    """
    build.mkdir(parents=True, exist_ok=True)
    spec = suite(name, copy, build, test, seed)
    if test not in spec.names:
        return "no such test", f"{name} has no test {test}", 0.0
    command, env = spec.command
    start = time.time()
    status = run_logged(command, env, build / "runner.log", copy, timeout)
    seconds = time.time() - start
    if status is None:
        return "timed out", f"ran past {timeout} s of wall-clock time", seconds
    if not spec.binary.exists() or spec.binary.stat().st_mtime < (since or start):
        return "no build", f"the testbench did not build, see {build / 'runner.log'}", seconds
    # A test that fails by an assertion of its own, a mismatch or its cycle
    # watchdog kills the row. When the simulator stops under the test, a
    # checker's assertion message must say why.
    logs = spec.logs + [build / "runner.log"]
    cases = read_cases(spec.results)
    checker = checker_message(logs)
    if test in cases:
        kind, message, _ = cases[test]
        if kind is None and not checker:
            return "survived", f"{test} passed", seconds
        if kind is None or kind == SIM_STOPPED:
            if checker:
                return "killed", f"checker: {checker}", seconds
            return "no result", f"the simulator stopped with no assertion message: {message}", seconds
        return "killed", f"{kind}: {message}", seconds
    if checker:
        return "killed", f"checker: {checker}", seconds
    return "no result", f"{test} left no result, see {build / 'runner.log'}", seconds


def run_one(row, work, timeout, keep=False):
    parsed = parse_test(row["test"])
    if parsed is None:
        return row, "no test named", f"test column {row['test']!r} is not suite:test:seed", 0.0
    name, test, seed = parsed
    copy, note = make_copy(row, work)
    if copy is None:
        return row, "not applied", note, 0.0
    verdict, detail, seconds = run_test(copy, name, test, seed, copy / "build" / "mutant", timeout)
    if note:
        detail = f"{detail} ({note})"
    if verdict == "killed" and not keep:
        shutil.rmtree(copy, ignore_errors=True)
    return row, verdict, detail, seconds


def selected_rows(args):
    rows = read_table()
    if args.ci:
        enabled = {u.strip() for u in CI_UNITS.read_text().split() if u.strip()}
        rows = [r for r in rows if r["unit"] in enabled]
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids.split(",")]
    return rows


def run(args):
    rows = selected_rows(args)
    resolved = read_resolved()
    for row in rows:
        if row["id"] in resolved:
            print(f"{row['id']} {row['unit']} settled without a run: {resolved[row['id']]}")
    rows = [r for r in rows if r["id"] not in resolved]
    if not rows:
        print("mutants: 0 passed, 0 failed")
        return 1
    # the suites with the longest builds start first
    rows.sort(key=lambda r: SUITE_ORDER.index(r["test"].split(":")[0]) if r["test"].split(":")[0] in SUITE_ORDER
              else -1)
    killed = 0
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(args.parallel) as pool:
        for row, verdict, detail, seconds in pool.map(lambda r: run_one(r, args.work, args.timeout, args.keep), rows):
            print(f"{row['id']} {row['unit']} {row['test']} {verdict} in {seconds:.0f} s: {detail}", flush=True)
            if verdict == "killed":
                killed += 1
            else:
                failed += 1
    print(f"mutants: {killed} passed, {failed} failed")
    return 1 if failed else 0


# survey: every test of the unit's suite, to find the tests that kill a row

def survey_one(row, args):
    suite_name = args.suite or UNITS[row["unit"]][2]
    copy, note = make_copy(row, args.work, args.rev)
    if copy is None:
        return row, [], note
    outcomes = []
    seeds = args.seeds.split()
    names = suite(suite_name, copy, copy / "build", None, seeds[0]).names
    if args.tests:
        # in the order given, for instance the quickest first
        names = [n for n in args.tests.split(",") if n in names]
    # one build serves every test of the row
    since = time.time()
    build = copy / "build" / "survey"
    for seed in seeds:
        for test in names:
            verdict, detail, seconds = run_test(copy, suite_name, test, seed, build, args.timeout, since)
            outcomes.append((f"{suite_name}:{test}:{seed}", verdict, detail, seconds))
            if verdict == "no build" or (args.first_kill and verdict == "killed"):
                break
        else:
            continue
        break
    shutil.rmtree(copy, ignore_errors=True)
    return row, outcomes, note


def survey(args):
    rows = selected_rows(args)
    resolved = read_resolved()
    rows = [r for r in rows if r["id"] not in resolved]
    report = args.work / "survey.tsv"
    args.work.mkdir(parents=True, exist_ok=True)
    with open(report, "a") as handle, concurrent.futures.ThreadPoolExecutor(args.parallel) as pool:
        for row, outcomes, note in pool.map(lambda r: survey_one(r, args), rows):
            if not outcomes:
                print(f"{row['id']} not applied: {note}", flush=True)
                continue
            for test, verdict, detail, seconds in outcomes:
                handle.write(f"{row['id']}\t{test}\t{verdict}\t{seconds:.0f}\t{detail}\n")
                handle.flush()
                print(f"{row['id']} {test} {verdict} in {seconds:.0f} s: {detail}", flush=True)
            kills = sorted((seconds, test) for test, verdict, _, seconds in outcomes if verdict == "killed")
            if kills:
                print(f"{row['id']} fastest kill: {kills[0][1]} in {kills[0][0]:.0f} s", flush=True)
                if args.write:
                    set_test(row["id"], kills[0][1])
            else:
                print(f"{row['id']} no test of the suite kills it", flush=True)
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=pathlib.Path, default=ROOT / "build" / "mutants",
                        help="folder of the copies")
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw", help="add rows for units not drawn yet")
    d.add_argument("--units", required=True)
    d.add_argument("--per-kind", type=int, default=15)
    d.add_argument("--since", default="", help="draw only on lines of rtl/ changed since this commit")
    d.add_argument("--add", type=int, default=6, help="rows to add with --since, half in control logic")
    r = sub.add_parser("run", help="apply each row to a copy and run its one test")
    r.add_argument("--keep", action="store_true", help="keep the copies of killed rows too")
    s = sub.add_parser("survey", help="apply each row to a copy and run every test of its unit alone")
    for p in (r, s):
        p.add_argument("--ci", action="store_true", help="only units listed in ci_units.txt")
        p.add_argument("--ids", default="")
        p.add_argument("--parallel", type=int, default=2)
        p.add_argument("--timeout", type=int, default=1200, help="wall-clock seconds a test may take")
    s.add_argument("--suite", default="", help="another suite than the unit's own, such as top")
    s.add_argument("--tests", default="", help="only these tests of the suite")
    s.add_argument("--seeds", default=" ".join(SURVEY_SEEDS))
    s.add_argument("--write", action="store_true", help="name the fastest killing test in the table")
    s.add_argument("--rev", default="", help="a commit to copy instead of the work tree")
    s.add_argument("--first-kill", action="store_true", help="stop at the first test that kills the row")
    args = parser.parse_args()
    args.work = args.work.resolve()
    sys.exit({"draw": draw, "run": run, "survey": survey}[args.command](args))


if __name__ == "__main__":
    main()
