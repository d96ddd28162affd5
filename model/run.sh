#!/bin/sh
# Build and check the protocol and pipeline models with rumur.
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$here")
build="$root/build/model"
threads=${MODEL_THREADS:-2}
mkdir -p "$build"

status=0

# name, source, core count (empty keeps the file's), extra rumur options
check() {
  name=$1
  source=$2
  cores=$3
  shift 3
  if [ -n "$cores" ]; then
    sed "s/^  CORES: [0-9]*;/  CORES: $cores;/" "$source" > "$build/$name.m"
  else
    cp "$source" "$build/$name.m"
  fi

  # Liveness cannot be proved at a depth bound, so a bounded run drops it.
  case " $* " in
    *" --bound "*) sed -i '/^-- LIVENESS/,$d' "$build/$name.m" ;;
  esac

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
  start=$(date +%s)
  timeout "${MODEL_TIMEOUT:-900}" "$build/$name" > "$build/$name.log" 2>&1
  result=$?
  elapsed=$(( $(date +%s) - start ))
  explored=$(grep -E '^[[:space:]]+[0-9]+ states, [0-9]+ rules fired' "$build/$name.log" | tail -n 1 | sed 's/^[[:space:]]*//; s/ in [0-9]*s\.$//')
  if [ $result -eq 0 ] && grep -q 'No error found' "$build/$name.log"; then
    echo "$name: pass, $explored, ${elapsed} s"
  else
    echo "$name: FAIL (exit $result), ${explored:-no summary}, ${elapsed} s, see $build/$name.log"
    status=1
  fi
}

command -v rumur > /dev/null || { echo "rumur not found"; exit 1; }

check protocol_2core "$here/cl2_protocol.m" 2
check protocol_3core "$here/cl2_protocol.m" 3 --bound 24
check pipeline "$here/cl2_pipeline.m" "" --deadlock-detection stuck

exit $status
