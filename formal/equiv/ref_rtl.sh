#!/bin/sh
# Writes the matching engine of revision $1 into folder $2 with its modules
# renamed from mcq_match_ to mcq_ref_match_, for the equivalence harness.
set -e
rev=$1
out=$2
mkdir -p "$out"
for name in arbiter iter complete claims late store state issue starter_draw \
    starter_accept starter engine; do
  git show "$rev:rtl/sched/mcq_match_$name.sv" | sed 's/mcq_match_/mcq_ref_match_/g' \
    > "$out/mcq_ref_match_$name.sv"
done
