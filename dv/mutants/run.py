#!/usr/bin/env python3
"""Apply rows of mutants.tsv to copies of the repository and run each row's test target."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "test", "old", "new"]
MAX_WAIVERS = 2

# Mutant builds share the compiler cache of make test, but few objects come from
# it. Every model file includes the precompiled header, so a fault that changes
# any generated header changes all of them.
MAKE_ARGS = ["-j2"]
# A rebuilt top-level bench runs only until the row's first failing test, which
# comes early in the list, so a mutant's copy compiles its model code at -O0 like
# a unit bench. Make test keeps TOP_OPT, because it runs every test.
COPY_ARGS = ["TOP_OPT=$(UNIT_OPT)"]
CACHE = Path(os.environ.get("CCACHE_DIR") or ROOT / "build" / "ccache")
RESULT = re.compile(r"^(PASS|FAIL) (\S+)", re.M)
RULE = re.compile(r"^([^\s#:]+): (.*)$", re.M)


def default_jobs():
    """JOBS or the core count, and at most one make run (two compiles) per 2 GB free."""
    cores = int(os.environ.get("JOBS") or os.cpu_count())
    free = next(int(line.split()[1]) for line in Path("/proc/meminfo").read_text().splitlines()
                if line.startswith("MemAvailable:"))
    return max(1, min(cores, free // (2 * 1024 * 1024)))


def table_rows(path):
    lines = [line for line in path.read_text().splitlines()
             if line.strip() and not line.startswith(("#", "id\t"))]
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines]


def build_folder(target):
    """Where make test leaves a target's benches and logs (build/ul_ctx for test-ul-ctx)."""
    return Path("build") / target.removeprefix("test-").replace("-", "_")


def copy_tree(dest, target):
    """The repository without history, and the target's build from make test. Without
    one, make builds the benches from scratch."""
    def skip(folder, names):
        if Path(folder) == ROOT:
            return [name for name in names if name in ("build", ".git")]
        return [name for name in names
                if name in ("formal", "results") or name.endswith((".log", ".dat"))]

    shutil.rmtree(dest, ignore_errors=True)
    shutil.copytree(ROOT, dest, symlinks=True, ignore=skip)
    folder = build_folder(target)
    if (ROOT / folder).is_dir():
        shutil.copytree(ROOT / folder, dest / folder, symlinks=True, ignore=skip)


def first_failure(folder, allowed):
    """The first FAIL line in the bench logs of a folder, or in the result files of a
    bench that runs each test alone, that names a test outside allowed."""
    for log in sorted(folder.glob("*.log")) + sorted(folder.glob("results/*.txt")):
        if log.name == "build.log":
            continue
        # The per-test runner clears its result files when it starts
        try:
            text = log.read_text(errors="replace")
        except FileNotFoundError:
            continue
        for line in text[:text.rfind("\n") + 1].splitlines():
            found = RESULT.match(line)
            if found and found.group(1) == "FAIL" and found.group(2) not in allowed:
                return line
    return None


def bench_logs(copy, target):
    """The bench logs that a test target gathers, each with the bench binary that
    writes it, from make's database. Empty for a target that runs its own bench."""
    database = subprocess.run(["make", "--no-print-directory", "-qp", target], cwd=copy,
                              capture_output=True, text=True).stdout
    rules = {}
    for name, prerequisites in RULE.findall(database):
        rules.setdefault(name, prerequisites.split())
    logs = [name for name in rules.get(target, []) if name.endswith(".log")]
    return [(log, next(name for name in rules.get(log, []) if name != "FORCE")) for log in logs]


def stale(copy, binary):
    """A bench binary that make would rebuild, because it reads a changed file."""
    return subprocess.run(["make", "--no-print-directory", "-q", binary], cwd=copy,
                          stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL).returncode != 0


def run_benches(copy, target, timeout, log, allowed):
    """Runs a row's benches one at a time and stops at the first failing test.
    The benches that read the mutated file go first, in the order of their target."""
    benches = bench_logs(copy, target)
    if len(benches) < 2:
        return run_make(copy, target, timeout, log, allowed)
    deadline = time.monotonic() + timeout
    status, outputs = 0, []
    for bench_log, binary in sorted(benches, key=lambda bench: not stale(copy, bench[1])):
        part = log.with_name(f"{log.stem}-{Path(bench_log).stem}.log")
        status, output = run_make(copy, bench_log, max(1, deadline - time.monotonic()), part,
                                  allowed)
        results = (copy / bench_log).read_text(errors="replace") if (copy / bench_log).exists() else ""
        outputs.append(output + "".join(line + "\n" for line in results.splitlines()
                                        if RESULT.match(line)))
        failed = {name for kind, name in RESULT.findall(outputs[-1]) if kind == "FAIL"}
        if status != 0 or failed - allowed:
            break
    log.write_text("".join(outputs))
    return status, log.read_text()


def earlier_result(target):
    """The log and exit status that make test left for a target, when the run
    started after the last change to any file of the tree, else None."""
    log = ROOT / "build" / "test" / f"{target}.log"
    status = log.with_suffix(".status")
    if not (log.exists() and status.exists()):
        return None
    newest = 0.0
    for folder, names, files in os.walk(ROOT):
        names[:] = [name for name in names if name != "__pycache__"
                     and not (Path(folder) == ROOT and name in ("build", ".git"))]
        for name in files:
            newest = max(newest, os.lstat(os.path.join(folder, name)).st_mtime)
    if min(log.stat().st_mtime, status.stat().st_mtime) <= newest:
        return None
    code = status.read_text().strip()
    return (int(code) if code.isdigit() else 1), log.read_text(errors="replace")


def apply(copy, row):
    """Replace the row's old text at its line, or at the one line holding it if lines moved."""
    path = copy / row["file"]
    if not path.exists():
        return "file gone"
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        found = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(found) != 1:
            return "line ambiguous" if found else "line gone"
        number = found[0]
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    path.write_text("\n".join(lines))
    return None


def run_make(copy, target, timeout, log, allowed=None):
    """Returns the exit status, None on a wall-clock time-out, and the output. Given
    the allowed failures, the run stops at the first other failing test."""
    env = dict(os.environ, CCACHE_DIR=str(CACHE), CCACHE_BASEDIR=str(copy))
    deadline = time.monotonic() + timeout
    stop = None
    with log.open("w") as out:
        args = MAKE_ARGS + (COPY_ARGS if copy != ROOT else [])
        process = subprocess.Popen(["make", "--no-print-directory", target] + args,
                                   cwd=copy, env=env, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        while process.poll() is None and time.monotonic() < deadline and not stop:
            time.sleep(1)
            if allowed is not None:
                stop = first_failure(copy / build_folder(target), allowed)
        running = process.poll() is None
        if running:
            os.killpg(process.pid, 9)
            process.wait()
        status = process.returncode
        if stop:
            out.write(f"{stop}\nstopped at the first failing test\n")
        elif running:
            status = None
    return status, log.read_text()


def outcome(status, output, allowed):
    """killed needs a failing test or a stopped bench. A build error or time-out is no kill."""
    results = RESULT.findall(output)
    failed = {name for kind, name in results if kind == "FAIL"}
    if any(name.endswith("_build") for name in failed) or (status and not results):
        return "no-build", "the mutated bench does not build"
    if status is None:
        return "timeout", "wall-clock time-out"
    if failed - allowed:
        return "killed", " ".join(sorted(failed - allowed))
    if status != 0 and not failed:
        return "error", f"make ended with status {status} and no failing test"
    return "survived", "no test failed that passes without the mutant"


def prove_equivalent(row, timeout):
    script = HERE / "equivalent" / f"{row['id']}.eqy"
    if not script.exists():
        return None
    work = WORK / f"{row['id']}-eqy"
    shutil.rmtree(work, ignore_errors=True)
    for side in ("gold", "gate"):
        shutil.copytree(ROOT / "rtl", work / side / "rtl")
    if apply(work / "gate", row):
        return False
    with (WORK / f"{row['id']}-eqy.log").open("w") as out:
        try:
            command = ["eqy", "-j", str(default_jobs()), "-f", str(script), "-d", "proof"]
            return subprocess.run(command, cwd=work, stdout=out,
                                  stderr=subprocess.STDOUT, timeout=timeout).returncode == 0
        except subprocess.TimeoutExpired:
            return False


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--ids", nargs="*", default=[])
    parser.add_argument("--timeout", type=int, default=1200, help="seconds per make run")
    parser.add_argument("--jobs", type=int, default=default_jobs(), help="make runs at once")
    args = parser.parse_args()

    rows = [row for row in table_rows(HERE / "mutants.tsv")
            if row["unit"] in args.units or row["id"] in args.ids]
    if not rows:
        sys.exit("run.py: no rows selected")
    known = {line.split()[0] for line in (ROOT / "dv" / "known_failures.txt").read_text().splitlines()
             if line.strip() and not line.startswith("#")}
    waivers = {}
    if (HERE / "waivers.tsv").exists():
        for line in (HERE / "waivers.tsv").read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, _, reason = line.partition("\t")
                if not reason.strip():
                    sys.exit(f"run.py: waiver {ident} has no reason")
                waivers[ident] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"run.py: {len(waivers)} waivers, at most {MAX_WAIVERS}")
    WORK.mkdir(parents=True, exist_ok=True)

    # Each test target must pass unmutated, on the build that make test left. Its
    # result from make test counts when no file has changed since, and otherwise
    # the target runs again here. The mutants' copies start from that build, so
    # make rebuilds only the benches that read the mutated file.
    def baseline(target):
        earlier = earlier_result(target)
        if earlier:
            status, output = earlier
            source = "from make test"
        else:
            status, output = run_make(ROOT, target, args.timeout, WORK / f"base-{target}.log")
            source = "run again"
        failed = {name for kind, name in RESULT.findall(output) if kind == "FAIL"}
        passed = "PASS " in output and status is not None and failed <= known
        print(f"BASELINE {target} {'ok' if passed else 'FAILED'} ({source})", flush=True)
        return passed, failed

    def mutant(row, base):
        passed, base_failed = base.result()
        if not passed:
            return "not-run", f"{row['test']} fails without the mutant"
        copy = WORK / row["id"]
        copy_tree(copy, row["test"])
        gone = apply(copy, row)
        if not gone:
            status, output = run_benches(copy, row["test"], args.timeout,
                                         WORK / f"{row['id']}.log", base_failed | known)
        shutil.rmtree(copy)
        if gone:
            return "gone", gone
        result, note = outcome(status, output, base_failed | known)
        if result == "survived":
            proved = prove_equivalent(row, args.timeout)
            if proved:
                result, note = "equivalent", f"proved by dv/mutants/equivalent/{row['id']}.eqy"
            elif row["id"] in waivers:
                result, note = "waived", waivers[row["id"]]
        return result, note

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        bases = {target: pool.submit(baseline, target) for target in sorted({r["test"] for r in rows})}
        # Rows with an equivalence proof start first, because a survivor's proof runs
        # after its full test run and would otherwise end the step on one core.
        order = sorted(rows, key=lambda row: not (HERE / "equivalent" / f"{row['id']}.eqy").exists())
        started = {row["id"]: pool.submit(mutant, row, bases[row["test"]]) for row in order}
        jobs = [(row, started[row["id"]]) for row in rows]
        results = []
        for row, job in jobs:
            result, note = job.result()
            results.append((row, result))
            print(f"{result.upper():10} {row['id']} {row['unit']} {row['test']}: {note}", flush=True)

    counts = {}
    for _, result in results:
        counts[result] = counts.get(result, 0) + 1
    print("mutants: " + ", ".join(f"{count} {name}" for name, count in sorted(counts.items())))
    bad = [row["id"] for row, result in results if result not in ("killed", "equivalent", "waived")]
    if bad:
        print("mutants not killed: " + " ".join(bad))
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
