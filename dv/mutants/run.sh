#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run its test
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
work=${BUILD:-$root/build}/mutants
only=${MUTANT_TESTS:-}
ids=${MUTANT_IDS:-}
jobs=${JOBS:-$(nproc)}
limit=${MUTANT_PROOF_LIMIT:-900}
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
  # Lint the faulty module, because a test that fails to build kills nothing
  local folders
  folders=$(cd "$copy" && for folder in rtl/*/; do printf -- '-y %s ' "$folder"; done)
  # shellcheck disable=SC2086
  if ! (cd "$copy" && "${VERILATOR:-verilator}" --lint-only -Wno-fatal -Wno-lint -Wno-style -Irtl/include -Irtl/hdr \
    $folders "$file" --top-module "$(basename "$file" .v)") >"$copy/build.log" 2>&1; then
    echo "$id	unbuilt	$file:$line $operator, the faulty module does not build"
    return
  fi
  if ! make -C "$copy" --no-print-directory "$test" BUILD="$copy/build" >"$copy/test.log" 2>&1; then
    # A test stopped by a signal from outside decided nothing
    if grep -q -E '\*\*\* .*(Terminated|Killed)$|No child processes' "$copy/test.log"; then
      echo "$id	stopped	$file:$line $operator, $test was stopped from outside before it decided"
      return
    fi
    # A crash of the simulator decided nothing either
    if "$root/tools/sim_crashed.sh" "$copy/test.log"; then
      echo "$id	crashed	$file:$line $operator, the simulator failed while running $test"
      return
    fi
    echo "$id	killed	$file:$line $operator, by $test"
    return
  fi
  local module checker invariant
  read -r module checker invariant < <(awk -F'\t' -v id="$id" '$1 == id { print $2, $3, $4 }' \
    "$root/dv/mutants/equivalent.tsv")
  if [ -z "$module" ]; then
    echo "$id	survived	$file:$line $operator, $test passed"
    return
  fi
  if [ -z "$checker" ] || [ "$checker" = - ]; then
    if prove_equivalent "$copy" "$file" "$module"; then
      echo "$id	proved	$file:$line $operator, $module proved equivalent by eqy"
    else
      echo "$id	unproved	$file:$line $operator, $test passed and eqy did not prove $module equivalent"
    fi
    return
  fi
  if ! make -C "$root" --no-print-directory "formal_$invariant" BUILD="$copy/build" >"$copy/invariant.log" 2>&1; then
    echo "$id	unproved	$file:$line $operator, $test passed and the invariant proof $invariant failed"
    return
  fi
  if prove_step "$copy" "$file" "$module" "$checker"; then
    echo "$id	proved	$file:$line $operator, $module proved equivalent in every state that $checker allows, $invariant passed"
  else
    echo "$id	unproved	$file:$line $operator, $test passed and $module was not proved equivalent under $checker"
  fi
}

# Prove that the faulty module of a copy and the module of the tree give the same outputs and the
# same next state from every state and input that the properties of the checker allow. The
# invariant proof shows that those properties hold in every state after the first reset cycle, so
# the two modules, started from a common state, stay in a common state and give the same outputs.
prove_step() {
  local copy=$1 file=$2 module=$3 checker=$4
  local folder=$copy/build/step
  mkdir -p "$folder"
  # Prepare both modules as for eqy, whose narrowing of memory addresses turns a write past the end
  # into a write of entry 0. Check the checker's assertions in the present cycle and take them as
  # assumptions. Then cut every register into an input for its present value and an output for its
  # next value. Only the checker's own registers stay, and they feed nothing but its assumptions.
  # The first check fails when the assumptions leave no state at all.
  cat >"$folder/step.ys" <<EOF
read_slang -I $root/rtl/include --top $module $root/$file $root/$checker
rename $module gold
read_slang -I $copy/rtl/include --top $module $copy/$file
rename $module gate
proc -norom
setattr -mod -unset top gold gate
prep
async2sync
chformal -lower
chformal -early
memory_map
opt_clean
chformal -assert2assume gold
expose -dff -evert-dff -shared gold gate
opt_clean
select -assert-none gate/t:\$*ff* gate/t:\$*latch* gate/t:\$sr gate/t:\$mem*
select -assert-none gold/t:\$*ff* gold/t:\$*latch* gold/t:\$sr gold/t:\$mem* %u %u %u gold/c:*_chk.* %d
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
sat -seq 1 -set-assumes -prove trigger 1 -falsify
sat -seq 1 -set-assumes -prove-asserts -show-inputs -verify
EOF
  (cd "$folder" && timeout "$limit" yosys -q -l "$copy/step.log" step.ys >/dev/null 2>&1) &&
    grep -q 'SAT proof finished - no model found: SUCCESS' "$copy/step.log"
}

# Prove the faulty module of a copy equivalent to the module of the tree
prove_equivalent() {
  local copy=$1 file=$2 module=$3
  local folder=$copy/build/eqy
  mkdir -p "$folder"
  # Take the submodules from the folders of each tree
  local gold_folders gate_folders
  gold_folders=$(for library in "$root"/rtl/*/; do printf -- '-y %s ' "${library%/}"; done)
  gate_folders=$(for library in "$copy"/rtl/*/; do printf -- '-y %s ' "${library%/}"; done)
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
read_slang -I $root/rtl/include $gold_folders--top $module $root/$file
$prepare

[gate]
read_slang -I $copy/rtl/include $gate_folders--top $module $copy/$file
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
export -f run_row prove_equivalent prove_step
export work root limit

# Take the waivers of the whole table, at most two, each naming a row of the table
declare -A reason
waived_rows=0
while IFS=$'\t' read -r id text; do
  [ "$id" = id ] || [ -z "$id" ] && continue
  if ! awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$table"; then
    echo "mutants: the waiver of $id names no row of the table"
    exit 1
  fi
  reason[$id]=$text
  waived_rows=$((waived_rows + 1))
done <"$root/dv/mutants/waivers.tsv"
if [ "$waived_rows" -gt 2 ]; then
  echo "mutants: $waived_rows rows are waived, and at most two may be"
  exit 1
fi

# Select the rows, every row of the table unless MUTANT_IDS names some
rows=()
skipped=()
table_rows=0
if [ -n "$ids" ]; then
  echo "mutants: running only $ids"
  for id in $ids; do
    if ! awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$table"; then
      echo "mutants: $id is no row of the table"
      exit 1
    fi
  done
fi
while IFS=$'\t' read -r id class file line operator old new test; do
  [ "$id" = id ] && continue
  table_rows=$((table_rows + 1))
  if [ -n "$ids" ] && ! grep -qw -- "$id" <<<"$ids"; then
    continue
  fi
  if [ -n "$only" ] && ! grep -qw -- "$test" <<<"$only"; then
    echo "mutants: $id not run, $test is not in the mutant run"
    skipped+=("$id")
    continue
  fi
  # Queue the rows of equivalent.tsv first, because each runs its whole test and then a proof
  if awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$root/dv/mutants/equivalent.tsv"; then
    rows=("$id" "$file" "$line" "$operator" "$old" "$new" "$test" "${rows[@]}")
  else
    rows+=("$id" "$file" "$line" "$operator" "$old" "$new" "$test")
  fi
done <"$table"
selected=$((${#rows[@]} / 7 + ${#skipped[@]}))
if [ "$selected" -eq 0 ]; then
  echo "mutants: no row to run"
  exit 1
fi
echo "mutants: $selected of the $table_rows rows of the table selected, $waived_rows waived in the table"

# Run the rows, waived rows too, so that a waiver that is no longer needed shows
results=
if [ "${#rows[@]}" -gt 0 ]; then
  results=$(printf '%s\0' "${rows[@]}" | xargs -0 -n 7 -P "$jobs" bash -c 'run_row "$@"' _)
fi

# Count each row once, a waived survivor as waived
killed=0 proved=0 waived=0 survived=0 unproved=0 gone=0 broken=0 missing=0
while IFS=$'\t' read -r id status detail; do
  [ -z "$id" ] && continue
  note=
  if [ -n "${reason[$id]:-}" ]; then
    case $status in
      survived) status=waived note=", waived: ${reason[$id]}" ;;
      killed | proved) note=", so its waiver is no longer needed" ;;
    esac
  fi
  case $status in
    killed) killed=$((killed + 1)) ;;
    proved) proved=$((proved + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    unproved) unproved=$((unproved + 1)) ;;
    gone) gone=$((gone + 1)) ;;
    unbuilt) broken=$((broken + 1)) ;;
    stopped | crashed) missing=$((missing + 1)) ;;
    *) echo "mutants: $id gave an unknown result: $status $detail"; missing=$((missing + 1)) ;;
  esac
  echo "mutants: $id	$status	$detail$note"
done < <(sort <<<"$results")

# A row that gave no result line fails the run too
reported=$((killed + proved + waived + survived + unproved + gone + broken + missing))
missing=$((missing + ${#rows[@]} / 7 - reported))
echo "mutants: $killed killed, $proved proved equivalent, $waived waived, $survived survived," \
  "$unproved not proved, $gone with their line gone, $broken not built, $((${#skipped[@]} + missing)) not run," \
  "of $selected rows selected, $table_rows rows in the table"
[ $((killed + proved + waived)) -eq "$selected" ]
