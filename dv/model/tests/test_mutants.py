import argparse
import importlib.util
import re
import subprocess
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
SCRIPT = ROOT / "scripts" / "mutants.py"

# a count in parentheses directly before the replicated value, as the RTL writes them
COUNT = re.compile(r"\{\s*\([^{};,]*\)\s*\{")


@pytest.fixture()
def mutants():
    spec = importlib.util.spec_from_file_location("mutants_script", SCRIPT)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def every_salt(mutants, text, counts=None):
    return [mutants.mutate(text, salt, counts) for salt in range(len(mutants.OPERATORS))]


@pytest.mark.parametrize("text", [
    "assign received_0 = {{(NOISE_W - SAMPLE_W) {sample[SAMPLE_W-1]}}, sample[SAMPLE_W-1:0]};",
    "tap = {{(IDEAL_W - TAP_W) {taps[i*TAP_W+TAP_W-1]}}, taps[i*TAP_W+:TAP_W]};",
    "{((SLOTS - ROWS) * DEG_W) {fill[0]}}, TABLE",
    "assign wide = {(WIDE_W - 1 - NARROW_W) {narrow[NARROW_W-1]}};",
])
def test_count_minus_never_drawn(mutants, text):
    for name, new in every_salt(mutants, text):
        assert name != "minus-plus", new


def test_count_kept_when_another_operator_is_drawn(mutants):
    text = "assign distance_1 = {{(DIFFERENCE_W - DISTANCE_W) {1'b0}}, distance[BRANCH_1]};"
    results = every_salt(mutants, text)
    assert {name for name, _ in results} == {"zero-one"}
    for _, new in results:
        assert COUNT.findall(new) == COUNT.findall(text)


def test_minus_outside_count_still_drawn(mutants):
    salt = [name for name, _, _ in mutants.OPERATORS].index("minus-plus")
    text = "count <= count + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};"
    name, new = mutants.mutate(text, salt)
    assert name == "minus-plus"
    assert new == "count <= count + {{(COUNT_W - 1) {1'b0}}, push} + {{(COUNT_W - 1) {1'b0}}, pop};"
    assert mutants.mutate("assign gap = last - first;", salt) == ("minus-plus", "assign gap = last + first;")
    assert mutants.mutate("assign spread = {4{high - low}};", salt) == ("minus-plus", "assign spread = {4{high + low}};")
    assert mutants.mutate("assign pair = {high - low, low};", salt) == ("minus-plus", "assign pair = {high + low, low};")


def test_count_over_two_lines(mutants):
    source = "assign wide = {\n  {(WIDE_W - NARROW_W)\n  {narrow[NARROW_W-1]}}, narrow};\n"
    columns = mutants.count_columns(source)
    line = source.splitlines()[1]
    assert mutants.count_columns(line) == {}
    assert set(range(line.index("{") + 1, len(line))) <= columns[1]
    for name, new in every_salt(mutants, line, columns.get(1, set())):
        assert name != "minus-plus", new


def test_no_count_drawn_on_the_rtl(mutants):
    # every line of the RTL with every operator order the draw can start from
    drawn = 0
    for path in sorted((ROOT / "rtl").rglob("*.v")):
        source = path.read_text()
        columns = mutants.count_columns(source)
        for index, text in enumerate(source.splitlines()):
            for name, new in every_salt(mutants, text, columns.get(index, set())):
                if name == "minus-plus":
                    drawn += 1
                    assert COUNT.findall(new) == COUNT.findall(text), f"{path.name}:{index + 1}: {new}"
    assert drawn > 0


def test_draw_skips_counts(mutants, tmp_path, monkeypatch):
    repo = tmp_path / "repo"
    unit = repo / "rtl" / "det"
    unit.mkdir(parents=True)
    source = unit / "mt_det_sample.v"
    source.write_text("module mt_det_sample;\nendmodule\n")
    git = ["git", "-C", str(repo), "-c", "user.name=test", "-c", "user.email=test@localhost"]
    subprocess.run(git[:3] + ["init", "-q"], check=True)
    subprocess.run(git + ["add", "-A"], check=True)
    subprocess.run(git + ["commit", "-q", "-m", "base"], check=True)
    base = subprocess.run(git[:3] + ["rev-parse", "HEAD"], capture_output=True, text=True, check=True).stdout.strip()
    source.write_text(
        "module mt_det_sample;\n"
        "  assign received_0 = {{(NOISE_W - SAMPLE_W) {sample[SAMPLE_W-1]}}, sample[SAMPLE_W-1:0]};\n"
        "  assign received_1 = {{(NOISE_W - SAMPLE_W) {sample_1[SAMPLE_W-1]}}, sample_1[SAMPLE_W-1:0]};\n"
        "  assign wide = {\n"
        "    {(WIDE_W - NARROW_W)\n"
        "    {narrow[NARROW_W-1]}}, narrow};\n"
        "  assign gap = last - first;\n"
        "endmodule\n")
    monkeypatch.setattr(mutants, "ROOT", repo)
    monkeypatch.setattr(mutants, "TABLE", repo / "dv" / "mutants" / "table.tsv")
    args = argparse.Namespace(units="det", since=base, add=20, per_kind=15, work=tmp_path / "work")
    assert mutants.draw(args) == 0
    rows = mutants.read_table()
    assert [(row["line"], row["operator"], row["new"]) for row in rows] == \
        [("7", "minus-plus", "assign gap = last + first;")]
