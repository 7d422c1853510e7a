#!/usr/bin/env bash
# Run one counted check
set -u

if [ $# -lt 4 ]; then
  echo "usage: grt_check.sh GROUP NAME [--expect REGEX] [--timeout SECONDS] -- COMMAND..." >&2
  exit 2
fi
group=$1
name=$2
shift 2
expect=
limit=1800
while [ $# -gt 0 ]; do
  case $1 in
    --expect) expect=$2; shift 2 ;;
    --timeout) limit=$2; shift 2 ;;
    --) shift; break ;;
    *) echo "grt_check.sh: unknown option $1" >&2; exit 2 ;;
  esac
done

log=build/logs/$name.log
mkdir -p build/logs "build/results/$group"

# Raise the stack limit to 1 GB where the hard limit allows
# Yosys once overflowed the default 8 MB stack while it cleaned up the scheduler's formal harness,
# and the test bug of formal_sched.wakeup failed on that segmentation fault instead of its proof.
ulimit -S -s 1048576 2> /dev/null || true

# Run the command and take its processor time too, which on a loaded machine is far below its wall time
start=$SECONDS
TIMEFORMAT='%U %S'
{ time timeout --kill-after=10 "$limit" "$@" > "$log" 2>&1; } 2> "$log.time"
code=$?
elapsed=$((SECONDS - start))
cpu=$(awk '{ printf "%d", $1 + $2 + 0.5 }' "$log.time")
rm -f "$log.time"

# Classify the outcome
if [ $code -eq 124 ] || [ $code -eq 137 ]; then
  status="FAIL timeout after ${limit} s"
elif [[ $1 == */* ]] && [ ! -x "$1" ]; then
  status="FAIL not built"
elif [ $code -eq 126 ] || [ $code -eq 127 ]; then
  status="FAIL command not found"
elif [ $code -ne 0 ]; then
  status="FAIL exit $code"
elif [ -n "$expect" ] && ! grep -Eq -- "$expect" "$log"; then
  status="FAIL no pass line"
else
  status=PASS
fi
case " ${KNOWN_ISSUES:-} " in
  *" $name "*) [ "$status" = PASS ] || status="KNOWN ${status#FAIL }" ;;
esac
echo "$status" > "build/results/$group/$name"

# Report
case $status in
  PASS) printf '%-6s %s (%d s, %d s CPU)\n' PASS "$name" "$elapsed" "$cpu" ;;
  KNOWN*) printf '%-6s %s (known issue: %s, see %s)\n' KNOWN "$name" "${status#KNOWN }" "$log" ;;
  *) printf '%-6s %s (%s, see %s)\n' FAIL "$name" "${status#FAIL }" "$log" ;;
esac
exit 0
