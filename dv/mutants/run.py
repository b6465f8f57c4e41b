#!/usr/bin/env python3
"""Apply each row of the mutant table to its own copy of the tree and run its test.

A row whose note reads 'equivalent: proof in dv/mutants/eqy/ROW.eqy' runs that
eqy job instead, with the original tree as gold and the mutated copy as gate.
A note 'equivalent from reset: proof in dv/mutants/sby/ROW.sby' runs an sby
job whose miter starts both trees in reset.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time

COPIED = ["rtl", "dv", "formal", "syn", "tools", "Makefile"]
COMPILE_ERROR = re.compile(r"^\S+:\d+: error:", re.M)
EQUIVALENT = re.compile(r"^equivalent(?: from reset)?: proof in "
                        r"(dv/mutants/(?:eqy/[\w.-]+\.eqy|sby/[\w.-]+\.sby))$")
MAX_WAIVED = 2
LOG_LIMIT = 1 << 30
KEPT_BYTES = 1 << 20


def folder_bytes(path):
    return sum(os.path.getsize(os.path.join(top, name))
               for top, _, names in os.walk(path) for name in names)


def read_ends(path):
    """First and last part of a log, which can grow to gigabytes."""
    with open(path, "rb") as handle:
        head = handle.read(KEPT_BYTES)
        handle.seek(max(handle.tell(), os.path.getsize(path) - 65536))
        return (head + b"\n" + handle.read()).decode("utf-8", errors="replace")


def trim_logs(path):
    for top, _, names in os.walk(path):
        for name in names:
            if os.path.getsize(os.path.join(top, name)) > KEPT_BYTES:
                os.truncate(os.path.join(top, name), KEPT_BYTES)


def read_table(path):
    with open(path, encoding="utf-8") as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def unit_of(test):
    return test[len("unit-"):] if test.startswith("unit-") else "core"


def copy_tree(root, tree):
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    for name in COPIED:
        source = os.path.join(root, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(tree, name))
        else:
            shutil.copy2(source, tree)


def apply(row, tree):
    """Change the row's line in the copy and return None, or say why it cannot.

    A line that moved is followed only when its text is unique in the file.
    """
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return "line gone"
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    drawn = int(row["line"]) - 1
    found = [i for i, text in enumerate(lines) if text.split("//")[0].strip() == row["old"]]
    if drawn < len(lines) and drawn in found:
        target = drawn
    elif len(found) == 1:
        target = found[0]
    elif found:
        return "line moved"
    else:
        return "line gone"
    lines[target] = lines[target].replace(row["old"], row["new"], 1)
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return None


def descendants(pid):
    """Every process below pid, found through /proc."""
    children = {}
    for entry in os.listdir("/proc"):
        if entry.isdigit():
            try:
                with open(f"/proc/{entry}/stat", encoding="utf-8") as handle:
                    parent = int(handle.read().rsplit(")", 1)[1].split()[1])
            except (OSError, IndexError, ValueError):
                continue
            children.setdefault(parent, []).append(int(entry))
    found, todo = [], [pid]
    while todo:
        for child in children.get(todo.pop(), []):
            found.append(child)
            todo.append(child)
    return found


def stop(process):
    """Kill a run with all its processes. The provers start their own sessions,
    so killing the process group alone leaves them running."""
    # Stopped first, so none of them can start another while the tree is read.
    for sig in (signal.SIGSTOP, signal.SIGKILL):
        for pid in [process.pid] + descendants(process.pid):
            try:
                os.kill(pid, sig)
            except ProcessLookupError:
                pass
    process.wait()


def run_test(tree, test, timeout):
    """Run one make target in a copy and return its result."""
    build = os.path.join(tree, "build")
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    with open(os.path.join(tree, "run.log"), "w", encoding="utf-8") as log:
        process = subprocess.Popen(["make", "-s", "-C", tree, f"BUILD={build}", test], stdout=log,
                                   stderr=subprocess.STDOUT, env=env, start_new_session=True)
        # A testbench that keeps running past its errors can fill the disk,
        # so a run is stopped at LOG_LIMIT bytes as well as at the timeout.
        start = time.time()
        while process.poll() is None:
            time.sleep(2)
            over = "time-out" if time.time() - start > timeout else None
            if not over and os.path.isdir(build) and folder_bytes(build) > LOG_LIMIT:
                over = "log limit"
            if over:
                stop(process)
                trim_logs(build)
                return over
        code = process.returncode

    if test.startswith("top-"):
        name = test[len("top-"):]
        folder = os.path.join(build, "top", name)
        rc_path, log_path = os.path.join(folder, "rc"), os.path.join(folder, "sim.log")
        if not os.path.exists(log_path) or not os.path.exists(rc_path):
            return "error"
        text = read_ends(log_path)
        with open(rc_path, encoding="utf-8") as handle:
            passed = handle.read().strip() == "0" and re.search(rf"^PASS {name}$", text, re.M)
        logs = [text]
    else:
        folder = os.path.join(build, "unit", test[len("unit-"):])
        passed = code == 0
        logs = []
        for name in sorted(os.listdir(folder)) if os.path.isdir(folder) else []:
            if name.startswith("sim_"):
                logs.append(read_ends(os.path.join(folder, name)))
        if not passed and not logs:
            return "error"
    if passed:
        return "survived"
    return "no build" if any(COMPILE_ERROR.search(text) for text in logs) else "killed"


def run_proof(root, tree, job, timeout):
    """Run an eqy or sby job in the copy, gold and gate being links to the two trees."""
    tool = os.path.splitext(job)[1][1:]
    folder = os.path.join(tree, tool)
    os.makedirs(folder)
    os.symlink(root, os.path.join(folder, "gold"))
    os.symlink(tree, os.path.join(folder, "gate"))
    # sby finds its files next to the job file, so the job is copied in.
    shutil.copy(os.path.join(root, job), os.path.join(folder, "job." + tool))
    with open(os.path.join(folder, tool + ".log"), "w", encoding="utf-8") as log:
        process = subprocess.Popen([tool, "-f", "-d", "work", "job." + tool], cwd=folder,
                                   stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            stop(process)
            return "time-out"
    if process.returncode == 0 and os.path.exists(os.path.join(folder, "work", "PASS")):
        shutil.rmtree(os.path.join(folder, "work"), ignore_errors=True)
        return "equivalent"
    return "not proved"


def run_row(row, root, out, timeout, proof_timeout):
    start = time.time()
    tree = os.path.join(out, f"m{int(row['id']):03d}")
    copy_tree(root, tree)
    proof = EQUIVALENT.match(row["note"])
    result = apply(row, tree)
    if result is None and proof:
        result = run_proof(root, tree, proof.group(1), proof_timeout)
    elif result is None:
        result = run_test(tree, row["test"], timeout)
    if result in ("killed", "survived", "equivalent"):
        shutil.rmtree(os.path.join(tree, "build"), ignore_errors=True)
    elif os.path.isdir(os.path.join(tree, "build")):
        trim_logs(os.path.join(tree, "build"))
    return row, result, time.time() - start


def run_baseline(test, root, out, timeout):
    tree = os.path.join(out, "base_" + test)
    copy_tree(root, tree)
    return test, run_test(tree, test, timeout)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".", help="tree to copy")
    parser.add_argument("--table", default="dv/mutants/table.csv")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=180, help="wall-clock seconds for one test")
    parser.add_argument("--proof-timeout", type=int, default=600,
                        help="wall-clock seconds for one eqy job")
    parser.add_argument("--units", nargs="*", help="units whose rows run, 'core' for top tests")
    parser.add_argument("--ids", nargs="*", type=int, help="run only these rows")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    rows = [row for row in read_table(args.table)
            if (args.units is None or unit_of(row["test"]) in args.units)
            and (not args.ids or int(row["id"]) in args.ids)]
    waived = [row for row in read_table(args.table) if row["note"].startswith("waived:")]
    failures = []
    if len(waived) > MAX_WAIVED:
        failures.append(f"{len(waived)} rows waived, at most {MAX_WAIVED} may be")
    for row in rows:
        proof = EQUIVALENT.match(row["note"])
        if row["note"].startswith("equivalent") and not proof:
            failures.append(f"mutant {row['id']} note names no proof job: {row['note']}")
        elif proof and not os.path.isfile(os.path.join(root, proof.group(1))):
            failures.append(f"mutant {row['id']} proof job {proof.group(1)} is missing")

    # UNMUTATED TESTS
    # A test that fails without a mutant would count every mutant as killed.
    tests = sorted({row["test"] for row in rows if not EQUIVALENT.match(row["note"])})
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for test, result in pool.map(lambda t: run_baseline(t, root, out, args.timeout), tests):
            if result != "survived":
                failures.append(f"{test} does not pass without a mutant ({result})")
    if failures:
        print("\n".join("FAIL " + line for line in failures))
        return 1

    # MUTANTS
    # Proofs take longest, so they start first.
    results = []
    rows.sort(key=lambda row: not EQUIVALENT.match(row["note"]))
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        jobs = [pool.submit(run_row, row, root, out, args.timeout, args.proof_timeout)
                for row in rows]
        for job in concurrent.futures.as_completed(jobs):
            row, result, seconds = job.result()
            print(f"mutant {row['id']} {row['test']} {result} {seconds:.0f}s", flush=True)
            results.append((row, result, seconds))
    results.sort(key=lambda item: int(item[0]["id"]))

    # SUMMARY
    print(f"\n{'id':>3}  {'class':7}  {'test':18}  {'result':9}  {'time':>5}  where")
    for row, result, seconds in results:
        status = result
        if result == "survived" and row["note"].startswith("waived:"):
            status = "waived"
        elif result not in ("killed", "equivalent"):
            failures.append(f"mutant {row['id']} {result}: {row['file']}:{row['line']}")
        print(f"{row['id']:>3}  {row['class']:7}  {row['test']:18}  {status:9}  {seconds:4.0f}s  "
              f"{row['file']}:{row['line']}")
    with open(os.path.join(out, "results.csv"), "w", encoding="utf-8", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["id", "test", "result", "seconds"])
        writer.writerows([row["id"], row["test"], result, f"{seconds:.0f}"]
                         for row, result, seconds in results)
    killed = sum(result == "killed" for _, result, _ in results)
    proved = sum(result == "equivalent" for _, result, _ in results)
    print(f"\n{killed} killed and {proved} proved equivalent of {len(results)} mutants")
    print("\n".join("FAIL " + line for line in failures))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
