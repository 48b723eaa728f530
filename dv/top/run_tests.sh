#!/bin/bash
# Run two groups of top-level tests side by side and fail when either fails
set -u
binary="$1"
group_a="$2"
group_b="$3"

echo "top: group a: ${group_a}"
echo "top: group b: ${group_b}"
( "${binary}" ${group_a} 2>&1 | sed -u 's/^/[top a] /'; exit "${PIPESTATUS[0]}" ) &
pid_a=$!
( "${binary}" ${group_b} 2>&1 | sed -u 's/^/[top b] /'; exit "${PIPESTATUS[0]}" )
status_b=$?
wait "${pid_a}"
status_a=$?

if [ "${status_a}" -ne 0 ] || [ "${status_b}" -ne 0 ]; then
  echo "top: FAIL (group a exit ${status_a}, group b exit ${status_b})"
  exit 1
fi
echo "top: PASS, both groups passed"
