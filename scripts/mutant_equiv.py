#!/usr/bin/env python3
"""Prove a mutant equivalent to the design with eqy, one module at a time."""
import os
import re
import shutil
import subprocess
import sys
import time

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


def main():
    builds = read_builds()
    ids = [arg for arg in sys.argv[1:] if re.fullmatch(r"M\d+", arg)] or list(builds)
    root = os.path.abspath(".")
    out = os.path.abspath(os.path.join(os.environ.get("OUT", "build"), "equiv"))
    rows = {row["id"]: row for row in mutants.read_table()}
    failed = 0
    for ident in ids:
        row = rows[ident]
        build = builds.get(ident, os.environ.get("BUILD", "small"))
        module = os.path.basename(row["file"])[:-3]
        work = os.path.join(out, ident)
        shutil.rmtree(work, ignore_errors=True)
        start = time.time()

        # Plant the mutant in a copy of the module's file
        os.makedirs(os.path.join(work, "gate"))
        gate = os.path.join(work, "gate", os.path.basename(row["file"]))
        shutil.copy(row["file"], gate)
        if not mutants.apply(dict(row, file=os.path.basename(row["file"])),
                             os.path.join(work, "gate")):
            print(f"equiv: {ident} line gone")
            failed += 1
            continue

        # Compare the module with and without the mutant, over the build's own file list
        with open(f"rtl/shn_{build}.f") as handle:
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
        config = (f"[gold]\n{read} {work}/gold.f --top {module}\nprep -top {module}\n\n"
                  f"[gate]\n{read} {work}/gate.f --top {module}\nprep -top {module}\n\n"
                  "[strategy sat]\nuse sat\ndepth 5\n")
        with open(os.path.join(work, "equiv.eqy"), "w") as handle:
            handle.write(config)
        print(f"equiv: {ident} {module} ({build}) started", flush=True)
        result = subprocess.run(["eqy", "-f", "equiv.eqy"], cwd=work, capture_output=True,
                                text=True, env=dict(os.environ, TMPDIR="/tmp"))
        with open(os.path.join(work, "eqy.log"), "w") as handle:
            handle.write(result.stdout + result.stderr)
        proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
        print(f"equiv: {ident} {module} ({build}) -> {'equivalent' if proved else 'not proved'} "
              f"in {time.time() - start:.0f} s", flush=True)
        failed += not proved
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
