#!/usr/bin/env python3
# ============================================================================
# cov_summary.py : line and branch coverage per RTL file
# ============================================================================
"""Sum line and branch coverage per RTL file from a Verilator coverage file."""

import argparse
import glob
import os
import sys

# ----------------------------------------------------------------------------
# Coverage file
# ----------------------------------------------------------------------------


def read_points(path):
    points = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            key, count = text[3:].rsplit("' ", 1)
            fields = {}
            for item in key.split("\x01")[1:]:
                name, _, value = item.partition("\x02")
                fields[name] = value
            page = fields.get("page", "").split("/")[0]
            if page not in ("v_line", "v_branch"):
                continue
            source = os.path.normpath(fields["f"])
            ident = (source, int(fields["l"]), fields.get("n", ""), page,
                     fields.get("o", ""))
            entry = points.setdefault(ident, [0, fields.get("S", "")])
            entry[0] += int(count)
    return points


def span_lines(span, line):
    if not span:
        return {line}
    lines = set()
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    entries = []
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            if not text.strip() or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            if len(parts) != 4 or not parts[3]:
                sys.exit(f"{path}: entry without a reason: {text.strip()}")
            entries.append(tuple(parts[:3]))
    return entries


def apply_exclusions(points, entries):
    sources = {}
    used = set()
    for ident in list(points):
        source, line, _, _, comment = ident
        for entry in entries:
            if entry[0] != source or entry[1] != comment:
                continue
            if source not in sources:
                with open(source, encoding="utf-8") as handle:
                    sources[source] = handle.read().splitlines()
            text = sources[source]
            if 0 < line <= len(text) and text[line - 1].strip() == entry[2]:
                del points[ident]
                used.add(entry)
                break
    for entry in entries:
        if entry not in used:
            print(f"warning: exclusion matches no point: {' | '.join(entry)}")
    return len(used)


# ----------------------------------------------------------------------------
# Per-file totals
# ----------------------------------------------------------------------------


def summarize(points, sources):
    files = {source: {"lines": {}, "branches": [0, 0], "missed": []}
             for source in sources}
    for (source, line, _, page, comment), (count, span) in points.items():
        if source not in files:
            continue
        record = files[source]
        for number in span_lines(span, line):
            record["lines"][number] = record["lines"].get(number, False) or count > 0
        if page == "v_branch" or comment == "case":
            record["branches"][0] += 1
            record["branches"][1] += count > 0
        if count == 0:
            record["missed"].append((line, comment))
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data")
    parser.add_argument("--files", default="rtl/*.v")
    parser.add_argument("--exclude", help="exclusions file")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--missed", help="write unhit points to this file")
    args = parser.parse_args()

    sources = sorted(os.path.normpath(path) for path in glob.glob(args.files))
    points = read_points(args.data)
    if not any(ident[0] in sources for ident in points):
        sys.exit(f"no coverage points for {args.files} in {args.data}")
    excluded = apply_exclusions(points, read_exclusions(args.exclude)) if args.exclude else 0
    files = summarize(points, sources)

    # Table
    row = "{:<28} {:>6} {:>6} {:>7} {:>6} {:>6} {:>7}"
    print(row.format("File", "Lines", "Hit", "Line %", "Branch", "Hit", "Br %"))
    line_sum = [0, 0]
    branch_sum = [0, 0]
    for source in sorted(files):
        record = files[source]
        lines = len(record["lines"])
        lines_hit = sum(record["lines"].values())
        branches, branches_hit = record["branches"]
        line_sum[0] += lines
        line_sum[1] += lines_hit
        branch_sum[0] += branches
        branch_sum[1] += branches_hit
        if not lines and not branches:
            print(row.format(os.path.basename(source), 0, 0, "-", 0, 0, "-"))
            continue
        print(row.format(os.path.basename(source), lines, lines_hit,
                         f"{percent(lines_hit, lines):.1f}", branches,
                         branches_hit, f"{percent(branches_hit, branches):.1f}"))
    line_pct = percent(line_sum[1], line_sum[0])
    branch_pct = percent(branch_sum[1], branch_sum[0])
    print(row.format("Total", line_sum[0], line_sum[1], f"{line_pct:.1f}",
                     branch_sum[0], branch_sum[1], f"{branch_pct:.1f}"))

    # Unhit points
    if args.missed:
        with open(args.missed, "w", encoding="utf-8") as handle:
            for source in sorted(files):
                for line, comment in sorted(files[source]["missed"]):
                    handle.write(f"{source}:{line} {comment}\n")

    below = [name for name, value in (("line", line_pct), ("branch", branch_pct))
             if value < args.target]
    print(f"excluded points: {excluded}")
    print(f"coverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}%")
    sys.exit(2 if below else 0)


if __name__ == "__main__":
    main()
