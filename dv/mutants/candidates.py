#!/usr/bin/env python3
# =============================================================================
# candidates.py : mutable RTL lines and the fault operator table
# =============================================================================
"""List candidate lines (control or data) or turn drawn lines into table rows."""
import pathlib
import re
import sys

UNITS = ["axi_front", "req_queue", "bank_timing", "sched", "dfi_if", "refresh", "prac", "csr"]

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<=", "<"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

# Checkers compiled for simulation only, which a fault would weaken rather than break
SIM_ONLY = ["hz_refresh_alert_check"]

CONTROL = re.compile(r"\b(if|case)\b|\?|==|!=|&&|\|\|")


def unit_of(path):
    name = path.stem
    for unit in UNITS:
        if name == f"hz_{unit}" or name.startswith(f"hz_{unit}_"):
            return unit
    return None


def body_lines(path):
    in_assert = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_assert = True
        if in_assert:
            if stripped.startswith("`endif"):
                in_assert = False
            continue
        if not stripped or stripped.startswith("//"):
            continue
        if re.match(r"(input|output|logic|localparam|parameter|typedef|module|import|function|"
                    r"return|end|begin|else\b|default|genvar|for\b|\.)", stripped):
            continue
        yield number, text


def mutate(text):
    code, _, comment = text.partition("//")
    # Leave the nonblocking assignment itself alone
    head, sep, tail = code.partition("<=") if re.match(r"\s*\w[\w\[\]\.:]*\s*<=", code) else ("", "", code)
    for old, new in OPERATORS:
        if old in tail:
            return head + sep + tail.replace(old, new, 1) + (("//" + comment) if comment else ""), old, new
    return None, None, None


def candidates(kind):
    for path in sorted(pathlib.Path("rtl").glob("hz_*.sv")):
        unit = unit_of(path)
        if unit is None or path.stem in SIM_ONLY:
            continue
        for number, text in body_lines(path):
            is_control = bool(CONTROL.search(text.split("//")[0]))
            if (kind == "control") != is_control:
                continue
            mutated, _, _ = mutate(text)
            if mutated is not None and mutated != text:
                print(f"{path}:{number}:{kind}")


def table(drawn_path, table_path):
    rows = pathlib.Path(table_path).read_text().splitlines()
    next_id = 1 + max((int(row.split("\t")[0][1:]) for row in rows if row.startswith("M")), default=0)
    with open(table_path, "a") as out:
        for line in pathlib.Path(drawn_path).read_text().splitlines():
            file_name, number, kind = line.split(":")
            text = pathlib.Path(file_name).read_text().splitlines()[int(number) - 1]
            mutated, _, _ = mutate(text)
            unit = unit_of(pathlib.Path(file_name))
            out.write(f"M{next_id:02d}\t{file_name}\t{number}\t{kind}\t{text.strip()}\t"
                      f"{mutated.strip()}\tunit-hz_{unit}\n")
            next_id += 1


if __name__ == "__main__":
    if sys.argv[1] == "table":
        table(sys.argv[2], sys.argv[3])
    else:
        candidates(sys.argv[1])
