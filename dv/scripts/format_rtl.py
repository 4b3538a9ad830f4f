#!/usr/bin/env python3
# Verible formatting of the RTL

import argparse
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
MUTANTS = ROOT / "dv" / "mutants" / "table.tsv"
FAULTS = ROOT / "dv" / "formal" / "faults.tsv"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
SUFFIXES = (".sv", ".svh", ".v")
STRING = re.compile(r'"(?:\\.|[^"\\\n])*"')


def fail(message):
    print(f"format: {message}")
    sys.exit(1)


def rtl_files():
    files = sorted(path for path in RTL.rglob("*") if path.is_file() and path.suffix in SUFFIXES)
    if not files:
        fail("no SystemVerilog file found under rtl/")
    return files


# Run the formatter on one file and return its output
def formatted(tool, flags, path):
    # Without --failsafe_success=false a file that does not parse passes unchanged
    result = subprocess.run([tool, *flags, "--failsafe_success=false", str(path)],
                            capture_output=True, text=True)
    if result.returncode != 0:
        fail(f"verible-verilog-format failed on {path.relative_to(ROOT)}:\n"
             f"{result.stderr.strip()}")
    return result.stdout


# Line of every character that is not white space
def char_lines(text):
    return [number for number, line in enumerate(text.split("\n"), 1)
            for char in line if not char.isspace()]


class LineMap:
    """Maps old lines to new lines of a file whose change is white space only"""

    def __init__(self, name, old, new):
        old_chars = "".join(old.split())
        new_chars = "".join(new.split())
        if old_chars != new_chars or STRING.findall(old) != STRING.findall(new):
            fail(f"{name}: the formatter changed more than white space")
        self.old_lines = old.split("\n")
        self.new_lines = new.split("\n")
        self.to_new = {}
        self.to_old = {}
        for before, after in zip(char_lines(old), char_lines(new)):
            self.to_new.setdefault(before, set()).add(after)
            self.to_old.setdefault(after, set()).add(before)

    # New line of an old line whose statement neither split nor joined, else None
    def single(self, line):
        targets = self.to_new.get(line, set())
        if len(targets) == 1:
            target = next(iter(targets))
            if self.to_old[target] == {line}:
                return target
        return None

    # New range of an old range, or None where a new line mixes inside and outside
    def span(self, low, high):
        targets = set()
        for line in range(low, high + 1):
            targets |= self.to_new.get(line, set())
        if not targets:
            return None
        first, last = min(targets), max(targets)
        for line in range(first, last + 1):
            if not self.to_old.get(line, set()) <= set(range(low, high + 1)):
                return None
        return first, last

    def describe(self, line):
        targets = sorted(self.to_new.get(line, set()))
        return "; ".join(f"line {target}: {self.new_lines[target - 1]!r}" for target in targets)


# Carry a one-line fault from the old form of its line to the new form
def move_fault(old, new, reformatted):
    if old == reformatted:
        return new
    start = 0
    while start < min(len(old), len(new)) and old[start] == new[start]:
        start += 1
    end = 0
    while end < min(len(old), len(new)) - start and old[-1 - end] == new[-1 - end]:
        end += 1
    old_core = old[start:len(old) - end]
    new_core = new[start:len(new) - end]
    if not old_core or old_core != old_core.strip():
        return None
    # Find the same place after the same count of characters that are not white space
    before = len("".join(old[:start].split()))
    index = 0
    seen = 0
    while index < len(reformatted) and (seen < before or reformatted[index].isspace()):
        if not reformatted[index].isspace():
            seen += 1
        index += 1
    if reformatted[index:index + len(old_core)] != old_core:
        return None
    return reformatted[:index] + new_core + reformatted[index + len(old_core):]


# Lines of a tab-separated table, and the index and fields of each row
def table_rows(path, width):
    lines = path.read_text().split("\n")
    rows = []
    for index, line in enumerate(lines):
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != width:
            fail(f"{path.relative_to(ROOT)}: unparsed row {line[:60]!r}")
        rows.append((index, fields))
    return lines, rows


# Move the mutant rows by line number and text
def update_mutants(maps, problems, notes):
    lines, rows = table_rows(MUTANTS, 8)
    for index, fields in rows:
        name, file, number = fields[0], fields[2], int(fields[3])
        if file not in maps:
            continue
        line_map = maps[file]
        if line_map.old_lines[number - 1] != fields[5]:
            problems.append(f"{name}: {file}:{number} does not hold its old text before formatting")
            continue
        target = line_map.single(number)
        if target is None:
            problems.append(f"{name}: {file}:{number} {fields[5]!r} becomes {line_map.describe(number)}")
            continue
        text = line_map.new_lines[target - 1]
        mutant = move_fault(fields[5], fields[6], text)
        if mutant is None:
            problems.append(f"{name}: {file}:{number} becomes {text!r} and the fault cannot follow")
            continue
        if target != number or text != fields[5]:
            notes.append(f"{name}: {file} line {number} -> {target}"
                         + ("" if text == fields[5] else f", text {text!r}"))
        fields[3], fields[5], fields[6] = str(target), text, mutant
        lines[index] = "\t".join(fields)
    return "\n".join(lines)


# Follow the planted faults of the proofs, which match their whole line once
def update_faults(maps, problems, notes):
    lines, rows = table_rows(FAULTS, 6)
    for index, fields in rows:
        file, old, new = fields[1], fields[2], fields[3]
        if file not in maps:
            continue
        line_map = maps[file]
        matches = [number for number, text in enumerate(line_map.old_lines, 1) if text == old]
        if len(matches) != 1:
            problems.append(f"fault {fields[0]} in {file}: old text found {len(matches)} times")
            continue
        target = line_map.single(matches[0])
        text = line_map.new_lines[target - 1] if target else None
        fault = move_fault(old, new, text) if text is not None else None
        if fault is None:
            problems.append(f"fault {fields[0]} in {file}: {old!r} becomes "
                            f"{line_map.describe(matches[0])}")
            continue
        if text != old:
            notes.append(f"fault {fields[0]} in {file}: text {text!r}")
        fields[2], fields[3] = text, fault
        lines[index] = "\t".join(fields)
    return "\n".join(lines)


# Move the line ranges of the coverage exclusions
def update_exclusions(maps, problems, notes):
    rows = EXCLUSIONS.read_text().split("\n")
    for index, row in enumerate(rows):
        if not row.strip() or row.lstrip().startswith("#"):
            continue
        fields = row.split(None, 3)
        if len(fields) < 4:
            fail(f"{EXCLUSIONS.relative_to(ROOT)}: unparsed row {row[:60]!r}")
        if fields[2] in ("cover", "bin"):
            continue
        file = fields[0]
        if file not in maps:
            continue
        low, dash, high = fields[1].partition("-")
        if not (low.isdigit() and (high or low).isdigit()):
            fail(f"{EXCLUSIONS.relative_to(ROOT)}: unparsed lines {fields[1]!r}")
        low, high = int(low), int(high or low)
        span = maps[file].span(low, high)
        if span is None:
            problems.append(f"exclusion {file} {fields[1]}: the range does not map to whole lines")
            continue
        lines = str(span[0]) if span[0] == span[1] and not dash else f"{span[0]}-{span[1]}"
        if lines != fields[1]:
            notes.append(f"exclusion {file} {fields[1]} -> {lines}")
            rows[index] = re.sub(r"^(\s*\S+\s+)\S+", lambda match: match.group(1) + lines, row,
                                 count=1)
    return "\n".join(rows)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=("check", "write"))
    parser.add_argument("flags", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    tool = shutil.which("verible-verilog-format")
    if tool is None:
        fail("verible-verilog-format is not on PATH")

    # Format every file to memory first
    files = rtl_files()
    print(f"format: verible-verilog-format {' '.join(args.flags)} on {len(files)} files of rtl/")
    changed = {}
    for path in files:
        old = path.read_text()
        new = formatted(tool, args.flags, path)
        if new != old:
            changed[str(path.relative_to(ROOT))] = (path, old, new)

    if args.mode == "check":
        for name in changed:
            print(f"format: {name} is not formatted")
        if changed:
            fail(f"{len(changed)} of {len(files)} files need formatting, run make format")
        print(f"format: {len(files)} files formatted")
        return

    # Map the lines and check every table before anything is written
    maps = {name: LineMap(name, old, new) for name, (_, old, new) in changed.items()}
    problems = []
    notes = []
    mutants = update_mutants(maps, problems, notes)
    faults = update_faults(maps, problems, notes)
    exclusions = update_exclusions(maps, problems, notes)
    if problems:
        for problem in problems:
            print(f"format: {problem}")
        fail(f"{len(problems)} table rows cannot follow the formatting, nothing written")

    # Write the sources and the tables
    for name, (path, _, new) in changed.items():
        path.write_text(new)
        print(f"format: wrote {name}")
    MUTANTS.write_text(mutants)
    FAULTS.write_text(faults)
    EXCLUSIONS.write_text(exclusions)
    for note in notes:
        print(f"format: {note}")
    print(f"format: {len(changed)} of {len(files)} files reformatted, {len(notes)} table entries moved")


if __name__ == "__main__":
    main()
