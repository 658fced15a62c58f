#!/usr/bin/env bash
set -euo pipefail
out=$(realpath -m "$1")
root=$(cd "$(dirname "$0")/.." && pwd)
rm -rf "$out"
mkdir -p "$out"

# MUTATED COPY
row=$(awk -F'\t' '$1 == "trk-06"' "$root/dv/mutants/mutants.tsv")
old=$(cut -f6 <<< "$row")
new=$(cut -f7 <<< "$row")
OLD=$old NEW=$new python3 - "$root/rtl/trk/rwz_trk_pins.sv" "$out/rwz_trk_pins_mutant.sv" <<'PY'
import os, sys
lines = open(sys.argv[1]).read().split("\n")
hits = [i for i, text in enumerate(lines) if text == os.environ["OLD"]]
if len(hits) != 1:
    sys.exit(f"the old text occurs {len(hits)} times")
lines[hits[0]] = os.environ["NEW"]
lines = ["module rwz_trk_pins_mutant" if text == "module rwz_trk_pins" else text for text in lines]
open(sys.argv[2], "w").write("\n".join(lines))
PY

# PROOF
sources=("$root/rtl/pkg/rwz_cfg_formal_pkg.sv" "$root/rtl/pkg/rwz_pkg.sv" "$root/rtl/trk/rwz_trk_pins.sv"
  "$out/rwz_trk_pins_mutant.sv" "$root/formal/rwz_trk_pins_eq_miter.sv")
{
  printf '[options]\nmode prove\nmulticlock off\n\n[engines]\nabc pdr\n\n[script]\n'
  printf 'read_slang --top rwz_trk_pins_eq_miter'
  for source in "${sources[@]}"; do printf ' %s' "$(basename "$source")"; done
  printf '\nprep -top rwz_trk_pins_eq_miter\n\n[files]\n'
  printf '%s\n' "${sources[@]}"
} > "$out/trk_pins_eq.sby"
cd "$out"
sby -f trk_pins_eq.sby -d proof > proof.log 2>&1 || true
grep -E "DONE|summary: (engine|success)" proof.log
grep -q "DONE (PASS" proof.log
