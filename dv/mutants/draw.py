#!/usr/bin/env python3
"""Draw mutant lines once and append them to the mutant table.

The lines are drawn with shuf from a seeded byte stream, half of them from
control logic, and each line takes the first operator of a fixed list that
applies to it. Rows already in the table are kept; a later draw only adds.
"""
import argparse
import hashlib
import pathlib
import re
import subprocess
import sys

# FIXED OPERATOR LIST: (name, pattern, replacement), tried in this order
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("xor-to-or", r"(?<![~])\^(?!~)", "|"),
    ("not-dropped", r"!(?=[A-Za-z_(])", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("inc-dropped", r"\+ *1'b1|\+ *'d1|\+ *1\b", "+ 0"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state\w*|\w*valid\w*|\w*_cnt\w*|\w*count\w*|\w*ready\w*|\w*lock\w*|"
    r"\w*sof\w*|\w*eos\w*|\w*stale\w*|\w*start\w*|\w*done\w*|\w*last\w*|\w*en)\b"
)
LOOP = re.compile(r"^\s*for\s*\(")
STATEMENT = re.compile(r"(<=|[^=!<>]=[^=]|\bif\b|\bcase\b|\breturn\b|\?)")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|package|endpackage|parameter|localparam|"
                  r"typedef|input|output|logic|assert|assume|cover|else\s*\$|\$)")


def candidate_lines(files):
    rows = []
    in_assert = False
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), 1):
            stripped = text.strip()
            if "`ifndef SYNTHESIS" in stripped:
                in_assert = True
            if in_assert:
                if stripped.startswith("`endif"):
                    in_assert = False
                continue
            if not stripped or SKIP.match(text):
                continue
            code = text.split("//")[0]
            # Loop headers and declarations give out-of-range or unbuildable copies, and a
            # lint sink feeds nothing, so none of them makes a useful mutant.
            if LOOP.match(code) or "unused" in code or not STATEMENT.search(code):
                continue
            operator = next(((name, pat, rep) for name, pat, rep in OPERATORS
                             if re.search(pat, code)), None)
            if operator is None:
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            rows.append((str(path), number, kind, operator, text))
    return rows


def shuf(lines, seed):
    source = pathlib.Path("build/mutants/random-source")
    source.parent.mkdir(parents=True, exist_ok=True)
    stream = b"".join(hashlib.sha256(f"{seed}:{i}".encode()).digest() for i in range(4096))
    source.write_bytes(stream)
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(lines) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", default="bradawl")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--tests", default="dv/mutants/unit_tests.tsv")
    parser.add_argument("units", nargs="+", help="unit folders under rtl/ to draw from")
    args = parser.parse_args()

    tests = dict(line.split("\t")[:2] for line in
                 pathlib.Path(args.tests).read_text().splitlines() if line and not line.startswith("#"))
    files = sorted(p for unit in args.units for p in pathlib.Path("rtl", unit).glob("*.sv"))
    rows = candidate_lines(files)
    keyed = {f"{r[0]}:{r[1]}": r for r in rows}

    table = pathlib.Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    taken = {line.split("\t")[1] + ":" + line.split("\t")[2] for line in existing[1:]}
    next_id = len(existing[1:]) + 1

    out = list(existing) or ["id\tfile\tline\tunit\tkind\toperator\told\tnew\ttest"]
    for kind in ("control", "data"):
        pool = [k for k, r in keyed.items() if r[2] == kind and k not in taken]
        for key in shuf(pool, f"{args.seed}:{kind}")[: args.count // 2]:
            path, number, _, (name, pattern, replacement), text = keyed[key]
            unit = pathlib.Path(path).parent.name
            new = re.sub(pattern, replacement, text.split("//")[0], count=1).rstrip()
            out.append("\t".join([f"M{next_id:02d}", path, str(number), unit, kind, name,
                                  text.strip(), new.strip(), tests[unit]]))
            next_id += 1
    table.write_text("\n".join(out) + "\n")
    print(f"{next_id - 1} rows in {table}")


if __name__ == "__main__":
    sys.exit(main())
