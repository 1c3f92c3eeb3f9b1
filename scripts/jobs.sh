#!/usr/bin/env bash
# Prints how many jobs of the given size in MiB fit this machine: one per core, fewer when memory is short.
# A second argument caps the count below the core count.
set -u
per_job_mib=${1:-1024}
most=${2:-$(nproc)}
avail_kib=$(awk '/^MemAvailable:/ { print $2 }' /proc/meminfo)
by_memory=$(( avail_kib / 1024 / per_job_mib ))
jobs=$(nproc)
[ "$most" -lt "$jobs" ] && jobs=$most
[ "$by_memory" -lt "$jobs" ] && jobs=$by_memory
[ "$jobs" -lt 1 ] && jobs=1
echo "$jobs"
