#!/bin/sh
# =============================================================================
# run.sh : runs each mutant of the table on a copy of rtl/
# =============================================================================

# Usage: mutants/run.sh [unit...]; no unit runs every row.
cd "$(dirname "$0")/.." || exit 1
table=mutants/mutants.tsv
scratch=${MUTANT_BUILD:-build/mutants}
limit=${MUTANT_TIME_LIMIT:-300}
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
while IFS="$tab" read -r id unit file line class old new test waiver; do
  case "$units" in "  "|*" $unit "*) ;; *) continue ;; esac
  dir=$scratch/$id
  rm -rf "$dir" && mkdir -p "$dir" && cp -r rtl "$dir/rtl"

  # Old text on its line, or on the one line it has moved to
  copy=$dir/$file
  found=$(sed -n "${line}p" "$copy" | sed 's/^ *//; s/ *$//')
  if [ "$found" != "$old" ]; then
    line=$(sed 's/^ *//; s/ *$//' "$copy" | grep -n -x -F -- "$old" | cut -d: -f1)
    if [ "$(echo "$line" | wc -w)" -ne 1 ]; then
      echo "GONE $id"
      continue
    fi
  fi
  OLD="$old" NEW="$new" awk -v n="$line" \
    'NR == n { i = index($0, ENVIRON["OLD"]); $0 = substr($0, 1, i - 1) ENVIRON["NEW"] } { print }' \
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
           equivalent*) echo "EQUIVALENT $id" ;;
           waived*)     echo "SURVIVED $id waived" ;;
           *)           echo "SURVIVED $id" ;;
         esac ;;
    124) echo "TIMEOUT $id" ;;
    *)   echo "KILLED $id" ;;
  esac
done < "$scratch/rows.tsv"
