#!/usr/bin/env bash
# ============================================================================
# draw.sh : draws one-line RTL faults into the mutant table
# ============================================================================
#
# usage: dv/mutants/draw.sh rtl/<unit>.sv <control> <data> <pytest node id>

set -euo pipefail

ROOT=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
TABLE=$ROOT/dv/mutants/mutants.tsv

# ----------------------------------------------------------------------------
# Fault operators
# ----------------------------------------------------------------------------
# Perl pattern and replacement, tried in this order. The first pattern found
# in the code part of a line is replaced at its first occurrence.
OPERATORS=(
  '=='                      '!='
  '!='                      '=='
  '&&'                      '||'
  '\|\|'                    '&&'
  '<='                      '<'
  '>='                      '>'
  '(?<![<-])<(?![<=])'      '<='
  '(?<![>=-])>(?![>=])'     '>='
  '\+ 1\b'                  '- 1'
  ' - 1\b'                  ' + 1'
  ' & '                     ' | '
  ' \| '                    ' & '
  ' \^ '                    ' | '
  "1'b0"                    "1'b1"
  "1'b1"                    "1'b0"
  '!(?!=)'                  ''
  '~(?![&|^])'              ''
)

CONTROL='\b(if|else|case|casez|unique|priority)\b|state|enable|_en\b|_en_|valid|ready|rst_n|reset|_req\b|grant|_ack\b'
SKIP='^\s*(//|module|import|input|output|inout|parameter|localparam|typedef|genvar|endmodule)|\$|\bgenvar\b'

if [[ $# -ne 4 ]]; then
  echo "usage: $0 rtl/<unit>.sv <control> <data> <pytest node id>" >&2
  exit 2
fi
unit_file=$1
want_control=$2
want_data=$3
test_id=$4
source_path=$ROOT/$unit_file
[[ -f $source_path ]] || { echo "draw.sh: no file $unit_file" >&2; exit 2; }
unit=$(basename "$unit_file" .sv)

if [[ ! -f $TABLE ]]; then
  {
    echo "# Every row is a deliberate test bug. It is applied only to a copy of the tree by dv/mutants/run.py, never to the product."
    printf 'id\tfile\tline\tkind\told\tnew\ttest\twaiver\n'
  } >"$TABLE"
fi

# ----------------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------------
# Output per line: number, kind, old text, new text. A nonblocking
# assignment keeps its left side, so its <= is never taken for a comparison.
candidates() {
  OPS="$(printf '%s\n' "${OPERATORS[@]}")" CONTROL="$CONTROL" SKIP="$SKIP" \
    perl -ne '
      BEGIN {
        my @list = split /\n/, $ENV{OPS}, -1;
        push @ops, [ $list[$_], $list[$_ + 1] ] for grep { $_ % 2 == 0 } 0 .. $#list - 1;
      }
      chomp;
      my $text = $_;
      $text =~ s/^\s+|\s+$//g;
      next if $text eq "" || $text =~ /$ENV{SKIP}/;
      my ($code, $comment) = $text =~ m{^(.*?)(\s*//.*)?$};
      $comment //= "";
      my ($head, $body) = $code =~ /^([\w.\[\]:+\x27 -]*?\s<=)((?:\s.*)?)$/ ? ($1, $2) : ("", $code);
      for my $op (@ops) {
        my ($pattern, $replace) = @$op;
        my $mutated = $body;
        next unless $mutated =~ s/$pattern/$replace/;
        my $kind = $code =~ /$ENV{CONTROL}/i ? "control" : "data";
        print join("\t", $., $kind, $text, "$head$mutated$comment"), "\n";
        last;
      }' "$source_path"
}

# ----------------------------------------------------------------------------
# Draw and append
# ----------------------------------------------------------------------------
taken=$(awk -F'\t' -v file="$unit_file" '$2 == file { print $3 }' "$TABLE")
last_id=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$TABLE")

drawn=$(candidates | shuf --random-source=<(yes "$unit") |
  awk -F'\t' -v taken="$taken" -v control="$want_control" -v data="$want_data" '
    BEGIN { n = split(taken, list, "\n"); for (i = 1; i <= n; i++) used[list[i]] = 1 }
    $1 in used { next }
    $2 == "control" && control > 0 { control--; print; next }
    $2 == "data" && data > 0 { data--; print; next }
    END { if (control > 0 || data > 0) exit 1 }')  || {
  echo "draw.sh: $unit_file has too few candidate lines" >&2
  exit 1
}

id=$last_id
while IFS=$'\t' read -r line kind old new; do
  id=$((id + 1))
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t-\n' "$id" "$unit_file" "$line" "$kind" "$old" "$new" "$test_id" >>"$TABLE"
  printf 'M%02d  %s:%s  %s\n' "$id" "$unit_file" "$line" "$kind"
done <<<"$drawn"
