#!/usr/bin/env python3
"""Draw the mutant table"""

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "file", "line", "kind", "old", "new", "test"]

# Unit files and the test that covers each
UNIT_TESTS = {
    "pmd_regs.sv": "dv/tests/unit/test_regs.py",
    "pmd_job_queue.sv": "dv/tests/unit/test_job_queue.py",
    "pmd_desc_check.sv": "dv/tests/unit/test_job_queue.py",
    "pmd_ingest.sv": "dv/tests/unit/test_ingest.py",
    "pmd_ingest_fault.sv": "dv/tests/unit/test_ingest.py",
    "pmd_ingest_skid.sv": "dv/tests/unit/test_ingest.py",
    "pmd_normalize.sv": "dv/tests/unit/test_ingest.py",
    "pmd_re_issue.sv": "dv/tests/unit/test_ingest.py",
    "pmd_qrd.sv": "dv/tests/unit/test_qrd.py",
    "pmd_qrd_step.sv": "dv/tests/unit/test_qrd.py",
    "pmd_qrd_pivot.sv": "dv/tests/unit/test_qrd.py",
    "pmd_qrd_norm.sv": "dv/tests/unit/test_qrd.py",
    "pmd_qrd_phase.sv": "dv/tests/unit/test_qrd.py",
    "pmd_qrd_level.sv": "dv/tests/unit/test_qrd.py",
    "pmd_cordic.sv": "dv/tests/unit/test_qrd.py",
    "pmd_recip.sv": "dv/tests/unit/test_recip.py",
    "pmd_select.sv": "dv/tests/unit/test_select.py",
    "pmd_rinv.sv": "dv/tests/unit/test_rinv.py",
    "pmd_rinv_backsub.sv": "dv/tests/unit/test_rinv.py",
    "pmd_rinv_filter.sv": "dv/tests/unit/test_rinv.py",
    "pmd_rinv_scale.sv": "dv/tests/unit/test_rinv.py",
    "pmd_mve.sv": "dv/tests/unit/test_mve.py",
    "pmd_lmmse_llr.sv": "dv/tests/unit/test_lmmse_llr.py",
    "pmd_pack.sv": "dv/tests/unit/test_pack.py",
    "pmd_pack_convert.sv": "dv/tests/unit/test_pack.py",
    "pmd_pack_drain.sv": "dv/tests/unit/test_pack.py",
    "pmd_kbest.sv": "dv/tests/unit/test_kbest.py",
    "pmd_kbest_level.sv": "dv/tests/unit/test_kbest.py",
    "pmd_kbest_expand.sv": "dv/tests/unit/test_kbest.py",
    "pmd_kbest_sorter.sv": "dv/tests/unit/test_kbest.py",
    "pmd_list_llr.sv": "dv/tests/unit/test_list_llr.py",
}

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"<=(?!=)", "<"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=-])>(?![>=])", ">="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r">>>", ">>"),
    (r"<<<", "<<"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|ready|busy|count|held|credit|pointer|ptr|last|first|enable|"
    r"done|start|free|pending|full|empty|level|slot|abort|commit|left)\w*", re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|`|localparam|parameter|typedef|import|module|endmodule|input|output|"
                  r"logic|wire|reg|function|endfunction|begin|end\b|else\s*begin\s*$|"
                  r"assert|cover|assume|property|endproperty)")


KEYWORD_LINE = re.compile(r"^\s*(if|else|for|while|case|return|unique|priority)\b")
ASSIGNMENT = re.compile(r"<=|(?<![=!<>])=(?!=)")


def expression_start(body):
    """Where the mutable part of a line begins

    On an assignment only the right-hand side is mutated, so that a
    non-blocking assignment never turns into a compare.
    """
    if KEYWORD_LINE.match(body):
        return 0
    match = ASSIGNMENT.search(body)
    return match.end() if match else 0


def mutate(text):
    """First operator that applies, on the code part of the line"""
    body, sep, comment = text.partition("//")
    start = expression_start(body)
    for pattern, replacement in OPERATORS:
        match = re.compile(pattern).search(body, start)
        if match:
            return body[:match.start()] + replacement + body[match.end():] + sep + comment
    return None


def candidates(path):
    """Lines of a unit that at least one operator changes, reset branches left out"""
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        body = text.split("//")[0]
        if not body.strip() or SKIP.match(body) or "rst_n" in body:
            continue
        if mutate(text) is not None:
            kind = "control" if CONTROL_WORDS.search(body) else "data"
            rows.append((number, kind, text))
    return rows


def shuffled(lines, seed):
    """Shuffle with shuf and a fixed random source"""
    source = ROOT / "dv" / "mutants" / "seed.txt"
    source.write_text((seed + "\n") * 4096)
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(lines) + "\n",
                            capture_output=True, text=True, check=True)
    source.unlink()
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="pocono-mimo-mutants")
    parser.add_argument("--files", nargs="*", default=sorted(UNIT_TESTS))
    args = parser.parse_args()

    if TABLE.exists():
        print(f"draw: {TABLE.relative_to(ROOT)} exists; rows are drawn once and only added")
    existing = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    taken = {tuple(row.split("\t")[1:3]) for row in existing}

    # Pool the candidate lines by kind
    pools = {"control": [], "data": []}
    for name in args.files:
        path = ROOT / "rtl" / name
        if not path.exists():
            print(f"draw: rtl/{name} is absent, skipped")
            continue
        for number, kind, text in candidates(path):
            if (f"rtl/{name}", str(number)) not in taken:
                pools[kind].append(f"rtl/{name}\t{number}")
    print(f"draw: {len(pools['control'])} control and {len(pools['data'])} data lines to draw from")

    # Draw half of the new rows from each pool
    rows = list(existing)
    next_id = len(existing) + 1
    for kind in ("control", "data"):
        want = args.count // 2 if kind == "control" else args.count - args.count // 2
        for entry in shuffled(pools[kind], args.seed + kind)[:want]:
            file_name, number = entry.split("\t")
            text = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
            new = mutate(text)
            test = UNIT_TESTS[pathlib.Path(file_name).name]
            rows.append("\t".join([f"M{next_id:02d}", file_name, number, kind, text.strip(),
                                   new.strip(), test]))
            next_id += 1

    TABLE.write_text("\t".join(COLUMNS) + "\n" + "\n".join(rows) + "\n")
    print(f"draw: {len(rows)} rows in {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
