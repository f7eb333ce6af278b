#!/usr/bin/env bash
# Model-checks every Murphi model in model/ with rumur.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
work=${MODEL_BUILD:-$root/build/model}
mkdir -p "$work"
command -v rumur >/dev/null || { echo "rumur is not installed"; exit 1; }
status=0
for model in "$root"/model/*.m; do
  name=$(basename "$model" .m)
  rumur "$model" --output "$work/$name.c"
  cc -O2 -mcx16 -o "$work/$name" "$work/$name.c" -lpthread
  if timeout 300 "$work/$name" > "$work/$name.log" 2>&1; then
    echo "model $name: $(grep -E '^[[:space:]]*[0-9]+ states' "$work/$name.log" | tail -1 | tr -d "\t")"
  else
    echo "model $name: FAILED (see $work/$name.log)"
    tail -20 "$work/$name.log"
    status=1
  fi
done
exit $status
