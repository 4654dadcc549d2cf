#!/usr/bin/env bash
# Build and run the unit and top-level tests of one build, then print a summary.
set -u
BUILD=${BUILD:-small}
SEED=${SEED:-11}
OUT=build/$BUILD
RTL_F=rtl/brl_$BUILD.f
DEFINES=""
[ "$BUILD" = large ] && DEFINES="+define+BRL_BUILD_LARGE"
KNOWN=dv/tests/known_issues.txt
mkdir -p "$OUT/logs"

pass=0
fail=0
known=0
failed_names=""

is_known() {
  [ -f "$KNOWN" ] && grep -qE "^$BUILD[[:space:]]+$1([[:space:]]|$)" "$KNOWN"
}

record() {
  local name=$1 log=$2
  if grep -q "^TEST PASSED" "$log" && ! grep -q "^TEST FAILED" "$log"; then
    echo "PASS  $name"
    pass=$((pass + 1))
  elif is_known "$name"; then
    echo "KNOWN $name (known issue, see README)"
    known=$((known + 1))
  else
    echo "FAIL  $name ($log)"
    fail=$((fail + 1))
    failed_names="$failed_names $name"
  fi
}

build() {
  local dir=$1 top=$2
  shift 2
  if ! verilator $SIM_FLAGS $DEFINES --top-module "$top" --Mdir "$dir" -o "V$top" "$@" \
      >"$dir.build.log" 2>&1; then
    return 1
  fi
}

# Unit testbenches
for unit in ${UNIT_TESTS:-}; do
  dir=$OUT/unit/$unit
  mkdir -p "$dir"
  log=$OUT/logs/unit_$unit.log
  if build "$dir" "tb_$unit" -f "dv/unit/$unit/$unit.f"; then
    timeout 600 "$dir/Vtb_$unit" +SEED=$SEED +verilator+seed+$SEED +verilator+rand+reset+2 >"$log" 2>&1
  else
    cp "$dir.build.log" "$log"
  fi
  record "unit_$unit" "$log"
done

# Top-level tests share one binary
if [ -n "${TOP_TESTS:-}" ]; then
  dir=$OUT/tb
  mkdir -p "$dir"
  if build "$dir" brl_tb -f "$RTL_F" dv/sva/*.sv -f dv/tb/brl_tb.f; then
    for test in $TOP_TESTS; do
      log=$OUT/logs/$test.log
      timeout 900 "$dir/Vbrl_tb" +TEST=$test +SEED=$SEED +verilator+seed+$SEED \
        +verilator+rand+reset+2 >"$log" 2>&1
      record "$test" "$log"
    done
  else
    for test in $TOP_TESTS; do
      cp "$dir.build.log" "$OUT/logs/$test.log"
      record "$test" "$OUT/logs/$test.log"
    done
  fi
fi

[ -n "$failed_names" ] && echo "failed:$failed_names"
echo "known issues: $known"
echo "test-$BUILD: $pass passed, $fail failed"
[ "$fail" -eq 0 ]
