#!/usr/bin/env bash
# Build the unit and top-level testbenches of one build in parallel, run them,
# and print a summary.
set -u
BUILD=${BUILD:-small}
SEED=${SEED:-11}
OUT=${OUT_DIR:-build/$BUILD}

# Further seeds run on the same builds. Their logs and coverage data go in
# logs/seed<n>/ and their results are named <test>@<n>, so make coverage reads
# the first seed's data only.
SEEDS=$SEED
for extra in ${EXTRA_SEEDS:-}; do
  [[ " $SEEDS " == *" $extra "* ]] || SEEDS="$SEEDS $extra"
done
RTL_F=rtl/brl_$BUILD.f
DEFINES=""
[ "$BUILD" = large ] && DEFINES="+define+BRL_BUILD_LARGE"
KNOWN=dv/tests/known_issues.txt
mkdir -p "$OUT/logs"

seed_logs() {
  if [ "$1" = "$SEED" ]; then echo "$OUT/logs"; else echo "$OUT/logs/seed$1"; fi
}

seed_name() {
  if [ "$2" = "$SEED" ]; then echo "$1"; else echo "$1@$2"; fi
}

pass=0
fail=0
known=0
failed_names=""

is_known() {
  [ -f "$KNOWN" ] && grep -qE "^$BUILD[[:space:]]+$1([[:space:]]|$)" "$KNOWN"
}

record() {
  local name=$1 log=$2 took=""
  [ -f "${log%.log}.seconds" ] && took=" $(cat "${log%.log}.seconds") s"
  if grep -q "^TEST PASSED" "$log" && ! grep -q "^TEST FAILED" "$log"; then
    echo "PASS  $name$took"
    pass=$((pass + 1))
  elif is_known "$name"; then
    echo "KNOWN $name$took (known issue, see README)"
    known=$((known + 1))
  else
    echo "FAIL  $name$took ($log)"
    fail=$((fail + 1))
    failed_names="$failed_names $name"
  fi
}

# One Verilator build; its status lands in <dir>.ok or <dir>.failed. Every
# file is compiled with optimization.
build() {
  local dir=$1 top=$2 jobs=$3
  shift 3
  local start=$SECONDS
  rm -rf "$dir" "$dir.ok" "$dir.failed" "$dir.seconds"
  mkdir -p "$dir"
  if verilator $SIM_FLAGS $DEFINES --main --exe --timing --top-module "$top" --Mdir "$dir" \
      -o "V$top" "$@" >"$dir.build.log" 2>&1 && share_runtime "$dir" "V$top" &&
    make -C "$dir" -f "V$top.mk" -j "$jobs" OPT_FAST="${OPT_FAST:--O2}" \
      OPT_SLOW="${OPT_SLOW:--O1}" OPT_GLOBAL="${OPT_GLOBAL:--O2}" "V$top" >>"$dir.build.log" 2>&1; then
    touch "$dir.ok"
    echo $((SECONDS - start)) >"$dir.seconds"
    return
  fi
  touch "$dir.failed"
}

# The Verilator runtime objects depend only on the compile flags. They are compiled once
# per run, and a build copies in each object whose compile command is the same. The copy
# must be newer than the build's own makefile, or make compiles the object again.
runtime=$OUT/unit/runtime

runtime_commands() {
  make -s -n -B --no-print-directory -C "$1" -f "$2.mk" OPT_GLOBAL="${OPT_GLOBAL:--O2}" \
    $(sed -n 's/^  \(verilated[a-z_]*\) \\$/\1.o/p' "$1/$2_classes.mk") 2>/dev/null
}

share_runtime() {
  local command object
  [ -f "$runtime.ok" ] || return 0
  while read -r command; do
    object=$(sed -n 's/.* -c -o \(verilated[a-z_]*\.o\) .*/\1/p' <<<"$command")
    if [ -n "$object" ] && grep -qxF -- "$command" "$runtime.commands"; then
      cp "$runtime/$object" "$runtime/${object%.o}.d" "$1"/
    fi
  done < <(runtime_commands "$1" "$2")
  return 0
}

# Builds, all at once. The unit testbenches are small, so each compiles on one job
# beside the top-level testbench, after the runtime objects.
rm -rf "$runtime" "$runtime.ok" "$runtime.commands"
if [ -n "${TOP_TESTS:-}" ]; then
  build "$OUT/tb" brl_tb "${JOBS:-4}" -f "$RTL_F" dv/sva/*.sv -f dv/tb/brl_tb.f &
fi
read -r first _ <<<"${UNIT_TESTS:-}"
if [ -n "$first" ]; then
  mkdir -p "$runtime"
  if verilator $SIM_FLAGS $DEFINES --main --exe --timing --top-module "tb_$first" \
      --Mdir "$runtime" -o "Vtb_$first" -f "dv/unit/$first/$first.f" >"$runtime.log" 2>&1 &&
    runtime_commands "$runtime" "Vtb_$first" >"$runtime.commands" &&
    make -C "$runtime" -f "Vtb_$first.mk" -j 3 OPT_GLOBAL="${OPT_GLOBAL:--O2}" \
      $(sed -n 's/^  \(verilated[a-z_]*\) \\$/\1.o/p' "$runtime/Vtb_${first}_classes.mk") \
      >>"$runtime.log" 2>&1; then
    touch "$runtime.ok"
  fi
fi
for unit in ${UNIT_TESTS:-}; do
  build "$OUT/unit/$unit" "tb_$unit" 1 -f "dv/unit/$unit/$unit.f" &
done
wait

# Runs, several at once
run_one() {
  local bin=$1 log=$2 start=$SECONDS
  shift 2
  # A build with coverage writes its data next to the log. Old data goes first, so that
  # make coverage never merges a file from an earlier run.
  rm -f "${log%.log}.dat"
  timeout "${RUN_TIMEOUT:-900}" "$bin" $PLUSARGS "+verilator+coverage+file+${log%.log}.dat" "$@" \
    >"$log" 2>&1
  echo $((SECONDS - start)) >"${log%.log}.seconds"
}

for seed in $SEEDS; do
  logs=$(seed_logs "$seed")
  mkdir -p "$logs"
  PLUSARGS="+SEED=$seed +verilator+seed+$seed +verilator+rand+reset+2 ${EXTRA_PLUSARGS:-}"
  for unit in ${UNIT_TESTS:-}; do
    dir=$OUT/unit/$unit
    if [ -f "$dir.ok" ]; then
      run_one "$dir/Vtb_$unit" "$logs/unit_$unit.log" &
    else
      cp "$dir.build.log" "$logs/unit_$unit.log"
    fi
    while [ "$(jobs -r | wc -l)" -ge "${JOBS:-4}" ]; do sleep 1; done
  done
  for test in ${TOP_TESTS:-}; do
    if [ -f "$OUT/tb.ok" ]; then
      run_one "$OUT/tb/Vbrl_tb" "$logs/$test.log" +TEST=$test &
    else
      cp "$OUT/tb.build.log" "$logs/$test.log"
    fi
    while [ "$(jobs -r | wc -l)" -ge "${JOBS:-4}" ]; do sleep 1; done
  done
done
wait

# Index columns of the fixed hashes, every build's widths, through slang
python3 dv/scripts/hash_columns.py >"$OUT/logs/hash_columns.log" 2>&1

# Build times, then results with the wall time of each run
[ -f "$OUT/tb.seconds" ] && echo "build: top-level testbench $(cat "$OUT/tb.seconds") s"
for unit in ${UNIT_TESTS:-}; do
  [ -f "$OUT/unit/$unit.seconds" ] && echo "build: unit_$unit $(cat "$OUT/unit/$unit.seconds") s"
done
for seed in $SEEDS; do
  logs=$(seed_logs "$seed")
  for unit in ${UNIT_TESTS:-}; do
    record "$(seed_name "unit_$unit" "$seed")" "$logs/unit_$unit.log"
  done
  for test in ${TOP_TESTS:-}; do
    record "$(seed_name "$test" "$seed")" "$logs/$test.log"
  done
done
record hash_columns "$OUT/logs/hash_columns.log"

[ -n "$failed_names" ] && echo "failed:$failed_names"
echo "known issues: $known"
echo "test-$BUILD: $pass passed, $fail failed"
[ "$fail" -eq 0 ]
