#!/usr/bin/env bash
# SymbiYosys jobs

set -u
cd "$(dirname "$0")/../.."
work="$PWD/build/formal"
limit=${FORMAL_TIMEOUT:-1800}
shopt -s nullglob
jobs=(dv/formal/*.sby)

# Keep only the jobs named on the command line, as globs (dmp_tc_* for the transparent clock)
if [ $# -gt 0 ]; then
  chosen=()
  for job in "${jobs[@]}"; do
    for pattern in "$@"; do
      [[ $(basename "$job" .sby) == $pattern ]] && { chosen+=("$job"); break; }
    done
  done
  jobs=("${chosen[@]}")
fi

if [ ${#jobs[@]} -eq 0 ]; then
  echo "formal: no job in dv/formal/*.sby, which counts as a failure"
  exit 1
fi
command -v sby > /dev/null || { echo "formal: sby is not installed"; exit 1; }
mkdir -p "$work"

passed=0
failed=0
for job in "${jobs[@]}"; do
  name=$(basename "$job" .sby)
  tasks=$(sby --dumptasks "$job" 2> /dev/null)
  echo "formal: running $name${tasks:+ (tasks: $(echo $tasks))}"

  # Run every task of the job
  rm -rf "$work/$name" "$work/${name}"_*
  (cd dv/formal && timeout -k 30 "$limit" sby ${FORMAL_JOBS:+-j "$FORMAL_JOBS"} -f \
    --prefix "$work/$name" "$name.sby" > "$work/$name.log" 2>&1)
  code=$?
  [ "$code" -eq 124 ] && echo "formal: $name timed out after $limit s"

  # Judge each task by its own status and mode
  for task in ${tasks:-""}; do
    dir="$work/$name${task:+_$task}"
    label="$name${task:+/$task}"
    status=$(cut -d' ' -f1 "$dir/status" 2> /dev/null || echo "NO STATUS")
    mode=$(awk '$1 == "mode" { print $2 }' "$dir/config.sby" 2> /dev/null)
    depth=$(awk '$1 == "depth" { print $2 }' "$dir/config.sby" 2> /dev/null)
    case "$mode" in
      prove) scope="unbounded proof" ;;
      bmc) scope="bounded proof, depth ${depth:-20}" ;;
      cover) scope="cover, depth ${depth:-20}" ;;
      *) scope="mode ${mode:-unknown}" ;;
    esac
    seconds=$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$dir/logfile.txt" 2> /dev/null | tail -n 1)
    scope="$scope${seconds:+, $seconds s}"
    if [ "$status" = "PASS" ] && [ "$code" -eq 0 ]; then
      echo "PASS  $label ($scope)"
      passed=$((passed + 1))
    else
      echo "FAIL  $label ($scope): $status, see $dir/logfile.txt"
      failed=$((failed + 1))
    fi
  done
done

echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
