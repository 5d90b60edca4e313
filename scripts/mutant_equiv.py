#!/usr/bin/env python3
"""Prove a mutant equivalent to the design with eqy, one module at a time."""
import os
import shutil
import subprocess
import sys

import mutants


def main():
    ids = sys.argv[1:]
    build = os.environ.get("BUILD", "small")
    root = os.path.abspath(".")
    out = os.path.abspath(os.path.join(os.environ.get("OUT", "build"), "equiv"))
    rows = {row["id"]: row for row in mutants.read_table()}
    failed = 0
    for ident in ids:
        row = rows[ident]
        module = os.path.basename(row["file"])[:-3]
        work = os.path.join(out, ident)
        shutil.rmtree(work, ignore_errors=True)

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
        read = "read_slang -D SYNTHESIS -f"
        config = (f"[gold]\n{read} {work}/gold.f --top {module}\nprep -top {module}\n\n"
                  f"[gate]\n{read} {work}/gate.f --top {module}\nprep -top {module}\n\n"
                  "[strategy sat]\nuse sat\ndepth 5\n")
        with open(os.path.join(work, "equiv.eqy"), "w") as handle:
            handle.write(config)
        result = subprocess.run(["eqy", "-f", "equiv.eqy"], cwd=work, capture_output=True,
                                text=True, env=dict(os.environ, TMPDIR="/tmp"))
        with open(os.path.join(work, "eqy.log"), "w") as handle:
            handle.write(result.stdout + result.stderr)
        proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
        print(f"equiv: {ident} {module} ({build}) -> {'equivalent' if proved else 'not proved'}",
              flush=True)
        failed += not proved
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
