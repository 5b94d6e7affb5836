#!/usr/bin/env python3
# =============================================================================
# summary.py : collect test results and known issues
# =============================================================================
"""Read PASS/FAIL lines, apply dv/known_issues.txt and print the closing line.

With --known NAME the script only tells whether NAME is a known issue, by its
exit status, for formal/run.sh.
"""
import pathlib
import sys

known_path = pathlib.Path("dv/known_issues.txt")

known = {}
if known_path.is_file():
    for line in known_path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, reason = line.partition(" ")
            known[name] = reason

# Known issue lookup
if len(sys.argv) == 3 and sys.argv[1] == "--known":
    sys.exit(0 if sys.argv[2] in known else 1)

results_dir = pathlib.Path(sys.argv[1])

passed, failed, known_failed, unparsed = [], [], [], []
files = sorted(results_dir.glob("*.txt"))
for path in files:
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        verdict, _, rest = line.partition(" ")
        name = rest.split(" ")[0]
        if verdict == "PASS" and name:
            passed.append(name)
        elif verdict == "FAIL" and name:
            (known_failed if name in known else failed).append(line)
        else:
            unparsed.append(f"{path.name}: {line}")

for line in known_failed:
    print(f"KNOWN {line}")
for line in failed:
    print(line)
for line in unparsed:
    print(f"UNPARSED {line}")
if not files:
    print("no result files")

ok = passed and not failed and not unparsed
print(f"{len(passed)} passed, {len(failed) + len(unparsed)} failed, {len(known_failed)} known")
sys.exit(0 if ok else 1)
