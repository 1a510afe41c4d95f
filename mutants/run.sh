#!/bin/sh
# =============================================================================
# run.sh : runs each mutant of the table on a copy of rtl/
# =============================================================================

# Usage: mutants/run.sh [unit...]; no unit runs every row.
cd "$(dirname "$0")/.." || exit 1
table=mutants/mutants.tsv
scratch=${MUTANT_BUILD:-build/mutants}
case $scratch in /*) ;; *) scratch=$(pwd)/$scratch ;; esac
limit=${MUTANT_TIME_LIMIT:-300}
proof_limit=${MUTANT_PROOF_LIMIT:-600}
units=" $* "

mkdir -p "$scratch"
grep -v '^#' "$table" | tail -n +2 > "$scratch/rows.tsv"

# -----------------------------------------------------------------------------
# Baseline: every named test must pass on an unchanged copy
# -----------------------------------------------------------------------------

rm -rf "$scratch/base" && mkdir -p "$scratch/base" && cp -r rtl "$scratch/base/rtl"
for test in $(cut -f8 "$scratch/rows.tsv" | sort -u); do
  if ! timeout "$limit" make --no-print-directory "$test" RTL_DIR="$scratch/base/rtl" \
       BUILD="$scratch/base/build" > "$scratch/base/$test.log" 2>&1; then
    echo "BASELINE-FAIL $test"
    exit 1
  fi
done

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------

tab=$(printf '\t')

squeeze() {
  sed 's/^[[:space:]]*//; s/[[:space:]]*$//; s/[[:space:]][[:space:]]*/ /g'
}

# Equivalence proof of row $1 against its mutated copy in $2
prove() {
  [ -f "mutants/equiv/$1.eqy" ] || return 1
  sed -e "s#@GOLD@#$scratch/base/rtl#g; s#@GATE@#$2/rtl#g; s#@EQUIV@#$(pwd)/mutants/equiv#g" \
    "mutants/equiv/$1.eqy" > "$2/proof.eqy"
  timeout "$proof_limit" eqy -j "$(nproc)" -f "$2/proof.eqy" -d "$2/proof" > "$2/proof.log" 2>&1
}

while IFS="$tab" read -r id unit file line class old new test waiver; do
  case "$units" in "  "|*" $unit "*) ;; *) continue ;; esac
  dir=$scratch/$id
  rm -rf "$dir" && mkdir -p "$dir" && cp -r rtl "$dir/rtl"

  # Old text on its line, or on the one line it has moved to. Runs of blanks
  # count as one, because the formatter realigns columns.
  copy=$dir/$file
  want=$(printf '%s\n' "$old" | squeeze)
  found=$(sed -n "${line}p" "$copy" | squeeze)
  if [ "$found" != "$want" ]; then
    line=$(squeeze < "$copy" | grep -n -x -F -- "$want" | cut -d: -f1)
    if [ "$(echo "$line" | wc -w)" -ne 1 ]; then
      echo "GONE $id"
      continue
    fi
  fi
  NEW="$new" awk -v n="$line" \
    'NR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
    "$copy" > "$dir/mutated.sv" && mv "$dir/mutated.sv" "$copy"

  # A mutant that does not elaborate counts as no kill
  if ! make --no-print-directory lint-slang RTL_DIR="$dir/rtl" BUILD="$dir/build" > /dev/null 2>&1; then
    echo "NOBUILD $id"
    continue
  fi

  timeout "$limit" make --no-print-directory "$test" RTL_DIR="$dir/rtl" BUILD="$dir/build" \
    > "$dir/test.log" 2>&1
  case $? in
    0)   case $waiver in
           equivalent*)
             if prove "$id" "$dir"; then
               echo "EQUIVALENT $id"
             else
               echo "SURVIVED $id unproven"
             fi ;;
           waived*)     echo "SURVIVED $id waived" ;;
           *)           echo "SURVIVED $id" ;;
         esac ;;
    124) echo "TIMEOUT $id" ;;
    *)   echo "KILLED $id" ;;
  esac
done < "$scratch/rows.tsv"
