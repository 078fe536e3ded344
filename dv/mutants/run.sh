#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run its test
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
work=${BUILD:-$root/build}/mutants
only=${MUTANT_TESTS:-}
jobs=${JOBS:-$(nproc)}
mkdir -p "$work"

if [ ! -f "$table" ]; then
  echo "mutants: no table at $table" >&2
  exit 1
fi

# Run one row: copy the tree, apply the fault, run the row's test
run_row() {
  local id=$1 file=$2 line=$3 operator=$4 old=$5 new=$6 test=$7
  local copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$copy")
  # Find the drawn text at its line, or the nearest line that holds it after edits above it
  if ! python3 "$root/dv/mutants/apply.py" "$copy/$file" "$line" "$old" "$new"; then
    echo "$id	gone	$file:$line no longer holds the drawn text"
    return
  fi
  if ! make -C "$copy" --no-print-directory "$test" BUILD="$copy/build" >"$copy/test.log" 2>&1; then
    echo "$id	killed	$file:$line $operator, by $test"
    return
  fi
  local module
  module=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$root/dv/mutants/equivalent.tsv")
  if [ -z "$module" ]; then
    echo "$id	survived	$file:$line $operator, $test passed"
    return
  fi
  if prove_equivalent "$copy" "$file" "$module"; then
    echo "$id	proved	$file:$line $operator, $module proved equivalent by eqy"
  else
    echo "$id	unproved	$file:$line $operator, $test passed and eqy did not prove $module equivalent"
  fi
}

# Prove the faulty module of a copy equivalent to the module of the tree
prove_equivalent() {
  local copy=$1 file=$2 module=$3
  local folder=$copy/build/eqy
  mkdir -p "$folder"
  # Map memories to registers and hide combinational names before matching.
  # Unnamed read ports are otherwise paired by their numbers, which shift when
  # the fault adds a port, and a loop variable's final value is no output.
  local prepare="prep -top $module
memory_map
opt_clean
select -set ports i:* o:* %u
select -set state t:* %x:+[Q] w:* %i
rename -hide w:* @ports @state %u %d"
  cat >"$folder/proof.eqy" <<EOF
[gold]
read_slang -I $root/rtl/include --top $module $root/$file
$prepare

[gate]
read_slang -I $copy/rtl/include --top $module $copy/$file
$prepare

[match *]
gold-nomatch /\\\$.*/
gate-nomatch /\\\$.*/

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
EOF
  (cd "$folder" && eqy -f -j 2 proof.eqy >"$copy/eqy.log" 2>&1) &&
    grep -q 'DONE (PASS, rc=0)' "$copy/eqy.log"
}
export -f run_row prove_equivalent
export work root

rows=()
skipped=0
waived=0
while IFS=$'\t' read -r id class file line operator old new test; do
  [ "$id" = id ] && continue
  reason=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$root/dv/mutants/waivers.tsv")
  if [ -n "$reason" ]; then
    echo "mutants: $id waived: $reason"
    waived=$((waived + 1))
    continue
  fi
  if [ -n "$only" ] && ! grep -qw -- "$test" <<<"$only"; then
    echo "mutants: $id skipped, $test is not yet in the mutant run"
    skipped=$((skipped + 1))
    continue
  fi
  rows+=("$id" "$file" "$line" "$operator" "$old" "$new" "$test")
done <"$table"

if [ "${#rows[@]}" -eq 0 ]; then
  echo "mutants: no row to run"
  exit 1
fi
results=$(printf '%s\0' "${rows[@]}" | xargs -0 -n 7 -P "$jobs" bash -c 'run_row "$@"' _)
echo "$results" | sort | sed 's/^/mutants: /'

killed=$(grep -c $'\tkilled\t' <<<"$results")
proved=$(grep -c $'\tproved\t' <<<"$results")
unproved=$(grep -c $'\tunproved\t' <<<"$results")
survived=$(grep -c $'\tsurvived\t' <<<"$results")
gone=$(grep -c $'\tgone\t' <<<"$results")
echo "mutants: $killed killed, $proved proved equivalent, $unproved not proved, $survived survived, $gone with their line gone, $waived waived, $skipped not run"
[ "$survived" -eq 0 ] && [ "$unproved" -eq 0 ] && [ "$gone" -eq 0 ] &&
  [ $((killed + proved)) -eq $((${#rows[@]} / 7)) ]
