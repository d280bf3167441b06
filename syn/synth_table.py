#!/usr/bin/env python3
"""Timing table of the synthesis summaries."""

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


def read_summary(path: Path) -> dict:
    if not path.exists():
        sys.exit(f"synth table: {path} is missing")
    figures = {}
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        if key not in FIELDS or not value:
            sys.exit(f"synth table: unparsed line in {path}: {line}")
        try:
            figures[key] = FIELDS[key](value)
        except ValueError:
            sys.exit(f"synth table: bad value in {path}: {line}")
    missing = [key for key in FIELDS if key not in figures]
    if missing:
        sys.exit(f"synth table: {path} has no {', '.join(missing)}")
    return figures


def main() -> int:
    if len(sys.argv) < 3:
        sys.exit("usage: synth_table.py BUILD_DIR UNIT...")
    build = Path(sys.argv[1])
    units = sys.argv[2:]

    # Read every summary before printing
    rows = []
    for unit in units:
        print(f"synth table: reading {unit}", file=sys.stderr)
        figures = read_summary(build / unit / "summary.txt")
        if figures["top"] != unit:
            sys.exit(f"synth table: {unit}/summary.txt is of {figures['top']}")
        rows.append([
            unit,
            f"{figures['slack_estimate_ps']:.1f}",
            f"{figures['slack_unbuffered_ps']:.1f}",
            str(figures["path_depth"]),
            f"{figures['path_start']} to {figures['path_end']}",
            f"{figures['cells']:,}",
            f"{figures['registers']:,}",
        ])

    # Print a table in reStructuredText
    header = ["Unit", "Slack", "Unrepaired", "Depth", "Worst path", "Cells", "Registers"]
    widths = [max(len(row[i]) for row in rows + [header]) for i in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    print(rule)
    print("  ".join(name.ljust(width) for name, width in zip(header, widths)).rstrip())
    print(rule)
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    print(rule)
    return 0


if __name__ == "__main__":
    sys.exit(main())
