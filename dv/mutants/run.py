#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the repository and run its unit's test."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TABLE = HERE / "mutants.tsv"
WAIVERS = HERE / "waivers.tsv"
EQUIVALENT = HERE / "equivalent"
KNOWN = ROOT / "dv" / "known_failures.txt"
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "test", "old", "new"]
MAX_WAIVERS = 2
MAX_JOBS = 4
JOB_MEMORY_KB = 3 * 1024 * 1024  # two C++ compiles of the largest testbench

# Cheaper C++ builds for the mutated copies, because the testbench compile is
# nearly all of a run and the tests simulate for seconds. The flag passes to
# the make run by Verilator and comes after the fragments' own -CFLAGS, so it
# wins.
BUILD_OPT = "-O0"
CHEAP_BUILD = [f"CFG_CXXFLAGS_STD={BUILD_OPT}", f"OPT_FAST={BUILD_OPT}", f"OPT_SLOW={BUILD_OPT}",
               f"OPT_GLOBAL={BUILD_OPT}"]

RESULT = re.compile(r"^(PASS|FAIL) (\S+)", re.M)
BUILD_ERROR = re.compile(r"^%Error: Exiting due to|: error:|^%Error: Cannot find|"
                         r"No rule to make target", re.M)
RUN_ERROR = re.compile(r"Assertion failed|\$stop|\$fatal|watchdog|^%Error", re.M | re.I)


def default_jobs():
    """At most four runs, and no more than the free memory holds."""
    available = None
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            available = int(line.split()[1])
    by_memory = max(1, available // JOB_MEMORY_KB) if available else 1
    return max(1, min(MAX_JOBS, os.cpu_count() or 1, by_memory))


def read_rows(path):
    rows = []
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip() or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"run.py: {path.name}: malformed row: {line}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_waivers():
    waivers = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            if line.startswith("#") or not line.strip():
                continue
            ident, _, reason = line.partition("\t")
            if not reason.strip():
                sys.exit(f"run.py: waiver for {ident} has no reason")
            waivers[ident] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"run.py: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return waivers


def known_failures():
    if not KNOWN.exists():
        return set()
    return {line.split()[0] for line in KNOWN.read_text().splitlines()
            if line.strip() and not line.startswith("#")}


# COPY AND RUN
def make_copy(dest):
    """The repository without its build folder and history."""
    if dest.exists():
        shutil.rmtree(dest)
    shutil.copytree(ROOT, dest, symlinks=True,
                    ignore=lambda folder, names: [name for name in names
                                                  if Path(folder) == ROOT
                                                  and name in ("build", ".git")])


def run_test(copy, target, timeout, log):
    """Run one make target in a copy; returns (status, output), status None on time-out."""
    start = time.monotonic()
    with log.open("w") as out:
        process = subprocess.Popen(["make", "--no-print-directory", target] + CHEAP_BUILD,
                                   cwd=copy,
                                   stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = None
    return status, log.read_text(), time.monotonic() - start


def failures(output):
    return {name for kind, name in RESULT.findall(output) if kind == "FAIL"}


def passes(output):
    return {name for kind, name in RESULT.findall(output) if kind == "PASS"}


def baseline(target, timeout, known, keep):
    """The unmutated copy must pass, apart from known failures."""
    copy = WORK / f"base-{target}"
    make_copy(copy)
    status, output, seconds = run_test(copy, target, timeout, WORK / f"base-{target}.log")
    if not keep:
        shutil.rmtree(copy)
    failed = failures(output)
    ok = (status is not None and passes(output) and failed <= known
          and (status == 0 or failed))
    note = (f"{len(passes(output))} passed, failed {sorted(failed) or 'none'}, "
            f"status {status}, {seconds:.0f} s")
    return ok, failed, note


def apply_mutant(copy, row):
    """Replace the drawn line in the copy; returns the line used or a reason."""
    path = copy / row["file"]
    if not path.exists():
        return None, "file gone"
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return None, "line gone" if not matches else "line ambiguous"
        number = matches[0]
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    return number, None


MAKE_FAILED = re.compile(r"^make(?:\[\d+\])?: \*\*\* \[(?:[^\]]*?:\d+: )?([^\]]+)\] Error", re.M)


def prove_equivalent(row, timeout):
    """Run the row's eqy proof, if it has one, on the design against the mutant."""
    script = EQUIVALENT / f"{row['id']}.eqy"
    if not script.exists():
        return None
    work = WORK / f"{row['id']}-eqy"
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT / "rtl", work / "gold" / "rtl")
    shutil.copytree(ROOT / "rtl", work / "gate" / "rtl")
    line, reason = apply_mutant(work / "gate", row)
    if line is None:
        return False
    with (WORK / f"{row['id']}-eqy.log").open("w") as out:
        try:
            status = subprocess.run(["eqy", "-f", str(script), "-d", "proof"], cwd=work,
                                    stdout=out, stderr=subprocess.STDOUT,
                                    timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return False
    return status == 0


def classify(status, output, target, base_failed):
    """A kill needs a failing test or a stopped simulation inside the test recipe."""
    new_failures = failures(output) - base_failed
    if status is None:
        return "timeout", "wall-clock time-out"
    if new_failures:
        return "killed", "failed " + ",".join(sorted(new_failures))
    failed_rules = set(MAKE_FAILED.findall(output))
    if (failed_rules - {target}) or BUILD_ERROR.search(output):
        return "build-error", "build failed: " + " ".join(sorted(failed_rules - {target}))
    if status != 0 and RUN_ERROR.search(output):
        line = next(text for text in output.splitlines() if RUN_ERROR.search(text))
        return "killed", line.strip()[:120]
    if status != 0:
        return "error", f"status {status} without a failing test"
    return "survived", "all tests passed"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--ids", nargs="*", default=[])
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test run")
    parser.add_argument("--keep", action="store_true", help="keep the mutated copies")
    parser.add_argument("--jobs", type=int, default=default_jobs())
    args = parser.parse_args()

    if not TABLE.exists():
        sys.exit(f"run.py: no table {TABLE.relative_to(ROOT)}")
    rows = [row for row in read_rows(TABLE)
            if row["unit"] in args.units or row["id"] in args.ids]
    if not rows:
        sys.exit("run.py: no mutants selected, name units or ids that are in the table")
    waivers = read_waivers()
    known = known_failures()
    WORK.mkdir(parents=True, exist_ok=True)

    # RUNS
    # Baselines and mutants share one pool. A mutant's outcome is decided once
    # the baseline of its test target is known.
    def run_mutant(row):
        copy = WORK / row["id"]
        make_copy(copy)
        line, reason = apply_mutant(copy, row)
        if line is None:
            result = (None, reason, 0.0, None)
        else:
            status, output, seconds = run_test(copy, row["test"], args.timeout,
                                               WORK / f"{row['id']}.log")
            result = (status, output, seconds, line)
        if not args.keep:
            shutil.rmtree(copy)
        return result

    targets = sorted({row["test"] for row in rows})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        base_jobs = {target: pool.submit(baseline, target, args.timeout, known, args.keep)
                     for target in targets}
        mutant_jobs = [(row, pool.submit(run_mutant, row)) for row in rows]
        bases = {}
        for target, job in base_jobs.items():
            ok, failed, note = job.result()
            print(f"BASELINE {target} {'ok' if ok else 'FAILED'}: {note}", flush=True)
            bases[target] = (ok, failed)

        results = []
        for row, job in mutant_jobs:
            status, output, seconds, line = job.result()
            ok, base_failed = bases[row["test"]]
            if not ok:
                outcome, note = "not-run", f"{row['test']} fails without the mutant"
            elif line is None:
                outcome, note = "gone", output
            else:
                outcome, note = classify(status, output, row["test"], base_failed)
                note += f" ({seconds:.0f} s, line {line})"
            if outcome == "survived":
                proved = prove_equivalent(row, args.timeout)
                if proved:
                    outcome, note = "equivalent", f"proved by dv/mutants/equivalent/{row['id']}.eqy"
                elif proved is False:
                    note += f", and dv/mutants/equivalent/{row['id']}.eqy did not prove it"
            if outcome == "survived" and row["id"] in waivers:
                outcome, note = "waived", waivers[row["id"]]
            results.append((row, outcome, note))
            print(f"{outcome.upper():12} {row['id']} {row['unit']} {row['test']}: {note}",
                  flush=True)

    with (WORK / "results.tsv").open("w") as out:
        out.write("id\tunit\tclass\toperator\ttest\toutcome\tnote\n")
        for row, outcome, note in results:
            out.write("\t".join([row["id"], row["unit"], row["class"], row["operator"],
                                 row["test"], outcome, note]) + "\n")

    counts = {}
    for _, outcome, _ in results:
        counts[outcome] = counts.get(outcome, 0) + 1
    print("mutants: " + ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    bad = [row["id"] for row, outcome, _ in results
           if outcome not in ("killed", "equivalent", "waived")]
    if bad:
        print(f"mutants not killed: {' '.join(bad)}")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
