import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TARGET = 90.0
BLOCKS_PER_UNIT = 10

# Every Verilator build of make test has line and user coverage on, and every
# simulation run by a test writes a coverage file of its own into the data
# folder of its test (dv/cov/bin/cov-sim). Each folder also holds the checksums
# of the RTL taken when the test started (rtl.txt) and, from the simulation
# wrapper, one line per simulation with its exit status and file (runs.txt).


class Job:
    def __init__(self, name, result, data):
        self.name = name
        self.result = result
        self.data_folder = data
        self.problems = []
        self.passed = 0
        self.failed = 0
        self.data = []
        self.simulations = 0


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "cov")
    parser.add_argument("--job", action="append", default=[], metavar="NAME:RESULT:DATA",
                        help="a test run: its name, its result file and its coverage data folder")
    parser.add_argument("--cover-points", type=Path, required=True,
                        help="merged cover points of the top-level tests")
    parser.add_argument("--inputs", default="", help="the test runs in words, for the summary")
    return parser.parse_args()


def read_jobs(args):
    jobs = []
    for spec in args.job:
        name, result, data = spec.split(":")
        job = Job(name, Path(result).resolve(), Path(data).resolve())
        job.passed, job.failed = read_result(job.result)
        if not job.result.exists():
            job.problems.append(f"no result file {shown(job.result)}, the test has not run")
        elif job.passed + job.failed == 0:
            job.problems.append(f"no test results in {shown(job.result)}")
        elif job.failed:
            job.problems.append(f"{job.failed} tests failed")
        check_sources(job)
        check_data(job)
        jobs.append(job)
    return jobs


def shown(path):
    return path.relative_to(ROOT) if path.is_relative_to(ROOT) else path


def read_result(path):
    try:
        fields = path.read_text().split()
        return int(fields[0]), int(fields[1])
    except (OSError, ValueError, IndexError):
        return 0, 0


def check_data(job):
    """Every simulation must leave coverage, else the figures would hide a run that was lost."""
    runs = job.data_folder / "runs.txt"
    lines = runs.read_text().splitlines() if runs.exists() else []
    job.data = []
    lost = 0
    for line in lines:
        _, _, path = line.partition(" ")
        path = Path(path)
        if path.exists() and path.stat().st_size > 0:
            job.data.append(path)
        else:
            lost += 1
    job.simulations = len(lines)
    if not lines:
        job.problems.append(f"no simulation ran under coverage, no {shown(runs)}")
    elif lost:
        job.problems.append(f"{lost} of {len(lines)} simulations wrote no coverage")


def check_sources(job):
    """The data must come from the RTL as it is now, or points of two versions would be merged by line."""
    record = job.data_folder / "rtl.txt"
    if not record.exists():
        job.problems.append(f"no record of the RTL it ran on in {shown(record)}")
        return
    before = read_checksums(record.read_text())
    after = source_hashes()
    changed = sorted(name for name in set(before) | set(after) if before.get(name) != after.get(name))
    if changed:
        job.problems.append(f"ran on other RTL than the current, {changed[0]} differs"
                            + (f" and {len(changed) - 1} more" if len(changed) > 1 else ""))


# coverage data

FIELD = "\x01"
VALUE = "\x02"
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path):
    points = []
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not text or text.startswith("#"):
            continue
        match = POINT_LINE.match(text)
        if not match:
            raise SystemExit(f"coverage: unparsed line {number} of {path}")
        keys = {}
        for field in match.group(1).split(FIELD):
            if field:
                key, _, value = field.partition(VALUE)
                keys[key] = value
        points.append((keys, int(match.group(2))))
    return points


def relative(path):
    candidate = Path(path)
    if candidate.is_absolute():
        try:
            return str(candidate.resolve().relative_to(ROOT))
        except ValueError:
            return path
    return path


def function_span(file, name):
    """Lines of a function or task from its header to its end."""
    try:
        lines = (ROOT / file).read_text().splitlines()
    except OSError:
        return None
    header = re.compile(rf"^\s*(function|task)\b[^;(]*\b{re.escape(name)}\s*[;(]")
    for first, text in enumerate(lines, 1):
        if header.match(text):
            for last in range(first, len(lines) + 1):
                if re.match(r"^\s*end(function|task)\b", lines[last - 1]):
                    return first, last
    return None


def read_exclusions(path):
    """Lines of 'file[:first[-last]|:function] reason'; a reason is required."""
    entries = []
    problems = []
    if not path.exists():
        return entries, [f"no exclusion file {path.relative_to(ROOT)}"]
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        where, _, reason = text.partition(" ")
        file, _, lines = where.partition(":")
        if not reason.strip():
            problems.append(f"exclusion on line {number} has no reason")
            continue
        first, _, last = lines.partition("-")
        if not lines:
            span = None
        elif re.fullmatch(r"\d+(-\d+)?", lines):
            span = (int(first), int(last or first))
        else:
            span = function_span(file, lines)
            if span is None:
                problems.append(f"exclusion {where} names no function or task of {file}")
                continue
        entries.append({"file": file, "span": span, "reason": reason.strip(), "locations": {},
                        "where": where})
    return entries, problems


def span_lines(keys):
    """Source lines of a point: its span where Verilator gives one, else its own line."""
    lines = []
    for part in keys.get("S", "").split(","):
        first, _, last = part.partition("-")
        if first.isdigit():
            lines += range(int(first), int(last or first) + 1)
    return lines or [int(keys.get("l", 0))]


def excluded_by(entries, file, lines):
    """The exclusion that holds every line of a point, if any."""
    for entry in entries:
        if entry["file"] == file and (entry["span"] is None
                                      or all(entry["span"][0] <= line <= entry["span"][1] for line in lines)):
            return entry
    return None


def write_points(path, points):
    with open(path, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for keys, count in points:
            fields = "".join(f"{FIELD}{key}{VALUE}{value}" for key, value in keys)
            handle.write(f"C '{fields}' {count}\n")


def design_points(merged, entries):
    """Line and branch points of the RTL, one per source location over every instance and testbench."""
    design = {}
    user = {}
    for keys, count in merged:
        file = relative(keys.get("f", ""))
        kind = keys.get("t", "")
        if kind == "user":
            location = (file, int(keys.get("l", 0)), keys.get("o", ""))
            user[location] = user.get(location, 0) + count
            continue
        if not file.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        page = re.sub(r"__.*", "", keys.get("page", ""))
        location = (("f", file), ("l", keys.get("l", "")), ("n", keys.get("n", "")), ("t", kind),
                    ("page", page), ("o", keys.get("o", "")), ("S", keys.get("S", "")))
        entry = excluded_by(entries, file, span_lines(keys))
        target = entry["locations"] if entry else design
        target[location] = target.get(location, 0) + count
    for entry in entries:
        entry["points"] = len(entry["locations"])
        entry["hit"] = sum(1 for count in entry["locations"].values() if count)
    return sorted(design.items()), user


def read_info(path):
    """Per file of an lcov trace: hit counts by line, and branches as (line, count)."""
    files = {}
    current = None
    for text in path.read_text().splitlines():
        if text.startswith("SF:"):
            current = files.setdefault(relative(text[3:]), {"lines": {}, "branches": []})
        elif text.startswith("DA:") and current is not None:
            line, count = text[3:].split(",")[:2]
            current["lines"][int(line)] = max(current["lines"].get(int(line), 0), int(count))
        elif text.startswith("BRDA:") and current is not None:
            fields = text[5:].split(",")
            count = 0 if fields[3] == "-" else int(fields[3])
            current["branches"].append((int(fields[0]), count))
    return files


# units

def expand_list(path, seen=None):
    files = []
    for text in (ROOT / path).read_text().splitlines():
        text = text.split("//")[0].strip()
        if not text or text.startswith("+"):
            continue
        if text.startswith("-f "):
            files += expand_list(text[3:].strip())
        else:
            files.append(text)
    return files


def unit_of_files():
    """A file belongs to the smallest unit list that holds it; shared files and headers are common."""
    lists = {path.stem.removeprefix("mt_"): expand_list(path.relative_to(ROOT)) for path in (ROOT / "rtl").glob("*.f")}
    common = set(lists.pop("common", []))
    top = lists.pop("top", [])
    owner = {}
    for unit, files in sorted(lists.items(), key=lambda item: len(item[1]), reverse=True):
        for file in files:
            owner[file] = unit
    for file in top:
        owner.setdefault(file, "top")
    for file in common:
        owner[file] = "common"

    def unit(file):
        if file in owner:
            return owner[file]
        if file.startswith("rtl/include/"):
            return "common"
        return "other"

    return unit


def uncovered_blocks(file, record):
    """Runs of unhit lines with no hit line between them, with the unhit branches they hold."""
    blocks = []
    run = []
    for line in sorted(record["lines"]):
        if record["lines"][line] == 0:
            run.append(line)
        elif run:
            blocks.append(run)
            run = []
    if run:
        blocks.append(run)
    result = []
    for lines in blocks:
        branches = sum(1 for line, count in record["branches"] if count == 0 and lines[0] <= line <= lines[-1])
        result.append({"file": file, "first": lines[0], "last": lines[-1], "lines": len(lines),
                       "branches": branches})
    return result


def plural(count, noun):
    return f"{count} {noun}" + ("" if count == 1 else ("es" if noun.endswith("ch") else "s"))


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(hit, total):
    return f"{percent(hit, total):5.1f}% ({hit}/{total})" if total else "  n/a"


# sources

PROCEDURAL = re.compile(r"^\s*(always\w*|initial|function|task)\b", re.MULTILINE)


def source_hashes():
    import hashlib

    return {str(path.relative_to(ROOT)): hashlib.sha1(path.read_bytes()).hexdigest()
            for path in sorted((ROOT / "rtl").rglob("*")) if path.is_file()}


def read_checksums(text):
    """Lines of sha1sum output, checksum and path."""
    sums = {}
    for line in text.splitlines():
        digest, _, name = line.strip().partition("  ")
        if digest and name:
            sums[name] = digest
    return sums


# test plan cover points

def plan_cover_points():
    """Names in the first column of the cover point table of the verification plan."""
    text = (ROOT / "doc" / "verification.rst").read_text()
    match = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=~^]{3,}\n|\Z)", text, re.MULTILINE | re.DOTALL)
    if not match:
        return []
    names = []
    rows = re.findall(r"^   \* - (.+)$", match.group(1), re.MULTILINE)
    for row in rows[1:]:
        names += ["top." + name.strip().replace(" ", "_") for name in row.split(",")]
    return names


def read_cover_points(path):
    import yaml

    data = yaml.safe_load(path.read_text()) or {}
    return {name: point["bins:_hits"] for name, point in data.items() if "bins:_hits" in point}


# report

def report(args, build, jobs):
    problems = []
    entries, exclusion_problems = read_exclusions(HERE / "exclusions.txt")
    problems += exclusion_problems
    for job in jobs:
        problems += [f"{job.name}: {problem}" for problem in job.problems]

    def stop(reason):
        for problem in problems + [reason]:
            print(f"coverage: FAILED {problem}")
        return 2

    files = [path for job in jobs for path in job.data]
    if not files:
        return stop("no coverage data")
    tool = shutil.which("verilator_coverage")
    if tool is None:
        return stop("no verilator_coverage on PATH")
    merged_dat = build / "merged.dat"
    merged_dat.unlink(missing_ok=True)
    command = [tool, "--write", merged_dat, *files]
    if subprocess.run([str(part) for part in command], cwd=ROOT).returncode != 0 or not merged_dat.exists():
        return stop("verilator_coverage could not merge the data")

    design, user = design_points(read_points(merged_dat), entries)
    rtl_dat = build / "rtl.dat"
    write_points(rtl_dat, design)
    annotated = build / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    info = build / "rtl.info"
    info.unlink(missing_ok=True)
    command = [tool, "--annotate", annotated, "--annotate-min", "1", "--annotate-all", "--annotate-points",
               "--write-info", info, rtl_dat]
    if subprocess.run([str(part) for part in command], cwd=ROOT, stdout=subprocess.DEVNULL).returncode != 0 \
            or not info.exists() or not annotated.is_dir():
        return stop("verilator_coverage could not annotate the RTL")
    records = read_info(info)

    for entry in entries:
        if entry["points"] == 0 and not (entry["span"] is None and entry["file"] not in records):
            problems.append(f"exclusion {entry['where']} matches no coverage point")
        if entry["hit"]:
            problems.append(f"exclusion {entry['where']} holds {entry['hit']} points that were hit")
        if not (ROOT / entry["file"]).exists():
            problems.append(f"exclusion {entry['where']} names no file")

    # Verilator counts lines in procedural code only, so a file of instances and
    # assignments alone has no points; any other file must have some
    whole = {entry["file"] for entry in entries if entry["span"] is None}
    pointless = []
    for path in sorted((ROOT / "rtl").rglob("*.v")):
        name = str(path.relative_to(ROOT))
        if name in records or name in whole:
            continue
        if PROCEDURAL.search(path.read_text(errors="replace")):
            problems.append(f"{name} has procedural code but no coverage point and no exclusion")
        else:
            pointless.append(name)

    unit = unit_of_files()
    units = {}
    for file, record in records.items():
        summary = units.setdefault(unit(file), {"lines": [0, 0], "branches": [0, 0], "blocks": [], "files": []})
        summary["files"].append(file)
        summary["lines"][0] += sum(1 for count in record["lines"].values() if count)
        summary["lines"][1] += len(record["lines"])
        summary["branches"][0] += sum(1 for _, count in record["branches"] if count)
        summary["branches"][1] += len(record["branches"])
        blocks = uncovered_blocks(file, record)
        summary["blocks"] += blocks
        summary["branch_misses"] = summary.get("branch_misses", []) + sorted(
            f"{file}:{line}" for line, count in record["branches"]
            if count == 0 and not any(block["first"] <= line <= block["last"] for block in blocks))
    simulated = [file for file in expand_list("rtl/mt_top.f") if file.endswith(".v")]
    missing = {unit(file) for file in simulated if file not in pointless} - set(units)
    problems += [f"unit {name} has no coverage data" for name in sorted(missing)]
    structural = sorted({unit(file) for file in simulated} - set(units) - missing)

    lines_hit = sum(summary["lines"][0] for summary in units.values())
    lines_total = sum(summary["lines"][1] for summary in units.values())
    branches_hit = sum(summary["branches"][0] for summary in units.values())
    branches_total = sum(summary["branches"][1] for summary in units.values())

    # cover points of the plan, merged over the top-level tests
    plan = plan_cover_points()
    cover_yml = args.cover_points
    measured = read_cover_points(cover_yml) if cover_yml.exists() else {}
    if not plan:
        problems.append("the verification plan has no cover point table")
    if not measured:
        problems.append(f"no cover points from the top-level tests in {cover_yml}")
    bins_missed = []
    bins_total = 0
    for name in plan:
        if name not in measured:
            problems.append(f"cover point {name} of the plan was not sampled")
            continue
        bins_total += len(measured[name])
        bins_missed += [f"{name}.{value}" for value, hits in measured[name].items() if not hits]

    # summary file
    out = []
    out.append("Coverage summary")
    out.append("")
    out.append(f"Line and branch coverage of rtl/ by Verilator, merged over the {len(jobs)} test runs of "
               f"make test that simulate with Verilator ({args.inputs}).")
    out.append("")
    out.append("Units")
    out.append("")
    out.append(f"{'unit':8} {'lines':>22} {'branches':>22}")
    for name in sorted(units):
        summary = units[name]
        out.append(f"{name:8} {figure(*summary['lines']):>22} {figure(*summary['branches']):>22}")
    out.append(f"{'total':8} {figure(lines_hit, lines_total):>22} {figure(branches_hit, branches_total):>22}")
    out.append("")
    out.append("Files")
    out.append("")
    for file in sorted(records):
        record = records[file]
        line_figure = figure(sum(1 for count in record["lines"].values() if count), len(record["lines"]))
        branch_figure = figure(sum(1 for _, count in record["branches"] if count), len(record["branches"]))
        out.append(f"{file:32} {line_figure:>22} {branch_figure:>22}")
    for file in pointless:
        out.append(f"{file:32} no procedural code, so no points")
    out.append("")
    out.append("Testbenches")
    out.append("")
    for job in jobs:
        state = "; ".join(job.problems) if job.problems else "ok"
        out.append(f"{job.name:30} {job.passed:3} passed {job.failed:3} failed {job.simulations:3} simulations  "
                   f"{state}")
    out.append("")
    out.append("Exclusions")
    out.append("")
    for entry in entries:
        source = ""
        if entry["span"] is not None and (ROOT / entry["file"]).exists():
            lines = (ROOT / entry["file"]).read_text(errors="replace").splitlines()
            if entry["span"][0] <= len(lines):
                source = f" [{lines[entry['span'][0] - 1].strip()}]"
        out.append(f"{entry['where']}{source}, {plural(entry['points'], 'point')}: {entry['reason']}")
    if not entries:
        out.append("none")
    out.append("")
    out.append("Plan cover points")
    out.append("")
    for name in plan:
        bins = measured.get(name)
        if bins is None:
            out.append(f"{name}: not sampled")
            continue
        missed = [str(value) for value, hits in bins.items() if not hits]
        hit = len(bins) - len(missed)
        out.append(f"{name}: {hit}/{len(bins)} bins" + (f", never hit: {', '.join(missed)}" if missed else ""))
    others = sorted(set(measured) - set(plan))
    if others:
        out.append(f"sampled outside the plan: {', '.join(others)}")
    out.append("")
    out.append("Checker cover statements")
    out.append("")
    by_checker = {}
    for (file, line, name), count in sorted(user.items()):
        by_checker.setdefault(file, []).append((line, name, count))
    for file, statements in sorted(by_checker.items()):
        missed = [f"{name} (line {line})" for line, name, count in statements if count == 0]
        out.append(f"{file}: {len(statements) - len(missed)}/{len(statements)} hit"
                   + (f", never hit: {', '.join(missed)}" if missed else ""))
    if not by_checker:
        out.append("none")
    out.append("")
    out.append("Largest uncovered blocks by unit (lines, unhit branches)")
    for name in sorted(units):
        out.append("")
        out.append(name)
        blocks = sorted(units[name]["blocks"], key=lambda block: (-block["lines"], -block["branches"],
                                                                 block["file"], block["first"]))
        for block in blocks[:BLOCKS_PER_UNIT]:
            out.append(f"  {block['file']}:{block['first']}-{block['last']}  {plural(block['lines'], 'line')}, "
                       f"{plural(block['branches'], 'branch')}")
        if not blocks:
            out.append("  none")
        misses = units[name].get("branch_misses", [])
        if misses:
            out.append(f"  unhit branches on hit lines: {', '.join(misses[:BLOCKS_PER_UNIT])}"
                       + (f" and {len(misses) - BLOCKS_PER_UNIT} more" if len(misses) > BLOCKS_PER_UNIT else ""))
    out.append("")
    shown = annotated.relative_to(ROOT) if annotated.is_relative_to(ROOT) else annotated
    out.append(f"Annotated sources are in {shown}, where lines under the minimum of one hit are marked with %.")
    summary_file = build / "summary.txt"
    summary_file.write_text("\n".join(out) + "\n")

    for section in ("Units", "Files", "Testbenches", "Exclusions", "Plan cover points", "Checker cover statements",
                    "Largest uncovered blocks by unit (lines, unhit branches)"):
        if section not in out:
            problems.append(f"report section {section} is missing")

    # console
    for problem in problems:
        print(f"coverage: FAILED {problem}")
    for name in sorted(units):
        summary = units[name]
        low = " below 90%" if percent(*summary["lines"]) < TARGET or percent(*summary["branches"]) < TARGET else ""
        print(f"coverage: {name:8} lines {figure(*summary['lines'])}, branches {figure(*summary['branches'])}{low}")
    for name in structural:
        print(f"coverage: {name:8} no line or branch points, instances and assignments only")
    print(f"coverage: plan cover points {len(plan)}, bins {bins_total - len(bins_missed)}/{bins_total} hit"
          + (f", never hit: {', '.join(bins_missed)}" if bins_missed else ""))

    short = []
    if percent(lines_hit, lines_total) < TARGET:
        need = int(-(-TARGET * lines_total // 100)) - lines_hit
        short.append(f"lines {percent(lines_hit, lines_total):.1f}% is {need} lines short of {TARGET:.0f}%")
    if percent(branches_hit, branches_total) < TARGET:
        need = int(-(-TARGET * branches_total // 100)) - branches_hit
        short.append(f"branches {percent(branches_hit, branches_total):.1f}% is {need} branches short of "
                     f"{TARGET:.0f}%")
    known = known_gaps()
    for name in bins_missed:
        if name in known:
            print(f"coverage: KNOWN bin {name} never hit: {known[name]}")
    unknown_missed = [name for name in bins_missed if name not in known]
    if unknown_missed:
        short.append(f"{len(unknown_missed)} bins of the plan's cover points never hit and not listed as known gaps")
    for text in short:
        print(f"coverage: SHORT {text}")
    verdict = "FAILED" if problems else ("short of the target" if short else "meets the target")
    print(f"coverage: total lines {figure(lines_hit, lines_total)}, branches {figure(branches_hit, branches_total)}, "
          f"{verdict}, see {summary_file.relative_to(ROOT) if summary_file.is_relative_to(ROOT) else summary_file}")
    if problems:
        return 2
    return 1 if short else 0


def known_gaps():
    """Cover bins listed with a reason in known_gaps.txt are reported but do not fail the run."""
    path = Path(__file__).resolve().parent / "known_gaps.txt"
    gaps = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                gaps[name] = reason.strip()
    return gaps


def main():
    args = parse_args()
    build = args.build if args.build.is_absolute() else ROOT / args.build
    build = build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    if not args.job:
        print("coverage: FAILED no test runs given")
        return 2
    return report(args, build, read_jobs(args))


if __name__ == "__main__":
    sys.exit(main())
