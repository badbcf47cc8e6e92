#!/bin/bash
# Check the protocol models with rumur
#
# Each model must finish without an error inside the time limit. Each variant is a copy of a
# model with one rule of the design taken out; it must fail with the message given, which shows
# that the property catching it can fail.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${QTM_MODEL_BUILD:-$root/build/model}
limit=${QTM_MODEL_TIMEOUT:-300}
threads=${QTM_MODEL_THREADS:-0}
mkdir -p "$build"
failures=0

for tool in rumur cc python3 timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL: $tool is not installed"
    exit 1
  fi
done

# Generate, compile and run one model; print the verifier's summary. Arguments after the
# expected result go to rumur.
check() {
  local name=$1 source=$2 expect=$3
  shift 3
  local log=$build/$name.log
  echo "model $name: generating"
  if ! rumur --deadlock-detection stuck --threads "$threads" "$@" --output "$build/$name.c" "$source" > "$log" 2>&1; then
    echo "FAIL $name: rumur could not generate the verifier (see $log)"
    failures=$((failures + 1))
    return
  fi
  if ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >> "$log" 2>&1; then
    echo "FAIL $name: the verifier did not compile (see $log)"
    failures=$((failures + 1))
    return
  fi
  echo "model $name: running (limit $limit s)"
  local start=$SECONDS
  timeout "$limit" "$build/$name" >> "$log" 2>&1
  local code=$?
  local seconds=$((SECONDS - start))
  local states
  states=$(grep -E '^\s*[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1 | sed -e 's/^\s*//' -e 's/\.$//')
  if [ "$code" -eq 124 ]; then
    echo "FAIL $name: time limit of $limit s reached"
    failures=$((failures + 1))
  elif [ "$expect" = pass ]; then
    if [ "$code" -eq 0 ] && grep -q "No error found" "$log" && [ -n "$states" ]; then
      echo "PASS $name: $states, $seconds s"
    else
      echo "FAIL $name: exit $code (see $log)"
      grep -A2 "error trace for the error" "$log" | tail -1
      failures=$((failures + 1))
    fi
  else
    # A safety error is named after the trace header, a liveness error in its own line
    if [ "$code" -ne 0 ] && grep -E -A3 "error trace for the error|liveness property .* violated" "$log" |
      grep -qF "$expect"; then
      echo "PASS $name: fails as expected ($expect), $states, $seconds s"
    else
      echo "FAIL $name: expected the error \"$expect\", exit $code (see $log)"
      failures=$((failures + 1))
    fi
  fi
}

# Copy a model with substitutions (pairs of old and new text), failing if an old text is not
# found exactly once
variant() {
  local name=$1 source=$2
  shift 2
  python3 - "$source" "$build/$name.m" "$@" << 'PY'
import sys
source, target = sys.argv[1:3]
pairs = sys.argv[3:]
text = open(source).read()
for old, new in zip(pairs[0::2], pairs[1::2]):
    if text.count(old) != 1:
        sys.exit(f"text to replace found {text.count(old)} times in {source}: {old}")
    text = text.replace(old, new)
open(target, "w").write(text)
PY
}

protocol=$root/model/protocol.m
pipeline=$root/model/accept_pipeline.m
link=$root/model/link.m

# Models
check protocol "$protocol" pass
# Two sources have exactly two permutations, so exhaustive symmetry reduction is cheap
symmetry="--symmetry-reduction exhaustive"
check accept_pipeline "$pipeline" pass $symmetry
check link "$link" pass

# Variants of the protocol model
if variant protocol_no_quiet "$protocol" "QuietEnable: true;" "QuietEnable: false;"; then
  check protocol_no_quiet "$build/protocol_no_quiet.m" "message delivered twice"
else
  failures=$((failures + 1))
fi
if variant protocol_no_error_state "$protocol" "elsif source.denied then" "elsif false then"; then
  check protocol_no_error_state "$build/protocol_no_error_state.m" "acknowledged means delivered"
else
  failures=$((failures + 1))
fi
# The sync hold invariant is taken out with the hold, to reach what the hold prevents
if variant protocol_no_sync_hold "$protocol" "!dest.down & !dest.sync_outstanding & outstanding() < Window" \
  "!dest.down & outstanding() < Window" 'invariant "sync hold"' 'invariant "sync hold" false &'; then
  check protocol_no_sync_hold "$build/protocol_no_sync_hold.m" "RESYNC without a reset of the receiver"
else
  failures=$((failures + 1))
fi

# Variants of the link model
link_variant() {
  local name=$1 expect=$2 options=$3
  shift 3
  if variant "$name" "$link" "$@"; then
    # shellcheck disable=SC2086
    check "$name" "$build/$name.m" "$expect" $options
  else
    failures=$((failures + 1))
  fi
}
# The same rule with a younger packet resent only once its own timer ran out must pass too
if variant link_younger_waits "$link" "YoungerWaits: false;" "YoungerWaits: true;"; then
  check link_younger_waits "$build/link_younger_waits.m" pass
else
  failures=$((failures + 1))
fi
budget="no destination down within the loss budget"
link_variant link_entry_timers "$budget" "" "RoundResend: true;" "RoundResend: false;"
link_variant link_no_failover "$budget" "" \
  "    dest.port := 1 - dest.port;
    dest.phase := OTHER_PORT;" "    dest.phase := OTHER_PORT;"
link_variant link_small_half_window "$budget" "" "HalfWindow: 4;" "HalfWindow: 2;"
# Without the timer restart the model stops in a deadlock first, so that check is off here
link_variant link_no_timer_restart "every packet acknowledged or failed" "--deadlock-detection off" \
  "TimerRestart: true;" "TimerRestart: false;"
link_variant link_duplicate_delivered "packet delivered twice" "" \
  "    elsif behind(expected, pkt.seq) then
      send_ack(p, pkt);" "    elsif behind(expected, pkt.seq) then
      deliver(pkt.tag);
      send_ack(p, pkt);"
link_variant link_accept_ahead "packet delivered out of order" "" \
  "    if pkt.seq = expected then
      deliver(pkt.tag);
      expected := (expected + 1) % SeqSpace;" "    if !behind(expected, pkt.seq) then
      deliver(pkt.tag);
      expected := (pkt.seq + 1) % SeqSpace;"
link_variant link_ack_out_of_window "acknowledged means delivered" "" \
  "    elsif behind(expected, pkt.seq) then
      send_ack(p, pkt);
    endif;" "    else
      send_ack(p, pkt);
    endif;"

# Variants of the pipeline model
for bypass in BypassCommit BypassW BypassW2 BypassW3; do
  name=accept_no_$bypass
  if variant "$name" "$pipeline" "  $bypass: true;" "  $bypass: false;"; then
    check "$name" "$build/$name.m" "verdict differs from the reference" $symmetry
  else
    failures=$((failures + 1))
  fi
done

if [ "$failures" -ne 0 ]; then
  echo "models: $failures failed"
  exit 1
fi
echo "models: all passed"
