#!/usr/bin/env bash
# Builds every testbench named in tb/tests.list with Verilator, runs each listed test, prints one
# result line a test and closes with 'N passed, N failed'. Known issues are reported but do not fail.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
list="$root/tb/tests.list"
out="$root/build/tests"
jobs=${JOBS:-$(nproc)}
run_timeout=${RUN_TIMEOUT:-300}
mkdir -p "$out/obj"
[ -f "$list" ] || { echo "missing tb/tests.list"; echo "0 passed, 1 failed"; exit 1; }

mapfile -t lines < <(grep -v '^\s*#' "$list" | grep -v '^\s*$')
keys=$(printf '%s\n' "${lines[@]}" | awk '{print $2}' | sort -u)

build_one() {
  local key=$1 dir="$root/tb/$1" name
  name=tb_$(basename "$key")
  local obj="$out/obj/${key//\//_}"
  if ! (cd "$root" && verilator --binary --timing --assert --x-initial unique --x-assign unique \
        --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style -O2 -j 2 -Irtl -Itb/common -f "$dir/files.f" \
        --top-module "$name" -Mdir "$obj" -o "sim") >"$out/build_${key//\//_}.log" 2>&1; then
    echo "BUILD-FAIL $key"
  fi
}
export -f build_one
export root out

printf '%s\n' $keys | xargs -P "$jobs" -I{} bash -c 'build_one {}' >"$out/builds.txt"

run_one() {
  local line=$1 name key expect args obj log rc
  read -r name key expect args <<<"$line"
  obj="$out/obj/${key//\//_}"
  log="$out/$name.log"
  if [ ! -x "$obj/sim" ]; then
    echo "$name $expect build"
    return
  fi
  (cd "$root" && timeout "$run_timeout" "$obj/sim" $args) >"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^TB_RESULT PASS' "$log" && ! grep -q 'TB_RESULT FAIL' "$log"; then
    echo "$name $expect pass"
  elif [ $rc -eq 124 ]; then
    echo "$name $expect timeout"
  else
    echo "$name $expect fail"
  fi
}
export -f run_one
export run_timeout

printf '%s\n' "${lines[@]}" | xargs -P "$jobs" -d '\n' -I{} bash -c 'run_one "$@"' _ {} >"$out/results.txt"

passed=0; failed=0; known=0
while read -r name expect result; do
  case "$expect:$result" in
    pass:pass)   echo "PASS  $name"; passed=$((passed + 1)) ;;
    known:pass)  echo "PASS  $name (listed as a known issue: now passes)"; passed=$((passed + 1)) ;;
    known:*)     echo "KNOWN $name ($result; listed in doc/known-issues.rst)"; known=$((known + 1)) ;;
    *)           echo "FAIL  $name ($result, log build/tests/$name.log)"; failed=$((failed + 1)) ;;
  esac
done < <(sort "$out/results.txt")
echo "$known known issues"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
