#!/usr/bin/env python3
"""Summary of make synth: every unit's own timing and the top's timing over the unit models."""

import re
import sys
from pathlib import Path

UNIT_LINE = re.compile(
    r"^unit_sta: (\S+), (\d+) cells, (\d+) flops, (\d+) macros, "
    r"worst slack (-?\d+) ps, tns (-?\d+) ps$", re.M)
TOP_LINE = re.compile(
    r"^top_sta: (\S+) over unit models, (\d+) cells, (\d+) flops, (\d+) macros, "
    r"worst slack (-?\d+) ps, tns (-?\d+) ps, (\d+) failing endpoints$", re.M)
MODEL_LINE = re.compile(r"^unit_ilm: (\S+), (\d+) cells, .* (\d+) kept with", re.M)
ENDPOINT_LINE = re.compile(r"^(\S+) (?:\((\S+)\) )?\s*(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$")


def read_stat(path):
    """Cell counts by type from a Yosys stat report."""
    counts = {}
    total = None
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) < 2 or not fields[0].isdigit():
            continue
        if fields[-1] == "cells":
            total = int(fields[0])
        elif re.fullmatch(r"[A-Za-z]\w*", fields[-1]) and fields[-1] not in ("wires", "bits", "ports"):
            counts[fields[-1]] = counts.get(fields[-1], 0) + int(fields[0])
    if total is None:
        raise ValueError(f"no cell total in {path}")
    return total, counts


def endpoint_group(name):
    """Collapse bit and instance indices so the bits of one register share a group."""
    name = name.replace("\\", "")
    return re.sub(r"\[\d+\]", "[*]", re.sub(r"_\d+(?=/)", "_*", name))


def main():
    syn_dir = Path(sys.argv[1])
    top = sys.argv[2]
    units = sys.argv[3:]
    problems = []

    # Read every unit's own timing and model
    timing = {}
    models = {}
    boxes = {}
    for unit in units:
        unit_dir = syn_dir / unit
        print(f"synth_report: reading {unit}")
        try:
            match = UNIT_LINE.search((unit_dir / "sta.log").read_text())
        except OSError as error:
            problems.append(f"{unit}: no timing log ({error.strerror})")
            continue
        if not match or match.group(1) != unit:
            problems.append(f"{unit}: no summary line in {unit_dir / 'sta.log'}")
            continue
        timing[unit] = [int(value) for value in match.groups()[1:]]
        try:
            _, counts = read_stat(unit_dir / "stat.txt")
            boxes[unit] = {name: count for name, count in counts.items() if name in units}
        except (OSError, ValueError) as error:
            problems.append(f"{unit}: {error}")
        model_log = unit_dir / "ilm.log"
        if model_log.exists():
            match = MODEL_LINE.search(model_log.read_text())
            if match:
                models[unit] = int(match.group(3))

    # Read the top's own cells and its timing over the models
    top_dir = syn_dir / top
    top_timing = None
    endpoints = []
    instances = {}
    top_own = None
    try:
        total, counts = read_stat(top_dir / "stat.txt")
        instances = {name: count for name, count in counts.items() if name in units}
        top_own = [total - sum(instances.values()),
                   sum(count for name, count in counts.items() if "DFF" in name),
                   sum(count for name, count in counts.items() if name.startswith("fakeram"))]
    except (OSError, ValueError) as error:
        problems.append(f"{top}: {error}")
    try:
        text = (top_dir / "sta.log").read_text()
        match = TOP_LINE.search(text)
        if match:
            top_timing = [int(value) for value in match.groups()[1:]]
        else:
            problems.append(f"{top}: no summary line in {top_dir / 'sta.log'}")
        in_table = False
        for line in text.splitlines():
            if line.startswith("Endpoint"):
                in_table = not endpoints
                continue
            if in_table and line.startswith("---"):
                continue
            if in_table:
                if not line.strip():
                    in_table = False
                    continue
                found = ENDPOINT_LINE.match(line.strip())
                if not found:
                    problems.append(f"{top}: unparsed endpoint line: {line.strip()}")
                    continue
                endpoints.append((found.group(1), float(found.group(5))))
        if top_timing and not endpoints:
            problems.append(f"{top}: no endpoint table in {top_dir / 'sta.log'}")
    except OSError as error:
        problems.append(f"{top}: no timing log ({error.strerror})")

    # Count the instances of each unit, boxes through their parents
    direct = dict(instances)
    for unit in units:
        if unit in instances:
            continue
        parents = [parent for parent in units if unit in boxes.get(parent, {})]
        if parents:
            instances[unit] = sum(instances.get(parent, 0) * boxes[parent][unit] for parent in parents)
        elif unit in timing:
            problems.append(f"{unit}: instantiated neither by {top} nor by another unit")

    # Print the table of units and the whole
    print(f"{'unit':24} {'inst':>5} {'cells':>10} {'flops':>8} {'macros':>6} {'slack ps':>9} {'model cells':>11}")
    for unit in units:
        if unit not in timing:
            continue
        cells, flops, macros, slack, _ = timing[unit]
        model = models.get(unit)
        model_text = f"{model:11d}" if model is not None else f"{'-':>11}"
        print(f"{unit:24} {instances.get(unit, 0):5d} {cells:10d} {flops:8d} {macros:6d} {slack:9d} {model_text}")
    if top_own and top_timing and not problems:
        whole = list(top_own)
        for unit, count in direct.items():
            for index in range(3):
                whole[index] += count * timing[unit][index]
        worst = min([top_timing[3]] + [timing[unit][3] for unit in timing])
        print(f"{top + ' own logic':24} {1:5d} {top_own[0]:10d} {top_own[1]:8d} {top_own[2]:6d} {'-':>9} {'-':>11}")
        print(f"{top + ' over models':24} {1:5d} {top_timing[0]:10d} {top_timing[1]:8d} {top_timing[2]:6d} {top_timing[3]:9d} {'-':>11}")
        print(f"{'whole hierarchy':24} {1:5d} {whole[0]:10d} {whole[1]:8d} {whole[2]:6d} {worst:9d} {'-':>11}")

    # Group the worst endpoints of the top by register
    if endpoints:
        groups = {}
        for name, slack in endpoints:
            key = endpoint_group(name)
            worst, number = groups.get(key, (slack, 0))
            groups[key] = (min(worst, slack), number + 1)
        print(f"\nWorst endpoint groups of {top} over the unit models, of the {len(endpoints)} worst endpoints")
        print(f"{'slack ps':>9} {'count':>6}  endpoint")
        for key, (slack, number) in sorted(groups.items(), key=lambda item: item[1][0])[:20]:
            print(f"{slack:9.0f} {number:6d}  {key}")

    # Fail on anything missing, then on timing
    if problems:
        for problem in problems:
            print(f"synth_report: FAIL {problem}")
        return 2
    failing = [unit for unit in timing if timing[unit][3] < 0]
    if top_timing[3] < 0:
        failing.append(f"{top} over models ({top_timing[5]} failing endpoints)")
    if failing:
        print(f"synth_report: FAIL negative slack in {', '.join(failing)}")
        return 1
    print("synth_report: PASS every unit and the top meet 3.0 ns")
    return 0


if __name__ == "__main__":
    sys.exit(main())
