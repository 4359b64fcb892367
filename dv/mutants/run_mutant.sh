#!/usr/bin/env bash
# =============================================================================
# run_mutant.sh : apply one row of mutants.tsv to a copy of rtl/ and run its test
# =============================================================================
# Usage: dv/mutants/run_mutant.sh ID... | all
# Verdicts: killed (a testbench check, assertion or cycle watchdog failed), survived,
# waived (survived on a row whose seventh column reads 'waived: <reason>'), and the
# ones that are no kill: build-error, timeout, line-gone, no-verdict.
set -u
cd "$(dirname "$0")/../.."

TABLE=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
OUT=${BUILD:-build}/mutants
TIMEOUT=${MUTANT_TIMEOUT:-300}
mkdir -p "$OUT"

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
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"

  # Apply the row at its recorded line, or else at the one line that reads as
  # the old text, because unrelated edits above it move the line
  applied=$(python3 - "$TABLE" "$id" "$dir" <<'PY'
import sys
table, wanted, directory = sys.argv[1:4]
for text in open(table):
    fields = text.rstrip("\n").split("\t")
    if text.startswith("#") or fields[0] != wanted:
        continue
    path, number, old, new = fields[1:5]
    target = f"{directory}/{path}"
    lines = open(target).read().split("\n")
    index = int(number) - 1
    if not (0 <= index < len(lines) and lines[index] == old):
        found = [i for i, line in enumerate(lines) if line == old]
        index = found[0] if len(found) == 1 else -1
    if index < 0:
        print("line-gone", number)
    else:
        lines[index] = new
        open(target, "w").write("\n".join(lines))
        print("applied", index + 1)
PY
)
  read -r verdict line <<<"$applied"
  verdict=${verdict:-line-gone}
  echo "$line" > "$dir/line"

  # Runtime objects that make compiled once, linked in place of a new copy
  runtime=()
  for object in ${MUTANT_RUNTIME:-}; do runtime+=(-LDFLAGS "$object"); done

  # Build description of the unit run, sources redirected to the copy
  if [ "$verdict" = applied ]; then
    IFS='|' read -r top sources params args < <(make -s --no-print-directory "print-run-$test")
    sources=$(sed -E "s#(^| )rtl/#\1$dir/rtl/#g" <<<"$sources")
    if [ -z "${top:-}" ]; then
      echo "mutant $id: no run $test in dv/tests.mk" > "$dir/build.log"
      verdict=build-error
    elif ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
           -I"$dir/rtl" -Idv -Idv/tb --x-assign unique --x-initial unique \
           -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 VM_PARALLEL_BUILDS=0${MUTANT_RUNTIME:+ VM_GLOBAL_FAST=}" "${runtime[@]}" \
           -j 2 --top-module "$top" $params \
           -Mdir "$dir/obj" -o "V$test" $sources > "$dir/build.log" 2>&1; then
      verdict=build-error
    fi
  fi

  # Run and judge
  if [ "$verdict" = applied ]; then
    # shellcheck disable=SC2086
    timeout "$TIMEOUT" "$dir/obj/V$test" $args +verilator+rand+reset+2 +verilator+seed+1 \
      > "$dir/run.log" 2>&1
    status=$?
    if [ $status -eq 124 ]; then
      verdict=timeout
    elif grep -q "did not converge" "$dir/run.log"; then
      verdict=no-verdict
    elif grep -q "^TEST FAILED" "$dir/run.log" || grep -qE "^%(Error|Fatal): [^ ]+:[0-9]+:" "$dir/run.log"; then
      verdict=killed
    elif grep -q "^TEST PASSED" "$dir/run.log" && [ $status -eq 0 ]; then
      verdict=survived
      if [[ "$waiver" =~ ^waived:\ *[^\ ] ]]; then
        verdict=waived
      fi
    else
      verdict=no-verdict
    fi
  fi

  echo "$verdict" > "$dir/verdict"
  printf '%s\t%s:%s\t%s\t%s\n' "$id" "$file" "$line" "$test" "$verdict"
done
