#!/bin/bash
# usage: draw.sh [-s SEED] [-c CONTROL] [-d DATAPATH] [-f FILES] [-r REV] [TABLE]
#
# Draws one-line faults on the RTL of the units and appends them to TABLE
# (default dv/mutants/mutants.tsv). Rows already in the table are kept as they
# are, and a line already in the table is not drawn again.
#
# Candidate lines are the code lines of rtl/ewh_*.sv without ewh_pkg.sv and
# ewh_l1d.sv, or those of them whose path matches the extended regular
# expression FILES, and with REV only the lines that changed since that revision. Blank lines, comments, declarations (ports, parameters, types,
# signals), loop headers, elaboration checks and everything from
# `ifndef SYNTHESIS to the end of the module are left out, and so is a line
# that no operator below applies to.
#
# A line is control when one of the words of its identifiers (split at
# underscores) is in CONTROL_WORDS, and datapath otherwise. Each class is
# shuffled by shuf with a random source made from SEED (an AES-CTR key stream),
# so the same seed and RTL always draw the same lines.
#
# The fault is the first operator of this list that applies, on its first
# match in the line: == to !=, != to ==, && to ||, || to &&, 1'b1 to 1'b0,
# 1'b0 to 1'b1, < to <=, > to >=, & to |, | to &, dropping a !, dropping a ~,
# + to -, - to +, '1 to '0, '0 to '1.
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
seed="emiwarden-htm mutants"
control=15
datapath=15
files='.'
revision=''

while getopts "s:c:d:f:r:" option; do
  case $option in
    s) seed=$OPTARG ;;
    c) control=$OPTARG ;;
    d) datapath=$OPTARG ;;
    f) files=$OPTARG ;;
    r) revision=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
table=${1:-$here/mutants.tsv}

export CONTROL_WORDS="valid ready state states grant granted abort aborted aborting commit \
committed hit hits miss fire req request ack busy stall replay pending full empty release \
active draining running kill dead retry refuse allowed claim reserve reserved lookup \
precedence cancel begin done select sel enable en match win wins lost owned conflict locked"

random_source() {
  openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt -pbkdf2 < /dev/zero 2> /dev/null
}

# candidates as file, line, class, old text, new text
candidates() {
  cd "$root"
  ls rtl/ewh_*.sv | grep -v -e '^rtl/ewh_pkg\.sv$' -e '^rtl/ewh_l1d\.sv$' | grep -E -e "$files" | sort |
    xargs perl -e '
    my %control = map { $_ => 1 } split " ", $ENV{CONTROL_WORDS};
    my @operators = (
      [qr/==/, "!="], [qr/!=/, "=="], [qr/&&/, "||"], [qr/\|\|/, "&&"],
      [qr/1\x27b1/, "1\x27b0"], [qr/1\x27b0/, "1\x27b1"],
      [qr/(?<![<])<(?![<=])/, "<="], [qr/(?<![>\-=])>(?![>=])/, ">="],
      [qr/(?<![&])&(?![&=])/, "|"], [qr/(?<![|])\|(?![|=\->])/, "&"],
      [qr/!(?!=)/, ""], [qr/~/, ""],
      [qr/(?<![+])\+(?![+:=]|\s*1\s*:)/, "-"], [qr/(?<![\-\[])-(?![\-:>=]|\s*1\s*:)/, "+"],
      [qr/\x271\b/, "\x270"], [qr/\x270\b/, "\x271"]);
    my ($skip, $block) = (0, 0);

    while (my $code = <>) {
      chomp $code;

      # comments
      if ($block) {
        $block = 0 if $code =~ s/.*?\*\///;
        next if $block;
      }
      $code =~ s/\/\*.*?\*\///g;
      $block = 1 if $code =~ s/\/\*.*//;
      $code =~ s/\/\/.*//;

      # assertion block to the end of the module
      $skip = 1 if $code =~ /^\s*`ifndef\s+SYNTHESIS\b/;
      if ($code =~ /^\s*endmodule\b/) {
        $skip = 0;
        next;
      }
      next if $skip;

      # blank lines, directives, declarations, loop headers, elaboration checks
      $code =~ s/^\s+|\s+$//g;
      next if $code eq "" || $code =~ /^`/;
      next if $code =~ /^(logic|wire|reg|bit|byte|int|integer|typedef|localparam|parameter|input|output|inout|module|import|package|function|endfunction|task|endtask|genvar|struct|enum|for)\b/;
      next if $code =~ /^[A-Za-z_][\w:]*(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*(\s*,\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*)*\s*;$/;
      next if $code =~ /\$(error|fatal|warning|info|display)\b/ || $code =~ /begin\s*:\s*g_\w*check\b/;

      # first operator that applies
      my $new;
      for my $operator (@operators) {
        my ($pattern, $replacement) = @$operator;
        if ($code =~ $pattern) {
          ($new = $code) =~ s/$pattern/$replacement/;
          last;
        }
      }
      next unless defined $new;

      my $class = "datapath";
      for my $word (map { split /_/ } ($code =~ /[A-Za-z_]\w*/g)) {
        if ($control{lc $word}) {
          $class = "control";
          last;
        }
      }
      print join("\t", $ARGV, $., $class, $code, $new), "\n";
    } continue {
      if (eof) {
        close ARGV;
        ($skip, $block) = (0, 0);
      }
    }'
}

# file and line of every line added or changed since REV
changed_lines() {
  cd "$root"
  git diff -U0 "$revision" -- rtl | awk '
    /^\+\+\+ b\// { file = substr($0, 7) }
    /^@@/ {
      split($3, added, ",")
      start = substr(added[1], 2)
      count = (added[2] == "") ? 1 : added[2]
      for (line = start; line < start + count; line++) print file "\t" line
    }'
}

# the unit test whose Makefile names the file, the one named after the file first
test_of() {
  local file=$1 unit name
  name=$(basename "$file" .sv)
  name=${name#ewh_}
  if [ -f "$root/dv/unit/$name/Makefile" ] && grep -q "$(basename "$file")" "$root/dv/unit/$name/Makefile"; then
    echo "dv/unit/$name"
    return
  fi
  for unit in $(ls -d "$root"/dv/unit/*/ 2> /dev/null | sort); do
    if [ -f "$unit/Makefile" ] && grep -q "$(basename "$file")" "$unit/Makefile"; then
      echo "dv/unit/$(basename "$unit")"
      return
    fi
  done
  echo "dv"
}

if [ ! -f "$table" ]; then
  {
    echo "# Deliberate test bugs: each row is a one-line fault that run.sh applies to a copy of the"
    echo "# RTL, and the named test must fail on it. Rows are only ever added by draw.sh."
    printf 'id\tfile\tline\tclass\told\tnew\ttest\n'
  } > "$table"
fi

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
candidates > "$work/all"
if [ -n "$revision" ]; then
  changed_lines > "$work/changed"
  awk -F '\t' 'FILENAME == ARGV[1] { keep[$1 "\t" $2] = 1; next } ($1 "\t" $2) in keep' \
    "$work/changed" "$work/all" > "$work/kept"
  mv "$work/kept" "$work/all"
fi
grep -v '^#' "$table" | tail -n +2 | cut -f 2,3 > "$work/taken" || true
last=$(grep -v '^#' "$table" | tail -n +2 | cut -f 1 | sed 's/^M//' | sort -n | tail -n 1)
next=$((10#${last:-0} + 1))

scope=""
[ "$files" = . ] || scope=", files '$files'"
[ -z "$revision" ] || scope="$scope, lines changed since $revision"
echo "# draw: seed '$seed', $control control, $datapath datapath$scope" >> "$table"
for class in control datapath; do
  count=$control
  [ $class = datapath ] && count=$datapath
  awk -F '\t' -v class=$class '$3 == class' "$work/all" > "$work/pool"
  shuf --random-source=<(random_source) "$work/pool" > "$work/shuffled"
  awk -F '\t' 'FILENAME != "-" { taken[$1 "\t" $2] = 1; next } !(($1 "\t" $2) in taken)' \
    "$work/taken" - < "$work/shuffled" > "$work/fresh"
  head -n "$count" "$work/fresh" > "$work/$class"
  if [ "$(wc -l < "$work/$class")" -lt "$count" ]; then
    echo "draw.sh: only $(wc -l < "$work/$class") $class lines left" >&2
  fi
  while IFS=$'\t' read -r file line kind old new; do
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$file" "$line" "$kind" "$old" "$new" \
      "$(test_of "$file")" >> "$table"
    next=$((next + 1))
  done < "$work/$class"
done

echo "$(grep -v '^#' "$table" | tail -n +2 | wc -l) rows in $table"
