#!/usr/bin/env python3
# Coverage summary of the RTL

import argparse
import re
import sys
from collections import defaultdict


def parse_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            match = re.match(r"C '(.*)' (\d+)\s*$", text)
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            fields["count"] = int(match.group(2))
            fields["record"] = text
            points.append(fields)
    return points


def span_lines(span, first):
    lines = set()
    for part in (span or str(first)).split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 3)
            if len(fields) < 4 or fields[2] not in ("line", "branch", "all"):
                sys.exit(f"coverage: {path}:{number}: expected file, lines, kind (line, branch or all) and a reason")
            low, _, high = fields[1].partition("-")
            exclusions.append({
                "file": fields[0],
                "low": int(low),
                "high": int(high or low),
                "kind": fields[2],
                "reason": fields[3],
                "where": f"{path}:{number}",
                "used": 0,
            })
    return exclusions


def excluded(exclusions, file, line, kind):
    for entry in exclusions:
        if entry["file"] == file and entry["low"] <= line <= entry["high"] and entry["kind"] in (kind, "all"):
            entry["used"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--prefix", default="rtl/")
    parser.add_argument("--limit", type=float, default=90.0)
    parser.add_argument("--rtl-data", required=True)
    parser.add_argument("--missed", required=True)
    parser.add_argument("--bins", required=True)
    parser.add_argument("--sources", help="file list of the design, to name files without points")
    args = parser.parse_args()

    points = parse_points(args.data)
    exclusions = read_exclusions(args.exclusions)

    # Merge the points of every parameter set onto source positions
    line_hits = defaultdict(dict)
    branch_hits = defaultdict(dict)
    user_points = []
    rtl_records = []
    for point in points:
        file = point.get("f", "")
        kind = point.get("t", "")
        if kind == "covergroup":
            user_points.append(point)
            continue
        if not file.startswith(args.prefix):
            continue
        rtl_records.append(point["record"])
        line = int(point.get("l", "0"))

        # Count a line as run when any point that spans it was hit, as the lcov export does
        if kind in ("line", "branch"):
            for covered in span_lines(point.get("S"), line):
                line_hits[file][covered] = line_hits[file].get(covered, 0) + point["count"]
        if kind == "branch":
            key = (line, int(point.get("n", "0")), point.get("o", ""))
            branch_hits[file][key] = branch_hits[file].get(key, 0) + point["count"]

    # Keep the RTL points for the annotated sources
    with open(args.rtl_data, "w", encoding="utf-8") as rtl_data:
        rtl_data.write("# SystemC::Coverage-3\n")
        rtl_data.writelines(rtl_records)

    files = sorted(set(line_hits) | set(branch_hits))
    if not files:
        print(f"coverage: no line or branch point of {args.prefix} in {args.data}")
        return 1

    # Count each file, leaving out the excluded positions
    rows = []
    missed = defaultdict(list)
    totals = [0, 0, 0, 0]
    for file in files:
        line_total = line_hit = branch_total = branch_hit = 0
        for line, count in sorted(line_hits[file].items()):
            if excluded(exclusions, file, line, "line"):
                continue
            line_total += 1
            if count:
                line_hit += 1
            else:
                missed[file].append(f"{line} line")
        for (line, column, arm), count in sorted(branch_hits[file].items()):
            if excluded(exclusions, file, line, "branch"):
                continue
            branch_total += 1
            if count:
                branch_hit += 1
            else:
                missed[file].append(f"{line}:{column} {arm}")
        rows.append((file, line_hit, line_total, branch_hit, branch_total))
        totals = [totals[0] + line_hit, totals[1] + line_total, totals[2] + branch_hit, totals[3] + branch_total]

    # Print the table
    width = max(len(file) for file in files)
    print(f"{'file':<{width}}  {'lines':>13} {'%':>6}  {'branches':>13} {'%':>6}")
    for file, line_hit, line_total, branch_hit, branch_total in rows:
        flag = "" if min(percent(line_hit, line_total), percent(branch_hit, branch_total)) >= args.limit else "  below"
        print(f"{file:<{width}}  {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):6.1f}  "
              f"{branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f}{flag}")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"{'total':<{width}}  {totals[0]:>6}/{totals[1]:<6} {line_percent:6.1f}  "
          f"{totals[2]:>6}/{totals[3]:<6} {branch_percent:6.1f}")

    # Name the design files that hold no point, such as packages and wiring
    if args.sources:
        with open(args.sources, encoding="utf-8") as listing:
            sources = [text.strip() for text in listing if text.strip() and not text.startswith("-")]
        empty = [file for file in sources if file not in files]
        if empty:
            print(f"coverage: {len(empty)} files of {args.sources} hold no line or branch point: {' '.join(empty)}")

    # Write the missed positions
    with open(args.missed, "w", encoding="utf-8") as report:
        for file in files:
            if missed[file]:
                report.write(f"{file}\n")
                for position in missed[file]:
                    report.write(f"  {position}\n")

    # Report the covergroup bins per coverpoint and cross
    failed = 0
    groups = defaultdict(list)
    for point in user_points:
        if point.get("bin_type") in ("ignore", "illegal", "default"):
            continue
        group, _, item = point.get("h", "").replace("__vlAnonCG_", "").rpartition(".")
        groups[(point.get("f", ""), group)].append((item, point["count"]))
    with open(args.bins, "w", encoding="utf-8") as report:
        if not groups:
            print("coverage: no covergroup bin in the data")
            report.write("no covergroup bin in the data\n")
        for (file, group), bins in sorted(groups.items()):
            hit = sum(1 for _, count in bins if count)
            print(f"coverage: {file} {group}: {hit} of {len(bins)} bins hit")
            report.write(f"{file} {group}: {hit} of {len(bins)} bins hit\n")
            for item, count in bins:
                report.write(f"  {item} {count}\n")

    # Flag exclusions that match nothing, since the source has moved under them
    for entry in exclusions:
        if not entry["used"]:
            print(f"coverage: exclusion at {entry['where']} matches no point of {entry['file']}")
            failed = 1

    print(f"coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, limit {args.limit:.0f}%")
    if line_percent < args.limit or branch_percent < args.limit:
        failed = 1
    return failed


if __name__ == "__main__":
    sys.exit(main())
