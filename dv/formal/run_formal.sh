#!/usr/bin/env bash
# =============================================================================
# run_formal.sh : SymbiYosys proofs of the formal build
# =============================================================================

set -u
cd "$(dirname "$0")/../.."

export TMPDIR=/tmp

# proof name, one .sby file each in dv/formal, the longest first
PROOFS=(
  fc_unique
  tan_credit
  tan_answer
  ra_latency
  tan_window
  fuse_window
  bist_latency
  cmp_latency
  fc_latency
  csr_latency
)

# Each proof gets its own limit, so that a stuck engine fails that proof and
# the run stays under ten minutes. Two proofs run at a time.
PROOF_SECONDS=${PROOF_SECONDS:-300}
FORMAL_JOBS=${FORMAL_JOBS:-2}

out=build/formal
mkdir -p "$out"

missing=0
for tool in sby yosys yosys-abc yices-smt2; do
  if ! command -v "$tool" > /dev/null 2>&1; then
    echo "formal: $tool is not installed"
    missing=1
  fi
done
if [ "$missing" -ne 0 ]; then
  echo "0 passed, ${#PROOFS[@]} failed"
  exit 1
fi

# ------------------------------------------------------------- one proof
# Writes the proof's result line to build/formal/<name>.line.
prove() {
  local name=$1
  local config=dv/formal/$name.sby
  local log=$out/$name.log
  local engine depth reach begin code seconds verdict
  engine=$(awk '/^\[engines\]/ {getline; print; exit}' "$config" 2> /dev/null)
  depth=$(awk '$1 == "depth" {print $2; exit}' "$config" 2> /dev/null)
  case "$engine" in
    "abc pdr") reach="unbounded" ;;
    smtbmc*) reach="unbounded, k-induction depth ${depth:-20}" ;;
    *) reach="depth ${depth:-20}" ;;
  esac

  begin=$(date +%s)
  if [ -f "$config" ]; then
    timeout "$PROOF_SECONDS" sby -f -d "$out/$name" "$config" > "$log" 2>&1
    code=$?
  else
    echo "missing $config" > "$log"
    code=1
  fi
  seconds=$(($(date +%s) - begin))

  if [ "$code" -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$log"; then
    verdict=PASS
  elif [ "$code" -eq 124 ]; then
    verdict=TIMEOUT
  elif grep -q 'DONE (FAIL' "$log"; then
    verdict=FAIL
  elif grep -q 'DONE (UNKNOWN' "$log"; then
    verdict=UNDECIDED
  else
    verdict=ERROR
  fi
  printf 'formal: %-13s %-9s %-13s %-33s %4d s\n' "$name" "$verdict" "$engine" "$reach" \
    "$seconds" > "$out/$name.line"
}
export -f prove
export out PROOF_SECONDS

# ------------------------------------------------------------------ run
for name in "${PROOFS[@]}"; do rm -f "$out/$name.line"; done
printf '%s\n' "${PROOFS[@]}" | xargs -P "$FORMAL_JOBS" -I{} bash -c 'prove {}'

passed=0
failed=0
for name in "${PROOFS[@]}"; do
  if [ -f "$out/$name.line" ]; then
    line=$(cat "$out/$name.line")
  else
    line=$(printf 'formal: %-13s %-9s' "$name" ERROR)
  fi
  echo "$line"
  if [[ "$line" == *" PASS "* ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
