#!/usr/bin/env python3
"""Slack and flops by unit from the reports of `make synth`."""

import argparse
import re
import sys
from pathlib import Path

SLICE_FLOP_LIMIT = 8000
# Stages at or over these are counted as load-bound rather than logic
HIGH_FANOUT = 16
SLOW_SLEW = 320.0

ENDPOINT = re.compile(r"Endpoint (\S+), slack (-?[\d.]+)(?:, from (\S+))?$")
STARTPOINT = re.compile(r"Startpoint (\S+), (?:rising|falling) edge of \S+$")
HEADER = re.compile(r"\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$")
STAGE = re.compile(
    r"\s+(-?[\d.]+)\s+(-?[\d.]+) ([v^])\s+(\d+)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(.+)$"
)
INPUT_DELAY = re.compile(r"\s+(-?[\d.]+)\s+(-?[\d.]+)\s+input delay and latency$")
ARRIVAL = re.compile(r"\s+(-?[\d.]+)\s+arrival at (\S+) \(.+\)$")
REQUIRED = re.compile(r"\s+(-?[\d.]+)\s+required$")
SLACK = re.compile(r"\s+(-?[\d.]+)\s+slack \((met|violated)\)$")
UNIT = re.compile(r"== unit (.+): endpoints (\d+)$")
FAILING = re.compile(r"== failing endpoints of (.+)$")
DESIGN_WNS = re.compile(r"worst slack (-?[\d.]+|none)$")
DESIGN_TNS = re.compile(r"tns (-?[\d.]+)$")
RESULT = re.compile(r"(cells|registers|area|worst slack|total negative slack|cpu|peak memory) (.+)$")
ESTIMATE_PATH = re.compile(
    r"Path from (\S+) to (\S+): starts at (-?[\d.]+), arrives at (-?[\d.]+), "
    r"is needed at (-?[\d.]+), slack (-?[\d.]+)$"
)


class ReportError(Exception):
    pass


def read_units(path):
    units = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 4:
            raise ReportError(f"{path}:{number}: expected four fields")
        name, where, builds, _ = fields
        units.append({"name": name, "where": where, "builds": builds.split()})
    return units


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def parse_path(lines, start, path_file):
    """One full path from its Endpoint line; returns (path, next line)."""
    match = ENDPOINT.match(lines[start])
    path = {"end": match.group(1), "slack": float(match.group(2)), "stages": []}
    index = start + 1
    while index < len(lines) and lines[index] != "":
        line = lines[index]
        if STARTPOINT.match(line):
            path["start"] = STARTPOINT.match(line).group(1)
        elif HEADER.match(line) or INPUT_DELAY.match(line) or REQUIRED.match(line):
            pass
        elif STAGE.match(line):
            delay, _, _, fanout, load, slew, pins = STAGE.match(line).groups()
            path["stages"].append(
                {
                    "delay": float(delay),
                    "fanout": int(fanout),
                    "load": float(load),
                    "slew": float(slew),
                    "cell": re.search(r"\(([^)]*)\)", pins).group(1),
                }
            )
        elif ARRIVAL.match(line):
            path["arrival"] = float(ARRIVAL.match(line).group(1))
        elif SLACK.match(line):
            if abs(float(SLACK.match(line).group(1)) - path["slack"]) > 0.01:
                raise ReportError(f"{path_file}:{index + 1}: slack differs from its endpoint line")
        else:
            raise ReportError(f"{path_file}:{index + 1}: cannot parse '{line}'")
        index += 1
    for field in ("start", "arrival"):
        if field not in path:
            raise ReportError(f"{path_file}:{start + 1}: path without {field}")
    return path, index


def describe(path):
    """Logic depth and the delay spent in load-bound stages of one path."""
    cells = path["stages"][1:]
    depth = len(cells)
    loaded = sum(
        stage["delay"]
        for stage in path["stages"]
        if stage["fanout"] >= HIGH_FANOUT or stage["slew"] > SLOW_SLEW
    )
    worst = max(path["stages"], key=lambda stage: stage["delay"]) if path["stages"] else None
    total = sum(stage["delay"] for stage in path["stages"])
    cause = "load" if total and loaded > total / 2 else "depth"
    return {"depth": depth, "loaded": loaded, "total": total, "worst": worst, "cause": cause}


def parse_units_timing(path):
    lines = read_lines(path)
    units = {}
    design = {}
    index = 0
    current = None
    section = None
    while index < len(lines):
        line = lines[index]
        if UNIT.match(line):
            name, count = UNIT.match(line).groups()
            current = {"endpoints": int(count), "paths": [], "failing": []}
            units[name] = current
            section = "paths"
        elif FAILING.match(line):
            if current is None or FAILING.match(line).group(1) not in units:
                raise ReportError(f"{path}:{index + 1}: failing list outside its unit")
            section = "failing"
        elif line == "== design":
            section = "design"
        elif line == "" or line == "no path is found":
            pass
        elif section == "paths" and ENDPOINT.match(line):
            found, index = parse_path(lines, index, path)
            current["paths"].append(found)
            continue
        elif section == "failing" and ENDPOINT.match(line):
            match = ENDPOINT.match(line)
            if match.group(3) is None:
                raise ReportError(f"{path}:{index + 1}: failing endpoint without a start")
            current["failing"].append(float(match.group(2)))
        elif section == "design" and DESIGN_WNS.match(line):
            design["wns"] = DESIGN_WNS.match(line).group(1)
        elif section == "design" and DESIGN_TNS.match(line):
            design["tns"] = float(DESIGN_TNS.match(line).group(1))
        else:
            raise ReportError(f"{path}:{index + 1}: cannot parse '{line}'")
        index += 1
    for field in ("wns", "tns"):
        if field not in design:
            raise ReportError(f"{path}: no design {field}")
    return units, design


def parse_results(path):
    results = {}
    for line in read_lines(path):
        if line.startswith("#") or line.startswith("slacks are "):
            continue
        match = RESULT.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        results[match.group(1)] = match.group(2)
    for field in ("cells", "registers", "area", "worst slack", "total negative slack", "cpu", "peak memory"):
        if field not in results:
            raise ReportError(f"{path}: no {field}")
    return results


def parse_estimate(path):
    for line in read_lines(path):
        match = ESTIMATE_PATH.match(line)
        if match:
            return {"start": match.group(1), "end": match.group(2), "slack": float(match.group(6))}
    raise ReportError(f"{path}: no path")


def parse_flops(path):
    flops = {}
    for number, line in enumerate(read_lines(path), 1):
        fields = line.split("\t")
        if len(fields) != 3 or not fields[2].isdigit():
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        unit, instance, count = fields
        flops.setdefault(unit, {})[instance] = int(count)
    return flops


def check_finished(folder):
    """A run counts only when it exited with 0 and wrote its netlist to the end."""
    exit_file = folder / "exit.txt"
    if not exit_file.is_file():
        raise ReportError(f"{folder}: the run left no exit status, so it was stopped or never started")
    fields = exit_file.read_text().split()
    if len(fields) != 2 or fields[0] != "exit" or not fields[1].isdigit():
        raise ReportError(f"{exit_file}: cannot parse '{exit_file.read_text().strip()}'")
    status = int(fields[1])
    if status != 0:
        reason = ""
        if status == 124:
            reason = " (time-out)"
        elif status == 137:
            reason = " (SIGKILL, as from the out-of-memory killer)"
        elif status > 128:
            reason = f" (signal {status - 128})"
        raise ReportError(f"{folder}: the run ended with status {status}{reason}")
    if not (folder / "wall.txt").is_file():
        raise ReportError(f"{folder}: no run time, so the run did not finish")
    netlists = list(folder.glob("*.v"))
    if len(netlists) != 1:
        raise ReportError(f"{folder}: expected one netlist, found {len(netlists)}")
    with netlists[0].open("rb") as handle:
        handle.seek(0, 2)
        handle.seek(max(0, handle.tell() - 200))
        tail = handle.read().decode(errors="replace").split()
    if not tail or tail[-1] != "endmodule":
        raise ReportError(f"{netlists[0]}: the netlist is cut short")


def read_run(folder, unit_table):
    check_finished(folder)
    units, design = parse_units_timing(folder / "units_timing.txt")
    for unit in unit_table:
        if unit["name"] not in units:
            raise ReportError(f"{folder / 'units_timing.txt'}: no section for {unit['name']}")
    flops = parse_flops(folder / "units_flops.txt")
    if not flops:
        raise ReportError(f"{folder / 'units_flops.txt'}: no flops")
    wall = read_lines(folder / "wall.txt")
    if len(wall) != 1 or len(wall[0].split()) != 2 or not wall[0].split()[1].isdigit():
        raise ReportError(f"{folder / 'wall.txt'}: cannot parse")
    return {
        "units": units,
        "design": design,
        "results": parse_results(folder / "results.txt"),
        "estimate": parse_estimate(folder / "estimate.txt"),
        "flops": flops,
        "wall": wall[0].split()[1],
    }


def slack_text(value):
    return f"{value:.1f}"


def report_build(build, unit_table, synth_dir, out):
    base = read_run(synth_dir / build, unit_table)
    repair = read_run(synth_dir / f"{build}-repair", unit_table)
    failed = []

    def check_units(run, label):
        for unit in unit_table:
            name = unit["name"]
            present = name in run["units"] and run["units"][name]["endpoints"] > 0
            expected = build in unit["builds"]
            optional = "future" in unit["builds"] or "any" in unit["builds"]
            if expected and not present:
                failed.append(f"{build}{label}: no endpoints in {name}")
            if present and not optional and not expected:
                failed.append(f"{build}{label}: endpoints in {name}, which this build does not have")
            if present and not run["units"][name]["paths"]:
                failed.append(f"{build}{label}: no path reported for {name}")
        for name in run["units"]:
            if name not in [unit["name"] for unit in unit_table]:
                failed.append(f"{build}{label}: unknown unit {name}")

    check_units(base, "")
    check_units(repair, " (repair)")

    out.append(f"Build {build}")
    out.append("")
    for label, run in (("as built, before buffering", base), ("after fan-out repair", repair)):
        results = run["results"]
        out.append(
            f"  {label:28s} worst slack {float(results['worst slack']):10.1f} ps, "
            f"total negative slack {float(results['total negative slack']):14.1f} ps, "
            f"cpu {results.get('cpu', '?')}, wall {run['wall'] or '?'} s"
        )
    out.append(
        f"  {'layout estimate of the run':28s} worst slack {base['estimate']['slack']:10.1f} ps "
        f"(buffers left to layout counted)"
    )
    out.append(
        "  Slacks are at the slow corner with ideal clocks and wires estimated by fan-out. The first"
    )
    out.append(
        "  run leaves wide nets to layout, the repair run buffers them under the library's limits."
    )
    out.append("")

    header = (
        f"  {'Unit':20s} {'Ends':>7s} {'Failing':>7s} {'TNS ps':>12s} {'Worst ps':>9s} "
        f"{'Repaired':>9s} {'Depth':>5s} {'Load ps':>8s} {'Cause':5s}"
    )
    out.append(header)
    for unit in unit_table:
        name = unit["name"]
        if name not in base["units"] or base["units"][name]["endpoints"] == 0:
            if "future" in unit["builds"]:
                reason = "future unit, not in the RTL"
            elif "any" in unit["builds"]:
                reason = "none"
            elif build in unit["builds"]:
                reason = "MISSING"
            else:
                reason = "not in this build"
            out.append(f"  {name:20s} {'-':>7s}  {reason}")
            continue
        entry = base["units"][name]
        worst = entry["paths"][0]
        shape = describe(worst)
        repaired = repair["units"].get(name, {}).get("paths", [])
        repaired_text = slack_text(repaired[0]["slack"]) if repaired else "-"
        out.append(
            f"  {name:20s} {entry['endpoints']:7d} {len(entry['failing']):7d} "
            f"{sum(entry['failing']):12.1f} {slack_text(worst['slack']):>9s} {repaired_text:>9s} "
            f"{shape['depth']:5d} {shape['loaded']:8.1f} {shape['cause']:5s}"
        )
        out.append(f"  {'':20s} from {worst['start']}")
        out.append(f"  {'':20s} to   {worst['end']}")
    out.append("")
    out.append(
        f"  Depth counts the cells after the start point. Load is the delay of stages with a "
        f"fan-out of {HIGH_FANOUT} or more or an output slew over {SLOW_SLEW:.0f} ps, and the cause "
        f"is load where that is over half of the path."
    )
    out.append("")

    # Flops
    out.append(f"  {'Flops':20s} {'Each':>7s} {'Copies':>7s}")
    slice_totals = {}
    for unit in unit_table:
        name = unit["name"]
        counts = base["flops"].get(name, {})
        if not counts:
            if build in unit["builds"]:
                failed.append(f"{build}: no flops in {name}")
            out.append(f"  {name:20s} {'-':>7s}")
            continue
        if unit["where"] == "slice":
            for instance, count in counts.items():
                slice_totals[instance] = slice_totals.get(instance, 0) + count
        values = sorted(set(counts.values()))
        each = str(values[0]) if len(values) == 1 else f"{values[0]}..{values[-1]}"
        out.append(f"  {name:20s} {each:>7s} {len(counts):7d}")
    if not slice_totals:
        failed.append(f"{build}: no slice flops")
    else:
        largest = max(slice_totals.values())
        verdict = "under" if largest < SLICE_FLOP_LIMIT else "OVER"
        out.append(
            f"  {'slice total':20s} {largest:7d} {len(slice_totals):7d}  "
            f"{verdict} the specification's limit of {SLICE_FLOP_LIMIT} a slice"
        )
        if largest >= SLICE_FLOP_LIMIT:
            failed.append(f"{build}: a slice has {largest} flops")
    total = sum(sum(counts.values()) for counts in base["flops"].values())
    if total != int(base["results"]["registers"]):
        failed.append(f"{build}: flops by unit add up to {total}, the design has {base['results']['registers']}")
    out.append(f"  {'whole design':20s} {total:7d}")
    out.append("")
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", required=True)
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("builds", nargs="+")
    args = parser.parse_args()

    out = []
    failed = []
    try:
        unit_table = read_units(args.units)
    except ReportError as error:
        unit_table = None
        failed.append(str(error))
    for build in args.builds if unit_table is not None else []:
        try:
            failed += report_build(build, unit_table, args.dir, out)
        except ReportError as error:
            failed.append(str(error))
            out.append(f"Build {build}: no report, {error}")
            out.append("")
    text = "\n".join(out)
    print(text)
    args.dir.mkdir(parents=True, exist_ok=True)
    (args.dir / "summary.txt").write_text(text + "\n")
    for reason in failed:
        print(f"synth: {reason}", file=sys.stderr)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
