#!/usr/bin/env python3
"""Line and branch coverage of the RTL in Verilator, over the tests of make test."""

import argparse
import concurrent.futures
import fnmatch
import hashlib
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import test_sets  # noqa: E402

SCRIPT = pathlib.Path(__file__).resolve()
EXCLUSIONS = ROOT / "dv" / "cov" / "exclusions.txt"
COVER_POINTS = ROOT / "dv" / "cov" / "cover_points.txt"
LEFT_OUT = ROOT / "dv" / "cov" / "left_out.txt"
TIMES = ROOT / "dv" / "cov" / "times.txt"
# The project's known issues, and the tests that fail only in Verilator
KNOWN_ISSUES = [ROOT / "dv" / "known_issues.txt", ROOT / "dv" / "cov" / "known_issues.txt"]
FILELIST = ROOT / "rtl" / "cvt.f"
TARGET_PERCENT = 90.0
SIM_TIMEOUT_S = 7200
MARK = "COVSIM"

# Functions are not split, because a fork inside a split part of the top-level
# testbench's initial block does not build (its process handle is not passed on).
VERILATE = ["verilator", "--main", "--exe", "--timing", "--assert", "--coverage-line",
            "--coverage-user", "-Wno-fatal", "--output-split-cfuncs", "0"]


# At -O1 the testbenches simulate seven to ten times faster than at -O0 for a few minutes more
# of compiling; the top level took over 20 minutes at Verilator's default -Os. The bare design
# only runs for no time, so it stays at -O0.
def compiler_flags(model):
    level = "-O0" if model["top"] == "cvt_top" else "-O1"
    return [f"OPT_FAST={level}", f"OPT_GLOBAL={level}"]


# First estimates of seconds on one core, for the order of work before any run has been timed.
# They start the top-level testbench's builds first and its tests ahead of the unit builds.
FIRST_BUILD_S = {"tb_top": 900, "cvt_top": 200}
FIRST_BUILD_OTHER_S = 40
FIRST_TEST_S = {"tb_top": 300}


class PlanError(Exception):
    pass


# A run from random register values randomizes every variable of the Verilator model at time zero
RANDOM_START = "sim_random_start=+verilator+rand+reset+2"


# The launch tests sweep F = 1 to 4 only, because F = 8 and 16 take most of their time in
# Verilator; the loopbacks still cover every launch mode at every F
SHORTENED = ["LAUNCH_ARGS=+log2f_max=2"]


def make_command(target, build, seed, out, *overrides, dry=False):
    command = ["make", "-s", "--no-print-directory"]
    if dry:
        command.append("-n")
    command += [target, f"BUILD={build}", f"SEED={seed}", f"OUT={out}", RANDOM_START] + SHORTENED
    return command + list(overrides)


def split_options(text):
    params, plusargs = [], []
    for token in text.split():
        if token.startswith("-G"):
            params.append(token)
        elif token.startswith("+"):
            plusargs.append(token)
        else:
            raise PlanError(f"option {token!r} is neither a -G parameter nor a plusarg")
    return params, plusargs


def model_name(filelist, top, params):
    key = "\n".join([filelist, top] + params)
    return f"{top}_{hashlib.sha1(key.encode()).hexdigest()[:10]}"


# Plan: which simulations each test runs

def build_params(build):
    result = subprocess.run(["make", "-s", "--no-print-directory", "--eval",
                             "cov-params: ; @echo $(BUILD_PARAMS)", "cov-params", f"BUILD={build}"],
                            cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not result.stdout.strip():
        raise PlanError(f"cannot read BUILD_PARAMS of the {build} build:\n{result.stderr}")
    return result.stdout.split()


def simulator_command():
    result = subprocess.run(["make", "-s", "--no-print-directory", "--eval",
                             "cov-simulator: ; @echo $(SIMULATOR)", "cov-simulator"],
                            cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not result.stdout.strip():
        raise PlanError(f"cannot read the simulator's command from make:\n{result.stderr}")
    return result.stdout.strip()


def list_tests(build, regress_set):
    result = subprocess.run(["make", "-s", "--no-print-directory", "list-tests", f"BUILD={build}",
                             f"REGRESS_SET={regress_set}"], cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        raise PlanError(f"make list-tests BUILD={build} REGRESS_SET={regress_set} failed:\n{result.stderr}")
    return list(dict.fromkeys(result.stdout.split()))


def plan_test(name, build, seed, out, simulator):
    """Runs the test's recipe dry, with sim printing its arguments instead of simulating."""
    marker = f"sim={MARK}|$(1)|$(2)|$(3)|$(4)|$(OUT)|"
    result = subprocess.run(make_command(f"run-{name}", build, seed, out, marker, dry=True),
                            cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        raise PlanError(f"make -n run-{name} BUILD={build} failed:\n{result.stderr.strip()}")
    sims = []
    for line in result.stdout.splitlines():
        if MARK + "|" not in line:
            continue
        fields = line.split(MARK + "|", 1)[1].split("|")
        if len(fields) < 6:
            raise PlanError(f"run-{name}: cannot read the simulation line {line!r}")
        sim_name, filelist, top, options, sim_out = (field.strip() for field in fields[:5])
        # A simulation that a script starts in a folder of its own (the parts of a
        # measurement run) is named by its path below the test's output folder
        if sim_out != out:
            if not sim_out.startswith(out + "/"):
                raise PlanError(f"run-{name}: simulation {sim_name} writes outside {out}: {sim_out}")
            sim_name = f"{sim_out[len(out) + 1:]}/{sim_name}"
        params, plusargs = split_options(options)
        sims.append({"name": sim_name, "filelist": filelist, "top": top, "params": params,
                     "plusargs": plusargs, "model": model_name(filelist, top, params)})
    # A recipe that calls the simulator itself would pass here without a measurement
    for line in result.stdout.splitlines():
        if MARK + "|" not in line and simulator in line.split():
            raise PlanError(f"run-{name} runs the simulator outside the sim macro: {line.strip()[:120]}")
    return sims, result.stdout.replace(out, "$(OUT)")


def plan_tests(tests, seed, out, jobs):
    """Gives each test its simulations, and same_as when the other build runs the same recipe."""
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        simulator = simulator_command()
        plans = pool.map(lambda test: plan_test(test["name"], test["build"], seed,
                                                f"{out}/{test['build']}/run", simulator), tests)
        recipes = {}
        for test, (sims, recipe) in zip(tests, plans):
            test["sims"] = sims
            # A unit test that ignores the build runs exactly the same recipe in both
            if sims and (test["name"], recipe) in recipes:
                test["same_as"] = recipes[(test["name"], recipe)]
            else:
                recipes[(test["name"], recipe)] = test


# Models

def runtime_folder(model, models_dir):
    """Verilator's own runtime objects, compiled once for every model of the same compiler flags."""
    key = hashlib.sha1(" ".join(VERILATE + compiler_flags(model)).encode()).hexdigest()[:10]
    return models_dir / f"runtime_{key}"


def build_model(model, models_dir, build_jobs):
    """Verilates, then compiles with make, taking Verilator's runtime objects from an earlier model."""
    obj = models_dir / model["name"]
    log = models_dir / f"{model['name']}.log"
    verilate = VERILATE + ["-f", model["filelist"], "--top-module", model["top"]] + model["params"] + [
        "--Mdir", str(obj), "-o", "sim", "-j", str(build_jobs)]
    compile_command = ["make", "-C", str(obj), "-f", f"V{model['top']}.mk", "-j", str(build_jobs)]
    compile_command += compiler_flags(model)
    runtime = runtime_folder(model, models_dir)
    start = time.monotonic()
    with open(log, "w") as handle:
        handle.write(" ".join(verilate) + "\n")
        handle.flush()
        result = subprocess.run(verilate, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
        if result.returncode == 0:
            # Copied after verilating, so that the objects are newer than the makefile they depend on
            if runtime.is_dir():
                for path in sorted(runtime.iterdir()):
                    shutil.copyfile(path, obj / path.name)
                handle.write(f"runtime objects from {runtime.name}\n")
            handle.write(" ".join(compile_command) + "\n")
            handle.flush()
            result = subprocess.run(compile_command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    seconds = time.monotonic() - start
    binary = obj / "sim"
    if result.returncode == 0 and binary.exists():
        if not runtime.is_dir():
            staging = models_dir / f"{runtime.name}.{model['name']}"
            shutil.rmtree(staging, ignore_errors=True)
            staging.mkdir()
            for path in obj.glob("verilated*.o"):
                shutil.copyfile(path, staging / path.name)
            try:
                staging.rename(runtime)
            except OSError:
                shutil.rmtree(staging, ignore_errors=True)
        return {"built": True, "binary": str(binary), "log": str(log), "seconds": seconds}
    errors = [line.rstrip() for line in log.read_text(errors="replace").splitlines()
              if line.startswith("%Error") or " error: " in line]
    reason = errors[0] if errors else f"the build exited with {result.returncode}"
    return {"built": False, "log": str(log), "seconds": seconds, "reason": reason,
            "errors": errors[:10]}


def run_reference(model, out):
    """Runs the bare design for no time, so that every point it elaborates is counted, hit or not."""
    folder = out / "reference" / model["name"]
    folder.mkdir(parents=True, exist_ok=True)
    dat = folder / "coverage.dat"
    if dat.exists():
        dat.unlink()
    if not model["built"]:
        raise PlanError(f"the design alone does not build: {model['reason']} (log {model['log']})")
    try:
        result = subprocess.run([model["binary"], f"+verilator+coverage+file+{dat}"], cwd=folder,
                                capture_output=True, text=True, timeout=600)
    except subprocess.TimeoutExpired:
        raise PlanError(f"the bare design {model['name']} did not stop within 600 s")
    if result.returncode != 0 or not dat.exists():
        raise PlanError(f"the bare design {model['name']} wrote no coverage data:\n{result.stdout}")
    zero = folder / "zero.dat"
    with open(dat, errors="replace") as source, open(zero, "w") as target:
        for line in source:
            target.write(re.sub(r"' \d+$", "' 0", line))
    return zero


# One simulation, called from the test's recipe in place of the project's simulator

def run_sim(args):
    out_dir = ROOT / args.out / args.name
    out_dir.mkdir(parents=True, exist_ok=True)
    record = {"name": args.name, "passed": False}
    record_path = out_dir / "cov_result.json"
    log = out_dir / "sim.log"

    def finish(reason=None):
        record["reason"] = reason
        record_path.write_text(json.dumps(record, indent=1))
        if reason:
            print(f"coverage run of {args.name} failed: {reason} (log in {log})")
            sys.exit(1)
        sys.exit(0)

    try:
        params, plusargs = split_options(args.options)
    except PlanError as error:
        finish(str(error))
    manifest = json.loads((pathlib.Path(args.models) / "models.json").read_text())
    model = manifest.get(model_name(args.filelist, args.top, params))
    if model is None:
        finish("no model was built for this simulation")
    if not model["built"]:
        finish(f"the testbench does not build in Verilator: {model['reason']}")

    dat = out_dir / "coverage.dat"
    if dat.exists():
        dat.unlink()
    command = [model["binary"], f"+verilator+seed+{args.seed}", f"+verilator+coverage+file+{dat}"]
    command += plusargs + [f"+outdir={args.out}/{args.name}"]
    start = time.monotonic()
    with open(log, "w") as handle:
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=args.timeout)
            returncode = result.returncode
        except subprocess.TimeoutExpired:
            returncode = None
    record["seconds"] = time.monotonic() - start
    text = log.read_text(errors="replace")
    record["cpu"] = simulation_cpu(text)
    errors = [line.strip() for line in text.splitlines() if "%Error" in line]
    record["dat"] = str(dat)

    if returncode is None:
        finish(f"timed out after {args.timeout} s")
    if returncode != 0:
        finish(errors[0] if errors else f"exited with {returncode}")
    if errors:
        finish(errors[0])
    if "Verilog $finish" not in text:
        finish("ended without $finish")
    if not dat.exists():
        finish("wrote no coverage data")
    record["passed"] = True
    finish()


def simulation_cpu(text):
    """The processor seconds that Verilator reports at the end of a simulation's log."""
    match = re.search(r"Verilator: cpu ([0-9.]+) s", text)
    return float(match.group(1)) if match else None


# Times of the last run, to start the longest work first

def committed_times():
    times = {}
    if TIMES.exists():
        for line in TIMES.read_text().splitlines():
            fields = line.split()
            if len(fields) >= 3 and not line.startswith("#"):
                times[" ".join(fields[:-1])] = float(fields[-1])
    return times


def save_times(durations):
    lines = ["# Seconds of each testbench build and test of the coverage run, written by "
             "dv/cov/run_cov.py --save-times from its last run; only the order of work depends on them"]
    lines += [f"{key} {value:.0f}" for key, value in sorted(durations.items())]
    TIMES.write_text("\n".join(lines) + "\n")


# Tests

def known_issues():
    """Known issues by build and test."""
    return test_sets.read_known_issues(KNOWN_ISSUES)


def run_test(test, args, models_dir):
    out = f"{args.out}/{test['build']}/run"
    sim_value = (f"sim=@{sys.executable} {SCRIPT} sim --models {models_dir} --seed $(SEED) "
                 f"--timeout {args.timeout} --out $(OUT) --name '$(1)' --filelist '$(2)' "
                 f"--top '$(3)' --options='$(4)'")
    for sim in test["sims"]:
        stale = ROOT / out / sim["name"] / "cov_result.json"
        if stale.exists():
            stale.unlink()
    start = time.monotonic()
    result = subprocess.run(make_command(f"run-{test['name']}", test["build"], args.seed, out,
                                         sim_value), cwd=ROOT, capture_output=True, text=True)
    test["seconds"] = time.monotonic() - start
    text = result.stdout + result.stderr
    (ROOT / out / f"{test['name']}.make.log").write_text(text)

    records = []
    for sim in test["sims"]:
        path = ROOT / out / sim["name"] / "cov_result.json"
        records.append(json.loads(path.read_text()) if path.exists() else None)
    test["records"] = records
    test["cpu"] = sum(record.get("cpu") or 0.0 for record in records if record)
    failed = [record for record in records if record is not None and not record["passed"]]
    if failed:
        record = failed[0]
        building = record["reason"].startswith("the testbench does not build")
        test["status"] = "build" if building else "run"
        test["reason"] = f"{record['name']}: {record['reason']}"
    elif result.returncode != 0:
        test["status"] = "check"
        lines = [line for line in text.strip().splitlines() if line.strip()]
        test["reason"] = " / ".join(lines[-3:]) if lines else f"make exited with {result.returncode}"
    elif any(record is None for record in records):
        test["status"] = "run"
        test["reason"] = "a planned simulation did not run"
    else:
        test["status"] = "pass"
        test["reason"] = ""
    return test


# Coverage data

def parse_dat(path):
    points = []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise PlanError(f"{path}:{number}: unreadable coverage line")
            fields = {}
            for part in match.group(1).split("\x01")[1:]:
                key, _, value = part.partition("\x02")
                fields[key] = value
            if "f" not in fields or "l" not in fields:
                raise PlanError(f"{path}:{number}: coverage point without file or line")
            points.append((fields, int(match.group(2))))
    return points


def read_exclusions():
    """Each rule is a path pattern, optionally with a line and the text found there, and a reason."""
    rules = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 3 or not parts[2]:
            raise PlanError(f"{EXCLUSIONS.name}:{number}: expected 'place | text | reason'")
        place, text, reason = parts
        pattern, _, line_number = place.partition(":")
        rule = {"pattern": pattern, "line": int(line_number) if line_number else None,
                "text": text, "reason": reason, "where": f"{EXCLUSIONS.name}:{number}",
                "used": 0}
        if rule["line"] is not None:
            source = ROOT / pattern
            lines = source.read_text().splitlines() if source.exists() else []
            if rule["line"] > len(lines) or text not in lines[rule["line"] - 1]:
                raise PlanError(f"{rule['where']}: {place} no longer holds {text!r}")
        rules.append(rule)
    return rules


def read_cover_points():
    """Each line names a cover point of the test plan, a pattern for its bins and their number."""
    points = []
    for number, line in enumerate(COVER_POINTS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 3 or not parts[0] or not parts[1] or not parts[2].isdigit():
            raise PlanError(f"{COVER_POINTS.name}:{number}: expected 'point | bin pattern | number of bins'")
        points.append({"point": parts[0], "pattern": parts[1], "bins": int(parts[2]),
                       "where": f"{COVER_POINTS.name}:{number}"})
    if not points:
        raise PlanError(f"{COVER_POINTS.name} lists no cover point")
    return points


def read_left_out(builds):
    """Tests of make test that the coverage run leaves out, per build, each with its reason."""
    left_out = {}
    for number, line in enumerate(LEFT_OUT.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 3 or parts[0] not in ("small", "large", "both") or not parts[1] or not parts[2]:
            raise PlanError(f"{LEFT_OUT.name}:{number}: expected 'small, large or both | test | reason'")
        for build in (("small", "large") if parts[0] == "both" else (parts[0],)):
            if (build, parts[1]) in left_out:
                raise PlanError(f"{LEFT_OUT.name}:{number}: {build} {parts[1]} is listed twice")
            left_out[(build, parts[1])] = {"reason": parts[2], "where": f"{LEFT_OUT.name}:{number}",
                                           "known": build in builds}
    return left_out


def excluded_by(rules, fields):
    for rule in rules:
        if not fnmatch.fnmatch(fields["f"], rule["pattern"]):
            continue
        if rule["line"] is None or rule["line"] == int(fields["l"]):
            rule["used"] += 1
            return rule
    return None


def design_files():
    files = []
    for line in FILELIST.read_text().splitlines():
        line = line.strip()
        if line.startswith("rtl/") and line.endswith(".v"):
            files.append(line)
    return files


def summarize(dats, rules):
    """Merges points over instances, parameter sets and tests: a point counts as hit when any run hit it."""
    design = {}
    user = {}
    for dat in dats:
        for fields, count in parse_dat(dat):
            kind = fields.get("t", "")
            where = fields["f"]
            if kind in ("line", "branch"):
                if excluded_by(rules, fields):
                    continue
                if not where.startswith("rtl/"):
                    raise PlanError(f"{where}: outside rtl/ and not covered by an exclusion rule")
                comment = fields.get("o", "")
                # Verilator files a case item under line; it is a branch as well
                kinds = [kind]
                if kind == "line" and comment.startswith("case"):
                    kinds.append("branch")
                for counted in kinds:
                    key = (where, int(fields["l"]), fields.get("n", ""), counted, comment)
                    design[key] = design.get(key, 0) + count
            else:
                name = fields.get("h", fields.get("o", ""))
                for mangled, plain in (("__BRA__", "["), ("__KET__", "]"), ("__DOT__", ".")):
                    name = name.replace(mangled, plain)
                key = (where, int(fields["l"]), fields.get("page", "").split("__")[0], name)
                user[key] = user.get(key, 0) + count
    return design, user


def percent(hit, total):
    return 100.0 * hit / total if total else None


def figure(hit, total):
    value = percent(hit, total)
    return f"{hit:5d}/{total:<5d} {value:5.1f}%" if value is not None else f"{'':5s} {'no points':>12s}"


STATUS_LABELS = {"pass": "PASS", "build": "NOBUILD", "run": "FAIL", "check": "FAIL", "known": "KNOWN",
                 "none": "NOSIM"}


def read_test_results(summary):
    """Each test's result as the Tests section of a summary gives it, by build and name."""
    results = {}
    section = False
    pattern = (r"  (" + "|".join(set(STATUS_LABELS.values())) +
               r") +(small|large) +(\S+) +(\d+) sims +([0-9.]+) s  ?(.*)")
    for number, line in enumerate(summary.read_text().splitlines(), 1):
        if line == "Tests:":
            section = True
        elif section and not line:
            break
        elif section:
            match = re.fullmatch(pattern, line)
            if not match:
                raise PlanError(f"{summary}:{number}: unreadable test line")
            label, build, name, sims, seconds, reason = match.groups()
            results[(build, name)] = {"label": label, "sims": int(sims), "reason": reason}
    if not section:
        raise PlanError(f"{summary} has no Tests section")
    return results


def report(tests, skipped, design, user, rules, cover_points, models, args, seconds):
    """Returns the summary's lines and the reasons for which the run fails."""
    lines = []
    failures = []
    lines.append(f"Coverage of the RTL in Verilator, seed {args.seed}, builds {' '.join(args.builds)}")
    lines.append("Lines are Verilator's line points (statement blocks, case items included). Branches are its "
                 "branch points (both arms of if and ?:) and its case items.")
    lines.append("A point is hit when any instance in any passing test hit it; only rtl/ counts.")
    lines.append("Every point of cvt_top at the parameters of each build counts, whether a test "
                 "elaborated it or not.")
    lines.append(f"Target: {TARGET_PERCENT:.0f}% of lines and of branches.")
    lines.append("")

    per_file = {}
    for (where, _, _, kind, _), count in design.items():
        entry = per_file.setdefault(where, {"line": [0, 0], "branch": [0, 0]})
        entry[kind][1] += 1
        entry[kind][0] += 1 if count else 0
    lines.append(f"{'module':28s} {'lines':>19s} {'branches':>19s}")
    totals = {"line": [0, 0], "branch": [0, 0]}
    for where in design_files():
        entry = per_file.pop(where, None)
        module = pathlib.Path(where).stem
        if entry is None:
            lines.append(f"{module:28s} {'no line or branch points':>39s}")
            continue
        for kind in totals:
            totals[kind][0] += entry[kind][0]
            totals[kind][1] += entry[kind][1]
        lines.append(f"{module:28s} {figure(*entry['line']):>19s} {figure(*entry['branch']):>19s}")
    for where, entry in sorted(per_file.items()):
        for kind in totals:
            totals[kind][0] += entry[kind][0]
            totals[kind][1] += entry[kind][1]
        lines.append(f"{where:28s} {figure(*entry['line']):>19s} {figure(*entry['branch']):>19s}")
    lines.append(f"{'total':28s} {figure(*totals['line']):>19s} {figure(*totals['branch']):>19s}")
    verdicts = []
    for kind, label in (("line", "lines"), ("branch", "branches")):
        value = percent(*totals[kind])
        if value is None or value < TARGET_PERCENT:
            verdicts.append(f"{label} BELOW the {TARGET_PERCENT:.0f}% target")
            failures.append(f"{label} below the {TARGET_PERCENT:.0f}% target")
        else:
            verdicts.append(f"{label} meet the {TARGET_PERCENT:.0f}% target")
    lines.append("Result: " + ", ".join(verdicts))
    lines.append("")

    lines.append("Cover points of the test plan (dv/cov/cover_points.txt):")
    counts = {}
    for (_, _, _, name), count in user.items():
        counts[name] = counts.get(name, 0) + count
    planned = set()
    for point in cover_points:
        bins = sorted(name for name in counts if fnmatch.fnmatchcase(name, point["pattern"]))
        planned.update(bins)
        hit = sum(1 for name in bins if counts[name])
        if len(bins) != point["bins"]:
            lines.append(f"  MISSING {point['point']}: {len(bins)} bins found for {point['pattern']}, "
                         f"{point['bins']} expected")
            failures.append(f"cover point '{point['point']}' has {len(bins)} of its {point['bins']} bins "
                            f"in the data ({point['where']})")
        else:
            lines.append(f"  {point['point']}: {hit}/{len(bins)} bins hit")
            if hit < len(bins):
                failures.append(f"cover point '{point['point']}' has {len(bins) - hit} of its "
                                f"{len(bins)} bins missed")
        for name in bins:
            lines.append(f"    {'hit   ' if counts[name] else 'MISSED'} {name:56s} {counts[name]}")
    lines.append("")

    lines.append("Other cover points of the testbenches (covergroup bins and cover properties):")
    groups = {}
    for (where, line, page, comment), count in sorted(user.items()):
        if comment in planned:
            continue
        groups.setdefault((where, page), []).append((line, comment, count))
    if not groups:
        lines.append("  none collected")
    for (where, page), points in groups.items():
        hit = sum(1 for _, _, count in points if count)
        lines.append(f"  {where} {page}: {hit}/{len(points)} hit")
        for line, comment, count in points:
            lines.append(f"    line {line:<5d} {comment:64s} {count}")
    lines.append("")

    lines.append("Exclusions (dv/cov/exclusions.txt):")
    for rule in rules:
        place = rule["pattern"] + (f":{rule['line']}" if rule["line"] else "")
        lines.append(f"  {place}: {rule['used']} points, {rule['reason']}")
    lines.append("")

    counts = {}
    for test in tests:
        counts[test["status"]] = counts.get(test["status"], 0) + 1
    lines.append("Tests:")
    for test in tests:
        sims = len(test["sims"])
        lines.append(f"  {STATUS_LABELS[test['status']]:7s} {test['build']:5s} {test['name']:28s} "
                     f"{sims:2d} sims {test.get('seconds', 0):7.1f} s  {test['reason']}")
    lines.append("")
    lines.append(", ".join(f"{counts.get(key, 0)} {text}" for key, text in (
        ("pass", "passed"), ("build", "did not build"), ("run", "failed in simulation"),
        ("check", "failed a check after simulation"), ("known", "failed as known issues"),
        ("none", "run no simulation (not counted)"))))
    lines.append("")
    if skipped:
        lines.append(f"Left out of this run ({LEFT_OUT.name}, run all with --all):")
        for test in skipped:
            lines.append(f"  {test['build']:5s} {test['name']:28s} {test['reason']}")
        lines.append("")
    lines.append("Slowest tests and testbench builds:")
    timed = sorted((test for test in tests if test.get("seconds")), key=lambda test: -test["seconds"])
    for test in timed[:12]:
        lines.append(f"  {test['seconds']:7.1f} s  test {test['build']} {test['name']} "
                     f"({test.get('cpu', 0):.1f} s of processor time)")
    for model in sorted(models.values(), key=lambda model: -model.get("seconds", 0))[:6]:
        lines.append(f"  {model.get('seconds', 0):7.1f} s  build {model['name']}")
    lines.append(f"Processor time of the simulations {sum(test.get('cpu', 0) for test in tests) / 60:.1f} min")
    lines.append(f"Simulation time {sum(test.get('seconds', 0) for test in tests) / 60:.1f} min, "
                 f"build time {sum(model.get('seconds', 0) for model in models.values()) / 60:.1f} min, "
                 f"summed over jobs")
    lines.append(f"Wall time {seconds / 60:.1f} min with {args.jobs} jobs")
    return lines, failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--builds", nargs="+", default=["small", "large"])
    parser.add_argument("--seed", default="7")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--out", default="build/cov")
    parser.add_argument("--timeout", type=int, default=SIM_TIMEOUT_S)
    parser.add_argument("--all", action="store_true", help="also run the tests of left_out.txt")
    parser.add_argument("--save-times", action="store_true", help="write this run's times into times.txt")
    parser.add_argument("tests", nargs="*")
    if len(sys.argv) > 1 and sys.argv[1] == "sim":
        sim_parser = argparse.ArgumentParser()
        for option in ("models", "seed", "out", "name", "filelist", "top", "options"):
            sim_parser.add_argument(f"--{option}", required=option != "options", default="")
        sim_parser.add_argument("--timeout", type=int, default=SIM_TIMEOUT_S)
        run_sim(sim_parser.parse_args(sys.argv[2:]))
        return
    args = parser.parse_args()
    start = time.monotonic()
    out = ROOT / args.out
    models_dir = out / "models"
    models_dir.mkdir(parents=True, exist_ok=True)

    # Plan
    try:
        rules = read_exclusions()
        cover_points = read_cover_points()
        left_out = read_left_out(args.builds)
        tests = []
        skipped = []
        for build in args.builds:
            # CI's tests, or with --all every test of the build, those of dv/release_tests.txt included
            registered = list_tests(build, "release")
            names = registered if args.all else list_tests(build, "ci")
            for (where, name), entry in left_out.items():
                if where == build and name not in registered:
                    raise PlanError(f"{entry['where']}: {name} is not a test of the {build} build")
            if args.tests:
                names = [name for name in registered if name in args.tests]
            elif not args.all:
                skipped += [{"name": name, "build": build, "reason": left_out[(build, name)]["reason"]}
                            for name in names if (build, name) in left_out]
                names = [name for name in names if (build, name) not in left_out]
            tests += [{"name": name, "build": build} for name in names]
        if not tests:
            raise PlanError("no tests selected")
        plan_tests(tests, args.seed, args.out, args.jobs)
    except PlanError as error:
        sys.exit(f"coverage: {error}")

    # Build every distinct testbench model once, and the bare design of each build
    models = {}
    references = []
    try:
        for build in args.builds:
            params = build_params(build)
            name = model_name("rtl/cvt.f", "cvt_top", params)
            references.append(name)
            models[name] = {"name": name, "filelist": "rtl/cvt.f", "top": "cvt_top", "params": params}
    except PlanError as error:
        sys.exit(f"coverage: {error}")
    for test in tests:
        for sim in test["sims"]:
            models.setdefault(sim["model"], {"name": sim["model"], "filelist": sim["filelist"],
                                             "top": sim["top"], "params": sim["params"]})
    print(f"coverage: {len(tests)} tests, {len(models)} testbench builds", flush=True)

    # Tests start as soon as their models are built
    issues = known_issues()
    manifest = models_dir / "models.json"
    for test in tests:
        if not test["sims"]:
            test.update(status="none", reason="no simulation in its recipe", records=[])
    waiting = [test for test in tests if test["sims"] and "same_as" not in test]
    zeros, problems = [], []
    # A build counts as the compiler processes it runs. Verilator groups the generated files into
    # as many as that, so the top-level testbench runs four and the bare design two.
    def build_weight(name):
        return min(args.jobs, {"tb_top": 4, "cvt_top": 2}.get(models[name]["top"], 1))

    def build_jobs(name):
        return build_weight(name)

    def tested(test):
        run_test(test, args, models_dir)
        key = (test["build"], test["name"])
        if test["status"] in ("run", "check") and key in issues:
            test["status"] = "known"
            test["reason"] = f"{issues[key]} ({test['reason']})"
        print(f"  {test['status']:5s} {test['build']:5s} {test['name']:28s} "
              f"{test['seconds']:7.1f} s  {test['reason']}", flush=True)
        for copy in tests:
            if copy.get("same_as") is test:
                copy.update(status=test["status"], records=test["records"], seconds=0.0,
                            reason=f"same recipe as in the {test['build']} build"
                            + (f" ({test['reason']})" if test["reason"] else ""))

    durations_path = out / "durations.json"
    durations = committed_times()
    try:
        durations.update(json.loads(durations_path.read_text()))
    except (OSError, ValueError):
        pass

    def test_estimate(test):
        key = f"test {test['build']} {test['name']}"
        if key in durations:
            return durations[key]
        return max(FIRST_TEST_S.get(sim["top"], 60) for sim in test["sims"])

    def build_estimate(name):
        return durations.get(f"build {name}", FIRST_BUILD_S.get(models[name]["top"], FIRST_BUILD_OTHER_S))

    # Work runs on at most args.jobs cores, a model build counting as its build jobs. Ready
    # work goes longest path first: a build ahead of its tests, by its time plus its longest test
    # or, when more, its tests' time spread over every core.
    longest = {name: 0 for name in models}
    summed = {name: 0 for name in models}
    for test in waiting:
        for model in {sim["model"] for sim in test["sims"]}:
            longest[model] = max(longest[model], test_estimate(test))
            summed[model] += test_estimate(test)
    for name in models:
        longest[name] = max(longest[name], summed[name] / args.jobs)
    pending_builds = sorted(models, key=lambda name: -(build_estimate(name) + longest[name]))
    ready_tests = []
    running = {}
    free = args.jobs

    def finish_build(name, result):
        models[name].update(result)
        state = "built" if models[name]["built"] else "FAILED: " + models[name]["reason"]
        print(f"  {name:32s} {models[name]['seconds']:6.0f} s  {state}", flush=True)
        durations[f"build {name}"] = models[name]["seconds"]
        temporary = manifest.with_suffix(".tmp")
        temporary.write_text(json.dumps(models, indent=1))
        temporary.replace(manifest)
        if name in references:
            try:
                zeros.append(run_reference(models[name], out))
            except PlanError as error:
                problems.append(str(error))
        for test in [test for test in waiting
                     if all("built" in models[sim["model"]] for sim in test["sims"])]:
            waiting.remove(test)
            ready_tests.append(test)
        ready_tests.sort(key=lambda test: -test_estimate(test))

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        while pending_builds or ready_tests or running:
            started = True
            while started:
                started = False
                build_first = pending_builds and (not ready_tests or build_estimate(pending_builds[0])
                                                  + longest[pending_builds[0]]
                                                  >= test_estimate(ready_tests[0]))
                weight = build_weight(pending_builds[0]) if pending_builds else 0
                if build_first:
                    # A build that does not fit yet waits for cores instead of letting tests pass it
                    if free < weight and running:
                        break
                    name = pending_builds.pop(0)
                    future = pool.submit(build_model, models[name], models_dir, build_jobs(name))
                    running[future] = ("build", name, weight)
                    free -= weight
                    started = True
                elif ready_tests and free >= 1:
                    test = ready_tests.pop(0)
                    running[pool.submit(tested, test)] = ("test", test, 1)
                    free -= 1
                    started = True
            if not running:
                break
            done, _ = concurrent.futures.wait(list(running), return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item, weight = running.pop(future)
                free += weight
                if kind == "build":
                    finish_build(item, future.result())
                else:
                    future.result()
                    durations[f"test {item['build']} {item['name']}"] = item["seconds"]
    durations_path.write_text(json.dumps(durations, indent=1, sort_keys=True))
    if args.save_times:
        save_times(durations)
    if waiting:
        sys.exit(f"coverage: {len(waiting)} tests were never started")

    # Merge the passing tests
    dats = [record["dat"] for test in tests if test["status"] == "pass" and "same_as" not in test
            for record in test["records"]]
    failed = [test for test in tests if test["status"] in ("build", "run", "check")]
    merged = out / "merged.dat"
    try:
        if not dats:
            print("coverage: no test passed, so every point counts as missed")
        subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(zero) for zero in zeros]
                       + dats, cwd=ROOT, check=True, capture_output=True, text=True)
        annotate = out / "annotate"
        shutil.rmtree(annotate, ignore_errors=True)
        subprocess.run(["verilator_coverage", "--annotate", str(annotate), str(merged)], cwd=ROOT,
                       check=True, capture_output=True, text=True)
        design, user = summarize([merged], rules)
    except (PlanError, subprocess.CalledProcessError) as error:
        detail = getattr(error, "stderr", "") or ""
        sys.exit(f"coverage: {error} {detail}")

    lines, failures = report(tests, skipped, design, user, rules, cover_points, models, args,
                             time.monotonic() - start)
    failures += [f"incomplete denominator: {problem}" for problem in problems]
    if failed:
        failures.append(f"{len(failed)} tests did not build or did not pass in Verilator")
    lines.append("")
    lines += [f"FAIL: {failure}" for failure in failures] or ["PASS: every check of the coverage run is met"]
    (out / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"Summary in {args.out}/summary.txt, annotated sources in {args.out}/annotate")
    if failures:
        sys.exit(1)


if __name__ == "__main__":
    main()
