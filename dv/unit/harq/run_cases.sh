#!/bin/bash
# Run every HARQ combiner case on the built testbench, several at a time
set -u
sim=$1
cases=$2
seed=$3
shift 3
names=("$@")
jobs=${HARQ_JOBS:-2}
running=0
for name in "${names[@]}"; do
  echo "test-harq: running $name"
  "$sim" +verilator+rand+reset+2 +verilator+seed+"$seed" +case="$cases/$name" +watchdog=200000 \
    > "$cases/$name/sim.log" 2>&1 &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait
