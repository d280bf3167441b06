#!/usr/bin/env python3
"""Timing table of the synthesis summaries."""

import argparse
import re
import sys
from pathlib import Path

FIELDS = {
    "top": str,
    "period_ps": float,
    "slack_estimate_ps": float,
    "slack_unbuffered_ps": float,
    "path_start": str,
    "path_end": str,
    "path_depth": int,
    "cells": int,
    "registers": int,
    "area_um2": float,
}

BEGIN_MARK = ".. begin generated synthesis table"
END_MARK = ".. end generated synthesis table"


def fail(message: str) -> None:
    sys.exit(f"synth table: {message}")


def read_summary(path: Path) -> dict:
    if not path.exists():
        fail(f"{path} is missing")
    figures = {}
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        if key not in FIELDS or not value:
            fail(f"unparsed line in {path}: {line}")
        try:
            figures[key] = FIELDS[key](value)
        except ValueError:
            fail(f"bad value in {path}: {line}")
    missing = [key for key in FIELDS if key not in figures]
    if missing:
        fail(f"{path} has no {', '.join(missing)}")
    return figures


def read_commit(path: Path) -> str:
    if not path.exists():
        fail(f"{path} is missing, so the commit of the run is unknown")
    record = {}
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        if key not in ("commit", "tree") or not value:
            fail(f"unparsed line in {path}: {line}")
        record[key] = value
    if set(record) != {"commit", "tree"} or record["tree"] not in ("clean", "modified"):
        fail(f"{path} does not give a commit and a clean or modified tree")
    if record["tree"] == "modified":
        return f"``{record['commit']}`` with uncommitted changes"
    return f"``{record['commit']}``"


# Name a register by its source name, without the cell suffix and pin
def point_name(point: str) -> str:
    return re.sub(r"\$_[A-Za-z0-9_]+_/[A-Z0-9]+$", "", point)


def table_lines(rows: list) -> list:
    header = ["Unit", "Slack", "Unrepaired", "Depth", "Worst path", "Cells", "Registers"]
    widths = [max(len(row[i]) for row in rows + [header]) for i in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(name.ljust(width) for name, width in zip(header, widths)).rstrip(), rule]
    for row in rows:
        lines.append("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    lines.append(rule)
    return lines


def commit_sentence(commits: dict, units: list) -> str:
    groups = {}
    for unit in units:
        groups.setdefault(commits[unit], []).append(unit)
    if len(groups) == 1:
        return f"Every row was measured on commit {next(iter(groups))}."
    sentences = []
    for commit, members in groups.items():
        names = [f"``{unit}``" for unit in members]
        listed = names[0] if len(names) == 1 else ", ".join(names[:-1]) + " and " + names[-1]
        noun = "row" if len(names) == 1 else "rows"
        verb = "was" if len(names) == 1 else "were"
        sentences.append(f"The {noun} of {listed} {verb} measured on commit {commit}.")
    return " ".join(sentences)


def wrap(text: str, width: int = 88) -> list:
    lines, line = [], ""
    for word in text.split():
        if line and len(line) + 1 + len(word) > width:
            lines.append(line)
            line = word
        else:
            line = f"{line} {word}" if line else word
    if line:
        lines.append(line)
    return lines


def write_doc(doc: Path, block: list) -> None:
    if not doc.exists():
        fail(f"{doc} is missing")
    lines = doc.read_text().splitlines()
    if lines.count(BEGIN_MARK) != 1 or lines.count(END_MARK) != 1:
        fail(f"{doc} must hold exactly one pair of the lines '{BEGIN_MARK}' and '{END_MARK}'")
    begin = lines.index(BEGIN_MARK)
    end = lines.index(END_MARK)
    if end < begin:
        fail(f"{doc} has its end mark before its begin mark")
    lines[begin + 1:end] = [""] + block + [""]
    doc.write_text("\n".join(lines) + "\n")


def main() -> int:
    parser = argparse.ArgumentParser(description="Timing table of the synthesis summaries")
    parser.add_argument("--doc", type=Path, help="document whose generated table is replaced")
    parser.add_argument("build", type=Path, help="synthesis build folder")
    parser.add_argument("units", nargs="+", help="tops to list, the full design first")
    arguments = parser.parse_args()

    # Read every summary and commit record before printing
    rows, commits, summaries = [], {}, {}
    for unit in arguments.units:
        print(f"synth table: reading {unit}", file=sys.stderr)
        figures = read_summary(arguments.build / unit / "summary.txt")
        if figures["top"] != unit:
            fail(f"{unit}/summary.txt is of {figures['top']}")
        if figures["period_ps"] != 1876.0:
            fail(f"{unit} was timed at {figures['period_ps']} ps, not 1876 ps")
        commits[unit] = read_commit(arguments.build / unit / "commit.txt")
        summaries[unit] = figures
        rows.append([
            unit,
            f"{figures['slack_estimate_ps']:.1f}",
            f"{figures['slack_unbuffered_ps']:.1f}",
            str(figures["path_depth"]),
            f"{point_name(figures['path_start'])} to {point_name(figures['path_end'])}",
            f"{figures['cells']:,}",
            f"{figures['registers']:,}",
        ])

    # Build the block of the document
    first = arguments.units[0]
    top = summaries[first]
    block = [".. This block is written by make synth-table from the synthesis summaries.", ""]
    block += wrap(commit_sentence(commits, arguments.units))
    block += [""] + table_lines(rows) + [""]
    block += wrap(
        f"The ``{first}`` run has {top['registers']:,} registers and "
        f"{top['area_um2']:,.0f} um2 of cells and macros."
    )
    print("\n".join(block))

    # Replace the block in the document
    if arguments.doc is not None:
        write_doc(arguments.doc, block)
        print(f"synth table: wrote the table into {arguments.doc}", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
