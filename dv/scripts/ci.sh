#!/usr/bin/env bash
# Run every per-landing check and print one summary line
set -uo pipefail
cd "$(dirname "$0")/../.."
jobs=${JOBS:-$(nproc)}
build=${BUILD:-$PWD/build}
log_dir=$build/ci
mkdir -p "$log_dir"

passed=0
failed=0
known=0
failures=()

# Tests that fail today and stay in the suite, one per line with its reason
known_list=dv/known_failures.txt

run_check() {
  local name=$1
  shift
  local start=$SECONDS
  if "$@" >"$log_dir/$name.log" 2>&1; then
    echo "ci: $name passed ($((SECONDS - start)) s)"
    passed=$((passed + 1))
  elif grep -qx "$name" <(cut -f1 "$known_list" 2>/dev/null); then
    echo "ci: $name failed, a known issue: $(grep "^$name"$'\t' "$known_list" | cut -f2)"
    known=$((known + 1))
  else
    echo "ci: $name FAILED, log follows"
    tail -n 40 "$log_dir/$name.log"
    failed=$((failed + 1))
    failures+=("$name")
  fi
}

echo "ci: lint"
run_check lint make --no-print-directory lint BUILD="$build"
echo "ci: elab"
run_check elab make --no-print-directory elab BUILD="$build"

# Build shared prerequisites once, then run the tests in parallel
echo "ci: tests"
tests=$(make --no-print-directory -s print-tests)
make --no-print-directory -s -j"$jobs" BUILD="$build" model test_prereqs >"$log_dir/model-build.log" 2>&1 || {
  echo "ci: the reference model or the shared test inputs do not build"
  tail -n 20 "$log_dir/model-build.log"
  failed=$((failed + 1))
}
# Keep going past a failing part of a test, so that every run of it is reported
printf '%s\n' $tests | xargs -P "$jobs" -I{} sh -c \
  'make --no-print-directory -k BUILD="$1" {} >"$2/{}.run.log" 2>&1; echo $? >"$2/{}.rc"' _ "$build" "$log_dir"
for test in $tests; do
  run_check "$test" sh -c 'cat "$1.run.log"; exit "$(cat "$1.rc")"' _ "$log_dir/$test"
done

# Start the proofs beside the mutants, which leave cores idle while their last rows finish
echo "ci: mutants and formal"
(
  start=$SECONDS
  make --no-print-directory -j"$jobs" formal BUILD="$build" >"$log_dir/formal.run.log" 2>&1
  status=$?
  echo "ci: formal finished beside the mutants in $((SECONDS - start)) s"
  exit $status
) &
formal_pid=$!
run_check mutants env BUILD="$build" MUTANT_TESTS="$(make --no-print-directory -s print-mutant-tests)" \
  JOBS="$jobs" dv/mutants/run.sh
formal_status=0
wait "$formal_pid" || formal_status=$?
run_check formal sh -c 'cat "$1"; exit "$2"' _ "$log_dir/formal.run.log" "$formal_status"

echo "ci: tests that fail against the design today"
if [ -n "$(make --no-print-directory -s print-top-known)" ]; then
  run_check test_top_known make --no-print-directory test_top_known BUILD="$build"
else
  echo "ci: test_top_known skipped, because no top-level test is listed as failing"
fi

echo "ci: coverage"
# Bound the coverage run so a stuck build cannot hold CI past its own limit
run_check coverage timeout 4500 make --no-print-directory coverage BUILD="$build"

if [ "${#failures[@]}" -gt 0 ]; then
  echo "ci: failed checks: ${failures[*]}"
fi
echo "ci: $known known failures listed in $known_list"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
