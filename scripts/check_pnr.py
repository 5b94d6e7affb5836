#!/usr/bin/env python3
# =============================================================================
# check_pnr.py : layout sign-off checks from the flow reports
# =============================================================================
"""Usage: check_pnr.py ROUTE_LOG SIGNOFF_REPORT, or check_pnr.py --placed REPORT

Fails unless every signal net is routed, the detailed router ends with no
DRC violation, and setup and hold slack are non-negative at both corners.
With --placed only the timing of the placed whole small build is checked.
"""
import pathlib
import re
import sys

CORNERS = ("WC", "BC")


def fail(message):
    print(f"FAIL pnr: {message}")
    sys.exit(1)


def read(path):
    path = pathlib.Path(path)
    if not path.is_file() or path.stat().st_size == 0:
        fail(f"missing report {path}")
    return path.read_text()


def sections(text):
    found, name = {}, None
    for line in text.splitlines():
        if line.startswith("=== "):
            name = line[4:].strip()
            found[name] = []
        elif name is not None and line.strip():
            found[name].append(line.strip())
    return found


def number(lines, label, section):
    for line in lines:
        match = re.fullmatch(rf"{label} (-?\d+(?:\.\d+)?)", line)
        if match:
            return float(match.group(1))
    fail(f"no '{label}' line in section '{section}'")


def main():
    if len(sys.argv) != 3:
        fail("usage: check_pnr.py ROUTE_LOG SIGNOFF_REPORT, or --placed REPORT")
    placed = sys.argv[1] == "--placed"
    results = []

    # Router DRC, last iteration of the detailed router
    if not placed:
        counts = re.findall(r"Number of violations = (\d+)", read(sys.argv[1]))
        if not counts:
            fail("no violation count in the detailed routing log")
        results.append((int(counts[-1]) == 0, f"router DRC violations {counts[-1]}"))

    found = sections(read(sys.argv[2]))
    if "error" in found:
        fail(" ".join(found["error"]))
    needed = ("end",) + tuple(f"corner {c}" for c in CORNERS) + (() if placed else ("routing",))
    for name in needed:
        if name not in found:
            fail(f"section '{name}' missing from the sign-off report")

    # Routing
    if not placed:
        checked = number(found["routing"], "nets checked", "routing")
        unrouted = number(found["routing"], "nets unrouted", "routing")
        results.append((checked > 0 and unrouted == 0,
                        f"nets routed {int(checked - unrouted)} of {int(checked)}"))

    # Timing per corner
    for corner in CORNERS:
        name = f"corner {corner}"
        for kind in ("setup", "hold"):
            slack = number(found[name], f"{kind} slack", name)
            results.append((slack >= 0, f"{corner} {kind} slack {slack:.1f} ps"))

    for ok, text in results:
        print(f"{'PASS' if ok else 'FAIL'} {text}")
    sys.exit(0 if all(ok for ok, _ in results) else 1)


if __name__ == "__main__":
    main()
