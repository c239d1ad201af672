#!/usr/bin/env bash
# Protocol model checks
#
# Usage: model/run.sh [BUILD_DIR]
set -u

model_dir=$(cd "$(dirname "$0")" && pwd)
build=${1:-$model_dir/../build/model}
limit=${MODEL_TIME_LIMIT:-300}
jobs_max=${MODEL_JOBS:-4}
if ! [[ $jobs_max =~ ^[1-4]$ ]]; then
  echo "model: FAIL, MODEL_JOBS must be 1 to 4"
  exit 1
fi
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

# Rules of the message model turned off one at a time: model, constant, text
# the run must report, extra rumur options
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
EOF
)

# Faults of the pipeline model, each applied to a copy of the model by sed on
# the lines marked with its "fault:" comment: model, name, sed script, text
# the run must report, extra rumur options. The model itself has no switch.
# Each copy keeps only the start state of the mix that shows its failure, and
# the copy that holds plain accesses by offers gives the remote head only the
# CAS, so that the deadlock it shows is the load and atomic of one queue.
faults=$(
  cat <<'EOF'
imd_atomic_pipe|hold_reads_offer|s/^  -- fault:hold_offer$/  if exists s : slot_t do op_offers(s, w) endexists then return true; endif;/;s/return .*-- fault:hold_offer$/return k = K_CAS \& w = 0;/;/^startstate "[fsb]/,/^end;/d|a request waits with nothing in flight and nothing granted|
imd_atomic_pipe|no_grant_removal|s/return off\[s\].words\[w\] \& !granted_last(s, w);  -- fault:removal/return off[s].words[w];/;/^startstate "[hsb]/,/^end;/d|a word was granted twice|
imd_atomic_pipe|late_bank_port|s/^\(  bp  *: .*\)-- fault:late_load$/\1\n  late : array [bank_t] of bp_t;\n  latop : pop_t;/;s/^    bp\[b\].valid := false;  -- fault:late_load$/&\n    undefine late[b];\n    late[b].valid := false;\n    clear_op(latop);/;s/bank_stage(bp, p1, n2);  -- fault:late_load/bank_stage(late, latop, n2);/;s/bp := nbp;  -- fault:late_load/late := bp; latop := p1; bp := nbp;/;s/^  -- fault:late_load$/  if p_touches(latop, w) then return true; endif;/;/^startstate "[fsb]/,/^end;/d|the write-back and a bank port drove one macro|
imd_atomic_pipe|no_refusal|s/return p_on_bank(p1, b);  -- fault:refusal/return false;/;/^startstate "[fsb]/,/^end;/d|atomic returned a value other than the serial order gives|
imd_atomic_pipe|second_before_first|s/if !complete(first) then  -- fault:first_complete/if exists x : word_t do offered(first, x) endexists then/;/^startstate "[fsb]/,/^end;/d|one source's accesses took effect out of program order|
imd_atomic_pipe|scrub_captured|s/res\[p.word\] := old\[p.word\];  -- fault:scrub_rmw/res[p.word] := p.cap;/;s/undefine r.cap;  -- fault:scrub_capture/r.cap := mem[w].val;/;s/undefine n1.cap;  -- fault:scrub_capture/if slot = 4 then n1.cap := e[4].cap; endif;/;/^startstate "[fhb]/,/^end;/d|memory matches the serial order when the pipeline is idle|
imd_atomic_pipe|reserve_from_execute|s/return p_touches(p4, b);  -- fault:reserve/return p_touches(p3, b);/;/^startstate "[fsb]/,/^end;/d|the write-back and a bank port drove one macro|
imd_atomic_pipe|fp_wait_no_p1|s/return p1.valid .*-- fault:fp_wait/return false;/;/^startstate "[hsb]/,/^end;/d|atomic returned a value other than the serial order gives|
imd_atomic_pipe|fp_wait_no_mask|s/noff\[s\].mask\[src_of(t)\] := true;  -- fault:fp_wait/noff[s].mask[src_of(t)] := false;/;/^startstate "[hsb]/,/^end;/d|atomic returned a value other than the serial order gives|
imd_atomic_pipe|no_poison_forward|s/if src.pois then  -- fault:poison_forward/if false then/;/^startstate "[hsb]/,/^end;/d|poison differs from the serial order|
imd_atomic_pipe|poison_whole_op|s/p.bad\[w\] := src.bad\[w\];  -- fault:poison_per_word/p.bad[w] := true;/;/^startstate "[hsb]/,/^end;/d|poison differs from the serial order|
imd_atomic_pipe|wake_at_execute|s/wake_parked(p5.expwake);  -- fault:park_at_writeback/parked := 0;/;s/-- fault:wake_at_execute/if n4.kind != K_WAIT \& is_barrier(n4.kind) \& !n4.pois \& n4.v[0] = 1 then wake_parked(n4.expwake); endif;/;/^startstate "[fhs]/,/^end;/d|barrier update woke a different number of waits than the serial order|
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

# Check both models as designed, side by side
run_variant() {
  check "$@"
  echo $? >"$build/$1.rc"
}

echo "model: checking the models with every rule in force"
names=()
for name in imd_msg imd_atomic_pipe; do
  rm -f "$build/$name.rc"
  run_variant "$name" "$model_dir/$name.m" pass 2 &
  names+=("$name")
done
wait

# Check each rule by turning it off or applying its fault, MODEL_JOBS runs at
# a time
echo "model: checking that each rule is needed, $jobs_max runs at a time"
start_variant() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
    wait -n
  done
  rm -f "$build/$1.rc"
  run_variant "$@" &
  names+=("$1")
}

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
  # shellcheck disable=SC2086
  start_variant "$name" "$source" "$expect" 1 $options
done <<<"$variants"

while IFS='|' read -r model fault script expect options; do
  [ -n "$model" ] || continue
  name=${model}_${fault}
  source=$build/$name.m
  sed "$script" "$model_dir/$model.m" >"$source"
  if cmp -s "$source" "$model_dir/$model.m"; then
    echo "  $name: FAIL, the fault changed nothing"
    tally 1
    continue
  fi
  # shellcheck disable=SC2086
  start_variant "$name" "$source" "$expect" 1 $options
done <<<"$faults"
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
