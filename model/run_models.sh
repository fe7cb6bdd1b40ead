#!/usr/bin/env bash
# usage: model/run_models.sh [build folder] [model:scenario[:constant=value]...]...
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${1:-build/model}
shift $(($# > 0 ? 1 : 0))
mkdir -p "$build"
build=$(cd "$build" && pwd)
time_limit=300
threads=${MODEL_THREADS:-2}

if ! command -v rumur >/dev/null 2>&1; then
  echo "rumur not found, installing the Debian package"
  apt-get update >"$build/apt.log" 2>&1
  apt-get install -y rumur >>"$build/apt.log" 2>&1
fi
if ! command -v rumur >/dev/null 2>&1; then
  echo "FAIL rumur cannot be installed (see $build/apt.log)"
  echo "0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0

# model file, scenario number and constants set apart from the model's values
runs=(
  "smie_messages 1"
  "smie_messages 2"
  "smie_messages 3"
  "smie_messages 4"
  "smie_optable_pipe 1"
  "smie_optable_pipe 2"
  "smie_optable_pipe 3"
)
if [ $# -gt 0 ]; then
  runs=()
  for arg in "$@"; do
    runs+=("${arg//:/ }")
  done
fi

printf '%-20s %-8s %-28s %10s %10s %8s  %s\n' model scenario constants states rules seconds result
for run in "${runs[@]}"; do
  read -r model scenario settings <<<"$run"
  name=${model}_s${scenario}
  for setting in $settings; do
    name=${name}_$(tr 'A-Z=' 'a-z_' <<<"$setting")
  done
  source_file="$build/$name.m"

  # the scenario and the switches are constants of the model
  sed "s/^  SCENARIO: 1;/  SCENARIO: $scenario;/" "$root/model/$model.m" >"$source_file"
  result=""
  seconds=""
  states=""
  rules=""
  for setting in $settings; do
    constant=${setting%%=*}
    value=${setting#*=}
    sed -i "s/^  $constant: [A-Za-z0-9]*;/  $constant: $value;/" "$source_file"
    if ! grep -q "^  $constant: $value;" "$source_file"; then
      result="no constant $constant"
    fi
  done
  if [ -n "$result" ]; then
    :
  elif ! grep -q "^  SCENARIO: $scenario;" "$source_file"; then
    result="no scenario constant"
  elif ! rumur --colour off --threads "$threads" --deadlock-detection stuck --output "$build/$name.c" \
    "$source_file" >"$build/$name.gen.log" 2>&1; then
    result="rumur failed"
  elif ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread \
    >"$build/$name.cc.log" 2>&1; then
    result="compile failed"
  else
    start=$(date +%s)
    timeout -k 10 "$time_limit" "$build/$name" >"$build/$name.log" 2>&1
    status=$?
    seconds=$(($(date +%s) - start))

    # states and rules up to the end of the run, also when it stops at an error
    counts=$(grep -A2 "State Space Explored" "$build/$name.log" | tail -1)
    states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' <<<"$counts")
    rules=$(sed -n 's/.* \([0-9]*\) rules fired.*/\1/p' <<<"$counts")

    if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
      result="time-out after ${time_limit} s"
    elif grep -q "error trace for the error" "$build/$name.log"; then
      result="$(grep -A2 'error trace for the error' "$build/$name.log" | sed -n 3p |
        sed 's/^[[:space:]]*//; s|[^ ]*/||')"
      [ -n "$result" ] || result="unparsed error trace"
    elif grep -q "liveness property .* violated" "$build/$name.log"; then
      result="$(grep -m1 'liveness property .* violated' "$build/$name.log" | sed 's/^[[:space:]]*//')"
    elif [ "$status" -ne 0 ]; then
      result="verifier exit status $status"
    elif ! grep -q "No error found" "$build/$name.log"; then
      result="unparsed output"
    elif [ -z "$states" ] || [ -z "$rules" ]; then
      result="unparsed output"
    else
      result="ok"
    fi
  fi

  if [ "$result" = "ok" ]; then
    passed=$((passed + 1))
    printf '%-20s %-8s %-28s %10s %10s %8s  %s\n' "$model" "$scenario" "${settings:--}" "$states" \
      "$rules" "$seconds" ok
  else
    failed=$((failed + 1))
    printf '%-20s %-8s %-28s %10s %10s %8s  FAIL %s\n' "$model" "$scenario" "${settings:--}" \
      "${states:--}" "${rules:--}" "${seconds:--}" "$result"
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
