#!/usr/bin/env python3
"""Line and branch coverage of the RTL in Verilator, with the test plan's cover points."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import threading
import time
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

COVER_MODULE = "dv/tb/hyl_cover.sv"

# The tests ran about 13 times slower than in the simulator at -O0. At -O1 a
# dozen output groups left one piece of tb_top compiling for over ten
# minutes, and the fabric's unit bench in one piece took longer still, so
# every bench is split into more groups.
# The C++ is made in a second step, because Verilator holds its 2 GB of
# tb_top until a build that it runs itself ends.
BUILD = ("verilator --cc --exe --main --quiet --timing --assert -Wno-fatal -Wno-lint -Wno-style "
         "--x-assign unique --x-initial unique --coverage-line --coverage-user "
         "-CFLAGS -{opt} --output-groups {groups} -j {threads} --Mdir {objdir} "
         "--top-module {top} -f {filelist} {extra} {params} "
         "&& MAKEFILES={makefile} make -s -C {objdir} -f V{top}.mk -j {threads}")
# The testbench's own module is one C++ class of some 40 MB, which takes most
# of the build at -O1 and little of the run time, so it is compiled at -O0.
# So are the set-up files (__Slow), which run once and, in a unit bench, hold
# every coverage point in one file that took over half an hour at -O1.
# These files cannot use the precompiled header made at -O1, so they include
# the header itself. Make reads this file through MAKEFILES.
BENCH_MAKEFILE = """\
V{top}_{top}__%.o: CPPFLAGS += -O0
V{top}_{top}__%.o: VK_PCH_I_FAST = -include V{top}__pch.h
V{top}_{top}__%.o: VK_PCH_I_SLOW = -include V{top}__pch.h
%__Slow.o: CPPFLAGS += -O0
%__Slow.o: VK_PCH_I_SLOW = -include V{top}__pch.h
"""
RUN = "{objdir}/V{top} +verilator+seed+{seed} {plusargs} +verilator+coverage+file+{data}"
# Only the RTL and the cover module are reported, so the testbench files get
# no line points. This takes a good part of the C++ out of tb_top.
TESTBENCH_OFF = """\
`verilator_config
coverage_off -file "*dv/tb/tb_*"
coverage_off -file "*dv/tb/hyl_l2_model.sv"
coverage_off -file "*dv/tb/hyl_axi_*"
coverage_off -file "*dv/tb/hyl_commit_mon.sv"
coverage_off -file "*dv/tb/hyl_ref_dpi.sv"
coverage_off -file "*dv/checkers/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*verilated_std.sv"
"""


def read_filelist(root, path, seen=None):
    # RTL files named by a file list, following -f
    seen = seen if seen is not None else []
    for line in (root / path).read_text().splitlines():
        words = line.split("//", 1)[0].split()
        if not words or words[0].startswith("+"):
            continue
        if words[0] == "-f":
            read_filelist(root, words[1], seen)
        elif words[0].endswith(".v") and words[0].startswith("rtl/"):
            seen.append(words[0])
    return seen


def read_exclusions(root, path, problems):
    # "file:line | text of that line | reason", or file:first-last for a range.
    # The text guards against a moved line. Each excluded line maps to its entry.
    exclusions = {}
    if not path.exists():
        problems.append(f"{path} is missing")
        return exclusions
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        where = re.match(r"^(rtl/\S+):(\d+)(?:-(\d+))?$", fields[0])
        if len(fields) != 3 or not where or not fields[1] or not fields[2]:
            problems.append(f"{path.name} line {number} not understood: {line.strip()}")
            continue
        name, first = where.group(1), int(where.group(2))
        last = int(where.group(3) or first)
        source = root / name
        lines = source.read_text().splitlines() if source.exists() else []
        if last < first or last > len(lines) or fields[1] not in lines[first - 1]:
            problems.append(f"{path.name} line {number} is stale: {name}:{first} "
                            f"no longer holds '{fields[1]}'")
            continue
        for row in range(first, last + 1):
            exclusions[(name, row)] = number
    return exclusions


def read_points(path, root):
    # Every point of the coverage data as (fields, hits)
    for text in path.read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", text)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")
                      if "\x02" in item)
        source = Path(fields.get("f", ""))
        source = source if source.is_absolute() else root / source
        try:
            fields["f"] = str(source.resolve().relative_to(root))
        except ValueError:
            pass
        yield fields, int(match.group(2))


def read_info(path, root):
    # Lines as the coverage tool expands them: file -> line -> hits
    lines = defaultdict(dict)
    current = None
    for text in path.read_text().splitlines():
        if text.startswith("SF:"):
            source = Path(text[3:])
            source = source if source.is_absolute() else root / source
            try:
                current = str(source.resolve().relative_to(root))
            except ValueError:
                current = str(source)
        elif text.startswith("DA:") and current:
            row, hits = text[3:].split(",")[:2]
            row, hits = int(row), int(hits)
            lines[current][row] = max(hits, lines[current].get(row, 0))
    return lines


def read_branches(path, root):
    # Branch points of the source, merged over instances and parameter sets:
    # file -> (line, column, kind) -> hits
    branches = defaultdict(dict)
    for fields, hits in read_points(path, root):
        if fields.get("t") != "branch":
            continue
        key = (int(fields.get("l", 0)), int(fields.get("n", 0)), fields.get("o", ""))
        table = branches[fields["f"]]
        table[key] = max(hits, table.get(key, 0))
    return branches


def read_user_points(path, root):
    # Cover statement name -> hits, summed over instances
    points = defaultdict(int)
    for fields, hits in read_points(path, root):
        if fields.get("t") == "user" and fields["f"] == COVER_MODULE:
            points[fields.get("o", "").split(".")[-1]] += hits
    return points


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def available_gib():
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) / 1048576
    return 0.0


def tree_memory(pid):
    # Resident memory of a process and all its descendants, in kiB
    parents, rss = defaultdict(list), {}
    for entry in Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            status = (entry / "status").read_text()
        except OSError:
            continue
        fields = dict(line.split(":", 1) for line in status.splitlines() if ":" in line)
        parents[int(fields.get("PPid", "0"))].append(int(entry.name))
        rss[int(entry.name)] = int(fields.get("VmRSS", "0 kB").split()[0])
    total, stack = 0, [pid]
    while stack:
        current = stack.pop()
        total += rss.get(current, 0)
        stack.extend(parents.get(current, []))
    return total


class MemoryWatch(threading.Thread):
    # Samples the run's whole process tree, so the peak is that of all jobs together
    def __init__(self, period=5.0):
        super().__init__(daemon=True)
        self.period = period
        self.peak = 0
        self.done = threading.Event()

    def run(self):
        while not self.done.is_set():
            self.peak = max(self.peak, tree_memory(os.getpid()))
            self.done.wait(self.period)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, default=Path.cwd())
    parser.add_argument("--build-dir", type=Path, default=Path("build/cov"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--opt", default="O1", choices=["O0", "O1", "O2"],
                        help="C++ optimization of the test benches")
    parser.add_argument("--groups", type=int, default=48,
                        help="output groups of the C++ of each testbench")
    parser.add_argument("--build-timeout", type=int, default=9000)
    parser.add_argument("--top-memory", type=float, default=6.5,
                        help="GiB that must be free per tb_top build before the builds start")
    parser.add_argument("--timeout", type=int, default=2400, help="seconds per run")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--tests", nargs="*", help="run only these tests (for debugging; "
                        "a partial run always fails)")
    parser.add_argument("--no-build", action="store_true",
                        help="run on the binaries already in the build folder")
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the data already in the build folder")
    parser.add_argument("--exclusions", type=Path, default=Path("dv/coverage_exclusions.txt"))
    args = parser.parse_args()
    root = args.root.resolve()
    out = args.build_dir.resolve()
    for folder in ("obj", "logs", "data"):
        (out / folder).mkdir(parents=True, exist_ok=True)
    problems = []
    started = time.monotonic()
    watch = MemoryWatch()
    watch.start()

    # The runner's tests, less its known issues
    tests, listing_problems = run_tests.collect(root)
    problems += listing_problems
    known = run_tests.known_issues(root / "README.md")
    skipped = [t["name"] for t in tests if t["name"] in known or t["name"].split("/")[0] in known]
    tests = [t for t in tests if t["name"] not in skipped]
    if args.tests:
        tests = [t for t in tests if t["name"] in args.tests or
                 t["name"].split("/")[0] in args.tests or
                 "/".join(t["name"].split("/")[:2]) in args.tests]
        problems.append(f"only {len(tests)} chosen tests were run")
    if not (root / COVER_MODULE).exists():
        problems.append(f"{COVER_MODULE} is missing")

    # One build per testbench and design build, named like tb_top_inc
    builds = {}
    for test in tests:
        parts = test["name"].split("/")
        test["build"] = parts[1] if len(parts) > 1 and parts[1] in run_tests.BUILDS else ""
        test["key"] = test["top"] + (f"_{test['build']}" if test["build"] else "")
        test["data"] = out / "data" / (test["name"].replace("/", "_") + ".dat")
        builds.setdefault(test["key"], test)
    top_builds = [key for key in builds if builds[key]["top"] == "tb_top"]
    unit_builds = [key for key in builds if key not in top_builds]
    print(f"coverage: {len(tests)} tests, {len(builds)} builds, {args.jobs} jobs, "
          f"-{args.opt}, output in {out}", flush=True)
    if skipped:
        print(f"coverage: known issues not run: {', '.join(skipped)}", flush=True)

    def build(key, threads):
        test = builds[key]
        log = out / "logs" / f"build_{key}.log"
        if args.no_build:
            ready = (out / "obj" / key / f"V{test['top']}").exists()
            print(f"{'REUSED' if ready else 'NO BIN'} {key}", flush=True)
            return ready
        log.unlink(missing_ok=True)
        begin = time.monotonic()
        top = test["top"] == "tb_top"
        makefile = out / "obj" / f"{key}.mk"
        makefile.write_text(BENCH_MAKEFILE.format(top=test["top"]))
        cmd = BUILD.format(makefile=makefile, opt=args.opt, groups=args.groups, threads=threads,
                           objdir=out / "obj" / key, top=test["top"],
                           filelist=test["filelist"], params=test["params"],
                           extra=f"{control} {COVER_MODULE}" if top else control)
        status = run_tests.shell(cmd, root, log, args.build_timeout)
        minutes = (time.monotonic() - begin) / 60
        word = "BUILT " if status == 0 else "TIMEOUT" if status is None else "BROKEN"
        print(f"{word} {key} in {minutes:.1f} min", flush=True)
        return status == 0

    control = out / "obj" / "testbench_off.vlt"
    control.write_text(TESTBENCH_OFF)

    def run(test):
        log = out / "logs" / f"{test['name'].replace('/', '_')}.log"
        log.unlink(missing_ok=True)
        test["data"].unlink(missing_ok=True)
        cmd = RUN.format(objdir=out / "obj" / test["key"], top=test["top"], seed=test["seed"],
                         plusargs=test["plusargs"], data=test["data"])
        begin = time.monotonic()
        status = run_tests.shell(cmd, root, log, args.timeout)
        seconds = time.monotonic() - begin
        text = log.read_text(errors="replace").splitlines()
        passed = status == 0 and text.count("TEST PASSED") == 1 and test["data"].exists()
        outcome = "timeout" if status is None else "pass" if passed else "fail"
        print(f"{outcome.upper():7} {test['name']} in {seconds:.0f} s", flush=True)
        return outcome, seconds

    # Run times of the last run put the longest tests first
    durations_file = out / "durations.txt"
    durations = {}
    if durations_file.exists():
        for line in durations_file.read_text().splitlines():
            name, _, seconds = line.rpartition(" ")
            durations[name] = float(seconds)

    if args.report_only:
        problems.append("report only: no build or test was run")
        built, outcomes = dict.fromkeys(builds, True), {}
    else:
        # The two tb_top builds start first, sharing the jobs, once the
        # machine has room for both. The units, which need little memory, are
        # built and run beside them.
        def run_all(chosen):
            chosen = sorted(chosen, key=lambda t: -durations.get(t["name"], 1e9))
            with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
                return dict(zip((t["name"] for t in chosen), pool.map(run, chosen)))

        need, waited = args.top_memory * len(top_builds), time.monotonic()
        room = args.no_build or not top_builds or available_gib() >= need
        while not room and time.monotonic() - waited < args.build_timeout:
            print(f"coverage: {available_gib():.1f} GiB available, waiting for {need:.0f}",
                  flush=True)
            time.sleep(60)
            room = available_gib() >= need
        if not room:
            problems.append(f"{need:.0f} GiB never came free for the tb_top builds")
        threads = max(1, args.jobs // max(1, len(top_builds)))
        with concurrent.futures.ThreadPoolExecutor(max(1, len(top_builds))) as top_pool:
            top_built = top_pool.map(lambda k: room and build(k, threads), top_builds)
            with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
                built = dict(zip(unit_builds, pool.map(lambda k: build(k, 1), unit_builds)))
            results = run_all(t for t in tests if t["key"] in unit_builds and built[t["key"]])
            built.update(zip(top_builds, top_built))
        print(f"coverage: builds took {(time.monotonic() - started) / 60:.1f} min "
              "with the unit tests", flush=True)
        results.update(run_all(t for t in tests if t["key"] in top_builds and built[t["key"]]))
        outcomes = {name: result[0] for name, result in results.items()}
        durations.update({name: result[1] for name, result in results.items()})
        durations_file.write_text("".join(f"{name} {seconds:.0f}\n"
                                          for name, seconds in sorted(durations.items())))
    for key in builds:
        if not built[key]:
            problems.append(f"build {key} failed, see {out}/logs/build_{key}.log")
    for test in tests:
        if not built[test["key"]]:
            problems.append(f"{test['name']} was not run, its build failed")
        elif outcomes.get(test["name"], "pass") != "pass":
            problems.append(f"{test['name']} {outcomes[test['name']]}ed, its coverage is lost")

    # Merge, annotate and summarize with the coverage tool
    data = [t["data"] for t in tests if t["data"].exists()]
    stale = sorted(set((out / "data").glob("*.dat")) - set(data))
    if stale:
        problems.append(f"{len(stale)} data files in {out / 'data'} belong to no test of "
                        "this run and were left out")
    merged = out / "merged.dat"
    info = out / "merged.info"
    for path in (merged, info):
        path.unlink(missing_ok=True)
    if not data:
        problems.append("no coverage data was written")
    else:
        steps = [
            ["verilator_coverage", "--write", str(merged)] + [str(p) for p in data],
            ["verilator_coverage", "--write-info", str(info), str(merged)],
            ["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1",
             str(merged)],
        ]
        for step in steps:
            result = subprocess.run(step, cwd=root, capture_output=True, text=True)
            if result.returncode != 0:
                problems.append(f"{' '.join(step[:2])} failed: {result.stderr.strip()[-400:]}")
                break

    # Per-file table, exclusions applied
    exclusions = read_exclusions(root, (root / args.exclusions), problems)
    rtl_files = read_filelist(root, "rtl/hyl_llc.f")
    if not rtl_files:
        problems.append("rtl/hyl_llc.f names no RTL file")
    lines = read_info(info, root) if info.exists() else {}
    branches = read_branches(merged, root) if merged.exists() else {}
    if info.exists() and not any(name in lines for name in rtl_files):
        problems.append(f"{info} holds no RTL file")
    # A file the builds never read has no points for a different reason, and
    # so has one that no build with data read
    read = {path.parent.name: path.read_text(errors="replace")
            for path in (out / "obj").glob("*/V*__ver.d")}
    with_data = {t["key"] for t in tests if t["data"].exists()}
    for name in rtl_files:
        if not any(name in text for text in read.values()):
            problems.append(f"{name} was not in any build, the file list changed after it")
        elif not any(name in read.get(key, "") for key in with_data):
            problems.append(f"{name} has no data, no build that read it finished a test")

    # Included RTL with points of its own, such as the SRAM macro table
    rtl_files += sorted(name for name in set(lines) | set(branches)
                        if name.startswith("rtl/") and name not in rtl_files)

    used = set()
    totals = [0, 0, 0, 0, 0]
    below, empty = [], []
    print(f"\n{'RTL file':40} {'lines':>18} {'branches':>18} {'excluded':>8}")
    for name in rtl_files:
        line_hits = lines.get(name, {})
        branch_hits = branches.get(name, {})
        kept_lines = [hits for row, hits in line_hits.items() if (name, row) not in exclusions]
        kept_branches = [hits for key, hits in branch_hits.items()
                         if (name, key[0]) not in exclusions]
        excluded = len(line_hits) + len(branch_hits) - len(kept_lines) - len(kept_branches)
        used.update(key for key in exclusions if key[0] == name and (
            key[1] in line_hits or any(point[0] == key[1] for point in branch_hits)))
        row = [sum(1 for hits in kept_lines if hits), len(kept_lines),
               sum(1 for hits in kept_branches if hits), len(kept_branches), excluded]
        totals = [a + b for a, b in zip(totals, row)]
        if not row[1] and not row[3]:
            print(f"{name:40} {'no coverage points':>37} {excluded:8}")
            empty.append(name)
            continue
        print(f"{name:40} {row[0]:5}/{row[1]:<5} {percent(row[0], row[1])} "
              f"{row[2]:5}/{row[3]:<5} {percent(row[2], row[3])} {excluded:8}")
        for kind, hit, total in (("lines", row[0], row[1]), ("branches", row[2], row[3])):
            if total and 100 * hit < args.target * total:
                below.append(f"{name} {kind} {100.0 * hit / total:.1f}%")
    print(f"{'total':40} {totals[0]:5}/{totals[1]:<5} {percent(totals[0], totals[1])} "
          f"{totals[2]:5}/{totals[3]:<5} {percent(totals[2], totals[3])} {totals[4]:8}")
    if empty:
        print(f"files with no coverage points: {', '.join(empty)}")
    for number in sorted(set(exclusions.values()) - {exclusions[key] for key in used}):
        problems.append(f"{args.exclusions.name} line {number} matches no coverage point")
    for item in below:
        problems.append(f"below {args.target:g}%: {item}")
    for kind, hit, total in (("line", totals[0], totals[1]), ("branch", totals[2], totals[3])):
        if not total:
            problems.append(f"no {kind} coverage points in the RTL")
        elif 100 * hit < args.target * total:
            problems.append(f"total {kind} coverage {100.0 * hit / total:.1f}% is below "
                            f"{args.target:g}%")

    # Cover points, per build
    if (root / COVER_MODULE).exists():
        expected = re.findall(r"^\s*(c_\w+)\s*:", (root / COVER_MODULE).read_text(), re.M)
        if not expected:
            problems.append(f"{COVER_MODULE} holds no cover point")
        per_build = {build: defaultdict(int) for build in run_tests.BUILDS}
        found = set()
        for test in tests:
            if test["build"] and test["data"].exists():
                for point, hits in read_user_points(test["data"], root).items():
                    per_build[test["build"]][point] += hits
                    found.add(point)
        print(f"\n{'cover point':32} " + " ".join(f"{b:>9}" for b in per_build))
        missed = []
        for point in expected:
            counts = [per_build[b].get(point, 0) for b in per_build]
            print(f"{point:32} " + " ".join(f"{c:9}" for c in counts))
            if data and point not in found:
                problems.append(f"cover point {point} is missing from the coverage data")
            elif not sum(counts):
                missed.append(point)
        print(f"{len(expected) - len(missed)} of {len(expected)} cover points hit")
        if missed:
            problems.append(f"cover points never hit: {', '.join(missed)}")

    watch.done.set()
    watch.join()
    print(f"\nannotated sources: {out}/annotated")
    print(f"coverage: {(time.monotonic() - started) / 60:.1f} min, peak memory of all jobs "
          f"{watch.peak / 1048576:.1f} GiB")
    for problem in problems:
        print(f"FAIL   {problem}")
    print("coverage: " + ("FAILED" if problems else "PASSED"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
