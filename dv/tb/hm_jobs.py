#!/usr/bin/env python3
"""Worker count for make test and make mutants."""

import math
import os
from pathlib import Path

# Memory one worker may need while a top-level build compiles
WORKER_MEMORY = 2 << 30


def cgroup_cpus():
    """CPUs allowed by a cgroup v2 or v1 quota, or None without one."""
    limit = Path("/sys/fs/cgroup/cpu.max")
    if limit.exists():
        quota, period = limit.read_text().split()[:2]
        if quota == "max":
            return None
        return max(1, math.ceil(int(quota) / int(period)))
    quota_file = Path("/sys/fs/cgroup/cpu/cpu.cfs_quota_us")
    period_file = Path("/sys/fs/cgroup/cpu/cpu.cfs_period_us")
    if quota_file.exists() and period_file.exists():
        quota = int(quota_file.read_text())
        if quota > 0:
            return max(1, math.ceil(quota / int(period_file.read_text())))
    return None


def memory_workers():
    """Workers that fit in the memory available now."""
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return max(1, int(line.split()[1]) * 1024 // WORKER_MEMORY)
    return None


def main():
    counts = [os.cpu_count() or 1]
    if hasattr(os, "sched_getaffinity"):
        counts.append(len(os.sched_getaffinity(0)))
    for count in (cgroup_cpus(), memory_workers()):
        if count:
            counts.append(count)
    print(min(counts))


if __name__ == "__main__":
    main()
