#!/usr/bin/env bash
# Netlist reset check in Icarus
set -u

if [ $# -lt 5 ]; then
  echo "usage: grt_gls_reset.sh OUTDIR TESTBENCH FILE_LIST NETLIST CELL_MODEL..." >&2
  exit 2
fi
outdir=$1
testbench=$2
file_list=$3
netlist=$4
shift 4
image=$outdir/$testbench.vvp

# Check the inputs
if [ ! -s "$netlist" ]; then
  echo "no netlist at $netlist, run its synthesis first"
  exit 1
fi
for model in "$@"; do
  [ -s "$model" ] || { echo "no cell model $model"; exit 1; }
done

# Take the defines of the build, +define+NAME in GLS_DEFINES, as -DNAME
defines=
for define in ${GLS_DEFINES:-}; do
  defines="$defines -D${define#+define+}"
done

# Compile against the netlist
# Icarus only warns when a port width differs, so such a warning fails the check here.
mkdir -p "$outdir"
rm -f "$image"
echo "compiling $netlist with $# cell model files"
iverilog -g2012 -o "$image" -s "$testbench" $defines -f "$file_list" "$netlist" "$@" > "$outdir/iverilog.log" 2>&1
status=$?
grep -v 'sorry: ifnone with an edge-sensitive path' "$outdir/iverilog.log"
if [ $status -ne 0 ]; then
  echo "iverilog exit status $status"
  exit 1
fi
if grep -Eq 'expects [0-9]+ bit|Padding|Pruning|Unable to bind' "$outdir/iverilog.log"; then
  echo "a netlist port does not match the width table of $file_list"
  exit 1
fi

# Release reset into idle inputs, then with a group offered as early as allowed
for idle in 4 0; do
  echo "running with $idle idle cycles after release"
  vvp -n "$image" +idle_cycles=$idle || exit 1
done
