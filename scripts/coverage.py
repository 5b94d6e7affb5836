#!/usr/bin/env python3
# =============================================================================
# coverage.py : RTL coverage and test plan cover points against the target
# =============================================================================
"""Usage: coverage.py MERGED_DAT EXCLUSIONS REPORT [RUNS_WITHOUT_DATA]

Reads the coverage file written by verilator_coverage --write, drops the
excluded points, and prints the line and branch percentages over rtl/, the
cover points of dv/cov/ that no run hit and the least covered files. It fails
below the line or branch target and on any cover point not hit and not
excluded.
"""
import collections
import fnmatch
import pathlib
import re
import sys

TARGET = 90.0
COVER_FILE = "dv/cov/hz_cov_points.sv"
POINT_RE = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)$")
DIRECTIVE_RE = re.compile(r"^\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)")
COVER_RE = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b")


def fail(message):
    print(f"FAIL coverage: {message}")
    sys.exit(1)


# -----------------------------------------------------------------------------
# Coverage file
# -----------------------------------------------------------------------------
def read_points(path):
    if not path.is_file() or path.stat().st_size == 0:
        fail(f"missing coverage file {path}")
    points = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("# SystemC::Coverage"):
            continue
        match = POINT_RE.match(line)
        if not match:
            fail(f"{path.name}:{number} unparsed line: {line[:80]}")
        fields = {}
        for part in match["key"].split("\x01")[1:]:
            name, sep, value = part.partition("\x02")
            if not sep:
                fail(f"{path.name}:{number} unparsed field: {part[:40]}")
            fields[name] = value
        for name in ("f", "l", "t", "page"):
            if name not in fields:
                fail(f"{path.name}:{number} point without field '{name}'")
        if fields["t"] not in ("line", "branch", "user"):
            fail(f"{path.name}:{number} unknown point type '{fields['t']}'")
        fields["count"] = int(match["count"])
        points.append(fields)
    if not points:
        fail(f"no coverage points in {path}")
    return points


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path):
    """Rules: 'guard GLOB MACRO reason', 'line GLOB REGEX reason' or
    'cover GLOB NAME reason'."""
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split("\t")
        if len(parts) != 4 or parts[0] not in ("guard", "line", "cover") or not parts[3].strip():
            fail(f"{path.name}:{number} exclusion needs kind, file, pattern and reason")
        rules.append((parts[0], parts[1], parts[2], number))
    return rules


def guarded_lines(source, macro):
    """Line numbers inside `ifndef MACRO ... `else/`endif."""
    lines = set()
    depth, inside = 0, None
    for number, text in enumerate(source, 1):
        match = DIRECTIVE_RE.match(text)
        if match:
            kind, name = match.groups()
            if kind in ("ifdef", "ifndef"):
                depth += 1
                if inside is None and kind == "ifndef" and name == macro:
                    inside = depth
                continue
            if kind in ("else", "elsif") and inside == depth:
                inside = -depth
                continue
            if kind == "endif":
                if inside is not None and abs(inside) == depth:
                    inside = None
                depth -= 1
                continue
        if inside is not None and inside > 0:
            lines.add(number)
    return lines


def excluded_lines(files, rules):
    excluded = collections.defaultdict(dict)
    used = set()
    for name in files:
        source = pathlib.Path(name).read_text().splitlines()
        for kind, glob, pattern, rule in rules:
            if kind == "cover" or not fnmatch.fnmatch(name, glob):
                continue
            if kind == "guard":
                hit = guarded_lines(source, pattern)
            else:
                regex = re.compile(pattern)
                hit = {n for n, text in enumerate(source, 1) if regex.search(text)}
            for number in hit:
                excluded[name].setdefault(number, rule)
            if hit:
                used.add(rule)
    return excluded, used


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main():
    if len(sys.argv) not in (4, 5):
        fail("usage: coverage.py MERGED_DAT EXCLUSIONS REPORT [RUNS_WITHOUT_DATA]")
    points = read_points(pathlib.Path(sys.argv[1]))
    rules = read_exclusions(pathlib.Path(sys.argv[2]))
    report = pathlib.Path(sys.argv[3])
    no_data = int(sys.argv[4]) if len(sys.argv) == 5 else 0

    # One point per source location, hit if any instance hit it
    rtl = {}
    cover = {}
    for point in points:
        name = point["f"]
        if name.startswith("rtl/") and point["t"] in ("line", "branch"):
            key = (name, int(point["l"]), point.get("n", ""), point["t"], point.get("o", ""))
            rtl[key] = rtl.get(key, 0) + point["count"]
        elif name == COVER_FILE and point["t"] == "user":
            label = point.get("o", "")
            if not label:
                fail(f"cover point without a name at {name}:{point['l']}")
            cover[label] = cover.get(label, 0) + point["count"]
    if not rtl:
        fail("no RTL points in the coverage file")
    if not cover:
        fail(f"no cover points of {COVER_FILE} in the coverage file")
    declared = {match[1] for match in map(COVER_RE.match, pathlib.Path(COVER_FILE).open())
                if match}
    for label in sorted(declared - set(cover)):
        fail(f"cover point {label} of {COVER_FILE} is not in the coverage file")

    files = sorted({key[0] for key in rtl})
    for name in files:
        if not pathlib.Path(name).is_file():
            fail(f"source {name} not found")
    excluded, used = excluded_lines(files, rules)

    # Cover point exceptions, by exact name
    waived = {}
    for kind, glob, pattern, rule in rules:
        if kind == "cover" and fnmatch.fnmatch(COVER_FILE, glob) and pattern in cover:
            waived[pattern] = rule
            used.add(rule)
    for kind, glob, pattern, rule in rules:
        if rule not in used:
            fail(f"exclusion on line {rule} matches nothing: {kind} {glob} {pattern}")

    totals = {"line": [0, 0], "branch": [0, 0]}
    dropped = {"line": 0, "branch": 0}
    per_file = collections.defaultdict(lambda: [0, 0])
    missed = []
    for (name, line, _, kind, comment), count in sorted(rtl.items()):
        if line in excluded[name]:
            dropped[kind] += 1
            continue
        totals[kind][1] += 1
        per_file[name][1] += 1
        if count:
            totals[kind][0] += 1
            per_file[name][0] += 1
        else:
            missed.append(f"{name}:{line} {kind} {comment}")

    out = []
    ok = True
    for kind in ("line", "branch"):
        hit, total = totals[kind]
        if total == 0:
            fail(f"no {kind} points left after exclusions")
        percent = 100.0 * hit / total
        verdict = "PASS" if percent >= TARGET else "FAIL"
        ok &= verdict == "PASS"
        out.append(f"{verdict} rtl_{kind} {percent:.1f}% ({hit}/{total}, {dropped[kind]} excluded)"
                   f" target {TARGET:.0f}%")
    counted = {label: count for label, count in cover.items() if label not in waived}
    unhit = sorted(label for label, count in counted.items() if count == 0)
    verdict = "FAIL" if unhit else "PASS"
    ok &= not unhit
    out.append(f"{verdict} cover_points {len(counted) - len(unhit)} of {len(counted)} hit"
               f" ({len(waived)} excluded)")
    for label in unhit:
        out.append(f"  not hit: {label}")
    for label in sorted(waived):
        if cover[label]:
            out.append(f"NOTE excluded cover point {label} was hit, exclusion on line"
                       f" {waived[label]}")
    if no_data:
        out.append(f"NOTE {no_data} runs stopped before writing coverage data")

    out.append("Least covered files (points hit/total):")
    ranked = sorted(per_file.items(), key=lambda item: item[1][0] / item[1][1])
    for name, (hit, total) in ranked[:8]:
        out.append(f"  {100.0 * hit / total:5.1f}%  {hit:5d}/{total:<5d} {name}")

    text = "\n".join(out)
    print(text)
    report.write_text(text + "\n\nPoints not hit:\n" + "\n".join(missed) + "\n")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
