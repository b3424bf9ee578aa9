#!/usr/bin/env bash
# Model-check one configuration

set -euo pipefail

# Name, model, optional expect=pass or expect=fail, then CONST=VALUE overrides
name=$1
model=$2
shift 2
expect=pass
if [[ ${1:-} == expect=* ]]; then
  expect=${1#expect=}
  shift
fi

out=${MODEL_BUILD:-../build/model}/$name
threads=${MODEL_THREADS:-2}
limit=${MODEL_LIMIT:-300}
mkdir -p "$out"

# Apply the constant overrides
cp "$model" "$out/$name.m"
for setting in "$@"; do
  key=${setting%%=*}
  value=${setting#*=}
  if ! grep -q "^  $key: " "$out/$name.m"; then
    echo "$name: no constant $key in $model" >&2
    exit 2
  fi
  sed -i "s/^  $key: .*;/  $key: $value;/" "$out/$name.m"
done

echo "$name: generating and compiling ($*)"
rumur --threads "$threads" --deadlock-detection stuck --colour off \
  --output "$out/$name.c" "$out/$name.m"
cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread

echo "$name: checking, limit ${limit}s"
start=$(date +%s)
set +e
timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1
status=$?
set -e
seconds=$(( $(date +%s) - start ))
summary=$(grep -E "states, .* rules fired" "$out/$name.log" | tail -1 | sed "s/^[[:space:]]*//" || true)

# Classify the run
if [[ $status -eq 124 ]]; then
  echo "$name: FAILED, did not finish within ${limit}s"
  exit 1
fi
if grep -q "No error found" "$out/$name.log" && [[ $status -eq 0 ]]; then
  result=pass
else
  result=fail
  grep -E "^[[:space:]]*(Status|[A-Za-z].*(failed|violated|deadlock|error))" "$out/$name.log" \
    | grep -v "No error" | head -5 | sed "s/^/$name: /"
fi

if [[ $result == "$expect" ]]; then
  echo "$name: ok, $result as expected, $summary, ${seconds}s"
else
  echo "$name: FAILED, expected $expect but got $result after ${seconds}s (see $out/$name.log)"
  exit 1
fi
