#!/usr/bin/env bash
# ==============================================================================
# run.sh : apply each mutant to a copy of rtl/ and run its test
# ==============================================================================
#
# Usage: run.sh [--build DIR] [--jobs N] [--table FILE] [ID ...]
#
# Every row of the table is a deliberate test bug. It is planted in a private
# copy of rtl/ under DIR/<id>, and the row's make targets run in that copy
# with the rest of the repository linked in. A mutant is killed only when the
# testbench itself reports the failure (a failed assertion, a mismatch or its
# cycle watchdog), as the simulator's status files show (SIM_VERDICT). A fault
# that does not build, a line that is gone, a test that fails for another
# reason and a wall-clock time-out are no kill.
#
# The run fails unless every row is killed, or survives and is marked
# equivalent with its proof named or waived with its reason in the note, and
# the table's result agrees. A row whose unit fails its tests on the unchanged
# RTL stays pending and fails the run too.

set -u
cd "$(dirname "$0")/../.."
repo=$(pwd)

build=$repo/build/mutants
jobs=8
table=dv/mutants/mutants.tsv
slang=${SLANG:-slang}
sim_verdict=${SIM_VERDICT:-}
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
if ! mkdir -p "$build" || ! build=$(cd "$build" && pwd); then
  echo "mutants: cannot make the build folder $build" >&2
  exit 2
fi

# Runs that judge a mutant need the reader of the simulator's status files
need_verdict() {
  if [ -z "$sim_verdict" ]; then
    echo "mutants: SIM_VERDICT names no command to read the simulator's status files" >&2
    exit 2
  fi
}

# A make started from the top Makefile must not pass on its variables
unset MAKEFLAGS MFLAGS MAKELEVEL MAKEOVERRIDES TB_CASES_MADE

# ------------------------------------------------------------------------------
# Table rows, as: id unit file line test old new result note
# ------------------------------------------------------------------------------
rows() {
  awk -F'\t' '!/^#/ && $1 != "id" && NF >= 10 {
    print $1 "\t" $2 "\t" $5 "\t" $6 "\t" $7 "\t" $8 "\t" $9 "\t" $10 "\t" $11 }' "$table"
}

# Lines that rows() would skip or misread, and ids listed twice
table_errors() {
  awk -F'\t' '/^#/ || /^[[:space:]]*$/ { next }
    NF != 11 { printf "%s:%d: %d columns, 11 expected\n", FILENAME, FNR, NF; next }
    $1 == "id" { next }
    $10 !~ /^(pending|killed|survived|equivalent|waived)$/ {
      printf "%s:%d: %s has the result \"%s\"\n", FILENAME, FNR, $1, $10 }
    seen[$1]++ { printf "%s:%d: %s is listed twice\n", FILENAME, FNR, $1 }' "$table"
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

# Runs make targets in a workspace, echoes: rc seconds. Each simulator run
# leaves a status file in $dir/sim_status. A testbench that keeps reporting
# without stopping can fill the disk, so files are capped and a run that
# reaches the cap counts as a time-out.
log_cap_kb=${MUTANTS_LOG_CAP_KB:-1048576}
run_targets() {
  local dir=$1 limit=$2
  shift 2
  local start rc
  start=$(date +%s)
  rm -rf "$dir/sim_status"
  mkdir -p "$dir/sim_status"
  (
    ulimit -f "$log_cap_kb"
    timeout "$limit" make -C "$dir" BUILD="$dir/build" SIM_STATUS_DIR="$dir/sim_status" "$@" \
      > "$dir/test.log" 2>&1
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
    *)
      # shellcheck disable=SC2086
      verdict=$(cd "$repo" && $sim_verdict "$dir/sim_status" 2>&1)
      if [ "${verdict%% *}" = failed ]; then
        report killed "${2} s, ${verdict#failed }"
      else
        report no-kill "exit $1 without a testbench failure: $(echo "$verdict" | head -n 1 | cut -c 1-100)"
      fi
      ;;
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
  need_verdict
  mutant_one "$mode_one"
  exit 0
fi

# ------------------------------------------------------------------------------
# All rows: baselines first, then the mutants in parallel
# ------------------------------------------------------------------------------
need_verdict
errors=$(table_errors)
if [ -n "$errors" ]; then
  echo "$errors"
  echo "mutants: the table cannot be read"
  exit 1
fi
[ ${#ids[@]} -gt 0 ] || mapfile -t ids < <(rows | cut -f 1)
if [ ${#ids[@]} -eq 0 ]; then
  echo "mutants: no rows in $table"
  exit 1
fi
for id in "${ids[@]}"; do
  if [ -z "$(field "$id" 2)" ]; then
    echo "mutants: $id is not a row of $table"
    exit 1
  fi
done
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

# A row passes only if the testbench killed it, or it survived and the table
# marks it equivalent with a proof that names it, or waived with a reason. The
# table's result must agree with the run in either case.
proof_names() {
  local id=$1 note=$2 target
  for target in $(echo "$note" | grep -oE '\bmake [a-z][a-z0-9-]*' | cut -d ' ' -f 2); do
    if make -s -n -C "$repo" BUILD="$build/proofs" "$target" 2>/dev/null < /dev/null | grep -qw -- "$id"; then
      return 0
    fi
  done
  return 1
}

judge() {
  local id=$1 result=$2 expected=$3 note=$4
  case $result in
    killed)
      [ "$expected" = killed ] || echo "killed, but the table says $expected" ;;
    survived)
      case $expected in
        equivalent)
          proof_names "$id" "$note" || echo "survived, and the note names no make target whose proof runs $id" ;;
        waived)
          [ -n "$note" ] || echo "survived, and the waiver gives no reason" ;;
        *)
          echo "survived, and the table says $expected" ;;
      esac ;;
    pending) echo "pending, no verdict: its unit's tests fail on the unchanged RTL" ;;
    *) echo "$result is no kill" ;;
  esac
}

printf '%-4s %-6s %-26s %-10s %-10s %s\n' id unit file result table detail
problems=()
while IFS=$'\t' read -r id result detail; do
  expected=$(field "$id" 8)
  printf '%-4s %-6s %-26s %-10s %-10s %s\n' "$id" "$(field "$id" 2)" \
    "$(field "$id" 3):$(field "$id" 4)" "$result" "$expected" "$detail"
  problem=$(judge "$id" "$result" "$expected" "$(field "$id" 9)")
  [ -z "$problem" ] || problems+=("$id: $problem")
done < "$summary"

count() { awk -F'\t' -v r="$1" '$2 == r' "$summary" | wc -l; }
echo "mutants: $(count killed) killed, $(count survived) survived, $(count pending) pending," \
  "$(count no-build) not building, $(count no-kill) failing without a testbench verdict," \
  "$(count line-gone) line gone, $(count timeout) timed out in $(($(date +%s) - start)) s"
for problem in "${problems[@]}"; do
  echo "mutants: $problem"
done
[ ${#problems[@]} -eq 0 ] || failed=1
if [ "$waived" -gt 2 ]; then
  echo "mutants: $waived rows are waived, at most two may be"
  failed=1
fi
exit $failed
