#!/usr/bin/env bash
# usage: formal/run.sh OUT_DIR JOBS [UNIT:TASK ...]
set -uo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
out="$(mkdir -p "$1" && cd "$1" && pwd)"
jobs="$2"
shift 2
limit="${FORMAL_TIMEOUT:-900}"

for tool in sby yosys yosys-smtbmc; do
  command -v "$tool" >/dev/null || { echo "formal: $tool not found"; exit 1; }
done

# every task of every unit unless some are named
proofs=("$@")
if [ "${#proofs[@]}" -eq 0 ]; then
  for sby in "$here"/*.sby; do
    unit="$(basename "$sby" .sby)"
    for task in $(sby --dumptasks "$sby"); do
      proofs+=("$unit:$task")
    done
  done
  # the long progress proofs start first
  mapfile -t proofs < <(printf '%s\n' "${proofs[@]}" | grep ':progress$'; printf '%s\n' "${proofs[@]}" | grep -v ':progress$')
fi

run_one() {
  local proof="$1" here="$2" out="$3" limit="$4"
  local unit="${proof%%:*}" task="${proof##*:}"
  local dir="$out/${unit}_$task" start status
  start=$(date +%s)
  (cd "$here" && timeout "$limit" sby -f -d "$dir" "$unit.sby" "$task") > "$dir.log" 2>&1
  status=$?
  if [ "$status" -eq 124 ]; then
    echo "TIMEOUT" > "$dir.result"
  else
    awk '{ print $1 }' "$dir/status" > "$dir.result" 2>/dev/null || echo "ERROR" > "$dir.result"
    [ -s "$dir.result" ] || echo "ERROR" > "$dir.result"
  fi
  echo $(($(date +%s) - start)) > "$dir.time"
}
export -f run_one

start=$(date +%s)
printf '%s\n' "${proofs[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} "$here" "$out" "$limit"

# one line per proof; anything but a pass fails the run, and so does a
# task left with nothing to prove or cover
failed=0
printf '%-22s %-9s %-16s %-6s %-6s %-8s %-6s %s\n' proof mode engine depth checks result wall cpu
for proof in "${proofs[@]}"; do
  dir="$out/${proof%%:*}_${proof##*:}"
  config="$dir/config.sby"
  mode="$(awk '$1 == "mode" { print $2 }' "$config" 2>/dev/null | tail -1)"
  depth="$(awk '$1 == "depth" { print $2 }' "$config" 2>/dev/null | tail -1)"
  engine="$(awk '/^\[engines\]/ { getline; print $1 "-" $2 }' "$config" 2>/dev/null)"
  cpu="$(sed -n 's/.*Elapsed process time.*(\([0-9]*\)).*/\1/p' "$dir/logfile.txt" 2>/dev/null)"
  result="$(cat "$dir.result" 2>/dev/null || echo ERROR)"
  if [ "$mode" = "cover" ]; then
    checks="$(grep -c 'cell \$cover' "$dir/model/design.il" 2>/dev/null)"
  else
    checks="$(grep -c 'cell \$assert' "$dir/model/design.il" 2>/dev/null)"
    [ "$mode" = "prove" ] && [ "${engine%%-*}" = "smtbmc" ] && mode="k-induct"
  fi
  [ "${checks:-0}" -gt 0 ] || { [ "$result" = "PASS" ] && result="EMPTY"; }
  printf '%-22s %-9s %-16s %-6s %-6s %-8s %-6s %s\n' "$proof" "${mode:--}" "${engine:--}" \
    "${depth:--}" "${checks:-0}" "$result" "$(cat "$dir.time" 2>/dev/null || echo -)" "${cpu:--}"
  [ "$result" = "PASS" ] || failed=1
done
echo "formal: $(($(date +%s) - start)) s wall with $jobs jobs"

exit "$failed"
