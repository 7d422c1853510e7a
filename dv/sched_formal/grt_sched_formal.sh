#!/usr/bin/env bash
# Run one scheduler formal check, one deliberate test bug that must make its proof fail, or the
# cover statements to one depth
set -u

usage='usage: grt_sched_formal.sh proof|bug CHECK | cover DEPTH'
root=$(cd "$(dirname "$0")/../.." && pwd)
mode=${1:?$usage}
check=${2:?$usage}
work=$PWD/build/sched_formal/$mode.$check
tree=$root
sby_file=$root/dv/sched_formal/grt_sched_formal.sby
case $mode in
  proof|bug) ;;
  cover)
    # List the first step of every cover statement, or that it is not reached
    task=cover_$check
    grep -q "^$task: depth" "$sby_file" || { echo "no cover task $task in $sby_file"; exit 2; }
    rm -rf "$work"
    mkdir -p "$work"
    echo "running the cover statements to depth $check"
    (cd "$root/dv/sched_formal" && TMPDIR=/tmp sby -f grt_sched_formal.sby "$task" -d "$work/sby")
    log=$work/sby/logfile.txt
    [ -f "$log" ] || { echo "no sby log"; exit 1; }
    grep -Eq 'DONE \((PASS, rc=0|FAIL, rc=2)\)' "$log" || { echo "cover run did not finish"; exit 1; }
    grep -Eo '(Reached|Unreached) cover statement.*' "$log" | sort -u
    exit 0 ;;
  *) echo "$usage"; exit 2 ;;
esac

# Name the bug of each property and the assertions that must catch it
# A deeper or induction task shares the bug of its bounded task, and an induction task runs with it
# in its own mode. An induction step can fail first on a strengthening invariant of the property
# (l_<property>_), which also counts as caught.
base=${check%_induction}
case ${base%_deep} in
  track)
    file=rtl/sched/grt_sched_dispatch.sv
    old='skid_remain_qw[0] = skid_live_qw[0] & ~slot_written_qw;'
    new='skid_remain_qw[0] = skid_live_qw[0];'
    catch='[al]_track_' ;;
  age)
    file=rtl/sched/grt_iq_age.sv
    old='assign pair_enable = iq_age_free_qw[row] || iq_age_free_qw[col];'
    new='assign pair_enable = iq_age_free_qw[row];'
    catch='a_age_' ;;
  wb)
    file=rtl/sched/grt_sched_wake.sv
    old="reserve_d[d][w] = reserve_t'(reserve_q[d][w][ReserveBits:2]);"
    new="reserve_d[d][w] = '0;"
    catch='[al]_wb_' ;;
  wakeup)
    file=rtl/sched/grt_sched_wake.sv
    old='delay_d[k][d][w] = age(delay_now[k-1][d][w], load_wake_cancel_cm, load_wake_confirm_cm,
                                 sched_wake_squash_ex);'
    new="delay_d[k][d][w] = age(delay_now[k-1][d][w], load_wake_cancel_cm, load_wake_confirm_cm, '0);"
    catch='[al]_wakeup_' ;;
  progress)
    file=rtl/sched/grt_iq.sv
    old='if (j != i) entry_grant_sl[i] &= !(entry_request_sl[j] && entry_older_qw[j][i]);'
    new='if (j != i) entry_grant_sl[i] &= !(entry_request_sl[j] && entry_older_qw[i][j]);'
    catch='[al]_progress' ;;
  *) echo "unknown check $check"; exit 2 ;;
esac
task=$check
if [ "$mode" = bug ] && [ "$check" = "${check%_induction}" ]; then
  task=${check}_bug
fi
depth=$(sed -n "s/^$task: depth //p" "$sby_file")
[ -n "$depth" ] || { echo "no depth for $task in $sby_file"; exit 2; }

rm -rf "$work"
mkdir -p "$work"

# Plant the bug in a copy of the RTL
if [ "$mode" = bug ]; then
  mkdir -p "$work/tree/dv" "$work/tree/rtl"
  cp -r "$root/rtl/sched" "$work/tree/rtl/sched"
  cp -r "$root/dv/sched_formal" "$work/tree/dv/sched_formal"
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
echo "running $task to depth $depth on $tree"
(cd "$tree/dv/sched_formal" && TMPDIR=/tmp sby -f grt_sched_formal.sby "$task" -d "$work/sby")
code=$?
log=$work/sby/logfile.txt
[ -f "$log" ] || { echo "no sby log"; exit 1; }

# Judge the outcome
case $mode in
  proof)
    grep -q 'DONE (PASS, rc=0)' "$log" || { echo "proof did not pass (sby exit $code)"; exit 1; }
    if grep -q "^$task: mode prove" "$sby_file"; then
      echo "proof passed, base case and induction step of $depth cycles"
    else
      echo "proof passed to depth $depth"
    fi ;;
  bug)
    # An induction proof also fails when only its induction step fails, which SymbiYosys reports as
    # UNKNOWN.
    done_line='DONE \(FAIL, rc=2\)'
    [ "$task" = "$check" ] && done_line='DONE \((FAIL, rc=2|UNKNOWN, rc=4)\)'
    grep -Eq "$done_line" "$log" || { echo "proof did not fail (sby exit $code)"; exit 1; }
    grep -Eq "failed assertion .*($catch)" "$log" || { echo "bug caught by another assertion"; exit 1; }
    grep -E 'failed assertion' "$log" | head -n 1
    echo "bug caught" ;;
esac
