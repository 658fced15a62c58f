#!/usr/bin/env bash
set -euo pipefail
if [ $# -lt 3 ]; then
  echo "usage: $0 OUT_DIR MUTANT_ID MITER [wrapper=FILE | onehot=FILE | FILE]..." >&2
  exit 2
fi
root=$(cd "$(dirname "$0")/.." && pwd)
id=$2
miter=$3
row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
if [ -z "$id" ] || [ -z "$row" ]; then
  echo "no mutant '$id'" >&2
  exit 1
fi
out=$(realpath -m "$1")/$id
shift 3
rm -rf "$out"
mkdir -p "$out"

# MUTATED COPIES
# The row names the RTL file, and the file its one module. A wrapper of that module gets a copy
# that instantiates the mutant, and the miter instantiates both wrappers. Yosys reads no $onehot,
# so an onehot= file is replaced on both sides by a copy with the test written out.
OLD=$(cut -f6 <<< "$row") NEW=$(cut -f7 <<< "$row") python3 - "$root" "$out" "$(cut -f3 <<< "$row")" \
  "$miter" "$@" <<'PY'
import os, re, sys

root, out, rtl, miter, *extras = sys.argv[1:]
module = os.path.basename(rtl).removesuffix(".sv")


def read(path):
    return open(os.path.join(root, path)).read().split("\n")


def write(path, lines):
    path = os.path.join(out, os.path.basename(path))
    open(path, "w").write("\n".join(lines))
    return path


def change_once(lines, pattern, make, what):
    hits = [(i, m) for i, line in enumerate(lines) if (m := re.fullmatch(pattern, line))]
    if len(hits) != 1:
        sys.exit(f"{what} occurs {len(hits)} times")
    i, match = hits[0]
    lines[i] = make(match)


def renamed(lines, name, path):
    change_once(lines, rf"module {name}\b(.*)", lambda m: f"module {name}_mutant{m[1]}",
                f"module {name} in {path}")
    return write(path.removesuffix(".sv") + "_mutant.sv", lines)


lines = read(rtl)
change_once(lines, re.escape(os.environ["OLD"]), lambda m: os.environ["NEW"], f"the old text in {rtl}")
sources = [os.path.join(root, rtl), renamed(lines, module, rtl)]

for extra in extras:
    kind, _, path = extra.rpartition("=")
    if kind == "wrapper":
        lines = read(path)
        change_once(lines, rf"(\s+){module}(\s.*)", lambda m: f"{m[1]}{module}_mutant{m[2]}",
                    f"instance of {module} in {path}")
        name = os.path.basename(path).removesuffix(".sv")
        sources += [os.path.join(root, path), renamed(lines, name, path)]
    elif kind == "onehot":
        text, count = re.subn(r"\$onehot\(([^()]*)\)",
                              lambda m: f"(({m[1]} != '0) && (({m[1]} & ({m[1]} - 1'b1)) == '0))",
                              "\n".join(read(path)))
        if count == 0 or "onehot" in text:
            sys.exit(f"$onehot in {path} was not rewritten")
        sources.append(write(path, text.split("\n")))
    elif kind == "":
        sources.append(os.path.join(root, path))
    else:
        sys.exit(f"unknown kind {kind}")

packages = [os.path.join(root, "rtl/pkg", name) for name in ("rwz_cfg_formal_pkg.sv", "rwz_pkg.sv")]
sources = packages + sources + [os.path.join(root, miter)]
top = os.path.basename(miter).removesuffix(".sv")
names = " ".join(os.path.basename(path) for path in sources)
with open(os.path.join(out, "miter.sby"), "w") as sby:
    sby.write("[options]\nmode prove\nmulticlock off\n\n[engines]\nabc pdr\n\n[script]\n")
    sby.write(f"read_slang --top {top} {names}\nprep -top {top}\n\n[files]\n")
    sby.write("".join(f"{path}\n" for path in sources))
PY

# PROOF
cd "$out"
rc=0
sby -f miter.sby -d proof > proof.log 2>&1 || rc=$?
grep -E "DONE|summary: (engine|success)" proof.log || true
status=$(cut -d' ' -f1 proof/status 2>/dev/null || echo MISSING)
if [ $rc -ne 0 ] || [ "$status" != PASS ]; then
  echo "$id: $status (exit $rc), log in $out/proof.log" >&2
  exit 1
fi
