#!/usr/bin/env python3
"""Write an Icarus testbench that checks a unit netlist's outputs for X around reset."""

import argparse
import re
import sys

RESET_CYCLES = 8
RUN_CYCLES = 200


def read_ports(netlist):
    ports = []
    with open(netlist) as text:
        in_module = False
        for line in text:
            if line.startswith("module "):
                in_module = True
                continue
            if not in_module:
                continue
            match = re.match(r"\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+);", line)
            if match:
                direction, msb, lsb, name = match.groups()
                width = int(msb) - int(lsb) + 1 if msb else 1
                ports.append((direction, name, width))
            elif re.match(r"\s*\w+_ASAP7_75t_R\s", line):
                break
    return ports


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--known", required=True, help="outputs that must never be X")
    parser.add_argument("--low", default="", help="outputs that must be low during reset")
    parser.add_argument("--high", default="", help="outputs that must be high from one cycle after release")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    ports = read_ports(args.netlist)
    names = {name: (direction, width) for direction, name, width in ports}
    known = args.known.split()
    low = args.low.split()
    high = args.high.split()

    # Refuse a check list that names a port the netlist lacks
    for name in known + low + high:
        if names.get(name.split("[")[0], ("input",))[0] != "output":
            sys.exit(f"gls_xcheck_tb: {args.unit} has no output {name}")

    # Resolve msb in a bit select such as valid[msb] or sof[msb-1]
    def resolve(name):
        base, bracket, select = name.partition("[")
        if not bracket:
            return name
        msb = names[base][1] - 1
        bits = []
        for bound in select.rstrip("]").split(":"):
            terms = bound.replace("msb", str(msb)).split("-")
            bits.append(str(int(terms[0]) - sum(int(term) for term in terms[1:])))
        return f"{base}[{':'.join(bits)}]"

    known = [resolve(name) for name in known]
    low = [resolve(name) for name in low]
    high = [resolve(name) for name in high]
    if "clk" not in names or "rst_n" not in names:
        sys.exit(f"gls_xcheck_tb: {args.unit} has no clk or rst_n")

    lines = ["`timescale 1ns/10ps", "", "module tb_gls_x;", "  reg clk = 1'b0;", "  reg rst_n;"]
    lines += ["  integer errors = 0;", "  integer cycle;", "  integer released = 0;"]
    for direction, name, width in ports:
        if name in ("clk", "rst_n"):
            continue
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} [{width - 1}:0] {name};")
    lines.append("")
    connections = ",\n".join(f"      .{name}({name})" for _, name, _ in ports)
    lines += [f"  {args.unit} dut (", connections, "  );", ""]
    lines += ["  always #1.5 clk = ~clk;", ""]

    # Give every input a fresh known value each cycle, with the soft resets low
    lines += ["  task drive_inputs;", "    begin"]
    for direction, name, width in ports:
        if direction == "input" and name.endswith("srst"):
            lines.append(f"      {name} = 1'b0;")
        elif direction == "input" and name not in ("clk", "rst_n"):
            words = (width + 31) // 32
            value = "{" + ", ".join(["$random"] * words) + "}"
            lines.append(f"      {name} = {value};")
    lines += ["    end", "  endtask", ""]

    lines += ["  task check_outputs;", "    begin"]
    for name in known:
        lines.append(f"      if (^{name} === 1'bx) begin")
        lines.append(f'        $display("tb_gls_x: FAIL cycle %0d rst_n %b: {name} = %b", cycle, rst_n, {name});')
        lines.append("        errors = errors + 1;")
        lines.append("      end")
    for name in low:
        lines.append(f"      if (rst_n === 1'b0 && {name} !== 1'b0) begin")
        lines.append(f'        $display("tb_gls_x: FAIL cycle %0d: {name} = %b in reset, expected 0", cycle, {name});')
        lines.append("        errors = errors + 1;")
        lines.append("      end")
    for name in high:
        lines.append(f"      if (released > 0 && {name} !== 1'b1) begin")
        lines.append(f'        $display("tb_gls_x: FAIL cycle %0d: {name} = %b after release, expected 1", cycle, {name});')
        lines.append("        errors = errors + 1;")
        lines.append("      end")
    lines += ["    end", "  endtask", ""]

    # Start from X, assert rst_n, release it and watch the outputs
    lines += [
        "  initial begin",
        "    drive_inputs;",
        "    #1 rst_n = 1'b0;",
        f"    for (cycle = -{RESET_CYCLES}; cycle < {RUN_CYCLES}; cycle = cycle + 1) begin",
        "      @(negedge clk);",
        "      check_outputs;",
        "      drive_inputs;",
        "      if (cycle == -1) rst_n = 1'b1;",
        "      @(posedge clk);",
        "      if (rst_n) released = released + 1;",
        "    end",
        f'    $display("tb_gls_x: {args.unit}: %0d reset and %0d released cycles checked, %0d errors", '
        f"{RESET_CYCLES}, {RUN_CYCLES}, errors);",
        '    if (errors == 0) $display("tb_gls_x: PASS");',
        '    else $display("tb_gls_x: FAIL");',
        "    $finish;",
        "  end",
        "",
        "endmodule",
    ]
    text = "\n".join(lines) + "\n"
    with open(args.out, "w") as out:
        out.write(text)
    print(f"gls_xcheck_tb: {args.unit}, {len(ports)} ports, {len(known)} outputs checked, wrote {args.out}")


if __name__ == "__main__":
    main()
