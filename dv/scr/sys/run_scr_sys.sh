#!/usr/bin/env bash
# =============================================================================
# run_scr_sys.sh : run the system and multiplexer benches, count verdicts
# =============================================================================

set -u
cd "$(dirname "$0")/../../.."

build=${SCR_SYS_DIR:-build/scr_sys}
logs=$build/logs
known_file=dv/scr/sys/known_failures.txt
jobs=${SCR_SYS_JOBS:-2}
limit=${SCR_SYS_SECONDS:-600}
mkdir -p "$logs"

runs=("$@")
if [ ${#runs[@]} -eq 0 ]; then
  read -r -a runs <<< "$(sed -e 's/#.*//' dv/scr/sys/scr_sys.runs | tr '\n' ' ')"
fi

# ---------------------------------------------------------------- job list
# Runs named mux_* go to the multiplexer bench, every other run to the
# system bench.
commands=()
for run in "${runs[@]}"; do
  name=${run%%:*}
  seed=${run##*:}
  case "$name" in
    mux_*) binary=$build/mux/Vtb_scr_chain_mux ;;
    *)     binary=$build/sys/Vtb_scr_sys ;;
  esac
  log=$logs/${name}_${seed}.log
  rm -f "$log" "$log.rc"
  # Registers without a reset and the macro models start from values drawn
  # from the seed.
  args="+TEST=${name} +SEED=${seed} +verilator+seed+${seed} +verilator+rand+reset+2"
  if [ -x "$binary" ]; then
    commands+=("timeout $limit $binary $args > $log 2>&1; echo \$? > $log.rc")
  else
    commands+=("echo 'no binary $binary' > $log; echo 127 > $log.rc")
  fi
done
printf '%s\0' "${commands[@]}" | xargs -0 -P "$jobs" -I{} bash -c '{}'

# ---------------------------------------------------------------- verdicts
known_reason() {
  local name=$1 seed=$2 key reason
  [ -f "$known_file" ] || return 1
  while read -r key reason; do
    case "$key" in
      ''|'#'*) continue ;;
    esac
    if [ "$key" = "$name" ] || [ "$key" = "${name}:${seed}" ]; then
      echo "$reason"
      return 0
    fi
  done < "$known_file"
  return 1
}

# A run passes only with exit code 0, its own PASS line and no FAIL line.
passed=0
failed=0
known=0
for run in "${runs[@]}"; do
  name=${run%%:*}
  seed=${run##*:}
  log=$logs/${name}_${seed}.log
  rc=$(cat "$log.rc" 2>/dev/null || echo 127)
  grep '^MEASURE ' "$log" 2>/dev/null | sed -e "s/^/${name}:${seed} /"
  verdict="^PASS [a-z]*/${name} seed=${seed} "
  if [ "$rc" = 0 ] && grep -q "$verdict" "$log" && ! grep -q '^FAIL' "$log"; then
    echo "PASS ${name}:${seed}"
    passed=$((passed + 1))
  elif reason=$(known_reason "$name" "$seed"); then
    echo "KNOWN ${name}:${seed} ($reason, log $log)"
    known=$((known + 1))
  else
    echo "FAIL ${name}:${seed} (rc $rc, log $log)"
    failed=$((failed + 1))
  fi
done

echo "$known known failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
