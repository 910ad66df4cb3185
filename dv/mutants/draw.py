#!/usr/bin/env python3
"""Draw RTL lines for mutation and append them to the mutant table."""

import argparse
import csv
import hashlib
import re
import subprocess
import sys
from pathlib import Path

COLUMNS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test", "status"]

CONTROL_NAMES = re.compile(
    r"valid|ready|state|credit|count|ptr|full|empty|grant|req|ack|lock|busy|pend|hit|"
    r"stall|sel|_en\b|enable|retire|alloc|win|wake|park|fire|go|done|last|first")
SKIP = re.compile(
    r"^(//|`|input\b|output\b|inout\b|reg\b|integer\b|genvar\b|localparam\b|parameter\b|"
    r"module\b|endmodule\b|function\b|endfunction\b|for\s*\(|generate\b|\.|\))")
STRUCTURE = re.compile(r"^((end|begin|else|endcase|endgenerate|default:)\b\s*)+$")
SIZED = re.compile(r"(\d+)'([dbh])([0-9a-fA-F_]+)")
TERM = re.compile(r"\s+(&&|\|\||&|\|)\s+[!~]?[A-Za-z_]\w*(\[[^\]]*\])?(?=\s*([);,?:]|&&|\|\||&\s|\|\s))")
ZERO = re.compile(r"^(0+|\d*'[sS]?([bBoOdDhH]\s*[0_]+)|'0)$")
ASSIGN = re.compile(r"^((?:assign\s+|wire\s+(?:\[[^\]]*\]\s*)?)?[A-Za-z_]\w*(?:\[[^\]]*\])?\s*(?:<=|=)\s*)(.+);$")


def invert(text):
    start = text.find("if (")
    if start < 0:
        return None
    depth = 0
    for index in range(start + 3, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            inner = text[start + 4:index]
            return text[:start] + f"if (!({inner}))" + text[index + 1:]
    return None


def and_or(text):
    match = re.search(r"&&|\|\|", text)
    if not match:
        return None
    swapped = "||" if match.group() == "&&" else "&&"
    return text[:match.start()] + swapped + text[match.end():]


def eq_ne(text):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", text)
    if not match:
        return None
    swapped = "!=" if match.group() == "==" else "=="
    return text[:match.start()] + swapped + text[match.end():]


def off_by_one(text):
    depth = 0
    for index, char in enumerate(text):
        depth += {"[": 1, "]": -1}.get(char, 0)
        match = SIZED.match(text, index)
        if depth or not match or (index and text[index - 1].isalnum()):
            continue
        if text[match.end():match.end() + 1] == "{":
            continue
        width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        value = int(digits, {"d": 10, "b": 2, "h": 16}[base])
        value = value + 1 if value + 1 < (1 << width) else value - 1
        digits = {"d": str(value), "b": format(value, "b"), "h": format(value, "x")}[base]
        return text[:index] + f"{width}'{base}{digits}" + text[match.end():]
    return None


def drop_term(text):
    match = TERM.search(text)
    return text[:match.start()] + text[match.end():] if match else None


def stuck(text):
    match = ASSIGN.match(text)
    if not match:
        return None
    return f"{match.group(1)}0;"


def is_zero(expr):
    # A constant of value zero: 0, 4'd0, 'b0, '0, {N{1'b0}}, {2'b00, 1'b0}
    expr = expr.strip()
    if ZERO.match(expr):
        return True
    match = re.fullmatch(r"\{([^{},]+)\{(.*)\}\}", expr)
    if match:
        return is_zero(match.group(2))
    if expr.startswith("{") and expr.endswith("}"):
        parts, depth, start = [], 0, 1
        for index, char in enumerate(expr[1:-1], 1):
            depth += {"{": 1, "}": -1, "(": 1, ")": -1}.get(char, 0)
            if char == "," and depth == 0:
                parts.append(expr[start:index])
                start = index + 1
        parts.append(expr[start:-1])
        return all(is_zero(part) for part in parts)
    return False


def same_value(old, new):
    # Such a mutant cannot be killed, so it is never drawn
    if old.split() == new.split():
        return True
    old_match, new_match = ASSIGN.match(old), ASSIGN.match(new)
    return bool(old_match and new_match and old_match.group(1).split() == new_match.group(1).split()
                and is_zero(old_match.group(2)) and is_zero(new_match.group(2)))


# Fixed operator list, in the order a line's choice is made from
OPERATORS = {
    "invert": invert,
    "and_or": and_or,
    "eq_ne": eq_ne,
    "off_by_one": off_by_one,
    "drop_term": drop_term,
    "stuck": stuck,
}


def kind_of(text):
    if re.search(r"\bif\s*\(|\bcase\b|\?|==|!=|&&|\|\|", text):
        return "control"
    match = ASSIGN.match(text)
    target = match.group(1) if match else text
    return "control" if CONTROL_NAMES.search(target) else "data"


def candidates(files):
    lines = []
    for path, first, last in files:
        for number, raw in enumerate(path.read_text().splitlines(), 1):
            text = raw.strip()
            if not first <= number <= last:
                continue
            if not text or "\t" in text or "//" in text or SKIP.match(text) or STRUCTURE.match(text):
                continue
            operators = [name for name, apply in OPERATORS.items()
                         if apply(text) and not same_value(text, apply(text))]
            if operators:
                lines.append((str(path), number, text, kind_of(text), operators))
    return lines


def listed(filelist):
    words = filelist.read_text().split() if filelist.exists() else []
    for index, word in enumerate(words):
        if index and words[index - 1] in ("-f", "-F"):
            yield from listed(Path(word))
        elif not word.startswith(("-", "+")):
            yield word


def unit_tests():
    # Each RTL file belongs to the smallest unit test that lists it
    owners = {}
    lists = {f: set(listed(f)) for f in Path("dv/unit").glob("*/*.f")}
    for filelist in sorted(lists, key=lambda f: -len(lists[f])):
        for word in lists[filelist]:
            owners[word] = filelist.parent.name
    return owners


def shuffle(items, count, seed, workdir):
    # shuf with a byte stream fixed by the seed
    source = workdir / f"random_{seed}.bin"
    source.write_bytes(hashlib.shake_256(seed.encode()).digest(1 << 20))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--table", type=Path, default=Path("dv/mutants/mutants.tsv"))
    parser.add_argument("--build-dir", type=Path, default=Path("build/mutants"))
    parser.add_argument("--default-test", default="t_random_shared/inc/21",
                        help="test for lines that no unit test covers")
    parser.add_argument("files", nargs="*", help="RTL files, each optionally as path:first-last")
    args = parser.parse_args()

    root = Path.cwd()
    files = []
    for name in args.files or sorted(str(p) for p in root.glob("rtl/*/*.v") if p.parent.name != "top"):
        match = re.fullmatch(r"(.+):(\d+)-(\d+)", name)
        path = Path(match.group(1) if match else name)
        path = path.relative_to(root) if path.is_absolute() else path
        files.append((path, int(match.group(2)), int(match.group(3))) if match else (path, 1, 1 << 30))
    args.build_dir.mkdir(parents=True, exist_ok=True)

    rows = []
    if args.table.exists():
        with open(args.table, newline="") as handle:
            rows = list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE,
                                       escapechar="\\"))
    drawn = {(row["file"], int(row["line"])) for row in rows}
    pool = {f"{path}:{number}": (path, number, text, kind, ops)
            for path, number, text, kind, ops in candidates(files) if (path, number) not in drawn}

    # A range without enough data lines draws the rest from its control lines
    picked = []
    data_count = min(args.count // 2, sum(1 for value in pool.values() if value[3] == "data"))
    for kind, count in (("control", args.count - data_count), ("data", data_count)):
        keys = [key for key, value in pool.items() if value[3] == kind]
        if len(keys) < count:
            sys.exit(f"draw: only {len(keys)} {kind} lines left for {count} mutants")
        picked += shuffle(keys, count, f"{args.seed}-{kind}", args.build_dir)

    owners = unit_tests()
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    new_rows = []
    for key in picked:
        path, number, text, kind, operators = pool[key]
        digest = hashlib.sha256(f"{args.seed}:{key}".encode()).digest()
        operator = operators[digest[0] % len(operators)]
        unit = owners.get(path)
        new_rows.append({
            "id": f"M{next_id:03d}", "unit": unit or "top", "kind": kind, "file": path,
            "line": number, "operator": operator, "old": text, "new": OPERATORS[operator](text),
            "test": f"tb_{unit}" if unit else args.default_test, "status": "drawn",
        })
        next_id += 1

    write_header = not args.table.exists()
    with open(args.table, "a", newline="") as handle:
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", lineterminator="\n",
                                quoting=csv.QUOTE_NONE, escapechar="\\")
        if write_header:
            writer.writeheader()
        writer.writerows(new_rows)
    for row in new_rows:
        print(f"{row['id']} {row['kind']:7} {row['file']}:{row['line']} {row['operator']}")


if __name__ == "__main__":
    main()
