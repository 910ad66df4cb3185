#!/usr/bin/env python3
"""Build and run the unit and top-level tests in parallel."""

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

BUILDS = {"inc": "1", "noninc": "0"}
LOG_LIMIT = 64 << 20


def template(name):
    value = os.environ.get(name)
    if value is None:
        sys.exit(f"run_tests: {name} is not set (run through make)")
    return value


def known_issues(readme):
    # Names in backquotes under the "Known issues" heading
    if not readme.exists():
        return set()
    names, level = set(), 0
    for line in readme.read_text().splitlines():
        heading = re.match(r"^(#+)\s+(.*)", line)
        if heading:
            if level and len(heading.group(1)) <= level:
                break
            if heading.group(2).strip().lower() == "known issues":
                level = len(heading.group(1))
            continue
        if level:
            names.update(re.findall(r"`([^`\s]+)`", line))
    return names


def collect(root, listing=None, logdir=None):
    # A list other than the suite's, such as the regression's, brings no unit tests
    tests, problems = [], []
    units = sorted((root / "dv/unit").glob("*/")) if listing is None else []
    listing = listing or root / "dv/tests/tests.list"
    for unit in units:
        tests.append({
            "name": f"tb_{unit.name}",
            "filelist": f"dv/unit/{unit.name}/{unit.name}.f",
            "top": f"tb_{unit.name}",
            "params": "",
            "seed": "1",
            "plusargs": "+seed=1",
        })
        # A unit's copy.py writes a faulty copy of its RTL, a file list and the
        # message that the testbench must fail with on that copy
        if logdir and (unit / "copy.py").exists():
            copy_dir = logdir / "copy" / unit.name
            tests.append({**tests[-1], "name": f"tb_{unit.name}/copy",
                          "filelist": str(copy_dir / f"{unit.name}.f"),
                          "copy": f"dv/unit/{unit.name}/copy.py", "copy_dir": copy_dir})
    if not listing.exists():
        problems.append(f"{listing} is missing")
        return tests, problems
    for number, line in enumerate(listing.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) < 3 or words[1] not in BUILDS or not words[2].isdigit():
            problems.append(f"{listing.name} line {number} not understood: {line.strip()}")
            continue
        name, build, seed = words[:3]
        tests.append({
            "name": f"{name}/{build}",
            "filelist": "dv/tb/tb.f",
            "top": "tb_top",
            "params": f"-GINCLUSIVE={BUILDS[build]}",
            "seed": seed,
            "plusargs": " ".join([f"+test={name}", f"+seed={seed}"] + words[3:]),
        })
    # A test listed with several seeds in one build is named by its seed too
    counts = {}
    for test in tests:
        counts[test["name"]] = counts.get(test["name"], 0) + 1
    for test in tests:
        if counts[test["name"]] > 1:
            test["name"] += f"/{test['seed']}"
    return tests, problems


def command(kind, test, objdir):
    plusargs = test["plusargs"].split()
    random_init = ""
    # A Verilator random-reset plusarg stands for a random initial state in any simulator
    if "+verilator+rand+reset+2" in plusargs:
        plusargs.remove("+verilator+rand+reset+2")
        random_init = template("SIM_RANDOM_INIT")
    text = template(kind).format(
        filelist=test["filelist"], top=test["top"], params=test["params"],
        seed=test["seed"], objdir=objdir, plusargs=" ".join(plusargs))
    return f"{text} {random_init.format(seed=test['seed'])}".strip()


def shell(cmd, cwd, log, timeout):
    # Own process group, so a time-out ends the simulator with its children.
    # A run that floods its log is stopped too, to keep the disk from filling.
    with open(log, "ab") as out:
        out.write(f"$ {cmd}\n".encode())
        proc = subprocess.Popen(cmd, shell=True, cwd=cwd, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, start_new_session=True)
        flooded = threading.Event()

        def copy():
            written = 0
            for chunk in iter(lambda: proc.stdout.read1(1 << 16), b""):
                if written < LOG_LIMIT:
                    out.write(chunk)
                    written += len(chunk)
                elif not flooded.is_set():
                    flooded.set()
                    os.killpg(proc.pid, signal.SIGKILL)

        reader = threading.Thread(target=copy)
        reader.start()
        try:
            status = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            status = None
        reader.join()
        if status is None:
            out.write(f"\nrun_tests: wall-clock time-out after {timeout} s\n".encode())
        if flooded.is_set():
            out.write(f"\nrun_tests: stopped, log over {LOG_LIMIT >> 20} MiB\n".encode())
            status = status or 1
        return status


def build(key, test, root, logdir, timeout):
    log = logdir / f"build_{key}.log"
    log.unlink(missing_ok=True)
    if "copy" in test and shell(f"python3 {test['copy']} {root} {test['copy_dir']}", root, log,
                                timeout) != 0:
        return False
    if not (root / test["filelist"]).exists():
        log.write_text(f"run_tests: {test['filelist']} is missing\n")
        return False
    cmd = command("SIM_BUILD", test, logdir / "obj" / key)
    return shell(cmd, root, log, timeout) == 0


def run(test, key, root, logdir, timeout):
    log = logdir / (test["name"].replace("/", "_") + ".log")
    log.unlink(missing_ok=True)
    start = time.monotonic()
    status = shell(command("SIM_RUN", test, logdir / "obj" / key), root, log, timeout)
    seconds = time.monotonic() - start
    if status is None:
        return "timeout", seconds, log
    text = log.read_text(errors="replace")
    if "copy" in test:
        expect = test["copy_dir"] / "expect.txt"
        expected = expect.read_text().strip() if expect.exists() else ""
        return ("pass" if status != 0 and expected and expected in text else "fail"), seconds, log
    passed = text.splitlines().count("TEST PASSED") == 1
    return ("pass" if status == 0 and passed else "fail"), seconds, log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, default=Path.cwd())
    parser.add_argument("--build-dir", type=Path, default=Path("build/test"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=600, help="seconds per build or run")
    parser.add_argument("--only", action="append", help="run only these tests")
    parser.add_argument("--list", type=Path, help="run this list instead of dv/tests/tests.list")
    parser.add_argument("--order", type=Path,
                        help="run times of an earlier run (durations.txt), to start the longest first")
    args = parser.parse_args()
    root = args.root.resolve()
    logdir = args.build_dir.resolve()
    (logdir / "obj").mkdir(parents=True, exist_ok=True)

    tests, problems = collect(root, args.list.resolve() if args.list else None, logdir)
    if args.only:
        tests = [t for t in tests if t["name"] in args.only or t["name"].split("/")[0] in args.only]
        problems = []
    known = known_issues(root / "README.md")

    # One build for each file list, top and parameter set
    keys = {}
    for test in tests:
        key = test["top"] + re.sub(r"\W+", "_", test["params"]) + ("_copy" if "copy" in test else "")
        keys.setdefault(key, test)
        test["key"] = key
    print(f"{len(tests)} tests, {len(keys)} builds, {args.jobs} jobs, logs in {logdir}", flush=True)

    # Longest first, so that no long test starts last; a test the file does
    # not name counts as the longest
    earlier = {}
    if args.order and args.order.exists():
        for line in args.order.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if len(words) == 2:
                earlier[words[0]] = float(words[1])
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        built = dict(zip(keys, pool.map(
            lambda k: build(k, keys[k], root, logdir, args.timeout), keys)))
        runnable = sorted((t for t in tests if built[t["key"]]),
                          key=lambda t: -earlier.get(t["name"], float("inf")))
        results = dict(zip((t["name"] for t in runnable), pool.map(
            lambda t: run(t, t["key"], root, logdir, args.timeout), runnable)))

    with open(logdir / "durations.txt", "w") as durations:
        durations.write("# Run time in seconds of each test of the last run, written by dv/run_tests.py\n")
        for name, (_, seconds, _) in sorted(results.items(), key=lambda item: -item[1][1]):
            durations.write(f"{name} {seconds:.1f}\n")

    passed = failed = 0
    known_failures, known_passes, measures = [], [], []
    for test in tests:
        name = test["name"]
        if name in results:
            outcome, seconds, log = results[name]
        else:
            outcome, seconds, log = "build", 0.0, logdir / f"build_{test['key']}.log"
        is_known = name in known or name.split("/")[0] in known
        if log.exists():
            measures += [f"{name:32} {line.partition(' ')[2]}" for line in
                         log.read_text(errors="replace").splitlines() if line.startswith("MEASURE ")]
        if outcome == "pass":
            passed += 1
            if is_known:
                known_passes.append(name)
            print(f"PASS   {name:32} {seconds:7.1f} s")
        elif is_known:
            known_failures.append(name)
            print(f"KNOWN  {name:32} {outcome}, see {log}")
        else:
            failed += 1
            print(f"FAIL   {name:32} {outcome}, see {log}")
    for problem in problems:
        failed += 1
        print(f"FAIL   {problem}")
    if not tests and not problems:
        failed += 1
        print("FAIL   no tests found")

    for line in measures:
        print(f"MEASURE {line}")
    for name in known_passes:
        print(f"{name} passes but is listed under Known issues: remove it from the list")
    print(f"{len(known_failures)} known issues failed as expected"
          + (": " + ", ".join(known_failures) if known_failures else ""))
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
