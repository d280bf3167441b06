#!/usr/bin/env python3
"""Check a finished layout of the OpenROAD flow against the release rules."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
HEADER_LINE = re.compile(r"^Group\s+Slack$")
RULE_LINE = re.compile(r"^-+$")
SLACK_LINE = re.compile(r"^(\S+)\s+(-?[0-9]+(?:\.[0-9]+)?)$")
COUNT_LINE = re.compile(r"^(signal nets|unrouted nets) ([0-9]+)$")


def fail(message: str):
    sys.exit(f"layout check: FAILED: {message}")


def load_metrics(log_dir: Path, stage: str) -> dict:
    path = log_dir / f"{stage}.json"
    if not path.exists():
        fail(f"{path} is missing, so the flow did not reach {stage}")
    return json.loads(path.read_text())


def require(metrics: dict, key: str, stage: str):
    if key not in metrics:
        fail(f"{stage} reports no {key}")
    return metrics[key]


def read_signoff(path: Path) -> dict:
    """Read the per-corner slacks and net counts that the final hook writes."""
    if not path.exists():
        fail(f"{path} is missing")
    sections = {}
    current = None
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line:
            continue
        if line.startswith("section "):
            current = line[len("section "):]
            if current in sections:
                fail(f"section {current} appears twice in {path.name}")
            sections[current] = {}
            continue
        slack = SLACK_LINE.match(line)
        count = COUNT_LINE.match(line)
        if current is None:
            fail(f"line outside a section in {path.name}: {line}")
        elif HEADER_LINE.match(line) or RULE_LINE.match(line):
            continue
        elif count:
            sections[current][count.group(1)] = int(count.group(2))
        elif slack:
            # Keep the worst slack over the path groups
            value = float(slack.group(2))
            sections[current]["slack"] = min(value, sections[current].get("slack", value))
        else:
            fail(f"unparsed line in {path.name}: {line}")
    return sections


def main() -> int:
    if len(sys.argv) != 3:
        sys.exit("usage: check_layout.py WORK_DIR TOP")
    work_dir = Path(sys.argv[1])
    top = sys.argv[2]
    log_dir = work_dir / "logs" / "asap7" / top / "base"
    report_dir = work_dir / "reports" / "asap7" / top / "base"
    result_dir = work_dir / "results" / "asap7" / top / "base"

    # Router violations, from the metrics and from the router's own report
    route = load_metrics(log_dir, "5_2_route")
    drc_errors = require(route, "detailedroute__route__drc_errors", "5_2_route")
    drc_report = report_dir / "5_route_drc.rpt"
    if not drc_report.exists():
        fail(f"{drc_report} is missing")
    drc_listed = sum(1 for line in drc_report.read_text().splitlines()
                     if line.startswith("violation type:"))

    # Size of the layout
    final = load_metrics(log_dir, "6_report")
    instances = require(final, "finish__design__instance__count", "6_report")
    macros = require(final, "finish__design__instance__count__macros", "6_report")
    core_area = require(final, "finish__design__core__area", "6_report")

    # Slacks at each corner and unrouted nets
    signoff = read_signoff(report_dir / "6_signoff.rpt")
    figures = {"router DRC violations": drc_errors,
               "router DRC violations listed": drc_listed,
               "instances": instances,
               "macros": macros,
               "core area (um2)": core_area}
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            section = signoff.get(f"{corner} {kind}")
            if section is None or "slack" not in section:
                fail(f"6_signoff.rpt has no {kind} slack at corner {corner}")
            figures[f"{kind} worst slack at {corner} (ps)"] = section["slack"]
    routing = signoff.get("routing")
    if routing is None or "signal nets" not in routing or "unrouted nets" not in routing:
        fail("6_signoff.rpt has no routing section with both net counts")
    figures["signal nets"] = routing["signal nets"]
    figures["unrouted nets"] = routing["unrouted nets"]
    for name, value in figures.items():
        print(f"layout check: {top} {name}: {value}")

    # Judge them
    failures = []
    if drc_errors != 0 or drc_listed != 0:
        failures.append("the router left DRC violations")
    if routing["signal nets"] == 0:
        failures.append("no signal net was counted")
    if routing["unrouted nets"] != 0:
        failures.append("nets are left unrouted")
    for corner in CORNERS:
        if figures[f"setup worst slack at {corner} (ps)"] < 0:
            failures.append(f"setup slack is negative at {corner}")
        if figures[f"hold worst slack at {corner} (ps)"] < 0:
            failures.append(f"hold slack is negative at {corner}")
    for name in ("6_final.gds", "6_final.v"):
        if not (result_dir / name).exists():
            failures.append(f"no {name} was written")

    for failure in failures:
        print(f"layout check: {top} FAILED: {failure}")
    if not failures:
        print(f"layout check: {top} passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
