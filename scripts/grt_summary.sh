#!/usr/bin/env bash
# Count recorded check results
set -u

# Count every result when no group is given
group=${1:-}
dir=build/results${group:+/$group}
label=${group:+$group: }
passed=0
failed=0
known=0

# Count results
while IFS= read -r file; do
  read -r status < "$file"
  case $status in
    PASS*) passed=$((passed + 1)) ;;
    KNOWN*) known=$((known + 1)); echo "known issue: ${file#build/results/} (${status#KNOWN })" ;;
    *) failed=$((failed + 1)); echo "failed: ${file#build/results/} (${status#FAIL })" ;;
  esac
done < <(find "$dir" -type f 2>/dev/null | sort)

# Add the wall time of a stage whose start is given
took=
if [ -n "$group" ] && [ -n "${STAGE_START:-}" ]; then
  took=" in $(($(date +%s) - STAGE_START)) s"
fi

# Report
[ $known -eq 0 ] || echo "${label}$known known issues, not counted"
echo "${label}$passed passed, $failed failed$took"
[ $failed -eq 0 ]
