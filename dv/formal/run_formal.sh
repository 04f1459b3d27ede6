#!/usr/bin/env bash
# =============================================================================
# run_formal.sh : SymbiYosys proofs of the formal build
# =============================================================================

set -u
cd "$(dirname "$0")/../.."

export TMPDIR=/tmp

# proof name, one .sby file each in dv/formal
PROOFS=(
  fc_unique
  fuse_window
  bist_latency
  cmp_latency
  fc_latency
  csr_latency
  ra_latency
)

# Each proof gets its own limit, so that a stuck engine fails that proof and
# the run stays under ten minutes.
PROOF_SECONDS=${PROOF_SECONDS:-240}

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

passed=0
failed=0

for name in "${PROOFS[@]}"; do
  config=dv/formal/$name.sby
  log=$out/$name.log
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
    passed=$((passed + 1))
  else
    if [ "$code" -eq 124 ]; then
      verdict=TIMEOUT
    elif grep -q 'DONE (FAIL' "$log"; then
      verdict=FAIL
    elif grep -q 'DONE (UNKNOWN' "$log"; then
      verdict=UNDECIDED
    else
      verdict=ERROR
    fi
    failed=$((failed + 1))
  fi
  printf 'formal: %-13s %-9s %-13s %-33s %4d s\n' "$name" "$verdict" "$engine" "$reach" "$seconds"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
