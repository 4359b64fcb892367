#!/usr/bin/env bash
# =============================================================================
# run_mutant.sh : apply one row of mutants.tsv to a copy of rtl/ and run its test
# =============================================================================
# Usage: dv/mutants/run_mutant.sh ID... | all
# Verdicts: killed (the test failed a check, an assertion or its cycle watchdog),
# survived (the test passed), and, neither of them a kill, build-error, timeout,
# line-gone and no-verdict (the run ended without a test line).
set -u
cd "$(dirname "$0")/../.."

TABLE=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
OUT=${BUILD:-build}/mutants
TIMEOUT=${MUTANT_TIMEOUT:-600}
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
  line=$(cut -f3 <<<"$row")
  test=$(cut -f6 <<<"$row")
  dir=$OUT/m$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"

  # Apply the row only if the line still reads as recorded
  verdict=$(python3 - "$TABLE" "$id" "$dir" <<'PY'
import sys
table, wanted, directory = sys.argv[1:4]
for text in open(table):
    fields = text.rstrip("\n").split("\t")
    if text.startswith("#") or fields[0] != wanted:
        continue
    _, path, number, old, new, _ = fields
    target = f"{directory}/{path}"
    lines = open(target).read().split("\n")
    index = int(number) - 1
    if index >= len(lines) or lines[index] != old:
        print("line-gone")
    else:
        lines[index] = new
        open(target, "w").write("\n".join(lines))
        print("applied")
PY
)
  if [ "$verdict" = applied ]; then
    rtl_files=$(grep -v '^#' rtl/tnl.f | sed "s#^rtl/#$dir/rtl/#")
    macro_files=$(grep -v '^#' dv/macros/macros.f)
    if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 -j 2 \
         -I"$dir/rtl" -Idv -Idv/tb --x-assign unique --x-initial unique --top-module tb_top \
         -Mdir "$dir/obj" -o Vtb_top $rtl_files $macro_files \
         dv/tb/tnl_tb_if.sv dv/tb/tnl_tb_pkg.sv dv/tb/tnl_tb_sva.sv dv/tb/tb_top.sv \
         > "$dir/build.log" 2>&1; then
      verdict=build-error
    else
      timeout "$TIMEOUT" "$dir/obj/Vtb_top" +test="$test" +seed=1 +verilator+seed+1 > "$dir/run.log" 2>&1
      status=$?
      if [ $status -eq 124 ]; then
        verdict=timeout
      elif grep -q "^TEST FAILED" "$dir/run.log" || grep -q "Assertion failed" "$dir/run.log"; then
        verdict=killed
      elif grep -q "^TEST PASSED" "$dir/run.log"; then
        verdict=survived
      else
        verdict=no-verdict
      fi
    fi
  fi
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$test" "$verdict" | tee -a "$OUT/results.tsv"
done
