#!/usr/bin/env python3
# Layout results table

import json
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read_metric(path, key):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    metrics = json.loads(path.read_text())
    if key not in metrics:
        raise ReportError(f"{path} has no {key}")
    return metrics[key]


def read_summary(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    summary = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"(WC|BC) (setup|hold) (-?[0-9.]+)", line)
        if match:
            summary[(match[1], match[2])] = float(match[3])
            continue
        match = re.fullmatch(r"nets (routed|unrouted) ([0-9]+)", line)
        if match:
            summary[match[1]] = int(match[2])
            continue
        raise ReportError(f"{path}: cannot parse '{line}'")
    needed = [(c, k) for c in ("WC", "BC") for k in ("setup", "hold")] + ["routed", "unrouted"]
    for key in needed:
        if key not in summary:
            raise ReportError(f"{path} has no {key}")
    return summary


def read_links(path):
    """Worst slack through the link ports of the unit, where its layout wrote them."""
    if not path.is_file():
        return []
    links = []
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"(WC|BC) (input|output) (\w+) ([0-9]+) setup (-?[0-9.]+)", line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        links.append((match[1], match[2], match[3], int(match[4]), float(match[5])))
    return links


def read_unit(folder):
    unit = folder.name
    logs = folder / "logs" / "asap7" / unit / "base"
    reports = folder / "reports" / "asap7" / unit / "base"
    params_path = folder / "params.txt"
    if not params_path.is_file():
        raise ReportError(f"{params_path} is missing")
    params = params_path.read_text().split()
    commit_path = folder / "rtl_commit.txt"
    if not commit_path.is_file():
        raise ReportError(f"{commit_path} is missing")
    commit = commit_path.read_text().split()
    if not commit or not re.fullmatch(r"[0-9a-f]{7,40}", commit[0]) or commit[1:] not in ([], ["modified"]):
        raise ReportError(f"{commit_path}: cannot parse '{' '.join(commit)}'")
    final = logs / "6_report.json"
    row = {
        "unit": unit,
        "commit": " ".join(commit),
        "size": ", ".join(f"{k}={v}" for k, v in zip(params[::2], params[1::2])) or "full",
        "cells": read_metric(final, "finish__design__instance__count__stdcell"),
        "area": read_metric(final, "finish__design__instance__area__stdcell"),
        "macros": read_metric(final, "finish__design__instance__count__macros"),
        "drc": read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"),
    }
    row.update(read_summary(reports / "6_corner_slack.rpt"))
    row["links"] = read_links(reports / "6_link_slack.rpt")
    return row


def misses(row):
    found = []
    if row["commit"].endswith("modified"):
        found.append("run on RTL with uncommitted changes")
    if row["unrouted"]:
        found.append(f"{row['unrouted']} unrouted nets")
    if row["drc"]:
        found.append(f"{row['drc']} DRC violations")
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            if row[(corner, check)] < 0:
                found.append(f"{check} slack {row[(corner, check)]:.0f} ps at {corner}")
    return found


def main():
    if len(sys.argv) < 2:
        sys.exit("pnr_report: give the unit folders of make pnr")
    rows = []
    failed = False
    for name in sys.argv[1:]:
        folder = Path(name)
        print(f"pnr_report: reading {folder}", file=sys.stderr)
        try:
            rows.append(read_unit(folder))
        except (ReportError, ValueError) as error:
            print(f"pnr_report: FAIL {folder.name}: {error}", file=sys.stderr)
            failed = True

    print("| Unit | Size run | RTL commit | Cells | Area (um^2) | Macros | WC setup | WC hold | BC setup | BC hold "
          "| Nets routed / unrouted | DRC |")
    print("|---|---|---|---|---|---|---|---|---|---|---|---|")
    missed = []
    for row in rows:
        slack = " | ".join(f"{row[(c, k)]:,.0f}" for c in ("WC", "BC") for k in ("setup", "hold"))
        print(f"| {row['unit']} | {row['size']} | {row['commit']} | {row['cells']:,} | {row['area']:,.0f} | {row['macros']} "
              f"| {slack} | {row['routed']:,} / {row['unrouted']} | {row['drc']} |")
        for miss in misses(row):
            missed.append(f"{row['unit']}: {miss}")

    # List the slack of each link port, which the WC and BC setup above include
    for row in rows:
        for corner, direction, port, time, slack in row["links"]:
            print(f"pnr_report: {row['unit']} {direction} {port} at {time} ps, {corner} setup slack {slack:,.0f} ps",
                  file=sys.stderr)

    for miss in missed:
        print(f"pnr_report: MISS {miss}", file=sys.stderr)
    if failed:
        sys.exit("pnr_report: some reports are missing or unparsed")
    if missed:
        sys.exit(f"pnr_report: {len(missed)} misses")
    print(f"pnr_report: {len(rows)} units routed and timed clean", file=sys.stderr)


if __name__ == "__main__":
    main()
