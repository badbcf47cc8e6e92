#!/usr/bin/env python3
"""Number of layouts to run at once, from the cores and the memory of this machine."""

import os
import sys

# Peak memory of one layout with its synthesis and equivalence run, with room to spare
MEMORY_PER_JOB_GB = 4.0


def available_memory_gb():
    """Memory that new processes can take, from the kernel's own estimate."""
    try:
        with open("/proc/meminfo") as handle:
            for line in handle:
                if line.startswith("MemAvailable:"):
                    return int(line.split()[1]) / (1024 * 1024)
    except OSError:
        pass
    sys.exit("pnr-jobs: FAIL: /proc/meminfo gives no MemAvailable line")


def main():
    if len(sys.argv) != 2 or not sys.argv[1].isdigit() or int(sys.argv[1]) < 1:
        sys.exit("usage: pnr_jobs.py THREADS_PER_LAYOUT")
    threads = int(sys.argv[1])
    cores = len(os.sched_getaffinity(0))
    by_cores = max(1, cores // threads)
    by_memory = max(1, int(available_memory_gb() // MEMORY_PER_JOB_GB))
    print(min(by_cores, by_memory))
    return 0


if __name__ == "__main__":
    sys.exit(main())
