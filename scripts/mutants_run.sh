#!/usr/bin/env bash
# Run mutant rows against copies of rtl/; without IDs, every row of a landed unit
# usage: scripts/mutants_run.sh [ID..]
set -euo pipefail
repo=$(cd "$(dirname "$0")/.." && pwd)
table=$repo/dv/mutants/mutants.tsv
units=$repo/dv/mutants/units.txt
work=${BUILD_DIR:-$repo/build}/mutants
jobs=${JOBS:-4}
# Wall-clock guard of one run. The kill must come from the test, its checks or its cycle
# watchdog, and a loaded machine can take several minutes to reach the watchdog.
timeout=${MUTANT_TIMEOUT:-900}
max_waivers=2
unset MAKEFLAGS MFLAGS MAKELEVEL

row() { awk -F'\t' -v id="$1" '$1 == id' "$table"; }

# Job lines in the order of LONG_FIRST, a list of test name prefixes, the rest after them
order_jobs() {
  awk -F'\t' -v first="${LONG_FIRST:-}" 'BEGIN { n = split(first, prefix, " ") }
    { rank = n + 1; for (i = 1; i <= n; i++) if (index($2, prefix[i]) == 1) { rank = i; break }
      printf "%d\t%d\t%s\n", rank, NR, $0 }' | sort -n -k1,1 -k2,2 | cut -f3-
}

# Build and run one test on a copy of rtl/, with row ID applied unless ID is base-TEST
# prints the status word and the test result
run_one() {
  local id=$1 test_name=$2 dir=$work/$1 note=""
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$repo/rtl" "$dir/rtl"
  for entry in Makefile tools dv lint; do ln -s "$repo/$entry" "$dir/$entry"; done

  if [ "$id" != base-"$test_name" ]; then
    local file line old new at
    IFS=$'\t' read -r _ file line old new _ < <(row "$id")
    at=$(awk -v old="$old" -v line="$line" '
      { t = $0; sub(/\/\/.*/, "", t); sub(/^[ ]+/, "", t); sub(/[ ]+$/, "", t) }
      t == old { hits[++n] = FNR; if (FNR == line) exact = FNR }
      END { print (exact ? exact : (n == 1 ? hits[1] : 0)) }' "$dir/$file" 2>/dev/null || echo 0)
    if [ "$at" = 0 ]; then echo "LINE-GONE"; return; fi
    [ "$at" = "$line" ] || note=" (found at line $at)"
    awk -v at="$at" -v new="$new" 'FNR == at { match($0, /^[ ]*/); $0 = substr($0, 1, RLENGTH) new } { print }' \
      "$repo/$file" > "$dir/$file"
  fi

  make -C "$dir" BUILD_DIR="$dir/build" TEST_TIMEOUT="$timeout" VJOBS=1 COVERAGE=0 "test-$test_name" > "$dir/make.log" 2>&1 || true
  local result
  result=$(cat "$dir/build/results/$test_name.res" 2>/dev/null || echo "FAIL no result")
  find "$dir/build" -mindepth 1 -maxdepth 1 ! -name logs ! -name results -exec rm -rf {} +
  case "$result" in
    PASS*) echo "SURVIVED$note" ;;
    "FAIL build"*) echo "BUILD-ERROR $result$note" ;;
    "FAIL timeout"*) echo "TIME-OUT $result$note" ;;
    "FAIL no result"*) echo "NOT-RUN $result$note" ;;
    *) echo "KILLED $result$note" ;;
  esac
}

if [ "${1:-}" = --one ]; then
  run_one "$2" "$3" > "$work/$2.status"
  exit 0
fi

# Rows to run
[ -f "$table" ] || { echo "ERROR: $table is missing" >&2; exit 1; }
if [ $# -gt 0 ]; then
  ids=("$@")
else
  mapfile -t landed < <(sed -e 's/#.*//' -e 's/[[:space:]]*$//' "$units" | grep -v '^$' || true)
  if [ ${#landed[@]} -eq 0 ]; then
    echo "ERROR: no landed unit is listed in dv/mutants/units.txt, so no mutant was run" >&2
    exit 1
  fi
  status=0
  for unit in "${landed[@]}"; do
    if ! awk -F'\t' -v f="$unit" '!/^#/ && $2 == f { found = 1 } END { exit !found }' "$table"; then
      echo "ERROR: landed unit $unit has no mutant rows" >&2
      status=1
    fi
  done
  [ $status -eq 0 ] || exit 1
  mapfile -t ids < <(awk -F'\t' 'NR == FNR { if ($0 !~ /^#/ && NF) unit[$1] = 1; next }
    !/^#/ && NF && ($2 in unit) { print $1 }' <(sed -e 's/#.*//' -e 's/[[:space:]]*$//' "$units") "$table")
fi
for id in "${ids[@]}"; do
  [ -n "$(row "$id")" ] || { echo "ERROR: no mutant row $id" >&2; exit 1; }
done

# Each named test must pass on the unchanged design first. A pass in BASE_RESULTS, the results
# of a test step that ran on this tree just before, counts as that run.
mkdir -p "$work"
mapfile -t tests < <(for id in "${ids[@]}"; do row "$id" | cut -f7; done | sort -u)
{
  for t in "${tests[@]}"; do
    if [ -n "${BASE_RESULTS:-}" ] && grep -q '^PASS' "$BASE_RESULTS/$t.res" 2> /dev/null; then
      echo SURVIVED > "$work/base-$t.status"
    else
      printf 'base-%s\t%s\n' "$t" "$t"
    fi
  done
  for id in "${ids[@]}"; do printf '%s\t%s\n' "$id" "$(row "$id" | cut -f7)"; done
} | order_jobs | xargs -P "$jobs" -L 1 "$0" --one

# Report
killed=0 failed=0 waived=0
for t in "${tests[@]}"; do
  base=$(cat "$work/base-$t.status" 2>/dev/null || echo NOT-RUN)
  if [ "$base" != SURVIVED ]; then
    echo "ERROR: test $t fails on the unchanged design ($base), its mutants prove nothing" >&2
    failed=1
  fi
done
for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ file line _ _ kind test_name waiver < <(row "$id")
  status=$(cat "$work/$id.status" 2>/dev/null || echo NOT-RUN)
  case "$status" in
    KILLED*) killed=$((killed + 1)) ;;
    SURVIVED*) if [ -n "$waiver" ]; then status="$status, $waiver"; waived=$((waived + 1)); else failed=$((failed + 1)); fi ;;
    *) failed=$((failed + 1)) ;;
  esac
  printf '%-6s %-28s %5s %-8s %-24s %s\n' "$id" "$file" "$line" "$kind" "$test_name" "$status"
done
waivers=$(awk -F'\t' '!/^#/ && NF && $8 != ""' "$table" | wc -l)
if [ "$waivers" -gt $max_waivers ]; then
  echo "ERROR: $waivers waived rows, at most $max_waivers are allowed" >&2
  failed=$((failed + 1))
fi
echo "mutants: $killed killed, $waived waived, $failed not killed or not checked"
[ $failed -eq 0 ]
