#!/bin/sh
# Usage: dv/mutants/equiv/prove.sh <row id>
set -eu
id=$1
cd "$(dirname "$0")/../../.."
set -- dv/mutants/equiv/"$id"/*.eqy
if [ $# -ne 1 ] || [ ! -f "$1" ]; then
    echo "equiv $id: dv/mutants/equiv/$id must hold exactly one .eqy job" >&2
    exit 1
fi

# Mutated copy of the row's file
file=$(python3 - "$id" <<'PY'
import csv, pathlib, shutil, sys
sys.path.insert(0, "dv/mutants")
import run
number = sys.argv[1]
rows = {row["id"]: row for row in csv.DictReader(open(run.TABLE), delimiter="\t")}
if number not in rows:
    sys.exit(f"equiv {number}: no such row")
copy = pathlib.Path("build/equiv") / number
shutil.rmtree(copy, ignore_errors=True)
(copy / rows[number]["file"]).parent.mkdir(parents=True)
shutil.copy2(rows[number]["file"], copy / rows[number]["file"])
if not run.apply(rows[number], copy):
    sys.exit(f"equiv {number}: line gone, nothing to prove")
print(rows[number]["file"])
PY
)
if cmp -s "$file" "build/equiv/$id/$file"; then
    echo "equiv $id: mutation not applied" >&2
    exit 1
fi

# Proof
eqy -f -d "build/equiv/$id/work" "$1"
