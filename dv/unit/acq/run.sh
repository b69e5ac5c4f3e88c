#!/usr/bin/env bash
# Acquisition unit test: stimulus and NumPy reference from acq_ref.py, the testbench on
# the simulator, then the check. Usage: run.sh "SIM COMMAND" BUILD_DIR [default|no_glonass|no_fine]
set -euo pipefail
sim=$1
out=$2
build=${3:-default}
case $build in
  default) params="" ;;
  no_glonass) params="-GHAS_GLONASS=0" ;;
  no_fine) params="-GHAS_FINE_FREQ=0" ;;
  *) echo "FAIL unknown build $build"; exit 1 ;;
esac
python=${PYTHON:-python3}
mkdir -p "$out"

"$python" dv/unit/acq/acq_ref.py gen --seed 3 --fs 16e6 --if-hz 1.25e6 --ms 11 --sigma 2.5 \
  --sat 1 47 1234 300.3 5 --codes 0:1,1:5 --out "$out/stim.hex" --meta "$out/meta.json" \
  --plusargs "$out/plusargs.txt" --table "$out/table.hex" --codes-json "$out/codes.json"
read -r -a plusargs < "$out/plusargs.txt"

# shellcheck disable=SC2086
$sim -f dv/unit/acq/tb_acq.f --top tb_acq --seed 11 $params \
  +TEST=acq_ops +STIM="$out/stim.hex" +TABLE="$out/table.hex" +OUT="$out" "${plusargs[@]}" \
  > "$out/ops.log" 2>&1 || { tail -20 "$out/ops.log"; echo "FAIL acq_ops"; exit 1; }
grep -q "TB PASS" "$out/ops.log" || { echo "FAIL acq_ops: no pass line"; exit 1; }

# shellcheck disable=SC2086
$sim -f dv/unit/acq/tb_acq.f --top tb_acq --seed 12 $params \
  +TEST=acq_corr +STIM="$out/stim.hex" +TABLE="$out/table.hex" +OUT="$out" "${plusargs[@]}" \
  +BIN_START=0 +BIN_STEP=00100000 +BINS=5 +NONCOH=2 +FINE=1 \
  > "$out/corr.log" 2>&1 || { tail -20 "$out/corr.log"; echo "FAIL acq_corr"; exit 1; }
grep -q "TB PASS" "$out/corr.log" || { echo "FAIL acq_corr: no pass line"; exit 1; }

fine=""
[ "$build" = no_fine ] && fine=--no-fine

# A snapshot without energy: four codes, two bins, K = 1, FINE set, nothing detected
mkdir -p "$out/zero"
"$python" dv/unit/acq/acq_ref.py gen --seed 3 --fs 16e6 --if-hz 1.25e6 --ms 11 --sigma 0 \
  --codes 0:1,1:5,2:9,3:17 --out "$out/zero/stim.hex" --meta "$out/zero/meta.json" \
  --plusargs "$out/zero/plusargs.txt" --table "$out/zero/table.hex" --codes-json "$out/zero/codes.json"
read -r -a plusargs < "$out/zero/plusargs.txt"
# shellcheck disable=SC2086
$sim -f dv/unit/acq/tb_acq.f --top tb_acq --seed 13 $params \
  +TEST=acq_zero +STIM="$out/zero/stim.hex" +TABLE="$out/zero/table.hex" +OUT="$out/zero" \
  "${plusargs[@]}" +BIN_START=0 +BIN_STEP=00100000 +BINS=2 +NONCOH=1 +FINE=1 \
  > "$out/zero.log" 2>&1 || { tail -20 "$out/zero.log"; echo "FAIL acq_zero"; exit 1; }
grep -q "TB PASS" "$out/zero.log" || { echo "FAIL acq_zero: no pass line"; exit 1; }
"$python" dv/unit/acq/acq_ref.py verdicts --results "$out/zero/results.txt" --count 4 \
  --bin-start 0 --bin-step 0x100000 --fine 1 $fine > "$out/zero_check.log" 2>&1 ||
  { tail -20 "$out/zero_check.log"; echo "FAIL acq zero-snapshot verdicts"; exit 1; }
"$python" dv/unit/acq/acq_ref.py check --meta "$out/meta.json" --stim "$out/stim.hex" \
  --regs "$out/regs.txt" --snap "$out/snap.txt" --sums "$out/sums.txt" \
  --results "$out/results.txt" --codes "$out/codes.json" --published "$out/published.txt" \
  --bin-start 0 --bin-step 0x100000 --bins 5 --noncoh 2 $fine > "$out/check.log" 2>&1 ||
  { tail -20 "$out/check.log"; echo "FAIL acq NumPy check"; exit 1; }
echo "PASS acq unit $build: $(grep -cE '^PASS' "$out/check.log") NumPy checks, $(grep -cE '^PASS' "$out/zero_check.log") zero-snapshot verdicts"
