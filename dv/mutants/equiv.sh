#!/usr/bin/env bash
# Mutant equivalence check with eqy
#
# Usage: dv/mutants/equiv.sh <id> <module> [-G NAME=VALUE ...] [-N NET ...]
# The mutated module is compared with the original, with the given parameter
# overrides, so a large memory can be shrunk to keep the proof small. Each -N
# net is left unmatched, so eqy proves the nets that it drives instead of the
# net itself (for a default that differs only where nothing reads it).

set -eu -o pipefail
cd "$(dirname "$0")/../.."
id=$1
module=$2
shift 2
params=""
nomatch=""
while [ $# -gt 0 ]; do
  case $1 in
    -G) params="$params -G $2"; shift 2 ;;
    -N) nomatch="$nomatch$(printf 'gold-nomatch %s\ngate-nomatch %s' "$2" "$2")"$'\n'; shift 2 ;;
    *) echo "equiv: unknown option $1"; exit 1 ;;
  esac
done
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[ -n "$row" ] || { echo "equiv: no row $id in the table"; exit 1; }
IFS=$'\t' read -r _ _ _ file line old new _ _ <<< "$row"
work=build/mutants/equiv/$id
rm -rf "$work"
mkdir -p "$work"

# Build the mutated copy of the file
OLD="$old" NEW="$new" LINE="$line" python3 - "$file" "$work/gate.sv" <<'PY'
import os, sys
lines = open(sys.argv[1]).read().split("\n")
at = int(os.environ["LINE"]) - 1
if os.environ["OLD"] not in lines[at]:
    sys.exit("equiv: the mutant's line is gone")
lines[at] = lines[at].replace(os.environ["OLD"], os.environ["NEW"], 1)
open(sys.argv[2], "w").write("\n".join(lines))
PY

# Read every RTL file, with the mutated file in the gate design
list=rtl/dmp.f
case $file in
  rtl/hsr/*) list=rtl/hsr/dmp_hsr.f ;;
  rtl/tc/*) list=rtl/tc/dmp_tc.f ;;
esac
sources=$(grep -E '\.s?v$' "$list" | tr '\n' ' ')
gate_sources=${sources/$file/$work/gate.sv}
cat > "$work/$id.eqy" <<CFG
[gold]
read_slang $sources --top $module $params
prep -top $module
memory_map

[gate]
read_slang $gate_sources --top $module $params
prep -top $module
memory_map

[match *]
$nomatch
[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
CFG
echo "equiv: $id in $module $params"
eqy -f -j "${DMP_JOBS:-4}" -d "$work/run" "$work/$id.eqy" > "$work/eqy.log" 2>&1 || true
if grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
  echo "equiv: $id is equivalent"
else
  tail -n 5 "$work/eqy.log"
  echo "equiv: $id not proved equivalent"
  exit 1
fi
