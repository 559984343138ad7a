#!/usr/bin/env python3
"""Checks the demapper dump: every LLR and the estimator state against the bit-exact model."""

import argparse
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cvt_demap  # noqa: E402
import cvt_model  # noqa: E402


def read_symbols(path):
    """Frames driven: (mod, I values, Q values, outcome) with outcome done, abort or reset."""
    frames = []
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "F":
            if current is not None:
                sys.exit(f"{path}:{number}: frame start inside a frame")
            current = (int(fields[1]), [], [])
        elif fields[0] == "Y":
            current[1].append(int(fields[1]))
            current[2].append(int(fields[2]))
        elif fields[0] in ("E", "A", "R"):
            outcome = {"E": "done", "A": "abort", "R": "reset"}[fields[0]]
            frames.append(current + (outcome,))
            current = None
        else:
            sys.exit(f"{path}:{number}: unknown record {fields[0]}")
    return frames


def read_llrs(path):
    """Frames written: (amp_reg, var_reg, mod, [(index, value)], outcome)."""
    frames = []
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "S":
            current = (int(fields[1]), int(fields[2]), int(fields[3]), [])
        elif fields[0] == "L":
            current[3].append((int(fields[1]), int(fields[2])))
        elif fields[0] in ("D", "X"):
            frames.append(current + ("done" if fields[0] == "D" else "abandoned",))
            current = None
        else:
            sys.exit(f"{path}:{number}: unknown record {fields[0]}")
    return frames


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir", type=pathlib.Path)
    parser.add_argument("--min-frames", type=int, default=1)
    args = parser.parse_args()

    driven = read_symbols(args.outdir / "demap_symbols.txt")
    written = read_llrs(args.outdir / "demap_llrs.txt")
    complete = sum(1 for frame in driven if frame[3] == "done")
    if len(driven) != len(written):
        sys.exit(f"{len(driven)} frames driven, {len(written)} written")
    if complete < args.min_frames:
        sys.exit(f"only {complete} complete frames in the dump, expected {args.min_frames}")

    state = cvt_demap.Demapper()
    whitening = cvt_model.whitening_sequence()
    checks = 0
    mismatches = 0
    for number, (drive, write) in enumerate(zip(driven, written)):
        mod, i_values, q_values, outcome = drive
        amp_reg, var_reg, written_mod, llrs, written_outcome = write

        checks += 1
        if (amp_reg, var_reg, written_mod) != (state.amp_reg, state.var_reg, mod):
            mismatches += 1
            print(f"frame {number}: estimator {amp_reg} {var_reg} mod {written_mod}, "
                  f"model {state.amp_reg} {state.var_reg} mod {mod}")

        if outcome == "done":
            expected = [int(value) for value in state.frame(i_values, q_values, mod)]
        else:
            # An abandoned frame's LLRs so far, from the model's scale and code steps
            mantissa, shift = state.scale()
            rails = cvt_demap._rails(i_values, q_values, mod)
            expected = []
            for n, y in enumerate(rails):
                code = state.code(y, mantissa, shift)
                expected.append(-code if whitening[n] else code)
            state.abort(i_values, q_values, mod)
            if outcome == "reset":
                state.reset()
            if len(llrs) > len(expected):
                mismatches += 1
                print(f"frame {number}: {len(llrs)} LLRs written after {len(expected)} rail values")
            expected = expected[:len(llrs)]

        if written_outcome != ("done" if outcome == "done" else "abandoned"):
            mismatches += 1
            print(f"frame {number}: driven {outcome}, written {written_outcome}")
        if len(llrs) != len(expected):
            mismatches += 1
            print(f"frame {number}: {len(llrs)} LLRs, model {len(expected)}")
        for n, ((index, value), model_value) in enumerate(zip(llrs, expected)):
            checks += 1
            if index != n or value != model_value:
                mismatches += 1
                if mismatches < 20:
                    print(f"frame {number} LLR {n}: index {index} value {value}, model {model_value}")

    if mismatches:
        sys.exit(f"check_demap: {mismatches} mismatches in {checks} checks")
    print(f"check_demap: PASS, {checks} checks over {len(driven)} frames ({complete} complete)")


if __name__ == "__main__":
    main()
