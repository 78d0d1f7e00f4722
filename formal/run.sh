#!/usr/bin/env bash
# Formal proofs

set -u

cd "$(dirname "$0")"
out=../build/formal
jobs=${JOBS:-$(nproc)}
limit=${FORMAL_LIMIT:-600}
mkdir -p "$out"

# Proof file and task, longest first
proofs=(
  "sph_isc.sby order"
  "sph_issue_rename.sby bmc"
  "sph_ctu_rob.sby"
  "sph_isc.sby prove"
  "sph_wdrr_arb.sby n4_wide_prove"
  "sph_wdrr_arb.sby n2_prove"
  "sph_wdrr_arb.sby n4_prove"
  "sph_wdrr_arb.sby n2_cover"
)

# Run one proof and print its verdict
run_one() {
  local file=$1
  local task=${2:-}
  local name=${file%.sby}${task:+_$task}
  local start=$SECONDS
  local status

  rm -f "$out/$name.result"

  # Stop a proof at the limit, which counts as a failure
  if timeout "$limit" sby -f -d "$out/$name" "$file" $task > "$out/$name.log" 2>&1; then
    status=$(awk '{print $1; exit}' "$out/$name/status" 2>/dev/null)
  elif (($? == 124)); then
    status=TIMEOUT
  else
    status=$(awk '{print $1; exit}' "$out/$name/status" 2>/dev/null)
  fi
  printf '%-32s %-8s %5d s\n' "$name" "${status:-ERROR}" $((SECONDS - start)) | tee "$out/$name.result"
}

echo "formal: ${#proofs[@]} proofs, $jobs at a time, $limit s each at most, work folders in build/formal"

# Start the proofs
for proof in "${proofs[@]}"; do
  while (($(jobs -rp | wc -l) >= jobs)); do
    wait -n
  done
  echo "formal: starting $proof"
  run_one $proof &
done
wait

# Collect the verdicts, where anything but PASS fails
echo "formal: summary"
failed=0
for proof in "${proofs[@]}"; do
  set -- $proof
  name=${1%.sby}${2:+_$2}
  line=$(cat "$out/$name.result" 2>/dev/null)
  echo "  ${line:-$name ERROR}"
  case $line in
    *" PASS "*) ;;
    *) failed=1 ;;
  esac
done

if ((failed)); then
  echo "formal: FAILED"
  exit 1
fi
echo "formal: all proofs passed"
