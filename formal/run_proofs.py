#!/usr/bin/env python3
# =============================================================================
# run_proofs.py : runs every proof, fails on any result but a pass
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time


def run_proof(sby_file, work_dir):
    name = os.path.splitext(os.path.basename(sby_file))[0]
    log_path = os.path.join(work_dir, name + ".log")
    start = time.monotonic()
    with open(log_path, "w") as log:
        code = subprocess.call(["sby", "-f", "--prefix", os.path.join(work_dir, name), sby_file],
                               stdout=log, stderr=subprocess.STDOUT)
    seconds = time.monotonic() - start
    with open(log_path) as log:
        done = [line.strip() for line in log if "DONE (" in line]
    # every task must report PASS, and sby must exit 0
    passed = code == 0 and done and all(re.search(r"DONE \(PASS, rc=0\)", line) for line in done)
    return name, passed, seconds, done


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work-dir", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("proofs", nargs="+")
    args = parser.parse_args()

    os.makedirs(args.work_dir, exist_ok=True)
    failed = False
    lines = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_proof, proof, args.work_dir) for proof in args.proofs]
        for future in futures:
            name, passed, seconds, done = future.result()
            failed = failed or not passed
            for line in done:
                lines.append("  " + re.sub(r"^SBY [0-9:]+ ", "", line))
            lines.append("%-14s %s  %.0f s" % (name, "pass" if passed else "FAIL", seconds))
            print(lines[-1], flush=True)

    with open(os.path.join(args.work_dir, "summary.txt"), "w") as summary:
        summary.write("\n".join(lines) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
