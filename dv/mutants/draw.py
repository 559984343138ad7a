#!/usr/bin/env python3
"""Draws RTL lines for mutation with shuf and picks each line's fault from a fixed list.

Run once; later draws only add rows. The table is dv/mutants/mutants.tsv.
"""

import argparse
import csv
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "file", "line", "kind", "old", "new", "test"]

# Files that are generated tables, wrappers of storage or pure wiring
EXCLUDED = {"rtl/rx/cvt_demap_recip.v", "rtl/cvt_top.v", "rtl/rx/cvt_rx_port.v"}

# The unit test that each file's mutants run against
UNIT_TESTS = [
    ("rtl/common/cvt_fifo", "common_fifo"),
    ("rtl/common/cvt_ram", "common_ram"),
    ("rtl/common/cvt_mul", "common_mul"),
    ("rtl/common/cvt_sync", "tbase_directed"),
    ("rtl/regs/", "regs_random"),
    ("rtl/tx/cvt_enc", "enc_random"),
    ("rtl/tx/cvt_tbase", "tbase_directed"),
    ("rtl/tx/cvt_txq", "txq_random"),
    ("rtl/tx/cvt_mod", "mod_launch"),
    ("rtl/dsp/cvt_hb_interp", "mod_launch"),
    ("rtl/dsp/cvt_hb_coef", "mod_launch"),
    ("rtl/dsp/cvt_hb_decim", "rxfe_response"),
    ("rtl/rx/cvt_rxfe", "rxfe_response"),
    ("rtl/rx/cvt_cfc", "cfc_offset"),
    ("rtl/rx/cvt_ffc", "ffc_lock"),
    ("rtl/rx/cvt_tim", "tim_lock"),
    ("rtl/rx/cvt_fsync", "fsync_qpsk_r1"),
    ("rtl/rx/cvt_demap", "demap_random"),
    ("rtl/dec/", "dec_random"),
]

# Fixed operator list, tried in this order on a line
CONTROL_OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<=[\s)])<(?![<=])", "<="),
    (r"(?<=[\s)])>(?![>=])", ">="),
    (r"!(?=[a-z(])", ""),
]
DATA_OPERATORS = [
    (r"(?<=\s)\+(?=\s)", "-"),
    (r"(?<=\s)-(?=\s)", "+"),
    (r"\^", "|"),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
    (r">>>", ">>"),
    (r"<<(?!<)", ">>"),
    (r"~(?=[a-z(])", ""),
    (r"\[(\d+)\]", None),
]

CONTROL_HINTS = re.compile(r"\bif\b|valid|ready|state|_en\b|enable|armed|busy|full|empty|count|==|!=|&&|\|\|")
STATEMENT = re.compile(r"(<=|=)")


def rtl_files():
    files = sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl").rglob("*.v"))
    return [name for name in files if name not in EXCLUDED]


def test_for(name):
    for prefix, test in UNIT_TESTS:
        if name.startswith(prefix):
            return test
    return None


def strip_comment(text):
    return text.split("//", 1)[0]


def mutate(text, operators):
    code = strip_comment(text)
    for pattern, replacement in operators:
        match = re.search(pattern, code)
        if not match:
            continue
        if replacement is None:
            bit = int(match.group(1))
            new_code = code[:match.start()] + f"[{bit + 1}]" + code[match.end():]
        else:
            new_code = code[:match.start()] + replacement + code[match.end():]
        return text.replace(code, new_code, 1)
    return None


def candidates(within=""):
    control, data = [], []
    for name in rtl_files():
        if test_for(name) is None or not name.startswith(within):
            continue
        in_module = False
        for number, text in enumerate((ROOT / name).read_text().splitlines(), start=1):
            code = strip_comment(text).strip()
            if code.startswith(("module", ");")):
                in_module = code.startswith(");") or in_module
                continue
            if not in_module or not code or code.startswith(("`", "input", "output", "wire", "reg ",
                                                             "localparam", "parameter", "function",
                                                             "assert", "cover", "genvar", "for ", "for(")):
                continue
            if not STATEMENT.search(code) and not code.startswith(("if", "end else if")):
                continue
            row = f"{name}:{number}"
            if CONTROL_HINTS.search(code) and mutate(text, CONTROL_OPERATORS):
                control.append(row)
            elif mutate(text, DATA_OPERATORS):
                data.append(row)
    return control, data


def shuf(rows, count, seed):
    if not rows:
        return []
    source = ROOT / "build" / "mutants" / f"random-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(bytes((seed * 131 + index * 17) % 256 for index in range(1 << 16)))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(rows) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--control", type=int, default=None, help="control rows, the rest data")
    parser.add_argument("--within", default="", help="draw only from files whose path starts with this")
    args = parser.parse_args()

    existing = []
    if TABLE.exists():
        with TABLE.open() as handle:
            existing = list(csv.DictReader(handle, delimiter="\t"))
    taken = {f"{row['file']}:{row['line']}" for row in existing}

    control, data = candidates(args.within)
    control = [row for row in control if row not in taken]
    data = [row for row in data if row not in taken]
    half = args.count // 2 if args.control is None else args.control
    drawn = [("control", row) for row in shuf(control, half, args.seed)]
    drawn += [("data", row) for row in shuf(data, args.count - half, args.seed + 1)]

    rows = list(existing)
    next_id = 1 + max((int(row["id"]) for row in existing), default=0)
    for kind, where in drawn:
        name, number = where.rsplit(":", 1)
        text = (ROOT / name).read_text().splitlines()[int(number) - 1]
        operators = CONTROL_OPERATORS if kind == "control" else DATA_OPERATORS
        new = mutate(text, operators)
        rows.append({"id": str(next_id), "file": name, "line": number, "kind": kind,
                     "old": text.strip(), "new": new.strip(), "test": test_for(name)})
        next_id += 1

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(drawn)} rows drawn, {len(rows)} in the table")


if __name__ == "__main__":
    sys.exit(main())
