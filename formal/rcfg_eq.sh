#!/usr/bin/env bash
set -euo pipefail
out=$(realpath -m "$1")
root=$(cd "$(dirname "$0")/.." && pwd)
rm -rf "$out"
mkdir -p "$out"

# MUTATED COPY
row=$(awk -F'\t' '$1 == "rcfg-03"' "$root/dv/mutants/mutants.tsv")
old=$(cut -f6 <<< "$row")
new=$(cut -f7 <<< "$row")
OLD=$old NEW=$new python3 - "$root/rtl/rcfg/rwz_rcfg.sv" "$out/rwz_rcfg_mutant.sv" <<'PY'
import os, sys
lines = open(sys.argv[1]).read().split("\n")
hits = [i for i, text in enumerate(lines) if text == os.environ["OLD"]]
if len(hits) != 1:
    sys.exit(f"the old text occurs {len(hits)} times")
lines[hits[0]] = os.environ["NEW"]
lines = ["module rwz_rcfg_mutant" if text == "module rwz_rcfg" else text for text in lines]
open(sys.argv[2], "w").write("\n".join(lines))
PY
sed -e 's/^module rwz_rcfg_decode_eq$/module rwz_rcfg_decode_eq_mutant/' \
  -e 's/^  rwz_rcfg u_rcfg (/  rwz_rcfg_mutant u_rcfg (/' \
  "$root/formal/rwz_rcfg_decode_eq.sv" > "$out/rwz_rcfg_decode_eq_mutant.sv"

# Yosys reads no $onehot, so both sides take a copy of the domain check with the same test written out.
sed 's/\$onehot(shadow_member\[core\])/((shadow_member[core] != '"'"'0) \&\& ((shadow_member[core] \& (shadow_member[core] - 1'"'"'b1)) == '"'"'0))/' \
  "$root/rtl/rcfg/rwz_rcfg_domains.sv" > "$out/rwz_rcfg_domains.sv"
if grep -q onehot "$out/rwz_rcfg_domains.sv"; then
  echo "the domain check was not rewritten" >&2
  exit 1
fi

# PROOF
sources=("$root/rtl/pkg/rwz_cfg_formal_pkg.sv" "$root/rtl/pkg/rwz_pkg.sv" "$out/rwz_rcfg_domains.sv"
  "$root/rtl/rcfg/rwz_rcfg.sv" "$root/rtl/ingress/rwz_decode.sv" "$root/formal/rwz_rcfg_decode_eq.sv"
  "$out/rwz_rcfg_mutant.sv" "$out/rwz_rcfg_decode_eq_mutant.sv" "$root/formal/rwz_rcfg_eq_miter.sv")
{
  printf '[options]\nmode prove\nmulticlock off\n\n[engines]\nabc pdr\n\n[script]\n'
  printf 'read_slang --top rwz_rcfg_eq_miter'
  for source in "${sources[@]}"; do printf ' %s' "$(basename "$source")"; done
  printf '\nprep -top rwz_rcfg_eq_miter\n\n[files]\n'
  printf '%s\n' "${sources[@]}"
} > "$out/rcfg_eq.sby"
cd "$out"
sby -f rcfg_eq.sby -d proof > proof.log 2>&1 || true
grep -E "DONE|summary: (engine|success)" proof.log
grep -q "DONE (PASS" proof.log
