#!/usr/bin/env bash
# ==============================================================================
# run.sh : apply each mutant to a copy of rtl/ and run its test
# ==============================================================================
#
# Usage: run.sh [--build DIR] [--jobs N] [--table FILE] [ID ...]
#
# Every row of the table is a deliberate test bug. It is planted in a private
# copy of rtl/ under DIR/<id>, and the row's make targets run in that copy
# with the rest of the repository linked in. A failing test kills the mutant,
# the testbench watchdog included. A fault that does not build, a line that
# is gone and a wall-clock time-out are no kill.

set -u
cd "$(dirname "$0")/../.."
repo=$(pwd)

build=$repo/build/mutants
jobs=8
table=dv/mutants/mutants.tsv
slang=${SLANG:-slang}
ids=()
while [ $# -gt 0 ]; do
  case $1 in
    --build) build=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --table) table=$2; shift 2 ;;
    --one) mode_one=$2; shift 2 ;;
    --base) mode_base=$2; shift 2 ;;
    --apply) mode_apply=$2; shift 2 ;;
    *) ids+=("$1"); shift ;;
  esac
done
mkdir -p "$build"
build=$(cd "$build" && pwd)

# A make started from the top Makefile must not pass on its variables
unset MAKEFLAGS MFLAGS MAKELEVEL MAKEOVERRIDES

# ------------------------------------------------------------------------------
# Table rows, as: id unit file line test old new result
# ------------------------------------------------------------------------------
rows() {
  awk -F'\t' '!/^#/ && $1 != "id" && NF >= 10 {
    print $1 "\t" $2 "\t" $5 "\t" $6 "\t" $7 "\t" $8 "\t" $9 "\t" $10 }' "$table"
}

field() {
  rows | awk -F'\t' -v id="$1" -v n="$2" '$1 == id { print $n }'
}

# ------------------------------------------------------------------------------
# Workspace: own rtl/ copy, everything else linked
# ------------------------------------------------------------------------------
workspace() {
  local dir=$1
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$repo/rtl" "$dir/rtl"
  for entry in "$repo"/* "$repo"/.[!.]*; do
    case $(basename "$entry") in
      rtl | build | .git) ;;
      *) [ -e "$entry" ] && ln -s "$entry" "$dir/$(basename "$entry")" ;;
    esac
  done
}

# Runs make targets in a workspace, echoes: rc seconds. A testbench that
# keeps reporting without stopping can fill the disk, so files are capped and
# a run that reaches the cap counts as a time-out.
log_cap_kb=${MUTANTS_LOG_CAP_KB:-1048576}
run_targets() {
  local dir=$1 limit=$2
  shift 2
  local start rc
  start=$(date +%s)
  (
    ulimit -f "$log_cap_kb"
    timeout "$limit" make -C "$dir" BUILD="$dir/build" "$@" > "$dir/test.log" 2>&1
  )
  rc=$?
  if [ -n "$(find "$dir/build" -type f -size +$((log_cap_kb - 1))k 2>/dev/null)" ]; then
    rc=124
  fi
  echo "$rc $(($(date +%s) - start))"
}

# ------------------------------------------------------------------------------
# One unit on the unchanged copy
# ------------------------------------------------------------------------------
base_one() {
  local unit=$1 dir targets
  dir=$build/base-$unit
  targets=$(rows | awk -F'\t' -v u="$unit" '$2 == u { print $5 }' | tr ' ' '\n' | sort -u)
  workspace "$dir"
  # shellcheck disable=SC2086
  set -- $(run_targets "$dir" "${MUTANTS_BASE_TIMEOUT:-3600}" $targets)
  if [ "$1" -eq 0 ]; then
    echo "pass $2" > "$dir/status"
  else
    echo "fail $2" > "$dir/status"
  fi
  echo "base $unit: $(cat "$dir/status")"
}

# ------------------------------------------------------------------------------
# One mutant
# ------------------------------------------------------------------------------
mutant_one() {
  local id=$1 dir=$build/$1 unit file line test old new limit base_seconds
  unit=$(field "$id" 2)
  file=$(field "$id" 3)
  line=$(field "$id" 4)
  test=$(field "$id" 5)
  old=$(field "$id" 6)
  new=$(field "$id" 7)
  report() {
    printf '%s\t%s\t%s\n' "$id" "$1" "$2" > "$dir/result"
    printf '%-4s %-10s %s\n' "$id" "$1" "$2"
  }

  if [ -z "${apply_only:-}" ]; then
    read -r base_state base_seconds < "$build/base-$unit/status"
  fi
  workspace "$dir"
  if [ -z "${apply_only:-}" ] && [ "$base_state" != pass ]; then
    report pending "tests of $unit fail on the unchanged RTL"
    return
  fi

  # Find the line, allowing it to have moved if its text is still unique
  local at
  at=$(OLD="$old" awk -v n="$line" '{ t = $0; gsub(/^[ \t]+|[ \t]+$/, "", t) }
    NR == n && t == ENVIRON["OLD"] { print n; found = 1; exit }
    t == ENVIRON["OLD"] { hits[++count] = NR }
    END { if (!found && count == 1) print hits[1] }' "$dir/$file")
  if [ -z "$at" ]; then
    report line-gone "$file:$line no longer holds the old text"
    return
  fi
  OLD="$old" NEW="$new" awk -v n="$at" 'NR == n {
      match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
    "$dir/$file" > "$dir/mutated" && mv "$dir/mutated" "$dir/$file"
  if cmp -s "$repo/$file" "$dir/$file"; then
    report no-change "$file:$at is unchanged by the fault"
    return
  fi
  diff "$repo/$file" "$dir/$file" > "$dir/fault.diff"
  if [ -n "${apply_only:-}" ]; then
    report applied "$file:$at"
    return
  fi

  # Build check by the open front end, both shipped builds
  local define_sets=("" "-DDMD_NSS_MAX=2 -DDMD_K_MAX=4 -DDMD_TONES=128 -DDMD_LLR_W=8")
  for defines in "${define_sets[@]}"; do
    # shellcheck disable=SC2086
    if ! (cd "$dir" && "$slang" -q --top dmd_top -f rtl/dmd_top.f dv/models/fakeregfile_*.sv \
        $defines) > "$dir/build.log" 2>&1; then
      report no-build "$(grep -m 1 error "$dir/build.log" | cut -c 1-120)"
      return
    fi
  done

  limit=${MUTANTS_TIMEOUT:-$((base_seconds * 10 + 300))}
  # shellcheck disable=SC2086
  set -- $(run_targets "$dir" "$limit" $test)
  case $1 in
    0) report survived "${2} s" ;;
    124 | 137) report timeout "wall clock over $limit s or log cap, no kill" ;;
    *) report killed "${2} s" ;;
  esac
}

if [ -n "${mode_base:-}" ]; then
  base_one "$mode_base"
  exit 0
fi
if [ -n "${mode_apply:-}" ]; then
  apply_only=1
  mutant_one "$mode_apply"
  [ "$(cut -f 2 "$build/$mode_apply/result")" = applied ]
  exit
fi
if [ -n "${mode_one:-}" ]; then
  mutant_one "$mode_one"
  exit 0
fi

# ------------------------------------------------------------------------------
# All rows: baselines first, then the mutants in parallel
# ------------------------------------------------------------------------------
[ ${#ids[@]} -gt 0 ] || mapfile -t ids < <(rows | cut -f 1)
start=$(date +%s)
units=$(for id in "${ids[@]}"; do field "$id" 2; done | sort -u)
printf '%s\n' $units | xargs -P "$jobs" -I {} "$repo/dv/mutants/run.sh" --build "$build" --table "$table" --base {}
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I {} "$repo/dv/mutants/run.sh" --build "$build" --table "$table" --one {} \
  > /dev/null

# ------------------------------------------------------------------------------
# Summary and verdict
# ------------------------------------------------------------------------------
summary=$build/results.tsv
: > "$summary"
failed=0
waived=$(rows | awk -F'\t' '$8 == "waived"' | wc -l)
for id in "${ids[@]}"; do
  if [ -f "$build/$id/result" ]; then
    cat "$build/$id/result" >> "$summary"
  else
    printf '%s\terror\tno result\n' "$id" >> "$summary"
  fi
done
printf '%-4s %-6s %-26s %-10s %-10s %s\n' id unit file result table detail
while IFS=$'\t' read -r id result detail; do
  expected=$(field "$id" 8)
  printf '%-4s %-6s %-26s %-10s %-10s %s\n' "$id" "$(field "$id" 2)" \
    "$(field "$id" 3):$(field "$id" 4)" "$result" "$expected" "$detail"
  case $result in
    survived) [ "$expected" = equivalent ] || [ "$expected" = waived ] || failed=1 ;;
    killed | pending | no-build | line-gone) ;;
    *) failed=1 ;;
  esac
done < "$summary"

count() { awk -F'\t' -v r="$1" '$2 == r' "$summary" | wc -l; }
echo "mutants: $(count killed) killed, $(count survived) survived, $(count pending) pending," \
  "$(count no-build) not building, $(count line-gone) line gone, $(count timeout) timed out" \
  "in $(($(date +%s) - start)) s"
if [ "$waived" -gt 2 ]; then
  echo "mutants: $waived rows are waived, at most two may be"
  failed=1
fi
exit $failed
