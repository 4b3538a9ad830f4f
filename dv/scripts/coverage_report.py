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
                if text.startswith("#") or not text.strip():
                    continue
                sys.exit(f"coverage: {path}: unparsed line {text.strip()[:80]}")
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
            if len(fields) < 4 or fields[2] not in ("line", "branch", "all", "cover", "bin"):
                sys.exit(f"coverage: {path}:{number}: expected file, lines or point name, "
                         "kind (line, branch, all, cover or bin) and a reason")
            entry = {
                "file": fields[0],
                "kind": fields[2],
                "reason": fields[3],
                "where": f"{path}:{number}",
                "used": 0,
            }
            if fields[2] in ("cover", "bin"):
                entry["name"] = fields[1]
            else:
                low, _, high = fields[1].partition("-")
                if not (low.isdigit() and (high or low).isdigit()):
                    sys.exit(f"coverage: {path}:{number}: expected a line or a range of lines")
                entry["low"] = int(low)
                entry["high"] = int(high or low)
            exclusions.append(entry)
    return exclusions


def excluded_point(exclusions, file, name, kind):
    for entry in exclusions:
        if entry["kind"] == kind and entry["file"] == file and entry["name"] == name:
            entry["used"] += 1
            return entry
    return None


# Name a cover property by file and label, and a bin by its group path
def user_point_key(point):
    if point.get("t") == "covergroup":
        group, _, item = point.get("h", "").replace("__vlAnonCG_", "").rpartition(".")
        return point.get("f", ""), group, item
    return point.get("f", ""), point.get("o", ""), ""


# Read the cover properties that one test hit
def read_user_hits(path):
    hits = set()
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            if "\x01t\x02user\x01" not in text:
                continue
            match = re.match(r"C '(.*)' (\d+)\s*$", text)
            if not match:
                sys.exit(f"coverage: {path}: unparsed cover record {text.strip()[:80]}")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            if int(match.group(2)):
                hits.add((fields.get("f", ""), fields.get("o", "")))
    return hits


def excluded(exclusions, file, line, kind):
    for entry in exclusions:
        if entry["kind"] in ("cover", "bin"):
            continue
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
    parser.add_argument("--covers", required=True, help="report of the cover properties")
    parser.add_argument("--tests", nargs="*", default=[],
                        help="data files of the single tests, to name the tests that hit each cover property")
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
        if kind in ("covergroup", "user"):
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

    # Report the covergroup bins per coverpoint and cross, and fail on an empty bin
    # that has no exclusion
    failed = 0
    groups = defaultdict(dict)
    properties = defaultdict(int)
    for point in user_points:
        if point.get("t") == "user":
            file, name, _ = user_point_key(point)
            if not file or not name:
                print(f"coverage: cover record without a file or label: {point['record'].strip()[:80]}")
                failed = 1
                continue
            properties[(file, name)] += point["count"]
            continue
        if point.get("bin_type") in ("ignore", "illegal", "default"):
            continue
        file, group, item = user_point_key(point)
        groups[(file, group)][item] = groups[(file, group)].get(item, 0) + point["count"]
    unhit = 0
    with open(args.bins, "w", encoding="utf-8") as report:
        if not groups:
            print("coverage: no covergroup bin in the data")
            report.write("no covergroup bin in the data\n")
            failed = 1
        for (file, group), bins in sorted(groups.items()):
            hit = sum(1 for count in bins.values() if count)
            print(f"coverage: {file} {group}: {hit} of {len(bins)} bins hit")
            report.write(f"{file} {group}: {hit} of {len(bins)} bins hit\n")
            for item, count in bins.items():
                note = ""
                if not count:
                    entry = excluded_point(exclusions, file, f"{group.rpartition('::')[2]}.{item}", "bin")
                    if entry:
                        note = f"  excluded: {entry['reason']}"
                    else:
                        note = "  EMPTY"
                        unhit += 1
                        print(f"coverage: empty bin {file} {group}.{item} has no exclusion")
                report.write(f"  {item} {count}{note}\n")

    # Report every cover property with the tests that hit it
    test_hits = {}
    for path in args.tests:
        test_hits[path.rpartition("/")[2].removesuffix(".dat")] = read_user_hits(path)
    with open(args.covers, "w", encoding="utf-8") as report:
        if not properties:
            print("coverage: no cover property in the data")
            report.write("no cover property in the data\n")
            failed = 1
        for (file, name), count in sorted(properties.items()):
            tests = sorted(test for test, hits in test_hits.items() if (file, name) in hits)
            note = ""
            if not count:
                entry = excluded_point(exclusions, file, name, "cover")
                if entry:
                    note = f"  excluded: {entry['reason']}"
                else:
                    note = "  NOT HIT"
                    unhit += 1
                    print(f"coverage: cover property {file} {name} not hit and has no exclusion")
            report.write(f"{file} {name} {count}{note}\n")
            if tests:
                report.write(f"  hit by {' '.join(tests)}\n")
        hit = sum(1 for count in properties.values() if count)
        print(f"coverage: {hit} of {len(properties)} cover properties hit")
    if unhit:
        print(f"coverage: {unhit} cover properties and bins not hit and not excluded")
        failed = 1

    # Flag exclusions that match nothing, since the source has moved under them or the
    # excluded cover point is now hit
    for entry in exclusions:
        if not entry["used"]:
            what = "unhit cover point or bin" if entry["kind"] in ("cover", "bin") else "point"
            print(f"coverage: exclusion at {entry['where']} matches no {what} of {entry['file']}")
            failed = 1

    print(f"coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, limit {args.limit:.0f}%")
    if line_percent < args.limit or branch_percent < args.limit:
        failed = 1
    return failed


if __name__ == "__main__":
    sys.exit(main())
