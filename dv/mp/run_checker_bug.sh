#!/usr/bin/env bash
# =============================================================================
# run_checker_bug.sh : apply deliberate test bugs to a copy of rtl/ and run
# =============================================================================
# Usage: dv/mp/run_checker_bug.sh [--together] ID... | all
# Verdicts: caught (the run failed and its log holds the expected text), missed
# (the run passed), other-failure (it failed without that text), assertion (an
# assertion left in the copy stopped the run first), and the ones that give no
# verdict: build-error, timeout, line-gone, guard-error, no-verdict, and
# unchanged-fail when the run fails on the copy with no row chosen.
set -u
cd "$(dirname "$0")/../.."

TABLE=${BUG_TABLE:-dv/mp/checker_bugs.tsv}
OUT=${BUILD:-build}/checker_bugs
TIMEOUT=${BUG_TIMEOUT:-900}

# BUG_RUN_ARGS adds plusargs to every run, chosen or not
RUN_JOBS=${BUG_RUN_JOBS:-2}
mkdir -p "$OUT"

together=0
if [ "${1:-}" = --together ]; then
  together=1
  shift
fi
ids=("$@")
if [ "${ids[0]:-}" = all ]; then
  mapfile -t ids < <(awk -F'\t' '!/^#/ && $1 != "id" && NF >= 8 {print $1}' "$TABLE")
fi
if [ ${#ids[@]} -eq 0 ]; then
  echo "usage: $0 [--together] ID... | all" >&2
  exit 2
fi

# =============================================================================
# Copy of rtl/
# =============================================================================
# The copy's assertion macros are emptied, so that a row is caught by the
# testbench, the reference models and the checker, never by the design.
copy_rtl() {
  cp -r rtl "$1/rtl"
  cat > "$1/rtl/tnl_assert.svh" <<'SVH'
`ifndef TNL_ASSERT_SVH
`define TNL_ASSERT_SVH
`define TNL_ASSERT(name, prop)
`define TNL_ASSERT_KNOWN(name, sig)
`define TNL_ASSERT_ONEHOT0(name, sig)
`define TNL_ASSUME(name, prop)
`define TNL_COVER(name, prop)
`define TNL_ASSERT_HANDSHAKE(name, valid, ready, payload)
`endif
SVH
}

# =============================================================================
# Row application
# =============================================================================
# A row is applied at its recorded line, or else at the one line that reads as
# its old text, because unrelated edits above it move the line. Together, each
# row's changed operand is chosen at run time by +checker_bug=ID, so one build
# serves every row and the copy behaves as rtl/ when no row is chosen.
apply_rows() {
  python3 - "$@" <<'PY'
import re
import sys

mode, table, directory = sys.argv[1:4]
wanted = sys.argv[4:]
TOKEN = re.compile(r"\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|'[01xXzZ]|[A-Za-z_$][\w$]*|\d+"
                   r"|<=|>=|==|!=|&&|\|\||<<|>>|::|\S")
LEFT = {"(", ",", "=", "<=", "return"}
RIGHT = {")", ",", ";"}


def tokens(text):
    return [(m.group(), m.start(), m.end()) for m in TOKEN.finditer(text)]


def balanced(items):
    depth = 0
    for text, _, _ in items:
        depth += {"(": 1, ")": -1}.get(text, 0)
        if depth < 0:
            return False
    return depth == 0


# Widen the differing tokens until they form a whole operand on both sides
def guard(old, new, number):
    a, b = tokens(old), tokens(new)
    head = 0
    while head < min(len(a), len(b)) and a[head][0] == b[head][0]:
        head += 1
    tail = 0
    while tail < min(len(a), len(b)) - head and a[-1 - tail][0] == b[-1 - tail][0]:
        tail += 1
    best = None
    for left in range(head, 0, -1):
        for right in range(tail, 0, -1):
            if a[left - 1][0] not in LEFT or a[len(a) - right][0] not in RIGHT:
                continue
            span_a = a[left:len(a) - right]
            span_b = b[left:len(b) - right]
            if span_a and span_b and balanced(span_a) and balanced(span_b):
                if best is None or len(span_a) + len(span_b) < best[0]:
                    best = (len(span_a) + len(span_b), span_a, span_b)
    if best is not None:
        span_a, span_b = best[1:]
        start, end = span_a[0][1], span_a[-1][2]
        choice = f"tnl_pkg::checker_bug_q[{number}]"
        faulty = new[span_b[0][1]:span_b[-1][2]]
        return f"{old[:start]}({choice} ? ({faulty}) : ({old[start:end]})){old[end:]}"
    return None


rows = {}
for text in open(table):
    fields = text.rstrip("\n").split("\t")
    if not text.startswith("#") and fields[0] in wanted:
        rows[fields[0]] = fields

files = {}
for number in wanted:
    path, line, old, new = rows[number][1:5]
    target = f"{directory}/{path}"
    lines = files.setdefault(target, open(target).read().split("\n"))
    index = int(line) - 1
    if not (0 <= index < len(lines) and lines[index] == old):
        found = [i for i, text in enumerate(lines) if text == old]
        index = found[0] if len(found) == 1 else -1
    if index < 0:
        print(number, "line-gone", line)
        continue
    text = guard(old, new, number) if mode == "together" else new
    if text is None:
        print(number, "guard-error", index + 1)
        continue
    lines[index] = text
    print(number, "applied", index + 1)

for target, lines in files.items():
    open(target, "w").write("\n".join(lines))
PY
}

# Run-time choice of a row, added to the package of the copy
add_choice() {
  python3 - "$1/rtl/tnl_pkg.sv" <<'PY'
import sys

path = sys.argv[1]
text = open(path).read()
choice = """
  function automatic logic [255:0] checker_bug_choice();
    int unsigned  number;
    logic [255:0] chosen;
    chosen = '0;
    if ($value$plusargs("checker_bug=%d", number)) chosen[number[7:0]] = 1'b1;
    return chosen;
  endfunction

  logic [255:0] checker_bug_q = checker_bug_choice();

endpackage"""
head, _, tail = text.rpartition("endpackage")
open(path, "w").write(head + choice.lstrip("\n") + tail)
PY
}

# =============================================================================
# Build and judge
# =============================================================================
# Build the bench of a run with its sources redirected to a copy
build_run() {
  local copy=$1 run=$2 obj=$3 log=$4
  local top sources params args
  IFS='|' read -r top sources params args < <(make -s --no-print-directory "print-run-$run")
  sources=$(sed -E "s#(^| )rtl/#\1$copy/rtl/#g" <<<"$sources")
  if [ -z "${top:-}" ]; then
    echo "no run $run in dv/tests.mk" > "$log"
    return 1
  fi
  # shellcheck disable=SC2086
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
    -I"$copy/rtl" -Idv -Idv/tb --x-assign unique --x-initial unique \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" -j "${BUG_BUILD_JOBS:-2}" --top-module "$top" $params \
    -Mdir "$obj" -o Vbench $sources > "$log" 2>&1
}

# A row's own arguments replace the run's plusargs of the same name
merge_args() {
  local run_args=$1 row_args=$2 word name kept=()
  local -A replaced
  for word in $row_args; do
    name=${word%%=*}
    replaced[$name]=1
  done
  for word in $run_args; do
    name=${word%%=*}
    [ -n "${replaced[$name]:-}" ] || kept+=("$word")
  done
  echo "${kept[*]} $row_args"
}

# Only a failure that names the expected rule counts. An assertion of the
# testbench fails the run like its own checks do, one left in the copy of
# rtl/ does not.
run_and_judge() {
  local binary=$1 run=$2 expect=$3 log=$4 row_args=$5
  shift 5
  local top sources params args status failed=0
  IFS='|' read -r top sources params args < <(make -s --no-print-directory "print-run-$run")
  args=$(merge_args "$args" "$row_args")
  # shellcheck disable=SC2086
  timeout "$TIMEOUT" "$binary" $args "$@" ${BUG_RUN_ARGS:-} +verilator+rand+reset+2 +verilator+seed+1 > "$log" 2>&1
  status=$?
  if grep -q "^TEST FAILED" "$log" || grep -qE "^(\[[0-9]+\] )?%(Error|Fatal): dv/[^ ]+:[0-9]+: Assertion failed" "$log"; then
    failed=1
  fi
  if [ $status -eq 124 ]; then
    echo timeout
  elif [ $failed -eq 1 ] && grep -qF "$expect" "$log"; then
    echo caught
  elif [ $failed -eq 1 ]; then
    echo other-failure
  elif grep -qE "Assertion failed|^(\[[0-9]+\] )?%(Error|Fatal): [^ ]+:[0-9]+:" "$log"; then
    echo assertion
  elif grep -q "^TEST PASSED" "$log"; then
    echo missed
  else
    echo no-verdict
  fi
}

field() {
  awk -F'\t' -v id="$1" -v column="$2" '!/^#/ && $1 == id {print $column}' "$TABLE"
}

report() {
  local id=$1 verdict=$2 line=$3
  echo "$verdict" > "$OUT/b$id/verdict"
  echo "$line" > "$OUT/b$id/line"
  printf '%s\t%s:%s\t%s\t%s\n' "$id" "$(field "$id" 2)" "$line" "$(field "$id" 6)" "$verdict"
}

for id in "${ids[@]}"; do
  if [ -z "$(field "$id" 1)" ]; then
    echo "checker bug $id: not in $TABLE" >&2
    exit 2
  fi
  rm -rf "$OUT/b$id"
  mkdir -p "$OUT/b$id"
done

# =============================================================================
# One copy and one build per row
# =============================================================================
if [ $together -eq 0 ]; then
  for id in "${ids[@]}"; do
    dir=$OUT/b$id
    run=$(field "$id" 6)
    copy_rtl "$dir"
    read -r _ verdict line < <(apply_rows single "$TABLE" "$dir" "$id")
    if [ "$verdict" = applied ]; then
      if build_run "$dir" "$run" "$dir/obj" "$dir/build.log"; then
        verdict=$(run_and_judge "$dir/obj/Vbench" "$run" "$(field "$id" 7)" "$dir/run.log" "$(field "$id" 9)")
      else
        verdict=build-error
      fi
    fi
    # The object folder of a four-hart model is large
    rm -rf "$dir/obj"
    report "$id" "$verdict" "$line"
  done
  exit 0
fi

# =============================================================================
# Every row in one copy, chosen at run time
# =============================================================================
copy=$OUT/together
rm -rf "$copy"
mkdir -p "$copy"
copy_rtl "$copy"
add_choice "$copy"
declare -A verdicts lines binaries
while read -r id verdict line; do
  verdicts[$id]=$verdict
  lines[$id]=$line
done < <(apply_rows together "$TABLE" "$copy" "${ids[@]}")

# One build per bench that the rows' runs use
declare -A unchosen row_args
for id in "${ids[@]}"; do
  [ "${verdicts[$id]}" = applied ] || continue
  run=$(field "$id" 6)
  row_args[$id]=$(field "$id" 9)
  key=$(make -s --no-print-directory "print-run-$run" | cut -d'|' -f1-3 | md5sum | cut -c1-8)
  if [ -z "${binaries[$key]:-}" ]; then
    binaries[$key]=build-error
    if build_run "$copy" "$run" "$copy/obj_$key" "$copy/build_$key.log"; then
      binaries[$key]=$copy/obj_$key/Vbench
    fi
  fi
  if [ "${binaries[$key]}" = build-error ]; then
    verdicts[$id]=build-error
  else
    verdicts[$id]="binary ${binaries[$key]}"
    unchosen[$run ${row_args[$id]}]=${binaries[$key]}
  fi
done

judge_into() {
  local verdict_file=$1
  shift
  run_and_judge "$@" > "$verdict_file"
}

launch() {
  while [ "$(jobs -rp | wc -l)" -ge "$RUN_JOBS" ]; do
    wait -n
  done
  "$@" &
}

# A run and its row arguments as a file name
run_key() {
  echo "$1 $2" | tr -c 'A-Za-z0-9_\n' '_'
}

# With no row chosen the copy must pass each run, with the same arguments, as
# rtl/ does
for pair in "${!unchosen[@]}"; do
  run=${pair%% *}
  launch judge_into "$copy/unchosen_$(run_key "$run" "${pair#* }").verdict" \
    "${unchosen[$pair]}" "$run" "" "$copy/unchosen_$(run_key "$run" "${pair#* }").log" "${pair#* }"
done
for id in "${ids[@]}"; do
  [[ ${verdicts[$id]} == binary\ * ]] || continue
  launch judge_into "$OUT/b$id/chosen.verdict" \
    "${verdicts[$id]#binary }" "$(field "$id" 6)" "$(field "$id" 7)" "$OUT/b$id/run.log" "${row_args[$id]}" "+checker_bug=$id"
done
wait

for id in "${ids[@]}"; do
  verdict=${verdicts[$id]}
  if [[ $verdict == binary\ * ]]; then
    verdict=$(cat "$OUT/b$id/chosen.verdict" 2>/dev/null || echo no-verdict)
    if [ "$(cat "$copy/unchosen_$(run_key "$(field "$id" 6)" "${row_args[$id]}").verdict" 2>/dev/null)" != missed ]; then
      verdict=unchanged-fail
    fi
  fi
  report "$id" "$verdict" "${lines[$id]}"
done
