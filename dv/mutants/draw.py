#!/usr/bin/env python3
"""Draw the mutant table"""

import argparse
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
REMOVED = ROOT / "dv" / "mutants" / "removed.tsv"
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
    with tempfile.TemporaryDirectory() as directory:
        source = pathlib.Path(directory) / "seed.txt"
        source.write_text((seed + "\n") * 4096)
        result = subprocess.run(["shuf", f"--random-source={source}"],
                                input="\n".join(lines) + "\n", capture_output=True, text=True,
                                check=True)
    return [line for line in result.stdout.splitlines() if line]


class TableError(Exception):
    pass


def read_table(path):
    """Rows of a tab-separated table as dictionaries; a missing or malformed table raises"""
    if not path.exists():
        raise TableError(f"{path.name} is missing")
    lines = path.read_text().splitlines()
    if not lines or not lines[0].strip():
        raise TableError(f"{path.name} has no header line")
    header = lines[0].split("\t")
    rows = []
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) != len(header):
            raise TableError(f"{path.name}:{number} has {len(fields)} fields, the header {len(header)}")
        rows.append(dict(zip(header, fields)))
    return rows


def locate(lines, row):
    """Index of a row's line, or None when its old text is not on that line"""
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and lines[index].strip() == row["old"]:
        return index
    return None


def unit_files(patterns):
    """RTL files named by path, glob or bare file name"""
    files = []
    for pattern in patterns:
        if "/" not in pattern:
            pattern = f"rtl/{pattern}"
        found = sorted(ROOT.glob(pattern)) or sorted(pathlib.Path.cwd().glob(pattern))
        if not found:
            print(f"draw: {pattern} names no file, skipped")
        files += [path.resolve() for path in found]
    return list(dict.fromkeys(files))


def main():
    parser = argparse.ArgumentParser(
        description="Add drawn rows to the mutant table. Rows already in the table or "
        "removed from it are never redrawn or changed.",
        epilog="To add the DMA's rows: dv/mutants/draw.py --count 6 --files rtl/pmd_dma*.sv "
        "--test dv/tests/unit/test_dma_read.py. To replace a removed control row: "
        "dv/mutants/draw.py --count 1 --kind control")
    parser.add_argument("--count", type=int, required=True,
                        help="rows to add, half control unless --kind is given")
    parser.add_argument("--kind", choices=("control", "data"),
                        help="draw every new row from this kind, as for the replacement of a "
                        "removed row of that kind")
    parser.add_argument("--seed", default="pocono-mimo-mutants")
    parser.add_argument("--files", nargs="+", default=sorted(UNIT_TESTS),
                        help="RTL files to draw from, as paths, globs or names in rtl/ "
                        "(default: every unit in UNIT_TESTS)")
    parser.add_argument("--test", help="test file for the new rows of files not in UNIT_TESTS")
    args = parser.parse_args()

    # Start both tables on a first draw only, because a draw without removed.tsv
    # would take the lines of removed rows again
    if not TABLE.exists() and not REMOVED.exists():
        print(f"draw: no {TABLE.name} and no {REMOVED.name}, so this is the first draw and both are started")
        existing, removed = [], []
    else:
        try:
            existing, removed = read_table(TABLE), read_table(REMOVED)
        except TableError as error:
            print(f"draw: FAIL, {error}")
            return 1
    print(f"draw: {len(existing)} rows in {TABLE.relative_to(ROOT)} are kept as they are, "
          f"{len(removed)} removed rows are not drawn again")

    # Leave out every line that a kept or removed row sits on
    taken = {(row["file"], int(row["line"])) for row in existing + removed}

    # Pool the candidate lines by kind
    pools = {"control": [], "data": []}
    tests = {}
    for path in unit_files(args.files):
        name = path.relative_to(ROOT).as_posix()
        test = UNIT_TESTS.get(path.name, args.test)
        if test is None:
            print(f"draw: FAIL, no test is known for {name}; name one with --test")
            return 1
        tests[name] = test
        for number, kind, _ in candidates(path):
            if (name, number) not in taken:
                pools[kind].append(f"{name}\t{number}")
    print(f"draw: {len(pools['control'])} control and {len(pools['data'])} data lines to draw from")

    # Draw half of the new rows from each pool, or all of them from one
    if args.kind:
        wanted = {kind: args.count if kind == args.kind else 0 for kind in pools}
    else:
        wanted = {"control": args.count // 2, "data": args.count - args.count // 2}
    rows = [[row[column] for column in COLUMNS] for row in existing]
    next_id = 1 + max((int(row["id"][1:]) for row in existing + removed), default=0)
    for kind in ("control", "data"):
        want = wanted[kind]
        if want == 0:
            continue
        drawn = shuffled(pools[kind], args.seed + kind)[:want]
        if len(drawn) < want:
            print(f"draw: FAIL, only {len(drawn)} {kind} lines left for {want} rows")
            return 1
        for entry in drawn:
            file_name, number = entry.split("\t")
            text = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
            rows.append([f"M{next_id:02d}", file_name, number, kind, text.strip(),
                         mutate(text).strip(), tests[file_name]])
            print(f"draw: M{next_id:02d} {file_name}:{number} {kind}")
            next_id += 1

    TABLE.write_text("\n".join("\t".join(row) for row in [COLUMNS] + rows) + "\n")
    if not REMOVED.exists():
        REMOVED.write_text("\t".join(COLUMNS + ["reason"]) + "\n")
        print(f"draw: {REMOVED.relative_to(ROOT)} started with its header line")
    print(f"draw: {len(rows)} rows in {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
