#!/usr/bin/env bash
# Run one formal check, or one deliberate test bug that must make its proof fail
set -u

usage='usage: grt_formal.sh proof|bug|reach CHECK'
root=$(cd "$(dirname "$0")/../.." && pwd)
mode=${1:?$usage}
check=${2:?$usage}
work=$PWD/build/formal/$mode.$check
tree=$root
sby_file=$root/dv/formal/grt_formal.sby
case $mode in
  proof|bug|reach) ;;
  *) echo "$usage"; exit 2 ;;
esac

# Name the bug of each invariant and the assertions that must catch it
case $check in
  tag_state)
    file=rtl/grt_mvelim.sv
    old='queue_d[e] |= root_tag[i] & {TagBits{hit}};'
    new='queue_d[e] |= free_mvelim_tag_s2[i] & {TagBits{hit}};'
    catch='a_tag_' ;;
  tag_alloc)
    file=rtl/grt_free.sv
    old="assign select = head_q.bank + bank_t'(alloc_before[slot]);"
    new='assign select = head_q.bank;'
    catch='a_alloc_' ;;
  map_recovery)
    file=rtl/grt_map_table.sv
    old='end else if (recover_map_restore_ex.valid && !write_later) begin'
    new='end else if (recover_map_restore_ex.valid) begin'
    catch='a_recovered_map|a_committed_map' ;;
  walk_reach|walk_late)
    catch='a_full_walk_late' ;;
  pipeline|checkpoints|maps|stage2|free_list|sharers|invariants|bounded) ;;
  *) echo "unknown check $check"; exit 2 ;;
esac
if [ "$mode" = bug ] && [ -z "${file:-}" ]; then
  echo "$check has no deliberate test bug"
  exit 2
fi
depth=$(sed -n "s/^$check: depth //p" "$sby_file")
[ -n "$depth" ] || { echo "no depth for $check in $sby_file"; exit 2; }

rm -rf "$work"
mkdir -p "$work"

# Plant the bug in a copy of the RTL
if [ "$mode" = bug ]; then
  mkdir -p "$work/tree/dv"
  cp -r "$root/rtl" "$work/tree/rtl"
  cp -r "$root/dv/formal" "$work/tree/dv/formal"
  tree=$work/tree
  echo "deliberate test bug in $file: '$old' -> '$new'"
  python3 - "$tree/$file" "$old" "$new" <<'PY' || { echo "bug text not found once in $file"; exit 1; }
import sys
path, old, new = sys.argv[1:]
text = open(path).read()
if text.count(old) != 1:
    sys.exit(1)
open(path, "w").write(text.replace(old, new))
PY
fi

# Run the check
echo "running $check to depth $depth on $tree"
(cd "$tree/dv/formal" && TMPDIR=/tmp sby -f grt_formal.sby "$check" -d "$work/sby")
code=$?
log=$work/sby/logfile.txt
[ -f "$log" ] || { echo "no sby log"; exit 1; }

# Judge the outcome
case $mode in
  proof)
    grep -q 'DONE (PASS, rc=0)' "$log" || { echo "proof did not pass (sby exit $code)"; exit 1; }
    if grep -q "^$check: mode prove" "$sby_file"; then
      echo "proof passed, base case and induction step of $depth cycle"
    else
      echo "proof passed to depth $depth"
    fi ;;
  bug)
    grep -q 'DONE (FAIL, rc=2)' "$log" || { echo "proof did not fail (sby exit $code)"; exit 1; }
    grep -Eq "failed assertion .*($catch)" "$log" || { echo "bug caught by another assertion"; exit 1; }
    grep -E 'failed assertion' "$log" | head -n 1
    echo "bug caught" ;;
  reach)
    # The trace is the counterexample of an assertion that the walk never ends, and it must
    # end in the last cycle of the depth.
    last=$((depth - 1))
    grep -q 'DONE (FAIL, rc=2)' "$log" || { echo "no trace reached the walk (sby exit $code)"; exit 1; }
    grep -Eq "failed assertion .*($catch) at .*step $last\b" "$log" \
      || { echo "trace does not end on $catch in cycle $last"; exit 1; }
    echo "walk after a full window ends in cycle $last" ;;
esac
