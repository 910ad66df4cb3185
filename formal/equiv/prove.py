#!/usr/bin/env python3
"""Prove one mutant row equivalent to the RTL it was drawn from."""

import argparse
import csv
import importlib.util
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

sys.dont_write_bytecode = True
HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]


def load_mutator():
    # The row is applied exactly as the mutant runner applies it
    path = ROOT / "dv" / "mutants" / "run.py"
    sys.path.insert(0, str(path.parents[1]))
    spec = importlib.util.spec_from_file_location("mutant_run", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.mutate


def find_row(table, row_id):
    with open(table, newline="") as handle:
        rows = csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE, escapechar="\\")
        for row in rows:
            if row["id"] == row_id:
                return row
    return None


def run_tool(command, cwd, log, limit):
    # ABC can hang on a long TMPDIR, so the tools get /tmp. eqy runs make of its own,
    # which must not join the job server of ours.
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    environment["TMPDIR"] = "/tmp"

    # A process group of its own, so a solver left behind by a time-out is ended too
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=cwd, stdin=subprocess.DEVNULL, stdout=out,
                                   stderr=subprocess.STDOUT, env=environment, start_new_session=True)
        try:
            return process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def eqy_status(workdir):
    for status in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT"):
        if (workdir / status).exists():
            return status
    return "ERROR"


def sby_status(workdir):
    log = workdir / "logfile.txt"
    found = re.findall(r"DONE \(([A-Z]+), rc=", log.read_text()) if log.exists() else []
    return found[-1] if found else "ERROR"


def yosys_status(log):
    # equiv_status -assert stops the script on any unproven cell
    text = log.read_text() if log.exists() else ""
    return "PASS" if "Equivalence successfully proven!" in text and "End of script." in text else "FAIL"


def engine_of(config):
    # The last engine line named in the config, for the result line
    text = config.read_text()
    if config.suffix == ".ys":
        return "yosys equiv"
    if config.suffix == ".eqy":
        uses = re.findall(r"^\s*use\s+(\S+)", text, re.M)
        return "eqy " + "+".join(dict.fromkeys(uses)) if uses else "eqy"
    section = re.search(r"^\[engines\]\s*\n(.*?)(^\[|\Z)", text, re.M | re.S)
    lines = [line.strip() for line in section.group(1).splitlines() if line.strip()] if section else []
    return lines[-1] if lines else "none"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id")
    parser.add_argument("build_dir", type=Path)
    parser.add_argument("--table", type=Path, default=ROOT / "dv" / "mutants" / "mutants.tsv")
    parser.add_argument("--timeout", type=int, default=600, help="seconds for the proof")
    args = parser.parse_args()

    name = f"equiv {args.id}"
    run_dir = args.build_dir.resolve() / f"equiv_{args.id}"
    start = time.monotonic()

    def report(status, engine="none", kind="unbounded"):
        seconds = time.monotonic() - start
        print(f"{status:<10} {name:<34} {engine:<16} {kind:<34} {seconds:8.1f} s")
        return 0

    row = find_row(args.table, args.id)
    if row is None:
        return report("FAIL(NOROW)")

    # One config per RTL module, named after its file
    stem = Path(row["file"]).stem
    configs = [HERE / f"{stem}{suffix}" for suffix in (".eqy", ".sby", ".ys")]
    configs = [path for path in configs if path.exists()]
    if len(configs) != 1:
        return report("FAIL(NOCONFIG)")
    config = configs[0]
    engine = engine_of(config)

    # Original and mutated trees side by side, both copied from the RTL of this moment
    shutil.rmtree(run_dir, ignore_errors=True)
    run_dir.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", run_dir / "gold" / "rtl")
    (run_dir / "gold" / "dv").symlink_to(ROOT / "dv")
    (run_dir / "harness").symlink_to(HERE)
    number = load_mutator()(row, ROOT, run_dir / "gate")
    if number is None:
        return report("FAIL(NOLINE)", engine)
    mutated = run_dir / "gate" / row["file"]
    if mutated.read_text() == (run_dir / "gold" / row["file"]).read_text():
        return report("FAIL(UNCHANGED)", engine)

    if config.suffix == ".sby":
        command = ["sby", "-f", "-d", "work", config.name]
    elif config.suffix == ".eqy":
        command = ["eqy", "-f", "-d", "work", "-j", "1", config.name]
    else:
        command = ["yosys", "-ql", "work.log", config.name]
    shutil.copy(config, run_dir / config.name)

    code = run_tool(command, run_dir, run_dir / "run.log", args.timeout)
    if code is None:
        return report("FAIL(TIMEOUT)", engine)
    status = {".eqy": lambda: eqy_status(run_dir / "work"),
              ".sby": lambda: sby_status(run_dir / "work"),
              ".ys": lambda: yosys_status(run_dir / "work.log")}[config.suffix]()
    if status == "PASS" and code != 0:
        status = "ERROR"
    return report("PASS" if status == "PASS" else f"FAIL({status})", engine)


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:  # noqa: BLE001
        # The make still gets its failing line, as from any other task
        print(f"prove.py: {error!r}", file=sys.stderr)
        print(f"{'FAIL(ERROR)':<10} {'equiv ' + (sys.argv[1] if len(sys.argv) > 1 else '?'):<34}")
        sys.exit(0)
