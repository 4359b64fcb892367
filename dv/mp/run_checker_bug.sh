#!/usr/bin/env bash
# =============================================================================
# run_checker_bug.sh : apply a deliberate test bug to a copy of rtl/ and run
# =============================================================================
# Usage: dv/mp/run_checker_bug.sh ID... | all
# Verdicts: caught (the run failed and its log holds the expected text), missed
# (the run passed), other-failure (it failed without that text), assertion (an
# assertion of the design stopped the run first), and the ones that give no
# verdict: build-error, timeout, line-gone, no-verdict.
set -u
cd "$(dirname "$0")/../.."

TABLE=${BUG_TABLE:-dv/mp/checker_bugs.tsv}
OUT=${BUILD:-build}/checker_bugs
TIMEOUT=${BUG_TIMEOUT:-900}
mkdir -p "$OUT"

ids=("$@")
if [ "${ids[0]:-}" = all ]; then
  mapfile -t ids < <(awk -F'\t' '!/^#/ && $1 != "id" && NF >= 8 {print $1}' "$TABLE")
fi
if [ ${#ids[@]} -eq 0 ]; then
  echo "usage: $0 ID... | all" >&2
  exit 2
fi

status_all=0
for id in "${ids[@]}"; do
  row=$(awk -F'\t' -v id="$id" '!/^#/ && $1 == id' "$TABLE")
  if [ -z "$row" ]; then
    echo "checker bug $id: not in $TABLE" >&2
    exit 2
  fi
  file=$(cut -f2 <<<"$row")
  run=$(cut -f6 <<<"$row")
  expect=$(cut -f7 <<<"$row")
  dir=$OUT/b$id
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
  echo "${line:-?}" > "$dir/line"

  # Build the run's bench with its sources redirected to the copy
  if [ "$verdict" = applied ]; then
    IFS='|' read -r top sources params args < <(make -s --no-print-directory "print-run-$run")
    sources=$(sed -E "s#(^| )rtl/#\1$dir/rtl/#g" <<<"$sources")
    if [ -z "${top:-}" ]; then
      echo "checker bug $id: no run $run in dv/tests.mk" > "$dir/build.log"
      verdict=build-error
    elif ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
           -I"$dir/rtl" -Idv -Idv/tb --x-assign unique --x-initial unique \
           -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" -j "${BUG_BUILD_JOBS:-2}" --top-module "$top" $params \
           -Mdir "$dir/obj" -o "V$run" $sources > "$dir/build.log" 2>&1; then
      verdict=build-error
    fi
  fi

  # Run and judge: only a failure that names the expected rule counts
  if [ "$verdict" = applied ]; then
    # shellcheck disable=SC2086
    timeout "$TIMEOUT" "$dir/obj/V$run" $args +verilator+rand+reset+2 +verilator+seed+1 > "$dir/run.log" 2>&1
    status=$?
    if [ $status -eq 124 ]; then
      verdict=timeout
    elif grep -q "^TEST FAILED" "$dir/run.log" && grep -qF "$expect" "$dir/run.log"; then
      verdict=caught
    elif grep -q "^TEST FAILED" "$dir/run.log"; then
      verdict=other-failure
    elif grep -qE "Assertion failed|^%(Error|Fatal): [^ ]+:[0-9]+:" "$dir/run.log"; then
      verdict=assertion
    elif grep -q "^TEST PASSED" "$dir/run.log"; then
      verdict=missed
    else
      verdict=no-verdict
    fi
  fi

  # The object folder of a four-hart model is large
  rm -rf "$dir/obj"
  [ "$verdict" = caught ] || status_all=1
  echo "$verdict" > "$dir/verdict"
  printf '%s\t%s:%s\t%s\t%s\n' "$id" "$file" "${line:-?}" "$run" "$verdict"
done
exit $status_all
