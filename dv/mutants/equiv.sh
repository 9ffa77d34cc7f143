#!/usr/bin/env bash
# ==============================================================================
# equiv.sh : prove a surviving mutant equivalent to the unchanged RTL
# ==============================================================================
#
# Usage: equiv.sh BUILD_DIR ID TOP [--nomatch NET ...] [--table FILE] [--differs]
#                 [DEFINE ...]
#
# The fault is applied to a copy of rtl/ as for the mutant run. The module TOP
# of the copy (gate) is then compared with that of rtl/ (gold) by eqy, each
# read by the slang front end with the given defines. A net named by
# --nomatch is not a match point, for a fault in logic that no output reads.
# With --differs the fault is a negative control, and the run passes only if
# eqy finds a partition that differs.

set -eu
cd "$(dirname "$0")/../.."
repo=$(pwd)
build=$1
id=$2
top=$3
shift 3
table=dv/mutants/mutants.tsv
differs=""
defines=""
nomatch=""
while [ $# -gt 0 ]; do
  case $1 in
    --nomatch) nomatch="$nomatch
gate-nomatch $2
gold-nomatch $2"; shift 2 ;;
    --table) table=$2; shift 2 ;;
    --differs) differs=1; shift ;;
    *) defines="$defines -D$1"; shift ;;
  esac
done

mkdir -p "$build"
build=$(cd "$build" && pwd)
dv/mutants/run.sh --build "$build" --table "$table" --apply "$id" > /dev/null

dir=$build/$id
files() {
  local root=$1
  sed 's|^rtl/||' "$repo/rtl/dmd_top.f" | grep -v -e dmd_ram_1r1w -e dmd_top.sv \
    | sed "s|^|$root/rtl/|" | tr '\n' ' '
}

cat > "$dir/$id.eqy" <<CONFIG
[gold]
read_slang $defines $(files "$repo") --top $top
prep -top $top
memory_map
opt_clean

[gate]
read_slang $defines $(files "$dir") --top $top
prep -top $top
memory_map
opt_clean

[match *]$nomatch

[strategy sby]
use sby
depth 8
engine smtbmc bitwuzla
CONFIG

# ------------------------------------------------------------------------------
# Proof and verdict
# ------------------------------------------------------------------------------
# Every partition is proved by k-induction in sby. The sat strategy is left out
# because it turns the gate's flops without an initial value into $anyinit
# cells that its options then require to be both undefined and defined, so a
# partition holding such a flop passed without any check.
cd "$dir"
rc=0
eqy -f -d "$dir/eqy" "$dir/$id.eqy" > "$dir/eqy.log" 2>&1 || rc=$?
if [ -n "$differs" ]; then
  if [ $rc -ne 0 ] && grep -q "partitions not equivalent" "$dir/eqy.log"; then
    grep "partitions not equivalent" "$dir/eqy.log" | head -n 3
    echo "equiv $id: $top differs, as planted"
    exit 0
  fi
  tail -n 30 "$dir/eqy.log"
  echo "equiv $id: the planted difference in $top was not found"
  exit 1
fi
if [ $rc -ne 0 ] || ! grep -q "DONE (PASS, rc=0)" "$dir/eqy.log"; then
  tail -n 30 "$dir/eqy.log"
  echo "equiv $id: not proven"
  exit 1
fi
tail -n 3 "$dir/eqy.log"
echo "equiv $id: $top equivalent"
