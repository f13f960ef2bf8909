#!/usr/bin/env bash
# Prints the lines drawn for the mutant table from the RTL of a revision:
# dv/mutants/draw.sh [REV]. The table was drawn once from the revision named
# in its header, which is the default, and this prints the same lines again.
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
cd "$here/../.."
rev="${1:-$(sed -n 's/.*from the RTL of commit \([0-9a-f]\{40\}\).*/\1/p' dv/mutants/mutants.tsv)}"

python3 "$here/candidates.py" "$rev" shares | while read -r unit size total control datapath; do
  for class in control datapath; do
    if [ "$class" = control ]; then want=$control; else want=$datapath; fi
    [ "$want" -gt 0 ] || continue
    python3 "$here/candidates.py" "$rev" list "$unit" | awk -F'\t' -v c="$class" '$3 == c' |
      shuf -n "$want" --random-source=<(yes 2026) | sed "s/^/$unit\t/"
  done
done
