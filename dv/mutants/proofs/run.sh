#!/bin/bash
# Mutant equivalence proofs
set -uo pipefail
cd "$(dirname "$0")/../../.."

OUT=build/mutants/proofs
JOBS=${ERY_PROOF_JOBS:-4}
BUDGET=${ERY_PROOF_BUDGET:-900}
if [ $# -gt 0 ]; then
  ids=("$@")
else
  ids=(M03 M17 M28 M33 M43 M52 M57 M66 M68 M80 M107 M115 M119)
fi
failed=()

# Prepare the mutated copies
python3 scripts/run_mutants.py --copy-only --only "${ids[@]}" || exit 1
mkdir -p "$OUT"

for id in "${ids[@]}"; do
  echo "proofs: $id started"
  start=$SECONDS

  # Run the equivalence passes where the proof is a Yosys script
  if [ -f "dv/mutants/proofs/$id.ys" ]; then
    if yosys -ql "$OUT/$id.log" "dv/mutants/proofs/$id.ys"; then
      echo "proofs: $id PASS in $((SECONDS - start)) s"
    else
      echo "proofs: $id FAIL after $((SECONDS - start)) s, see $OUT/$id.log"
      failed+=("$id")
    fi
    continue
  fi

  # Prove at the ports of a cut with the equivalence checker
  cut="dv/mutants/proofs/$id.cut"
  if [ -f "$cut" ]; then
    if [ -z "${ERY_EQ_MUTANT:-}" ]; then
      echo "proofs: $id FAIL, no equivalence checker command (run through make mutant-proofs)"
      failed+=("$id")
      continue
    fi
    work="$OUT/$id"
    rm -rf "$work"
    mkdir -p "$work"

    # Read the cut, and swap in the mutated copy of the row's file
    file=$(awk -F'\t' -v id="$id" '$1 == id {print $3}' dv/mutants/mutants.tsv)
    top=$(awk '$1 == "top" {print $2}' "$cut")
    boxes=$(awk '$1 == "box" {print $2}' "$cut")
    grep -Ev '^(#|top |box |[[:space:]]*$)' "$cut" > "$work/gold.f"
    sed "s#^$file\$#build/mutants/$id/$file#" "$work/gold.f" > "$work/gate.f"
    if [ -z "$file" ] || cmp -s "$work/gold.f" "$work/gate.f"; then
      echo "proofs: $id FAIL, the cut does not hold the row's file '$file'"
      failed+=("$id")
      continue
    fi

    # shellcheck disable=SC2086
    if $ERY_EQ_MUTANT "$top" "$work/gold.f" "$work/gate.f" "$work/eq" "$BUDGET" $boxes \
      > "$OUT/$id.log" 2>&1; then
      echo "proofs: $id PASS at the ports of $top in $((SECONDS - start)) s"
    else
      tail -2 "$OUT/$id.log"
      echo "proofs: $id FAIL after $((SECONDS - start)) s, see $OUT/$id.log"
      failed+=("$id")
    fi
    continue
  fi

  # Run eqy, product as gold and mutant as gate
  eqy -f -j "$JOBS" -d "$OUT/$id" "dv/mutants/proofs/$id.eqy" > "$OUT/$id.log" 2>&1
  code=$?

  # Accept only a run in which every partition was proved
  if [ $code -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$OUT/$id.log" \
    && ! grep -q "Failed to prove" "$OUT/$id.log"; then
    partitions=$(wc -l < "$OUT/$id/partition.list")
    echo "proofs: $id PASS, $partitions partitions in $((SECONDS - start)) s"
  else
    grep -E "Could not prove|Failed to prove|ERROR|DONE" "$OUT/$id.log" | tail -5
    echo "proofs: $id FAIL after $((SECONDS - start)) s, see $OUT/$id.log"
    failed+=("$id")
  fi
done

if [ ${#failed[@]} -ne 0 ]; then
  echo "proofs: not proved: ${failed[*]}"
  exit 1
fi
echo "proofs: all proved"
