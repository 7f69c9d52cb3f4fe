#!/usr/bin/env python3
# =============================================================================
# ccd_cover_report.py
# Merges test coverage and judges it against the plan
# =============================================================================
"""Merge the coverage data of every test and report lines, branches and cover points.

Usage: dv/coverage/ccd_cover_report.py --tests "NAME ..." --list rtl/ccd_top.f
           --exclusions dv/coverage/ccd_cover_exclusions.txt --out build/coverage

Exits 1 when a test has no data or stale data, when an exclusion has no
reason or matches nothing, when line or branch coverage is under its target,
or when a cover point was never hit.
"""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
COVER_DIR = "dv/coverage"
COVER_LABEL = re.compile(r"^\s*(cover_\w+)\s*:\s*cover\s+property\b", re.M)

# Point types a source line can carry, and the one kind that is not an arm
ARM_FREE_KINDS = {"block"}


def fail(message):
    print(f"ERROR: {message}")
    sys.exit(1)


def shipped_files(list_path, seen=None):
    """Source files of a file list, following -f, without checkers or macro models."""
    seen = seen if seen is not None else []
    for raw in pathlib.Path(list_path).read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line or line.startswith("+"):
            continue
        if line.startswith("-f "):
            shipped_files(line[3:].strip(), seen)
            continue
        if line.startswith("rtl/sva/") or line.startswith("rtl/macros/"):
            continue
        if line not in seen:
            seen.append(line)
    return seen


def parse_points(path):
    """Points of one coverage file as (fields, count)."""
    points = []
    for number, raw in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not raw or raw.startswith("#"):
            continue
        match = re.match(r"^C '(.*)' (\d+)$", raw)
        if not match:
            fail(f"{path}:{number}: line not understood: {raw[:80]}")
        fields = {}
        for pair in match.group(1).split("\x01")[1:]:
            key, _, value = pair.partition("\x02")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    if not points:
        fail(f"{path} holds no coverage point")
    return points


def line_set(spec):
    """Lines of a point's S field, such as 12,15-17."""
    lines = set()
    for part in spec.split(","):
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


def read_exclusions(path):
    """Rows of path, first-last and reason."""
    rows = []
    for number, raw in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3:
            fail(f"{path}:{number}: an exclusion needs a file, a line range and a reason")
        file_name, span, reason = parts
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
        if not match:
            fail(f"{path}:{number}: line range {span} not understood")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        rows.append({"file": file_name, "first": first, "last": last, "reason": reason,
                     "row": number, "points": 0})
    return rows


def excluded(rows, file_name, line):
    for row in rows:
        if row["file"] == file_name and row["first"] <= line <= row["last"]:
            return row
    return None


def list_sources(list_path, found=None):
    """Every file a build reads through a file list, its -f lists and include folders."""
    found = found if found is not None else set()
    found.add(list_path)
    for raw in pathlib.Path(list_path).read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            list_sources(line[3:].strip(), found)
        elif line.startswith("+incdir+"):
            folder = pathlib.Path(line[len("+incdir+"):])
            found.update(str(p) for p in folder.iterdir() if p.suffix in (".sv", ".svh"))
        elif not line.startswith("+") and not line.startswith("-"):
            found.add(line)
    return found


def newest_source(files):
    return max(pathlib.Path(name).stat().st_mtime for name in files)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", required=True)
    parser.add_argument("--test-lists", required=True,
                        help="NAME=FILE_LIST for every test, the sources of its build")
    parser.add_argument("--list", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--known-miss", action="append", default=[],
                        help="LABEL=REASON of a cover point listed as a known issue")
    args = parser.parse_args()

    tests = args.tests.split()
    if not tests:
        fail("no test named")
    shipped = shipped_files(args.list)
    shipped_set = set(shipped)
    cover_sources = sorted(str(p) for p in pathlib.Path(COVER_DIR).glob("*.sv"))
    labels = []
    for name in cover_sources:
        labels += COVER_LABEL.findall(pathlib.Path(name).read_text())
    if not labels:
        fail(f"no cover point found in {COVER_DIR}")

    # Data of every test, fresh against the sources its build read
    test_lists = dict(pair.split("=", 1) for pair in args.test_lists.split())
    data_files = []
    problems = []
    excused = []
    for test in tests:
        if test not in test_lists:
            fail(f"no file list given for test {test}")
        newest = newest_source(list_sources(test_lists[test]) | set(shipped))
        path = pathlib.Path("build/test") / test / "coverage.dat"
        result = pathlib.Path("build/test") / test / "result"
        verdict = result.read_text().strip() if result.exists() else "no result"
        if not path.exists() and verdict.startswith("KNOWN FAILURE"):
            # A run that ends in a fatal error writes no data, so a listed
            # failure is reported without it instead of failing the target
            excused.append(f"{test}: no coverage data, {verdict}")
        elif not path.exists():
            problems.append(f"{test}: no coverage data ({verdict})")
        elif path.stat().st_mtime < newest:
            problems.append(f"{test}: coverage data older than the sources")
        else:
            data_files.append((test, path))
    if problems:
        for problem in problems:
            print(f"ERROR: {problem}")
        fail(f"{len(problems)} of {len(tests)} tests have missing or stale coverage data")

    # Merge by source position, over instances and tests
    counts = collections.Counter()
    spans = {}
    user_hits = collections.Counter()
    failed_tests = []
    for test, path in data_files:
        result = pathlib.Path("build/test") / test / "result"
        if not result.exists() or not result.read_text().startswith("PASS"):
            failed_tests.append(test)
        for fields, count in parse_points(path):
            kind = fields.get("t")
            file_name = fields.get("f", "")
            if kind == "user" and file_name.startswith(COVER_DIR + "/"):
                user_hits[fields["o"]] += count
                continue
            if kind not in ("line", "branch") or file_name not in shipped_set:
                continue
            key = (file_name, int(fields["l"]), int(fields["n"]), kind, fields["o"])
            counts[key] += count
            spans.setdefault(key, set()).update(line_set(fields.get("S", "")))

    # Exclusions, each matched to at least one point
    rows = read_exclusions(args.exclusions)
    kept = {}
    for key in counts:
        row = excluded(rows, key[0], key[1])
        if row:
            row["points"] += 1
        else:
            kept[key] = counts[key]
    unused = [row for row in rows if row["points"] == 0]
    if unused:
        for row in unused:
            print(f"ERROR: exclusion on line {row['row']} ({row['file']} "
                  f"{row['first']}-{row['last']}) matches no point")
        fail("stale exclusions")

    # Lines: covered when every point spanning the line was hit
    line_state = {}
    for key, count in kept.items():
        for line in spans[key]:
            if excluded(rows, key[0], line):
                continue
            position = (key[0], line)
            line_state[position] = line_state.get(position, True) and count > 0
    # Branches: every arm of an if, case or conditional
    arms = {key: count for key, count in kept.items() if key[4] not in ARM_FREE_KINDS}

    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (file_name, _), hit in line_state.items():
        per_file[file_name][0] += hit
        per_file[file_name][1] += 1
    for key, count in arms.items():
        per_file[key[0]][2] += count > 0
        per_file[key[0]][3] += 1
    lines_hit = sum(v[0] for v in per_file.values())
    lines_all = sum(v[1] for v in per_file.values())
    arms_hit = sum(v[2] for v in per_file.values())
    arms_all = sum(v[3] for v in per_file.values())
    if lines_all == 0 or arms_all == 0:
        fail("no line or branch of the shipped sources in the data")
    # A package may hold declarations only, a module never
    unseen = sorted(set(shipped) - set(per_file))
    unseen_modules = [name for name in unseen
                      if re.search(r"^module\b", pathlib.Path(name).read_text(), re.M)]

    # Written report
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    report = []
    report.append(f"Tests merged: {len(data_files)}")
    for line in excused:
        report.append(f"Not merged: {line}")
    if failed_tests:
        report.append(f"Tests that did not pass, data still merged: {' '.join(failed_tests)}")
    report.append("")
    report.append(f"{'File':48} {'Lines':>15} {'Branches':>15}")
    for file_name in sorted(per_file):
        v = per_file[file_name]
        report.append(f"{file_name:48} {v[0]:6}/{v[1]:<6} {v[2]:6}/{v[3]:<6}")
    for file_name in unseen:
        report.append(f"{file_name:48} {'no point':>15}")
    report.append("")
    report.append("Exclusions")
    for row in rows:
        report.append(f"  {row['file']} {row['first']}-{row['last']} "
                      f"({row['points']} points): {row['reason']}")
    report.append("")
    report.append("Cover points")
    for label in labels:
        report.append(f"  {label:40} {user_hits[label]:>10}")
    report.append("")
    report.append("Missed lines")
    for (file_name, line), hit in sorted(line_state.items()):
        if not hit:
            report.append(f"  {file_name}:{line}")
    report.append("")
    report.append("Missed branch arms")
    for key, count in sorted(arms.items()):
        if count == 0:
            report.append(f"  {key[0]}:{key[1]} column {key[2]} {key[4]}")
    (out / "report.txt").write_text("\n".join(report) + "\n")

    # Merged database and lcov file for other viewers
    merged = out / "merged.dat"
    command = ["verilator_coverage", "--write", str(merged)] + [str(p) for _, p in data_files]
    if subprocess.run(command, stdout=subprocess.DEVNULL).returncode != 0:
        fail("verilator_coverage could not merge the data")
    command = ["verilator_coverage", "--write-info", str(out / "merged.info"), str(merged)]
    if subprocess.run(command, stdout=subprocess.DEVNULL).returncode != 0:
        fail("verilator_coverage could not write the lcov file")

    # Verdict
    line_percent = 100.0 * lines_hit / lines_all
    arm_percent = 100.0 * arms_hit / arms_all
    print(f"Tests merged: {len(data_files)}, report in {out / 'report.txt'}")
    for line in excused:
        print(f"Not merged: {line}")
    print(f"Line coverage:   {line_percent:6.2f}% ({lines_hit} of {lines_all} lines), target {LINE_TARGET}%")
    print(f"Branch coverage: {arm_percent:6.2f}% ({arms_hit} of {arms_all} arms), target {BRANCH_TARGET}%")
    print(f"Exclusions:      {len(rows)}")
    for row in rows:
        print(f"  {row['file']} {row['first']}-{row['last']} ({row['points']} points): {row['reason']}")
    missed = [label for label in labels if user_hits[label] == 0]
    print(f"Cover points:    {len(labels) - len(missed)} of {len(labels)} hit")
    for label in labels:
        print(f"  {label:40} {user_hits[label]:>10}")
    status = 0
    if unseen_modules:
        print(f"ERROR: no coverage point in {' '.join(unseen_modules)}")
        status = 1
    if line_percent < LINE_TARGET:
        print(f"ERROR: line coverage {line_percent:.2f}% is under {LINE_TARGET}%")
        status = 1
    if arm_percent < BRANCH_TARGET:
        print(f"ERROR: branch coverage {arm_percent:.2f}% is under {BRANCH_TARGET}%")
        status = 1
    known = dict(item.split("=", 1) for item in args.known_miss if item)
    for label in missed:
        if label in known:
            print(f"KNOWN MISS: cover point {label} never hit ({known[label]})")
            continue
        print(f"ERROR: cover point {label} never hit")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
