#!/usr/bin/env bash
# Run the gate-level groups of dv/gate/groups.txt
set -uo pipefail
cd "$(dirname "$0")/../.."

groups=${GATE_GROUPS:-$(awk '!/^#/ && NF {print $1}' dv/gate/groups.txt)}
flatten_jobs=${GATE_FLATTEN_JOBS:-1}
until=""
[ -z "${GATE_UNTIL:-}" ] || until=$(date -d "$GATE_UNTIL" +%s) || exit 1
summary=build/gate/groups.txt
mkdir -p build/gate

# Flatten the units of several groups side by side
# Each Yosys run takes one core, and the builds below reuse the flattened units.
if [ "$flatten_jobs" -gt 1 ]; then
  echo "gate-groups: flattening $(echo $groups | wc -w) groups, $flatten_jobs at a time"
  echo $groups | tr ' ' '\n' |
    xargs -P "$flatten_jobs" -I {} sh -c 'GATE_GROUP={} GATE_FLATTEN_ONLY=1 bash dv/gate/gate_sim.sh >build/gate/{}.flatten.log 2>&1; tail -1 build/gate/{}.flatten.log'
fi

# Build and run the groups one after the other
status=0
printf '%-16s %-12s %-9s %-8s %-8s %-8s %s\n' group test cells flatten build peak result >"$summary"
for group in $groups; do
  report=build/gate/$group/report.txt

  # End every build by GATE_UNTIL, and start none after it
  limit=${GATE_LIMIT:-5400}
  left=$limit
  [ -z "$until" ] || left=$((until - $(date +%s)))
  if [ "$left" -lt 60 ]; then
    echo "gate-groups: $group not run, $GATE_UNTIL has passed"
    mkdir -p "build/gate/$group"
    printf 'group: %s\nstatus: not run\nreason: not started before %s\n' "$group" "$GATE_UNTIL" >"$report"
    status=1
  else
    [ "$left" -ge "$limit" ] || limit=$left
    echo "gate-groups: $group, at most $limit s"
    GATE_GROUP=$group GATE_LIMIT=$limit bash dv/gate/gate_sim.sh || status=1
  fi

  # Add the group's line to the summary
  field() { sed -nE "s/^$1: //p" "$report" | head -1; }
  result=$(field status)
  for detail in "$(field simulated)" "$(field reason)"; do
    [ -z "$detail" ] || result+=", $detail"
  done
  printf '%-16s %-12s %-9s %-8s %-8s %-8s %s\n' "$group" "$(field test)" "$(field 'gate-level cells')" \
    "$(field 'flatten time')" "$(field 'build and run time' | cut -d, -f1)" \
    "$(field 'peak memory, all processes \(sampled every 5 s\)')" "$result" >>"$summary"
done
cat "$summary"
exit $status
