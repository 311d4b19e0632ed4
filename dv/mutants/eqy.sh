#!/usr/bin/env bash
# Proves one mutant equivalent to its module with eqy: dv/mutants/eqy.sh ID MODULE [NAME=VALUE ...]
# Parameters given after the module replace their defaults in its file, in both designs.
set -eu

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
id=$1
top=$2
shift 2
work=$root/build/mutants/eqy/$id
row=$(awk -F'\t' -v id="$id" '$1 == id' "$here/mutants.tsv")
IFS=$'\t' read -r _ _ file line _ old new _ <<< "$row"

# GOLD AND GATE COPIES
rm -rf "$work"
mkdir -p "$work"
cp -r "$root/rtl" "$work/gold"
cp -r "$root/rtl" "$work/gate"
python3 "$here/apply.py" "$work/gate/${file#rtl/}" "$line" "$old" "$new" > /dev/null
for setting in "$@"; do
  sed -i -E "s/(parameter +${setting%%=*} *= *)[0-9]+/\1${setting#*=}/" \
    "$work/gold/${file#rtl/}" "$work/gate/${file#rtl/}"
done

sources() {
  grep -v '^+' "$root/rtl/mtr.f" | grep -v 'mtr_top\.v' | sed "s|^rtl/|$1/|" | tr '\n' ' '
}

cat > "$work/$id.eqy" <<CFG
[gold]
read_verilog -I$work/gold/include -I$work/gold/common $(sources "$work/gold")
prep -top $top

[gate]
read_verilog -I$work/gate/include -I$work/gate/common $(sources "$work/gate")
prep -top $top

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
CFG

eqy -j "${EQY_JOBS:-2}" -f "$work/$id.eqy" -d "$work/out" > "$work/eqy.log" 2>&1 || true
if grep -q 'Successfully proved designs equivalent' "$work/eqy.log"; then
  echo "$id equivalent ($top${1:+, $*})"
else
  echo "$id not proved, see $work/eqy.log"
  exit 1
fi
