#!/usr/bin/env bash
# Protocol model checks
#
# Usage: model/run.sh [BUILD_DIR]
set -u

model_dir=$(cd "$(dirname "$0")" && pwd)
build=${1:-$model_dir/../build/model}
limit=${MODEL_TIME_LIMIT:-300}
mkdir -p "$build"
build=$(cd "$build" && pwd)

# Install the model checker when it is missing
if ! command -v rumur >/dev/null 2>&1; then
  echo "model: installing rumur"
  if [ "$(id -u)" -eq 0 ]; then
    apt-get update -qq && apt-get install -y -qq rumur
  else
    sudo apt-get update -qq && sudo apt-get install -y -qq rumur
  fi
fi
if ! command -v rumur >/dev/null 2>&1; then
  echo "model: FAIL, rumur is not available"
  exit 1
fi

# Rules turned off one at a time: model, constant, text the run must report,
# extra rumur options
variants=$(
  cat <<'EOF'
imd_msg|FIX_POISON_WAKE|liveness property "every parked wait is woken" violated|--deadlock-detection off
imd_msg|FIX_EPOCH_REENTRY|release completed with an earlier write of its scope unacknowledged|
imd_msg|FIX_LOCAL_COUNT|release completed with an earlier write of its scope unacknowledged|
imd_msg|FIX_BULK_COUNT|release completed with an earlier write of its scope unacknowledged|
imd_msg|FIX_BULK_ACK_ORDER|bulk acknowledgment sent before every flit of the copy was written|
imd_msg|FIX_BYTES_AFTER_WRITE|barrier phase completed with bytes pending|
imd_msg|FIX_BULK_READ_LOCAL|barrier wait returned and the line does not hold the copy data|
imd_msg|FIX_EXIT_DRAIN|block exited with an inbound request in the network|
imd_atomic_pipe|FIX_FP_INTERLOCK|atomic returned a value other than the serial order gives|
imd_atomic_pipe|FIX_HELD_OPERAND_RELOAD|atomic returned a value other than the serial order gives|
imd_atomic_pipe|FIX_POISON_FORWARD|poison differs from the serial order|
imd_atomic_pipe|FIX_POISON_PER_WORD|poison differs from the serial order|
imd_atomic_pipe|FIX_SAME_ADDR_HOLD|load returned a value other than the serial order gives|
imd_atomic_pipe|FIX_PAIR_GRANT|64-bit load returned a torn pair|
imd_atomic_pipe|FIX_SCRUB_RMW|memory matches the serial order when the pipeline is idle|
imd_atomic_pipe|FIX_PARK_AT_WRITEBACK|barrier update woke a different number of waits than the serial order|
EOF
)

# Generate, compile and run one model; print one result line.
#   check NAME SOURCE EXPECT THREADS [RUMUR_OPTIONS...]
# EXPECT is "pass" or the text a failing run must report.
check() {
  local name=$1 source=$2 expect=$3 threads=$4
  shift 4
  local log=$build/$name.log
  local start=$SECONDS

  if ! rumur --threads "$threads" --pack-state off --deadlock-detection stuck \
    "$@" -o "$build/$name.c" "$source" >"$log" 2>&1; then
    echo "  $name: FAIL, rumur rejected the model (see $log)"
    return 1
  fi
  if ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >>"$log" 2>&1; then
    echo "  $name: FAIL, the verifier did not compile (see $log)"
    return 1
  fi
  timeout "$limit" "$build/$name" >"$log" 2>&1
  local rc=$?
  local took=$((SECONDS - start))
  local states
  states=$(sed -n 's/^[[:space:]]*\([0-9]* states\), .*/\1/p' "$log" | tail -1)

  if [ "$rc" -eq 124 ]; then
    echo "  $name: FAIL, did not finish within ${limit} s"
    return 1
  fi
  if [ "$expect" = pass ]; then
    if [ "$rc" -eq 0 ] && grep -q "No error found" "$log"; then
      echo "  $name: PASS, $states, ${took} s, no error found"
      return 0
    fi
    echo "  $name: FAIL, $states, ${took} s (see $log)"
    grep -m1 -A2 "error trace for\|violated\|not hit" "$log" | sed 's/^/    /'
    return 1
  fi
  if [ "$rc" -ne 0 ] && grep -qF "$expect" "$log"; then
    echo "  $name: PASS, fails as expected after $states, ${took} s"
    return 0
  fi
  echo "  $name: FAIL, expected \"$expect\" (see $log)"
  return 1
}

passed=0
failed=0
tally() {
  if [ "$1" -eq 0 ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
}

# Check both models as designed
echo "model: checking the models with every rule in force"
for name in imd_msg imd_atomic_pipe; do
  check "$name" "$model_dir/$name.m" pass 2
  tally $?
done

# Check each rule by turning it off, two runs at a time
run_variant() {
  check "$@"
  echo $? >"$build/$1.rc"
}

echo "model: checking that each rule is needed"
names=()
while IFS='|' read -r model constant expect options; do
  [ -n "$model" ] || continue
  name=${model}_no_${constant#FIX_}
  name=${name,,}
  source=$build/$name.m
  sed "s/^\(  $constant *: \)true;/\1false;/" "$model_dir/$model.m" >"$source"
  if ! grep -q "^  $constant *: false;" "$source"; then
    echo "  $name: FAIL, constant $constant not found"
    tally 1
    continue
  fi
  while [ "$(jobs -rp | wc -l)" -ge 2 ]; do
    wait -n
  done
  rm -f "$build/$name.rc"
  # shellcheck disable=SC2086
  run_variant "$name" "$source" "$expect" 1 $options &
  names+=("$name")
done <<<"$variants"
wait

for name in "${names[@]}"; do
  tally "$(cat "$build/$name.rc" 2>/dev/null || echo 1)"
done

echo "model: $passed passed, $failed failed"
if [ "$failed" -ne 0 ]; then
  echo "model: FAIL"
  exit 1
fi
echo "model: PASS"
