#!/usr/bin/env bash
# Formal proofs

set -u

cd "$(dirname "$0")"
out=../build/formal
results=${RESULTS:-../build/results}
jobs=${JOBS:-$(nproc)}
wall=${FORMAL_WALL:-900}
mkdir -p "$out" "$results"
rm -f "$results/formal.txt"

# Proof file, task and CPU time limit in seconds, longest first
proofs=(
  "sph_ctu_rob.sby - 300"
  "sph_isc.sby order 300"
  "sph_wdrr_arb.sby n4_wide_prove 240"
  "sph_issue_rename.sby cover 240"
  "sph_issue_rename.sby prove 240"
  "sph_isc.sby prove 180"
  "sph_wdrr_arb.sby n4_grants 180"
  "sph_wdrr_arb.sby n4_prove 120"
  "sph_lsq_moq.sby prove 120"
  "sph_lsq_moq.sby cover 120"
  "sph_wdrr_arb.sby n2_cover 120"
  "sph_wdrr_arb.sby n2_grants 60"
  "sph_wdrr_arb.sby n2_prove 60"
)

# Sizes below the build's, as package constants the proof reads instead of the shipped ones
sizes=(
  "rename PrivRegsPerCtx=6 NumSharedRegs=4 NumArchRegs=4"
  "moq MoqEntries=4"
)

# Stop at once when a tool is missing
for tool in sby yosys yosys-abc yosys-smtbmc bitwuzla yices-smt2 timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: $tool not found"
    echo "0 1" > "$results/formal.txt"
    exit 1
  fi
done

# Write each sized package, failing if a constant is not found exactly once
for entry in "${sizes[@]}"; do
  set -- $entry
  name=$1
  shift
  mkdir -p "$out/sizes/$name"
  cp ../rtl/sph_pkg.sv "$out/sizes/$name/sph_pkg.sv"
  for pair in "$@"; do
    key=${pair%=*}
    value=${pair#*=}
    pattern="^  localparam int $key = [^;]*;"
    if [ "$(grep -c "$pattern" "$out/sizes/$name/sph_pkg.sv")" != 1 ]; then
      echo "formal: constant $key not found in rtl/sph_pkg.sv"
      echo "0 1" > "$results/formal.txt"
      exit 1
    fi
    sed -i "s/$pattern/  localparam int $key = $value;/" "$out/sizes/$name/sph_pkg.sv"
  done
  echo "formal: sizes $name: $*"
done

# Run one proof and print its verdict
# The limit is on CPU time, so that a proof fails on its own cost and not on the load of a shared
# host. A wall-clock limit stops a proof that hangs.
run_one() {
  local file=$1
  local task=$2
  local limit=$3
  local name=${file%.sby}
  local start=$SECONDS
  local status
  local code
  local cpu

  [ "$task" = - ] && task= || name=${name}_$task
  rm -f "$out/$name.result"

  TIMEFORMAT='%U %S'
  { time (ulimit -t "$limit" && timeout "$wall" sby -f -d "$out/$name" "$file" $task \
    > "$out/$name.log" 2>&1); } 2> "$out/$name.cpu"
  code=$?
  cpu=$(awk '{printf "%d", $1 + $2; exit}' "$out/$name.cpu" 2>/dev/null)
  status=$(awk '{print $1; exit}' "$out/$name/status" 2>/dev/null)
  if ((code == 124)); then
    status=TIMEOUT
  elif ((code != 0)) && [ "${status:-}" = PASS ]; then
    status=ERROR
  elif [ -z "$cpu" ]; then
    status=NOCPUTIME
  elif ((cpu >= limit)); then
    status=CPULIMIT
  fi
  printf 'formal: %-32s %-8s %4d s wall %4s s CPU (limit %d s)\n' "$name" "${status:-ERROR}" \
    $((SECONDS - start)) "${cpu:-?}" "$limit" | tee "$out/$name.result"
}

echo "formal: ${#proofs[@]} proofs, $jobs at a time, work folders in build/formal"
begin=$SECONDS

# Start the proofs
for proof in "${proofs[@]}"; do
  while (($(jobs -rp | wc -l) >= jobs)); do
    wait -n
  done
  echo "formal: starting ${proof% *}"
  run_one $proof &
done
wait

# Collect the verdicts, where anything but PASS fails
echo "formal: summary after $((SECONDS - begin)) s"
passed=0
failed=0
for proof in "${proofs[@]}"; do
  set -- $proof
  name=${1%.sby}
  [ "$2" = - ] || name=${name}_$2
  line=$(cat "$out/$name.result" 2>/dev/null)
  echo "  ${line:-formal: $name ERROR}"
  case $line in
    *" PASS "*) passed=$((passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done
echo "$passed $failed" > "$results/formal.txt"

if ((failed)); then
  echo "formal: $failed of ${#proofs[@]} proofs FAILED"
  exit 1
fi
echo "formal: all ${#proofs[@]} proofs passed"
