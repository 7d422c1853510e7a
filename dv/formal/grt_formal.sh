#!/usr/bin/env bash
# Run one formal proof, or one deliberate test bug that must make it fail
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
mode=${1:?usage: grt_formal.sh proof|bug PROOF}
proof=${2:?usage: grt_formal.sh proof|bug PROOF}
work=$PWD/build/formal/$mode.$proof
tree=$root

# Name the bug of each proof and the assertions that must catch it
case $proof in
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
    old='assign checkpoint_value_s2[a][r] = slot_later ? slot_tag : speculative_map_q[r];'
    new='assign checkpoint_value_s2[a][r] = speculative_map_q[r];'
    catch='a_recovered_map|a_committed_map' ;;
  *) echo "unknown proof $proof"; exit 2 ;;
esac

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

# Run the proof
echo "running $proof on $tree"
(cd "$tree/dv/formal" && TMPDIR=/tmp sby -f grt_formal.sby "$proof" -d "$work/sby")
code=$?
log=$work/sby/logfile.txt
[ -f "$log" ] || { echo "no sby log"; exit 1; }

# Judge the outcome
if [ "$mode" = proof ]; then
  grep -q 'DONE (PASS, rc=0)' "$log" || { echo "proof did not pass (sby exit $code)"; exit 1; }
  echo "proof passed to depth $(sed -n "s/^$proof: depth //p" "$tree/dv/formal/grt_formal.sby")"
else
  grep -q 'DONE (FAIL, rc=2)' "$log" || { echo "proof did not fail (sby exit $code)"; exit 1; }
  grep -Eq "failed assertion .*($catch)" "$log" || { echo "bug caught by another assertion"; exit 1; }
  grep -E 'failed assertion' "$log" | head -n 1
  echo "bug caught"
fi
