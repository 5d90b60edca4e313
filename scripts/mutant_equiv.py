#!/usr/bin/env python3
"""Prove a mutant equivalent to the design with eqy, one module at a time."""
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

import mutants

# RAM wrappers that a proof reads as black boxes, unless the mutant is in one
RAMS = ["shn_ram_1p", "shn_ram_1r1w"]


def read_builds(path=mutants.EQUIVALENT):
    """Build whose packages each listed mutant's proof reads."""
    builds = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split("#")[0].split()
            if fields:
                builds[fields[0]] = fields[1] if len(fields) > 1 else "small"
    return builds


def write_config(work, row, build, root):
    """Write the file lists and the eqy file of one proof."""
    module = os.path.basename(row["file"])[:-3]
    gate = os.path.join(work, "gate", os.path.basename(row["file"]))

    # Compare the module with and without the mutant, over the build's own file list
    with open(os.path.join(root, f"rtl/shn_{build}.f")) as handle:
        files = [line.strip() for line in handle if line.strip()]
    gold_list = [os.path.join(root, f) if not f.startswith("+") else f"+incdir+{root}/" +
                 f.split("+incdir+")[1] for f in files]
    gate_list = [gate if f == os.path.join(root, row["file"]) else f for f in gold_list]
    for name, items in [("gold.f", gold_list), ("gate.f", gate_list)]:
        with open(os.path.join(work, name), "w") as handle:
            handle.write("\n".join(items) + "\n")

    # Keep the RAM arrays out of the partitions. Their ports are still
    # compared, and each array bit would otherwise be a partition of its own.
    # A constant index past the end is a warning, as for Verilator, so that
    # a loop bound mutant of a generate loop reads.
    boxes = " ".join(f"--blackboxed-module {ram}" for ram in RAMS if ram != module)
    read = f"read_slang -D SYNTHESIS -Wno-error=index-oob {boxes} -f"

    # Prove all bits of a matched net in one partition. Split bit by bit,
    # the line CAM of the hazard unit alone gives 2,688 partitions, and each
    # one costs a Yosys start.
    config = (f"[gold]\n{read} {work}/gold.f --top {module}\nprep -top {module}\n\n"
              f"[gate]\n{read} {work}/gate.f --top {module}\nprep -top {module}\n\n"
              "[collect *]\njoin *\n\n"
              "[strategy sat]\nuse sat\ndepth 5\n")
    with open(os.path.join(work, "equiv.eqy"), "w") as handle:
        handle.write(config)
    return module


# Sessions of the running proofs, stopped with the script
RUNNING = set()
RUNNING_LOCK = threading.Lock()


def kill_session(session):
    """Kill every process of a session.

    eqy gives each of its tasks a process group of its own, so a kill of its
    group would leave make and Yosys running.
    """
    for _ in range(3):
        found = False
        for entry in os.listdir("/proc"):
            if not entry.isdigit():
                continue
            try:
                with open(f"/proc/{entry}/stat") as handle:
                    fields = handle.read().rsplit(")", 1)[1].split()
                if int(fields[3]) == session:
                    os.kill(int(entry), signal.SIGKILL)
                    found = True
            except (OSError, ValueError, IndexError):
                pass
        if not found:
            return
        time.sleep(0.2)


def stop_proofs(signum, _frame):
    with RUNNING_LOCK:
        for session in RUNNING:
            kill_session(session)
    print(f"equiv: stopped by signal {signum}", flush=True)
    os._exit(1)


def run_eqy(work, timeout):
    """Run eqy in a session of its own and return its exit code, or None on a time-out."""
    with open(os.path.join(work, "eqy.log"), "w") as log:
        process = subprocess.Popen(["eqy", "-f", "equiv.eqy"], cwd=work, stdout=log,
                                   stderr=subprocess.STDOUT, env=dict(os.environ, TMPDIR="/tmp"),
                                   start_new_session=True)
        with RUNNING_LOCK:
            RUNNING.add(process.pid)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            kill_session(process.pid)
            process.wait()
            code = None
        with RUNNING_LOCK:
            RUNNING.discard(process.pid)
    return code


def prove(ident, row, build, out, root, timeout):
    """Run one proof, print its verdict and return whether it passed."""
    module = os.path.basename(row["file"])[:-3]
    name = f"{ident} {module} ({build})"
    work = os.path.join(out, ident)
    shutil.rmtree(work, ignore_errors=True)
    start = time.time()

    # Plant the mutant in a copy of the module's file
    os.makedirs(os.path.join(work, "gate"))
    shutil.copy(os.path.join(root, row["file"]), os.path.join(work, "gate"))
    if not mutants.apply(dict(row, file=os.path.basename(row["file"])), os.path.join(work, "gate")):
        print(f"equiv: {name} -> not proved, its line is gone", flush=True)
        return False
    write_config(work, row, build, root)

    print(f"equiv: {name} started", flush=True)
    try:
        code = run_eqy(work, timeout)
    except OSError as error:
        print(f"equiv: {name} -> not proved, eqy did not start: {error.strerror}", flush=True)
        return False
    with open(os.path.join(work, "eqy.log")) as log:
        text = log.read()

    # Pass only on eqy's own summary of a full proof
    elapsed = time.time() - start
    partitions = text.count("Successfully proved equivalence of partition")
    if code == 0 and "Successfully proved designs equivalent" in text:
        print(f"equiv: {name} -> equivalent, {partitions} partitions, in {elapsed:.0f} s", flush=True)
        return True
    why = f"stopped by the {timeout} s limit" if code is None else f"eqy exit status {code}"
    print(f"equiv: {name} -> not proved, {why}, in {elapsed:.0f} s, see {work}/eqy.log", flush=True)
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()
    signal.signal(signal.SIGTERM, stop_proofs)
    signal.signal(signal.SIGINT, stop_proofs)

    builds = read_builds()
    ids = [arg for arg in args.ids if re.fullmatch(r"M\d+", arg)] or list(builds)
    root = os.path.abspath(".")
    out = os.path.abspath(os.path.join(os.environ.get("OUT", "build"), "equiv"))
    rows = {row["id"]: row for row in mutants.read_table()}
    missing = [ident for ident in ids if ident not in rows]
    if missing:
        print(f"equiv: not in the mutant table: {' '.join(missing)}")
        return 1

    # Run the proofs, a few at a time, each eqy on one core
    jobs = max(1, min(args.jobs, len(ids)))
    print(f"equiv: {len(ids)} proofs, {jobs} at a time", flush=True)
    start = time.time()
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(prove, ident, rows[ident],
                               builds.get(ident, os.environ.get("BUILD", "small")),
                               out, root, args.timeout) for ident in ids]
        while not all(future.done() for future in futures):
            time.sleep(1)
    proved = sum(1 for future in futures if future.result())

    print(f"equiv: {proved} of {len(ids)} proved equivalent in {time.time() - start:.0f} s", flush=True)
    return 0 if proved == len(ids) else 1


if __name__ == "__main__":
    sys.exit(main())
