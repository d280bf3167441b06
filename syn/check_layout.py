#!/usr/bin/env python3
"""Check a finished layout of the OpenROAD flow against the release rules."""

import json
import sys
from pathlib import Path


def load_metrics(log_dir: Path, stage: str) -> dict:
    path = log_dir / f"{stage}.json"
    if not path.exists():
        sys.exit(f"layout check: {path} is missing, so the flow did not reach {stage}")
    return json.loads(path.read_text())


def require(metrics: dict, key: str, stage: str):
    if key not in metrics:
        sys.exit(f"layout check: {stage} reports no {key}")
    return metrics[key]


def main() -> int:
    if len(sys.argv) != 3:
        sys.exit("usage: check_layout.py WORK_DIR TOP")
    work_dir = Path(sys.argv[1])
    top = sys.argv[2]
    log_dir = work_dir / "logs" / "asap7" / top / "base"
    result_dir = work_dir / "results" / "asap7" / top / "base"

    # Collect the figures the release rules name
    route = load_metrics(log_dir, "5_2_route")
    final = load_metrics(log_dir, "6_report")
    figures = {
        "router DRC violations": require(route, "detailedroute__route__drc_errors", "5_2_route"),
        "setup worst slack (ps)": require(final, "finish__timing__setup__ws", "6_report"),
        "hold worst slack (ps)": require(final, "finish__timing__hold__ws", "6_report"),
        "instances": require(final, "finish__design__instance__count", "6_report"),
        "core area (um2)": require(final, "finish__design__core__area", "6_report"),
    }
    for name, value in figures.items():
        print(f"layout check: {top} {name}: {value}")

    # Judge them. Slacks are the worst over the slow and fast corners.
    failures = []
    if figures["router DRC violations"] != 0:
        failures.append("the router left DRC violations")
    if figures["setup worst slack (ps)"] < 0:
        failures.append("setup slack is negative")
    if figures["hold worst slack (ps)"] < 0:
        failures.append("hold slack is negative")
    if not (result_dir / "6_final.gds").exists():
        failures.append("no 6_final.gds was written")

    for failure in failures:
        print(f"layout check: {top} FAILED: {failure}")
    if not failures:
        print(f"layout check: {top} passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
