#!/usr/bin/env python3
"""Line, branch and cover point coverage of the RTL from merged Verilator counts"""

import argparse
import os
import re
import sys
from collections import defaultdict

AREAS = ["common", "ingress", "lane", "output", "control", "top"]


class ReportError(Exception):
    pass


def in_scope(path):
    return path.startswith("rtl/") and "/checkers/" not in path and path.endswith(".sv")


def area_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def hierarchy(name):
    """Scope name as written in the source, from Verilator's mangled form"""
    return name.replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")


def read_points(path):
    """Branch arms keyed by file, line, column and arm, and the cover property points"""
    branches = defaultdict(int)
    point_lines = defaultdict(set)
    covers = []
    records = 0
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            if not text.startswith("C '"):
                raise ReportError(f"{path}:{number}: not a coverage record")
            end = text.rfind("'")
            try:
                count = int(text[end + 1:].strip())
            except ValueError as error:
                raise ReportError(f"{path}:{number}: bad count") from error
            fields = {}
            for item in text[3:end].split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            for key in ("f", "l", "t"):
                if key not in fields:
                    raise ReportError(f"{path}:{number}: no '{key}' field")
            records += 1
            name = os.path.normpath(fields["f"])

            # Keep every cover property point, wherever it is, for the checker report
            if fields["t"] == "user":
                for key in ("o", "h"):
                    if key not in fields:
                        raise ReportError(f"{path}:{number}: cover point without an '{key}' field")
                covers.append((name, fields["o"], hierarchy(fields["h"]), int(fields["l"]), count))
                continue

            if not in_scope(name):
                continue
            line = int(fields["l"])
            point_lines[name].add(line)
            if fields["t"] not in ("line", "branch"):
                raise ReportError(f"{path}:{number}: unexpected point type {fields['t']}")

            # Every point but a plain block is one arm of an if, case or conditional
            if fields.get("o", "block") != "block":
                branches[(name, line, fields.get("n", ""), fields.get("o", ""))] += count
    if records == 0:
        raise ReportError(f"{path}: no coverage records")
    return branches, point_lines, covers


def read_lines(path):
    """Line counts per file from the lcov file that verilator_coverage writes"""
    lines = defaultdict(dict)
    current = None
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if text.startswith("SF:"):
                current = os.path.normpath(text[3:])
            elif text.startswith("DA:"):
                if current is None:
                    raise ReportError(f"{path}:{number}: DA record outside a file")
                fields = text[3:].split(",")
                if len(fields) < 2:
                    raise ReportError(f"{path}:{number}: bad DA record")
                line, count = int(fields[0]), int(fields[1])
                if in_scope(current):
                    lines[current][line] = max(lines[current].get(line, 0), count)
            elif text == "end_of_record":
                current = None
    if not lines:
        raise ReportError(f"{path}: no line records of the RTL")
    return lines


def read_exclusions(path):
    """Exclusions as file, first line, last line and reason"""
    entries = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3:
                raise ReportError(f"{path}:{number}: needs a file, lines and a reason")
            name, span, reason = parts
            if not os.path.isfile(name):
                raise ReportError(f"{path}:{number}: no file {name}")
            if span == "*":
                first, last = 0, sys.maxsize
            else:
                first_text, _, last_text = span.partition("-")
                try:
                    first = int(first_text)
                    last = int(last_text) if last_text else first
                except ValueError as error:
                    raise ReportError(f"{path}:{number}: bad line range {span}") from error
            entries.append((name, first, last, reason, number))
    return entries


COMMENT_OR_STRING = re.compile(r'//[^\n]*|/\*.*?\*/|"(?:\\.|[^"\\\n])*"', re.S)
COVER = re.compile(r"(?:\b([A-Za-z_]\w*)\s*:\s*)?\bcover\b(\s*property\b)?")


def blank(match):
    """Comment or string replaced by spaces, keeping its line breaks"""
    return re.sub(r"[^\n]", " ", match.group(0))


def read_checker_covers(paths):
    """Labelled cover properties of the checker sources, as (file, label) to line"""
    points = {}
    for path in paths:
        with open(path, encoding="utf-8") as handle:
            text = COMMENT_OR_STRING.sub(blank, handle.read())
        for match in COVER.finditer(text):
            line = text.count("\n", 0, match.start()) + 1
            label = match.group(1)

            # A keyword such as a case default ahead of an unlabelled cover reads like a label
            if label in ("begin", "end", "default", "else"):
                label = None
            if not match.group(2):
                raise ReportError(f"{path}:{line}: a cover that is not a cover property is not counted")
            if not label:
                raise ReportError(f"{path}:{line}: cover property without a label")
            points.setdefault((os.path.normpath(path), label), line)
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cell(hit, total):
    if total == 0:
        return f"{'-':>6}{'':15}"
    return f"{hit:>6}/{total:<6} {percent(hit, total):6.1f}%"


def cover_report(sources, covers, checker_files):
    """Lines of the cover point report and the number of points that fail"""
    out = ["cover points of the checkers (label, source, count, then each instance):"]
    checker_set = {os.path.normpath(path) for path in checker_files}
    instances = defaultdict(lambda: defaultdict(int))
    others = defaultdict(int)
    for name, label, scope, _, count in covers:
        if name in checker_set:
            instances[(name, label)][scope] += count
        else:
            others[(name, label, scope)] += count

    failures = 0
    for key in sorted(set(sources) | set(instances)):
        name, label = key
        if key not in sources:
            failures += 1
            out.append(f"  {label:<32} {name}: in the data but not in the sources, so a build is stale")
            continue
        where = f"{name}:{sources[key]}"
        if key not in instances:
            failures += 1
            out.append(f"  {label:<32} {where:<48} NOT IN THE DATA, no counted test builds it")
            continue
        total = sum(instances[key].values())
        verdict = "" if total > 0 else "  NOT HIT"
        if total == 0:
            failures += 1
        out.append(f"  {label:<32} {where:<48} {total:>10}{verdict}")
        for scope, count in sorted(instances[key].items()):
            out.append(f"      {scope:<74} {count:>10}")
    if not sources and not instances:
        out.append("  none in the checker sources")
    if others:
        out.append("other cover points, outside the checkers and not checked:")
        for (name, label, scope), count in sorted(others.items()):
            out.append(f"  {label:<32} {name}  {scope}  {count}")
    hit = sum(1 for key in sources if sum(instances.get(key, {}).values()) > 0)
    return out, failures, hit, len(sources)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--info", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--output", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--checkers", nargs="*", default=[])
    args = parser.parse_args()

    try:
        branches, point_lines, covers = read_points(args.data)
        lines = read_lines(args.info)
        exclusions = read_exclusions(args.exclusions)
        sources = read_checker_covers(args.checkers)
    except (OSError, ReportError, ValueError) as error:
        print(f"coverage: cannot read the counts or sources: {error}")
        return 2

    # Check that both sources name the same files
    if set(lines) != set(point_lines):
        only = sorted(set(lines) ^ set(point_lines))
        print(f"coverage: the lcov file and the data disagree on files: {' '.join(only)}")
        return 2

    # Drop the excluded lines and branches
    used = set()
    for name, first, last, _, number in exclusions:
        for line in [line for line in lines.get(name, {}) if first <= line <= last]:
            del lines[name][line]
            used.add(number)
        for key in [key for key in branches if key[0] == name and first <= key[1] <= last]:
            del branches[key]
            used.add(number)
    stale = [entry for entry in exclusions if entry[4] not in used]

    # Count per file
    files = sorted(set(lines) | {key[0] for key in branches})
    stats = {}
    missing = defaultdict(list)
    for name in files:
        line_total = len(lines.get(name, {}))
        line_hit = sum(1 for count in lines.get(name, {}).values() if count > 0)
        stats[name] = [line_hit, line_total, 0, 0]
        for line, count in sorted(lines.get(name, {}).items()):
            if count == 0:
                missing[name].append(f"line {line}")
    for (name, line, _, arm), count in sorted(branches.items(), key=lambda item: (item[0][0], item[0][1])):
        stats[name][3] += 1
        if count > 0:
            stats[name][2] += 1
        else:
            missing[name].append(f"branch {arm} at line {line}")

    all_files = []
    for root, _, names in os.walk("rtl"):
        all_files += [os.path.join(root, name) for name in names]
    unmeasured = sorted(path for path in all_files if in_scope(path) and path not in stats)

    out = []
    out.append(f"{'file':<40} {'lines':>21} {'branches':>21}")
    for name in files:
        line_hit, line_total, branch_hit, branch_total = stats[name]
        out.append(f"{name:<40} {cell(line_hit, line_total):>21} {cell(branch_hit, branch_total):>21}")
    out.append("")
    out.append(f"{'area':<40} {'lines':>21} {'branches':>21}")
    totals = [0, 0, 0, 0]
    for area in AREAS:
        sums = [0, 0, 0, 0]
        for name in files:
            if area_of(name) == area:
                sums = [a + b for a, b in zip(sums, stats[name])]
        if sums[1] or sums[3]:
            out.append(f"{area:<40} {cell(sums[0], sums[1]):>21} {cell(sums[2], sums[3]):>21}")
        totals = [a + b for a, b in zip(totals, sums)]
    out.append(f"{'total':<40} {cell(totals[0], totals[1]):>21} {cell(totals[2], totals[3]):>21}")
    out.append("")

    # Rank the least covered files by the share of lines and branches missed
    ranked = sorted(files, key=lambda name: (percent(stats[name][0] + stats[name][2],
                                                     stats[name][1] + stats[name][3]),
                                             -(stats[name][1] + stats[name][3]), name))
    out.append("least covered files:")
    for name in ranked[:20]:
        line_hit, line_total, branch_hit, branch_total = stats[name]
        shown = ", ".join(missing[name][:4]) + (", ..." if len(missing[name]) > 4 else "")
        out.append(f"  {name:<38} {cell(line_hit, line_total)} {cell(branch_hit, branch_total)}  {shown}")
    out.append("")

    if unmeasured:
        out.append("RTL files with no coverage points (only continuous assignments, declarations or "
                   "package functions, or not built by any test):")
        out += [f"  {name}" for name in unmeasured]
    out.append(f"exclusions: {len(exclusions)} entries from {args.exclusions}")
    for name, first, last, reason, number in stale:
        out.append(f"  warning: exclusion on line {number} ({name} {first}-{last}) matches nothing")
    out.append("")

    cover_lines, cover_failures, cover_hit, cover_total = cover_report(sources, covers, args.checkers)
    out += cover_lines
    out.append("")

    # State the verdict plainly
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    met = line_percent >= args.target and branch_percent >= args.target
    if totals[1] == 0 or totals[3] == 0:
        out.append("coverage: no lines or no branches of the RTL were measured")
        met = False
    out.append(f"coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, target "
               f"{args.target:.0f}% {'met' if met else 'NOT MET'}")
    out.append(f"coverage: {cover_hit} of {cover_total} cover points hit"
               + (f", {cover_failures} FAILED" if cover_failures else ""))

    text = "\n".join(out) + "\n"
    sys.stdout.write(text)
    with open(args.output, "w", encoding="utf-8") as handle:
        handle.write(text)

    # List what was missed, for reading next to the annotated sources
    detail = os.path.join(os.path.dirname(args.output), "uncovered.txt")
    with open(detail, "w", encoding="utf-8") as handle:
        for name in files:
            for item in missing[name]:
                handle.write(f"{name}: {item}\n")
    print(f"coverage: report in {args.output}, every missed line and branch in {detail}")
    return 0 if met and cover_failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
