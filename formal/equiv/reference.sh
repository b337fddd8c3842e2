#!/bin/sh
# Writes the match engine of a git revision to a folder, every module renamed
# from mcq_match_ to ref_match_, and lists its sources with those of the
# working tree for the miter
set -eu
revision=$1
target=$2
root=$(git rev-parse --show-toplevel)

rm -rf "$target"
mkdir -p "$target/reference"
sources=$(git -C "$root" ls-tree --name-only "$revision" rtl/sched/ | grep '/mcq_match_' |
  grep -v -e '_chk\.sv$' -e '_bind\.sv$')
[ -n "$sources" ] || { echo "reference.sh: no match engine in $revision" >&2; exit 1; }
for path in $sources syn/mcq_match_engine_syn.sv; do
  name=$(basename "$path" | sed 's/^mcq_match_/ref_match_/')
  git -C "$root" show "$revision:$path" | sed 's/\bmcq_match_/ref_match_/g' \
    > "$target/reference/$name"
done

{
  for path in rtl/pkg/mcq_pkg.sv rtl/if/mcq_cfg_if.sv rtl/if/mcq_snapshot_if.sv \
    rtl/if/mcq_mcast_if.sv rtl/if/mcq_issue_if.sv rtl/common/mcq_rr_pick.sv; do
    echo "$root/$path"
  done
  ls "$root"/rtl/sched/mcq_match_*.sv | grep -v -e '_chk\.sv$' -e '_bind\.sv$'
  echo "$root/syn/mcq_match_engine_syn.sv"
  ls "$target"/reference/*.sv
} > "$target/engines.f"
{
  cat "$target/engines.f"
  echo "$root/formal/equiv/mcq_match_equiv.sv"
} > "$target/miter.f"
