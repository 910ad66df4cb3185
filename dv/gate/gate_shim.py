#!/usr/bin/env python3
"""Wrap a flat netlist of the top so that the top-level testbench runs on it."""

import argparse
import re
import sys
from pathlib import Path

# Nets of each slice that the commit monitor reads, with their widths
HOOKS = [
    ("commit_valid", 1),
    ("commit_entry", "`HYL_SLOT_W"),
    ("commit_line", "`HYL_LINE_W"),
    ("commit_txn", "`HYL_TXN_W"),
    ("commit_agent", "`HYL_AGENT_W"),
    ("commit_grant", 2),
    ("commit_presence", "`HYL_NUM_CORES"),
    ("commit_excl", 1),
    ("commit_llc_dirty", 1),
    ("alloc_valid", 1),
    ("alloc_entry", "`HYL_SLOT_W"),
    ("retire_valid", 1),
    ("retire_entry", "`HYL_SLOT_W"),
]
DEFINES = {
    "`HYL_SLOT_W": 6,
    "`HYL_LINE_W": 42,
    "`HYL_TXN_W": 4,
    "`HYL_AGENT_W": 4,
    "`HYL_NUM_CORES": 8,
}

PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(\[[^\]]+\]\s*)?([A-Za-z_][\w$]*)\s*;")
NET = re.compile(r"\\(g_slice\[(\d+)\]\.u_slice\.(?:[\w.\[\]]*\.)?)(\w+)(?:\[(\d+)\])?\s")


class ShimError(Exception):
    pass


def read_defines(path):
    text = Path(path).read_text()
    for name in DEFINES:
        match = re.search(rf"^`define {name[1:]}\s+(\d+)\s*$", text, re.M)
        if not match:
            raise ShimError(f"{path}: no {name[1:]}")
        DEFINES[name] = int(match.group(1))


def width_of(width):
    return width if isinstance(width, int) else DEFINES[width]


def top_ports(text, top):
    start = re.search(rf"^module {re.escape(top)}\s*\(", text, re.M)
    if not start:
        raise ShimError(f"no module {top} in the netlist")
    end = text.index("endmodule", start.end())
    ports = []
    for line in text[start.end():end].splitlines():
        match = PORT.match(line)
        if match:
            ports.append((match.group(1), (match.group(2) or "").strip(), match.group(3)))
    if not ports:
        raise ShimError(f"no ports found in module {top}")
    return ports, start.end(), end


def hook_bits(body, slices):
    """Every kept hook net, by slice, name and bit; a name reached by two paths keeps the shorter."""
    found = {}
    for match in NET.finditer(body):
        prefix, slice_text, name, bit = match.groups()
        slice_index = int(slice_text)
        if slice_index >= slices or name not in dict(HOOKS):
            continue
        key = (slice_index, name)
        bits = found.setdefault(key, {})
        index = int(bit) if bit is not None else None
        current = bits.get(index)
        if current is None or len(prefix) < len(current):
            bits[index] = prefix
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--defines", required=True)
    parser.add_argument("--top", default="hyl_llc_top")
    parser.add_argument("--slices", type=int, default=8)
    parser.add_argument("--inclusive", required=True, choices=["0", "1"])
    parser.add_argument("--out-netlist", required=True, type=Path)
    parser.add_argument("--out-shim", required=True, type=Path)
    args = parser.parse_args()

    try:
        read_defines(args.defines)
        text = args.netlist.read_text()
        ports, body_start, body_end = top_ports(text, args.top)
        found = hook_bits(text[body_start:body_end], args.slices)
    except ShimError as error:
        print(f"gate_shim: {error}", file=sys.stderr)
        return 1

    # Every bit of every hook must be in the netlist
    missing = []
    hooks = {}
    for slice_index in range(args.slices):
        for name, width in HOOKS:
            bits = found.get((slice_index, name), {})
            count = width_of(width)
            names = []
            for bit in range(count - 1, -1, -1):
                index = None if count == 1 and None in bits else bit
                if index not in bits:
                    missing.append(f"g_slice[{slice_index}].u_slice.{name}" +
                                   ("" if count == 1 else f"[{bit}]"))
                    continue
                suffix = "" if index is None else f"[{index}]"
                names.append(f"u_netlist.\\{bits[index]}{name}{suffix} ")
            hooks[(slice_index, name)] = names
    if missing:
        print(f"gate_shim: {len(missing)} hook bits are not in the netlist, such as:",
              file=sys.stderr)
        for name in missing[:20]:
            print(f"  {name}", file=sys.stderr)
        return 1

    netlist = re.sub(rf"^module {re.escape(args.top)}\s*\(", f"module {args.top}_netlist (", text,
                     count=1, flags=re.M)
    args.out_netlist.write_text(netlist)

    lines = [
        "`include \"hyl_defs.vh\"",
        "",
        f"// Generated from {args.netlist.name}: the netlist under the top's name, with",
        "// each slice's commit hooks where the testbench looks for them",
        f"module {args.top} #(",
        "    parameter INCLUSIVE = 1,",
        "    parameter SET_W = 5",
        ") (",
    ]
    lines.append(",\n".join(f"    {direction} wire {rng + ' ' if rng else ''}{name}"
                            for direction, rng, name in ports))
    lines.append(");")
    lines.append("")
    lines.append("  initial begin")
    lines.append(f"    if (INCLUSIVE != {args.inclusive}) begin")
    lines.append(f"      $fatal(1, \"the netlist is of INCLUSIVE = {args.inclusive}, the testbench asks for %0d\", INCLUSIVE);")
    lines.append("    end")
    lines.append("  end")
    lines.append("")
    lines.append(f"  {args.top}_netlist u_netlist (")
    lines.append(",\n".join(f"      .{name}({name})" for _, _, name in ports))
    lines.append("  );")
    lines.append("")
    for name, width in HOOKS:
        count = width_of(width)
        vector = "" if count == 1 else f"[{width}-1:0] "
        lines.append(f"  wire {vector}{name}_all[0:{args.slices - 1}];")
    lines.append("")
    for slice_index in range(args.slices):
        for name, _ in HOOKS:
            lines.append(f"  assign {name}_all[{slice_index}] = {{" +
                         ", ".join(hooks[(slice_index, name)]) + "};")
    lines.append("")
    lines.append(f"  for (genvar s = 0; s < {args.slices}; s++) begin : g_slice")
    lines.append("    hyl_slice #(")
    lines.append("        .SLICE_ID(s)")
    lines.append("    ) u_slice (")
    lines.append("        .clk(clk),")
    lines.append("        .rst(rst),")
    lines.append(",\n".join(f"        .{name}({name}_all[s])" for name, _ in HOOKS))
    lines.append("    );")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    lines.append("")
    lines.append("// Stands in for the slice, so that the bound commit monitor finds its nets")
    lines.append("module hyl_slice #(")
    lines.append("    parameter SLICE_ID = 0")
    lines.append(") (")
    port_lines = ["    input wire clk", "    input wire rst"]
    for name, width in HOOKS:
        count = width_of(width)
        vector = "" if count == 1 else f"[{width}-1:0] "
        port_lines.append(f"    input wire {vector}{name}")
    lines.append(",\n".join(port_lines))
    lines.append(");")
    lines.append("")
    lines.append("  hyl_data_array u_data_array ();")
    lines.append("")
    lines.append("endmodule")
    lines.append("")
    lines.append("// A bit flip needs the RTL's data arrays, so a test that asks for one fails")
    lines.append("module hyl_data_array;")
    lines.append("")
    lines.append("  task tb_flip(input [1:0] flip_bank, input [12:0] row, input [8:0] bit_index);")
    lines.append("    $error(\"tb_flip: no bit flips on a netlist (bank %0d, row %0d, bit %0d)\",")
    lines.append("           flip_bank, row, bit_index);")
    lines.append("  endtask")
    lines.append("")
    lines.append("endmodule")
    args.out_shim.write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
