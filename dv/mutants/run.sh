#!/usr/bin/env bash
# Mutant run

set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
units=" $* "
work=build/mutants
python=${PYTHON:-python3}

if [ -z "${*}" ]; then
  echo "mutants: no unit is enabled (MUTANT_UNITS is empty), so no mutant was run"
  exit 0
fi
if [ ! -f "$table" ]; then
  echo "mutants: $table is missing"
  exit 1
fi

# Select the rows of the enabled units
rows=$(awk -F'\t' -v units="$units" \
  '!/^#/ && $1 != "id" && NF >= 8 && index(units, " " $2 " ")' "$table")
# Each block, the RTL folder of its rows, allows two waivers without a proof. A waiver
# that names its dv/mutants/equiv.sh command is a proof.
over_waived=$(awk -F'\t' '!/^#/ && $1 != "id" && $9 != "" && $9 !~ /dv\/mutants\/equiv\.sh/ {
    block = $4; sub(/\/[^\/]*$/, "", block); count[block]++ }
  END { for (block in count) if (count[block] > 2) printf "%s (%d) ", block, count[block] }' "$table")
if [ -z "$rows" ]; then
  echo "mutants: the table has no row for the enabled units:$units"
  exit 1
fi
mkdir -p "$work"

# Share compiled objects between the copies
export CCACHE_DIR="$PWD/build/ccache"

# Copy the tree, leaving the main build folder alone
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -a rtl dv "$1/"
}

# Run each test on an unchanged copy first
baseline_failed=0
copy_tree "$work/baseline"
for test in $(printf '%s\n' "$rows" | cut -f8 | sort -u); do
  if [ "$test" = "-" ]; then
    echo "mutants: a row of the enabled units names no test"
    baseline_failed=1
    continue
  fi
  echo "mutants: baseline $test"
  (cd "$work/baseline" && "$python" dv/run_tests.py --bench "${test%%/*}" --test "${test#*/}" \
    > "../baseline.${test//\//.}.log" 2>&1)
  if [ "$(cut -f1 "$work/baseline/build/logs/results.tsv" 2>/dev/null | sort -u)" != "PASS" ]; then
    echo "mutants: $test fails without a mutant, see $work/baseline.${test//\//.}.log"
    baseline_failed=1
  fi
done
if [ "$baseline_failed" -ne 0 ]; then
  echo "mutants: no mutant was run"
  exit 1
fi

# Apply one mutant to its own copy, build its bench and run its test
run_one() {
  local id unit class file line old new test waiver copy statuses result proof
  IFS=$'\t' read -r id unit class file line old new test waiver <<< "$1"
  copy="$work/$id"
  copy_tree "$copy"

  # Apply the mutant at its line, or at the one line that still holds its text
  if ! OLD="$old" NEW="$new" awk -v at="$line" '
      function stripped(text) { gsub(/^[ \t]+|[ \t]+$/, "", text); return text }
      { lines[NR] = $0; if (stripped($0) == ENVIRON["OLD"]) { hits++; last = NR } }
      END {
        target = (stripped(lines[at]) == ENVIRON["OLD"]) ? at : (hits == 1 ? last : 0)
        if (!target) exit 1
        text = lines[target]
        start = index(text, ENVIRON["OLD"])
        lines[target] = substr(text, 1, start - 1) ENVIRON["NEW"] \
          substr(text, start + length(ENVIRON["OLD"]))
        for (i = 1; i <= NR; i++) print lines[i] > FILENAME ".mutant"
      }' "$copy/$file"; then
    printf '%s  %-9s  %s:%s  %s\n' "$id" "GONE" "$file" "$line" "the line is no longer in the file" \
      > "$work/$id.result"
    rm -rf "$copy"
    return
  fi
  mv "$copy/$file.mutant" "$copy/$file"

  (cd "$copy" && DMP_JOBS=1 "$python" dv/run_tests.py --bench "${test%%/*}" --test "${test#*/}" \
    > ../"$id.log" 2>&1)
  statuses=$(cut -f1 "$copy/build/logs/results.tsv" 2>/dev/null | sort -u | tr '\n' ' ')
  case "$statuses" in
    *"BUILD FAILED"*) result="NO BUILD" ;;
    *FAIL*) result="KILLED" ;;
    *TIMEOUT*) result="TIMEOUT" ;;
    "PASS ") if [ -n "$waiver" ]; then result="WAIVED"; else result="SURVIVED"; fi ;;
    *) result="NO RESULT" ;;
  esac

  # Run the equivalence proof that the waiver names, on the unchanged copy, when
  # MUTANT_PROOFS is 1. A proof at full size can take hours, so it is not run by default.
  proof=$(printf '%s\n' "$waiver" | grep -oE "dv/mutants/equiv\.sh $id [A-Za-z_0-9]+( -G [A-Za-z_0-9]+=[0-9]+| -N [A-Za-z_0-9.]+)*" || true)
  if [ "$result" = "WAIVED" ] && printf '%s' "$waiver" | grep -q "dv/mutants/equiv\.sh"; then
    if [ -z "$proof" ]; then
      result="NOT PROVED"
    elif [ "${MUTANT_PROOFS:-0}" = 1 ]; then
      if (cd "$work/baseline" && DMP_JOBS=1 bash $proof) > "$work/$id.equiv.log" 2>&1; then
        result="EQUIVALENT"
      else
        result="NOT PROVED"
      fi
    fi
  fi
  printf '%s  %-9s  %s:%s  %s  (%s)\n' "$id" "$result" "$file" "$line" "$test" "$new" \
    > "$work/$id.result"
  cat "$work/$id.result"
  [ "$result" = "KILLED" ] && [ -z "${KEEP_MUTANTS:-}" ] && rm -rf "$copy"
  return 0
}

# Run the mutants a few at a time
jobs=${DMP_JOBS:-$(nproc)}
rm -f "$work"/*.result
while IFS= read -r row; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 1; done
  run_one "$row" &
done <<< "$rows"
wait

# Count the outcomes
results=$(cat "$work"/*.result)
count() { printf '%s\n' "$results" | awk -v what="$1" '$2 " " $3 ~ "^" what' | wc -l; }
total=$(printf '%s\n' "$results" | grep -c .)
killed=$(count KILLED)
survived=$(count SURVIVED)
waived=$(count WAIVED)
equivalent=$(count EQUIVALENT)
not_proved=$(count "NOT PROVED")
no_build=$(( $(count "NO BUILD") + $(count "NO RESULT") ))
timed_out=$(count TIMEOUT)
gone=$(count GONE)
if [ "$total" -ne "$(printf '%s\n' "$rows" | grep -c .)" ]; then
  echo "mutants: a mutant run left no result"
  no_build=$((no_build + 1))
fi
echo "mutants: results"
printf '%s\n' "$results" | sort
# Sum the outcomes of each block, the RTL folder of its rows
printf '%s\n' "$results" | awk '
  match($0, / rtl\/[^ :]*:/) {
    block = substr($0, RSTART + 1, RLENGTH - 2); sub(/\/[^\/]*$/, "", block)
    rows[block]++; outcome[block, $2]++
  }
  END {
    for (block in rows)
      printf "mutants: %s: %d rows, %d killed, %d proved equivalent, %d waived, %d other\n", block,
        rows[block], outcome[block, "KILLED"], outcome[block, "EQUIVALENT"], outcome[block, "WAIVED"],
        rows[block] - outcome[block, "KILLED"] - outcome[block, "EQUIVALENT"] - outcome[block, "WAIVED"]
  }' | sort
echo "mutants: $total run, $killed killed, $equivalent proved equivalent, $waived waived," \
  "$survived survived, $not_proved not proved, $no_build did not build, $timed_out timed out," \
  "$gone lines gone"
status=0
if [ -n "$over_waived" ]; then
  echo "mutants: more than 2 waivers without a proof in the rows of $over_waived"
  status=1
fi
if [ $((survived + not_proved + no_build + timed_out + gone)) -gt 0 ]; then
  echo "mutants: failed, every enabled mutant must be killed or waived"
  status=1
fi
exit $status
