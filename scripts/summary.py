#!/usr/bin/env python3
# =============================================================================
# summary.py : collect test results and known issues
# =============================================================================
"""Usage: summary.py RESULTS_DIR
       summary.py --known RUN MESSAGE

Reads the PASS and FAIL lines of RESULTS_DIR/*.txt, excuses each failure
whose run and message match an entry of dv/known_issues.txt, and prints the
closing count. With --known the exit status tells whether one failure is
excused (0), is not (1), or the list cannot be read (2), for formal/run.sh.
"""
import pathlib
import re
import sys

KNOWN_PATH = pathlib.Path("dv/known_issues.txt")


# -----------------------------------------------------------------------------
# Known issues
# -----------------------------------------------------------------------------
class KnownIssue:
    def __init__(self, run, kind, message, number):
        self.run = run
        self.kind = kind
        self.message = message
        self.number = number
        self.regex = re.compile(message) if kind == "regex" else None

    def matches(self, run, message):
        if run != self.run:
            return False
        if self.kind == "exact":
            return message == self.message
        return self.regex.fullmatch(message) is not None


def read_known(path):
    """Entries 'RUN <tab> exact|regex <tab> MESSAGE <tab> REASON'."""
    entries = []
    if not path.is_file():
        return entries, []
    errors = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split("\t")
        if (len(parts) != 4 or parts[1] not in ("exact", "regex")
                or not all(part.strip() for part in parts)):
            errors.append(f"{path}:{number} needs run, exact or regex, message and reason,"
                          " separated by tabs")
            continue
        run, kind, message, _ = parts
        if run != run.strip() or " " in run or message != message.strip():
            errors.append(f"{path}:{number} run or message with spaces at its ends")
            continue
        try:
            entries.append(KnownIssue(run, kind, message, number))
        except re.error as error:
            errors.append(f"{path}:{number} bad regular expression: {error}")
    return entries, errors


def excused_by(entries, run, message):
    for entry in entries:
        if entry.matches(run, message):
            return entry
    return None


# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
def main():
    entries, errors = read_known(KNOWN_PATH)

    # One failure, for formal/run.sh
    if len(sys.argv) == 4 and sys.argv[1] == "--known":
        for error in errors:
            print(f"FAIL known_issues {error}")
        if errors:
            sys.exit(2)
        sys.exit(0 if excused_by(entries, sys.argv[2], sys.argv[3].strip()) else 1)

    if len(sys.argv) != 2 or sys.argv[1].startswith("-"):
        print("FAIL summary: usage: summary.py RESULTS_DIR | --known RUN MESSAGE")
        sys.exit(1)
    results_dir = pathlib.Path(sys.argv[1])

    passed, failed, known_failed, unparsed = [], [], [], []
    runs_seen, entries_seen = set(), set()
    files = sorted(results_dir.glob("*.txt"))
    for path in files:
        for line in path.read_text().splitlines():
            if not line.strip():
                continue
            verdict, _, rest = line.partition(" ")
            name, _, message = rest.partition(" ")
            message = message.strip()
            if verdict == "PASS" and name:
                passed.append(name)
                runs_seen.add(name)
            elif verdict == "FAIL" and name:
                runs_seen.add(name)
                entry = excused_by(entries, name, message)
                if entry:
                    known_failed.append(line)
                    entries_seen.add(entry.number)
                else:
                    failed.append(line)
            else:
                unparsed.append(f"{path.name}: {line}")

    for line in known_failed:
        print(f"KNOWN {line}")
    for line in failed:
        print(line)
    for line in unparsed:
        print(f"UNPARSED {line}")
    for error in errors:
        print(f"FAIL known_issues {error}")
    # An entry whose run passed or failed otherwise is left for cleanup
    for entry in entries:
        if entry.run in runs_seen and entry.number not in entries_seen:
            print(f"NOTE known issue on line {entry.number} did not occur in {entry.run}")
    if not files:
        print("FAIL summary: no result files")

    count_failed = len(failed) + len(unparsed) + len(errors)
    ok = passed and count_failed == 0
    print(f"{len(passed)} passed, {count_failed} failed, {len(known_failed)} known")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
