#!/usr/bin/env bash
# usage: dv/mutants/eqy/run.sh <row> [build folder]
# The row of dv/mutants/mutants.tsv is applied to a copy of its file under mutant/ in a staging
# folder that also links rtl/ to the repository, so the configs can name both by the same paths.
set -euo pipefail

row=${1:?row id}
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${2:-${BUILD:-build/mutants-eqy}}
config=$root/dv/mutants/eqy/$row.eqy
[ -f "$config" ] || { echo "no config for $row" >&2; exit 2; }

entry=$(awk -F'\t' -v r="$row" '$1 == r' "$root/dv/mutants/mutants.tsv")
[ -n "$entry" ] || { echo "no row $row in dv/mutants/mutants.tsv" >&2; exit 2; }
file=$(cut -f2 <<<"$entry")
line=$(cut -f3 <<<"$entry")
old=$(cut -f5 <<<"$entry")
new=$(cut -f6 <<<"$entry")

stage=$root/$build/$row
rm -rf "$stage"
mkdir -p "$stage/mutant/$(dirname "$file")"
ln -s "$root/rtl" "$stage/rtl"

# replace the old text on its own line only, and refuse a row that no longer applies
OLD="$old" NEW="$new" LINE="$line" perl -ne '
  if ($. == $ENV{LINE}) {
    my $i = index($_, $ENV{OLD});
    die "old text not found on line $ENV{LINE}\n" if $i < 0;
    substr($_, $i, length($ENV{OLD})) = $ENV{NEW};
    $hit = 1;
  }
  print;
  END { die "line $ENV{LINE} missing\n" unless $hit }
' "$root/$file" >"$stage/mutant/$file"
if cmp -s "$root/$file" "$stage/mutant/$file"; then
  echo "mutant of $row equals the original" >&2
  exit 2
fi

cd "$stage"
set +e
eqy -f "$config" -d work -j "${EQY_JOBS:-4}" >eqy.log 2>&1
status=$?
set -e
tail -n 5 eqy.log
if [ $status -ne 0 ] || ! grep -q "DONE (PASS" eqy.log; then
  echo "$row: not proved equivalent (log $build/$row/eqy.log)" >&2
  exit 1
fi
echo "$row: equivalent"
