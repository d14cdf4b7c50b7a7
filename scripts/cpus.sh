#!/bin/sh
# =============================================================================
# cpus.sh : CPUs this process may run on
# =============================================================================

# Affinity first, as nproc reads it
count=$(nproc)

# A CPU quota of the cgroup (version 2, then version 1) caps it further,
# rounded up, because a container can see every CPU of its host
quota=max
if [ -r /sys/fs/cgroup/cpu.max ]; then
  read -r quota period < /sys/fs/cgroup/cpu.max
elif [ -r /sys/fs/cgroup/cpu/cpu.cfs_quota_us ]; then
  quota=$(cat /sys/fs/cgroup/cpu/cpu.cfs_quota_us)
  period=$(cat /sys/fs/cgroup/cpu/cpu.cfs_period_us)
fi
if [ "$quota" != max ] && [ "$quota" -gt 0 ] && [ "${period:-0}" -gt 0 ]; then
  limit=$(( (quota + period - 1) / period ))
  if [ "$limit" -lt "$count" ]; then count=$limit; fi
fi

echo "$count"
