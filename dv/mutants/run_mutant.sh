#!/usr/bin/env bash
# =============================================================================
# run_mutant.sh : apply rows of mutants.tsv to a copy of rtl/ and run their test
# =============================================================================
# Usage: dv/mutants/run_mutant.sh ID... | all
#        dv/mutants/run_mutant.sh --shared RUN
# Verdicts: killed (a testbench check, assertion or cycle watchdog failed), survived,
# waived (survived on a row whose seventh column reads 'waived: <reason>'), and the
# ones that are no kill: build-error, timeout, line-gone, no-verdict.
set -u
cd "$(dirname "$0")/../.."

TABLE=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
OUT=${BUILD:-build}/mutants
TIMEOUT=${MUTANT_TIMEOUT:-900}
mkdir -p "$OUT"

# =============================================================================
# Build and judge
# =============================================================================
# Runtime objects that make compiled once, linked in place of a new copy
runtime=()
for object in ${MUTANT_RUNTIME:-}; do runtime+=(-LDFLAGS "$object"); done

# Build the bench of a run with its sources redirected to a copy
build_run() {
  local copy=$1 test=$2 obj=$3 log=$4
  local top sources params args
  IFS='|' read -r top sources params args < <(make -s --no-print-directory "print-run-$test")
  sources=$(sed -E "s#(^| )rtl/#\1$copy/rtl/#g" <<<"$sources")
  if [ -z "${top:-}" ]; then
    echo "no run $test in dv/tests.mk" > "$log"
    return 1
  fi
  # shellcheck disable=SC2086
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
    -I"$copy/rtl" -Idv -Idv/tb --x-assign unique --x-initial unique \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 VM_PARALLEL_BUILDS=0${MUTANT_RUNTIME:+ VM_GLOBAL_FAST=}" "${runtime[@]}" \
    -j 2 --top-module "$top" $params \
    -Mdir "$obj" -o "V$test" $sources > "$log" 2>&1
}

# Run a binary with the test's arguments and any more given
run_and_judge() {
  local binary=$1 test=$2 log=$3 waiver=$4
  shift 4
  local args status
  args=$(make -s --no-print-directory "print-run-$test" | cut -d'|' -f4)
  # shellcheck disable=SC2086
  timeout "$TIMEOUT" "$binary" $args "$@" +verilator+rand+reset+2 +verilator+seed+1 > "$log" 2>&1
  status=$?
  if [ $status -eq 124 ]; then
    echo timeout
  elif grep -q "did not converge" "$log"; then
    echo no-verdict
  elif grep -q "^TEST FAILED" "$log" || grep -qE "^%(Error|Fatal): [^ ]+:[0-9]+:" "$log"; then
    echo killed
  elif grep -q "^TEST PASSED" "$log" && [ $status -eq 0 ]; then
    if [[ "$waiver" =~ ^waived:\ *[^\ ] ]]; then echo waived; else echo survived; fi
  else
    echo no-verdict
  fi
}

rows_of() {
  awk -F'\t' -v test="$1" '!/^#/ && $1 != "id" && NF >= 6 && $6 == test {print $1}' "$TABLE"
}

# =============================================================================
# One build for every row of a run
# =============================================================================
# The rows of the run go into one copy, each chosen at run time by +mutant=ID.
# The copy with no row chosen must pass the run. The rows it holds are listed
# in rows, and a row left out (a parameter, no whole operand to choose, or a
# failed build) gets its own copy and build.
if [ "${1:-}" = --shared ]; then
  test=${2:?usage: $0 --shared RUN}
  dir=$OUT/shared_$test
  rm -rf "$dir"
  mkdir -p "$dir"
  : > "$dir/rows"
  mapfile -t ids < <(rows_of "$test")
  [ ${#ids[@]} -gt 1 ] || exit 0
  cp -r rtl "$dir/rtl"
  python3 dv/mutants/apply_rows.py together "$TABLE" "$dir" "${ids[@]}" > "$dir/applied"
  applied=$(awk '$2 == "applied" {print $1}' "$dir/applied")
  [ "$(wc -w <<<"$applied")" -gt 1 ] || exit 0
  if ! build_run "$dir" "$test" "$dir/obj" "$dir/build.log"; then
    echo "shared build of $test failed, each row builds alone"
    exit 0
  fi
  verdict=$(run_and_judge "$dir/obj/V$test" "$test" "$dir/run.log" "")
  if [ "$verdict" != survived ]; then
    echo "$test on the shared copy with no row chosen: $verdict, each row builds alone"
    exit 0
  fi
  echo "$applied" > "$dir/rows"
  exit 0
fi

# =============================================================================
# Rows
# =============================================================================
ids=("$@")
if [ "${ids[0]:-}" = all ]; then
  mapfile -t ids < <(awk -F'\t' '!/^#/ && $1 != "id" && NF >= 6 {print $1}' "$TABLE")
fi
if [ ${#ids[@]} -eq 0 ]; then
  echo "usage: $0 ID... | all" >&2
  exit 2
fi

for id in "${ids[@]}"; do
  row=$(awk -F'\t' -v id="$id" '!/^#/ && $1 == id' "$TABLE")
  if [ -z "$row" ]; then
    echo "mutant $id: not in $TABLE" >&2
    exit 2
  fi
  file=$(cut -f2 <<<"$row")
  test=$(cut -f6 <<<"$row")
  waiver=$(cut -s -f7 <<<"$row")
  dir=$OUT/m$id
  shared=$OUT/shared_$test
  rm -rf "$dir"
  mkdir -p "$dir"

  if grep -qx "$id" "$shared/rows" 2>/dev/null; then
    # Row held by the shared copy of its run
    awk -v id="$id" '$1 == id {print $3}' "$shared/applied" > "$dir/line"
    line=$(cat "$dir/line")
    verdict=$(run_and_judge "$shared/obj/V$test" "$test" "$dir/run.log" "$waiver" "+mutant=$id")
  else
    # Row alone in its own copy
    cp -r rtl "$dir/rtl"
    read -r _ verdict line < <(python3 dv/mutants/apply_rows.py single "$TABLE" "$dir" "$id")
    verdict=${verdict:-line-gone}
    echo "$line" > "$dir/line"
    if [ "$verdict" = applied ]; then
      if build_run "$dir" "$test" "$dir/obj" "$dir/build.log"; then
        verdict=$(run_and_judge "$dir/obj/V$test" "$test" "$dir/run.log" "$waiver")
      else
        verdict=build-error
      fi
    fi
  fi

  echo "$verdict" > "$dir/verdict"
  printf '%s\t%s:%s\t%s\t%s\n' "$id" "$file" "$line" "$test" "$verdict"
done
