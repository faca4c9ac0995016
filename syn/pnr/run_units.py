#!/usr/bin/env python3
"""Runs the flows of make pnr side by side within the machine's cores and memory."""

import argparse
import pathlib
import subprocess
import sys
import time


def read_units(units_file):
    """Unit name to its memory in GB and its threads."""
    units = {}
    for line in pathlib.Path(units_file).read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) != 5:
            raise SystemExit(f"pnr: {units_file}: expected five fields in '{line}'")
        units[fields[0]] = (float(fields[2]), int(fields[3]))
    return units


def main():
    # Options and units, then -- and the make command that runs one unit
    if "--" not in sys.argv:
        raise SystemExit("pnr: run_units.py needs -- before the make command")
    split = sys.argv.index("--")
    make = sys.argv[split + 1:]
    parser = argparse.ArgumentParser()
    parser.add_argument("--cores", type=int, required=True)
    parser.add_argument("--memory", type=float, required=True, help="GB for all flows together")
    parser.add_argument("--log-dir", type=pathlib.Path, required=True)
    parser.add_argument("units_file")
    parser.add_argument("names", nargs="+")
    args = parser.parse_args(sys.argv[1:split])
    names = args.names
    known = read_units(args.units_file)
    unknown = [name for name in names if name not in known]
    if unknown:
        print(f"pnr: not in {args.units_file}: {' '.join(unknown)}")
        return 1

    # Largest flows first, as they are also the longest
    waiting = sorted(names, key=lambda name: -known[name][0])
    running = {}
    failed = []
    args.log_dir.mkdir(parents=True, exist_ok=True)
    while waiting or running:
        cores = sum(threads for _, _, threads, _ in running.values())
        memory = sum(gb for _, gb, _, _ in running.values())
        for name in list(waiting):
            gb, threads = known[name]
            threads = min(threads, args.cores)
            if running and (cores + threads > args.cores or memory + gb > args.memory):
                continue
            log = open(args.log_dir / f"{name}.out", "w")
            command = make + [f"PNR_ONE={name}", f"PNR_CORES={threads}"]
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
            running[name] = (process, gb, threads, log)
            waiting.remove(name)
            cores += threads
            memory += gb
            print(f"pnr {name}: started with {threads} threads and {gb:g} GB", flush=True)
        time.sleep(5)
        for name, (process, _, _, log) in list(running.items()):
            if process.poll() is None:
                continue
            log.close()
            sys.stdout.write((args.log_dir / f"{name}.out").read_text())
            sys.stdout.flush()
            if process.returncode != 0:
                failed.append(name)
            del running[name]

    if failed:
        print(f"pnr: failed: {' '.join(failed)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
