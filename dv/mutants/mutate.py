#!/usr/bin/env python3
# ============================================================================
# mutate.py : apply one mutant to a copy, and report
# ============================================================================

import argparse
import csv
import pathlib
import re
import shutil
import sys

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
ROOT        = pathlib.Path(__file__).resolve().parents[2]
README      = ROOT / "dv" / "mutants" / "README.rst"
MAX_WAIVERS = 2
PASSING     = ("KILLED", "WAIVED", "EQUIVALENT")


def read_table(path):
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))


def find_row(table, mutant):
    for row in table:
        if row["id"] == mutant:
            return row
    sys.exit(f"{mutant}: not in the table")


# ----------------------------------------------------------------------------
# Apply: copy rtl/, change one line, write the file list
# ----------------------------------------------------------------------------
def apply(args):
    row = find_row(read_table(args.table), args.id)
    out = pathlib.Path(args.out)
    copy = out / "rtl"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT / "rtl", copy)

    source = copy / pathlib.Path(row["file"]).name
    lines = source.read_text().splitlines(keepends=True)
    number = int(row["line"])

    # A line moved by later edits is found again by its text, nearest first
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        places = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if not places:
            print(f"STALE {args.id}: {row['file']} no longer holds the old text")
            return 3
        number = min(places, key=lambda place: abs(place - number))
        print(f"{args.id}: old text found at line {number}")
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    source.write_text("".join(lines))

    # unit file list with the one file replaced
    unit = row["test"].split(".", 1)[1]
    unit_list = ROOT / "dv" / "unit" / unit / f"{unit}.f"
    entries = unit_list.read_text().splitlines()
    if row["file"] not in entries:
        print(f"STALE {args.id}: {row['file']} is not in {unit}.f")
        return 3
    mutated = (out / "rtl" / source.name).as_posix()
    entries = [mutated if entry == row["file"] else entry for entry in entries]
    (out / f"{unit}.f").write_text("\n".join(entries) + "\n")
    (out / "unit").write_text(unit + "\n")
    return 0


# ----------------------------------------------------------------------------
# Report: one line per row, and the verdict
# ----------------------------------------------------------------------------
def waivers():
    """Row ids of the waiver table in the README, each with its reason."""
    text = README.read_text() if README.exists() else ""
    section = re.search(r"^\d+\.\s+Waivers\n[=\-~]+\n(.*?)(?=^\d+\.\s+\S.*\n[=\-~]+\n|\Z)",
                        text, re.S | re.M)
    found = {}
    if section:
        for match in re.finditer(r"^\s*\*\s+-\s+(m\d+)\s*\n\s+-\s+(\S.*)$", section.group(1), re.M):
            found[match.group(1)] = match.group(2).strip()
    return found


def report(args):
    table = read_table(args.table)
    results = pathlib.Path(args.results)
    waived = waivers()
    failed = []

    # unmodified design first, or no kill means anything
    for unit in sorted({row["test"].split(".", 1)[1] for row in table}):
        base = results / "base" / f"{unit}.result"
        status = base.read_text().split()[0] if base.exists() else "MISSING"
        print(f"{'base.' + unit:24} {status}")
        if status != "PASS":
            failed.append(f"base.{unit}")

    lines = []
    for row in table:
        result = results / f"{row['id']}.result"
        words = result.read_text().split() if result.exists() else ["MISSING"]
        status = words[0]
        detail = " ".join(words[1:])
        if status in ("SURVIVED", "TIMEOUT") and row["id"] in waived:
            status = "WAIVED"
        if status not in PASSING:
            failed.append(row["id"])
        lines.append("\t".join([row["id"], row["unit"], row["class"], row["test"], status, detail]))
        print(f"{row['id']:5} {row['unit']:13} {row['class']:8} {row['test']:19} {status:9} {detail}")
    (results / "summary.tsv").write_text("\n".join(lines) + "\n")

    killed = sum(1 for line in lines if line.split("\t")[4] == "KILLED")
    print(f"mutants: {killed} of {len(table)} killed, {len(waived)} waived")
    if len(waived) > MAX_WAIVERS:
        print(f"mutants: {len(waived)} waivers, at most {MAX_WAIVERS} allowed")
        return 1
    if failed:
        print("mutants: not passed: " + " ".join(failed))
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser(description="Mutant copies and their report.")
    commands = parser.add_subparsers(dest="command", required=True)
    apply_command = commands.add_parser("apply")
    apply_command.add_argument("table")
    apply_command.add_argument("id")
    apply_command.add_argument("out")
    report_command = commands.add_parser("report")
    report_command.add_argument("table")
    report_command.add_argument("results")
    args = parser.parse_args()
    sys.exit(apply(args) if args.command == "apply" else report(args))


if __name__ == "__main__":
    main()
