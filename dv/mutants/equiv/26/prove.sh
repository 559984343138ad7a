#!/bin/sh
# Mutant 26 (widen in cvt_tim) against the unmutated timing loop
set -eu
cd "$(dirname "$0")/../../../.."

# Mutated copy
rm -rf build/equiv/26
mkdir -p build/equiv/26/rtl/rx
cp rtl/rx/cvt_tim.v build/equiv/26/rtl/rx/
python3 - <<'PY'
import csv, pathlib, sys
sys.path.insert(0, "dv/mutants")
import run
rows = {row["id"]: row for row in csv.DictReader(open(run.TABLE), delimiter="\t")}
if not run.apply(rows["26"], pathlib.Path("build/equiv/26")):
    sys.exit("equiv 26: line gone, nothing to prove")
PY
if cmp -s rtl/rx/cvt_tim.v build/equiv/26/rtl/rx/cvt_tim.v; then
    echo "equiv 26: mutation not applied" >&2
    exit 1
fi

# Proof
# The mutant's wider concatenation is assigned to a WIDE_W-bit result, so its
# extra sign bits are cut off again and only the sign extension remains.
eqy -f -d build/equiv/26/work dv/mutants/equiv/26/tim_widen.eqy
