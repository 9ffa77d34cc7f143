#!/usr/bin/env bash
# ==============================================================================
# equiv.sh : prove a surviving mutant equivalent to the unchanged RTL
# ==============================================================================
#
# Usage: equiv.sh BUILD_DIR ID TOP [--nomatch NET ...] [DEFINE ...]
#
# The fault is applied to a copy of rtl/ as for the mutant run. The module TOP
# of the copy (gate) is then compared with that of rtl/ (gold) by eqy, each
# read by the slang front end with the given defines. A net named by
# --nomatch is not a match point, for a fault in logic that no output reads.

set -eu
cd "$(dirname "$0")/../.."
repo=$(pwd)
build=$1
id=$2
top=$3
shift 3
defines=""
nomatch=""
while [ $# -gt 0 ]; do
  case $1 in
    --nomatch) nomatch="$nomatch
gate-nomatch $2
gold-nomatch $2"; shift 2 ;;
    *) defines="$defines -D$1"; shift ;;
  esac
done

mkdir -p "$build"
build=$(cd "$build" && pwd)
dv/mutants/run.sh --build "$build" --apply "$id" > /dev/null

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

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 8
engine smtbmc bitwuzla
CONFIG

cd "$dir"
eqy -f -d "$dir/eqy" "$dir/$id.eqy" > "$dir/eqy.log" 2>&1 || {
  tail -n 30 "$dir/eqy.log"
  echo "equiv $id: not proven"
  exit 1
}
tail -n 3 "$dir/eqy.log"
echo "equiv $id: $top equivalent"
