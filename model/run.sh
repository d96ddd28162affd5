#!/bin/sh
# Build and check the protocol and pipeline models with rumur.
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$here")
build="$root/build/model"
threads=${MODEL_THREADS:-3}
limit=${MODEL_TIMEOUT:-300}
mkdir -p "$build"

status=0

# name, source, constants as NAME=VALUE (the file's own for the rest), then
# extra rumur options after --
check() {
  name=$1
  source=$2
  shift 2
  cp "$source" "$build/$name.m"
  while [ $# -gt 0 ] && [ "$1" != "--" ]; do
    sed -i "s/^  ${1%%=*}: [a-z0-9]*;/  ${1%%=*}: ${1#*=};/" "$build/$name.m"
    if ! grep -q "^  ${1%%=*}: ${1#*=};" "$build/$name.m"; then
      echo "$name: no constant ${1%%=*} in $source"
      status=1
      return
    fi
    shift
  done
  [ $# -gt 0 ] && shift

  if ! rumur --threads "$threads" "$@" --output "$build/$name.c" "$build/$name.m"; then
    echo "$name: rumur failed"
    status=1
    return
  fi
  if ! cc -O2 -mcx16 -pthread -o "$build/$name" "$build/$name.c"; then
    echo "$name: C build failed"
    status=1
    return
  fi

  # A run stopped by the time limit has not seen the whole state space and
  # fails like an error.
  start=$(date +%s)
  timeout "$limit" "$build/$name" > "$build/$name.log" 2>&1
  result=$?
  elapsed=$(( $(date +%s) - start ))
  explored=$(grep -E '^[[:space:]]+[0-9]+ states, [0-9]+ rules fired' "$build/$name.log" | tail -n 1 | sed 's/^[[:space:]]*//; s/ in [0-9]*s\.$//')
  if [ $result -eq 0 ] && grep -q 'No error found' "$build/$name.log"; then
    echo "$name: pass, $explored, ${elapsed} s"
  elif [ $result -eq 124 ]; then
    echo "$name: FAIL, stopped after ${limit} s, see $build/$name.log"
    status=1
  else
    echo "$name: FAIL (exit $result), ${explored:-no summary}, ${elapsed} s, see $build/$name.log"
    status=1
  fi
}

command -v rumur > /dev/null || { echo "rumur not found"; exit 1; }

protocol="$here/cl2_protocol.m"
check protocol_2core "$protocol" CORES=2 ACTIVE=2 IO_PORT=false MAINTENANCE=false
check protocol_2core_system "$protocol" CORES=2 ACTIVE=2 IO_PORT=true MAINTENANCE=true
check protocol_3core "$protocol" CORES=3 ACTIVE=2 IO_PORT=false MAINTENANCE=false
check protocol_3core_one_line "$protocol" CORES=3 ACTIVE=5 ADDRS=1 IO_PORT=true MAINTENANCE=true
check pipeline "$here/cl2_pipeline.m" -- --deadlock-detection stuck

exit $status
