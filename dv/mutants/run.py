#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its test."""

import argparse
import concurrent.futures
import csv
import shutil
import sys
import time
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import run_tests  # noqa: E402


def find_test(root, name):
    tests, _ = run_tests.collect(root)
    for test in tests:
        if name in (test["name"], test["name"].split("/")[0]):
            test["key"] = "mutant"
            return test
    return None


def attempt(root, workdir, test, timeout):
    # Build, then run: a build error or a wall-clock time-out kills nothing
    workdir.mkdir(parents=True, exist_ok=True)
    (workdir / "obj").mkdir(exist_ok=True)
    if not run_tests.build("mutant", test, root, workdir, timeout):
        return "no build"
    outcome, _, _ = run_tests.run(test, "mutant", root, workdir, timeout)
    return {"pass": "survived", "fail": "killed", "timeout": "timed out"}[outcome]


def mutate(row, root, copy):
    # The line may have moved since the draw, but must still be there exactly once
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    shutil.copytree(root / "rtl", copy / "rtl")
    for entry in root.iterdir():
        if entry.name not in ("rtl", "build", ".git"):
            (copy / entry.name).symlink_to(entry)
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        matches = [i + 1 for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return None
        number = matches[0]
    text = lines[number - 1]
    lines[number - 1] = text.replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return number


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=Path("dv/mutants/mutants.tsv"))
    parser.add_argument("--units", default="", help="units whose rows run")
    parser.add_argument("--ids", default="", help="rows to run, whatever their unit")
    parser.add_argument("--build-dir", type=Path, default=Path("build/mutants"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per build or run")
    args = parser.parse_args()
    root = Path.cwd().resolve()
    workdir = args.build_dir.resolve()

    with open(args.table, newline="") as handle:
        rows = list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE, escapechar="\\"))
    units, ids = set(args.units.split()), set(args.ids.replace(",", " ").split())
    rows = [row for row in rows if row["unit"] in units or row["id"] in ids]
    if not rows:
        print(f"no mutant rows for units '{args.units}' or ids '{args.ids}'")
        return 1

    # Every test must pass unmutated. The baselines run side by side, and the
    # rows of the slowest tests start first.
    names = sorted({row["test"] for row in rows})
    tests = {name: find_test(root, name) for name in names}

    def unmutated(name):
        if tests[name] is None:
            return "missing", 0.0
        begin = time.monotonic()
        outcome = attempt(root, workdir / "baseline" / name.replace("/", "_"), tests[name], args.timeout)
        outcome = "pass" if outcome == "survived" else outcome
        seconds = time.monotonic() - begin
        print(f"baseline {name}: {outcome} in {seconds:.0f} s", flush=True)
        return outcome, seconds

    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        baseline = dict(zip(names, pool.map(unmutated, names)))
    rows.sort(key=lambda row: -baseline[row["test"]][1])

    def one(row):
        name = row["test"]
        if baseline[name][0] != "pass":
            return row, f"test {baseline[name][0]} unmutated", None
        copy = workdir / row["id"]
        number = mutate(row, root, copy / "tree")
        if number is None:
            return row, "line gone", None
        return row, attempt(copy / "tree", copy, tests[name], args.timeout), number

    # A survivor named under the README's known issues is reported, not failed,
    # like a known failing test
    known = run_tests.known_issues(root / "README.md")
    failed = 0
    counts = {}
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        results = sorted(pool.map(one, rows), key=lambda result: result[0]["id"])
    with open(workdir / "report.tsv", "w") as report:
        for row, outcome, number in results:
            excused = outcome == "survived" and (
                row["status"].startswith(("equivalent", "waived")) or row["id"] in known)
            failed += outcome != "killed" and not excused
            counts[outcome] = counts.get(outcome, 0) + 1
            where = f"{row['file']}:{number or row['line']}"
            print(f"{row['id']}  {outcome:12} {row['test']:20} {where} ({row['operator']})"
                  + (f"  [{row['status']}]" if excused else ""))
            if outcome == "killed" and row["id"] in known:
                print(f"{row['id']} is killed but is listed under Known issues: remove it from the list")
            report.write(f"{row['id']}\t{outcome}\t{where}\n")
    print(", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
