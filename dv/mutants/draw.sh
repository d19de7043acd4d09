#!/usr/bin/env bash
# Draw one-line faults for units whose tests pass
# Usage, from the repository root: dv/mutants/draw.sh UNIT...
set -euo pipefail

dir=dv/mutants
table=$dir/mutants.tsv
units=$dir/units.tsv
source=$dir/random-source.txt
work=${MUTANT_DIR:-build/mutants}
mkdir -p "$work"

[ -f "$table" ] || printf '# id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\tstatus\tnote\n' > "$table"

# List every mutable line: file, line, class, operator, old text, new text. The operator is picked
# from the fixed list by the line number.
candidates() {
  perl -e '
    my %next;
    for my $f (glob("rtl/*.sv rtl/*/*.sv")) {
      open(my $h, "<", $f) or next;
      my @group;
      while (<$h>) {
        if (/^\s*([A-Z][A-Z0-9]*)_([A-Z0-9_]+)\s*=\s*\d+\x27[dbh]/) { push @group, "$1_$2"; }
        elsif (@group) { $next{$group[$_]} = $group[($_ + 1) % @group] for 0 .. $#group; @group = (); }
      }
    }
    for my $f (@ARGV) {
      open(my $h, "<", $f) or die "$f: $!";
      my $n = 0;
      while (my $line = <$h>) {
        $n++;
        chomp $line;
        (my $text = $line) =~ s/^\s+|\s+$//g;
        $text =~ s/\s*\/\/.*$//;
        next if $text eq "" || $text =~ /^(\/\/|\/\*|\*)/;
        next if $text =~ /\b(assert|assume|cover|localparam|parameter|typedef|import|module|input|output|inout|function|task|genvar|initial|for|case|unique|priority)\b|\$/;
        next if $text =~ /,$/ || ($text !~ /;$/ && $text !~ /^(end\s+)?(else\s+)?if\s*\(/);
        my $control = $text =~ /^(end\s+)?(else\s+)?if\s*\(|&&|\|\||[=!]=|\?/ ||
                      $text =~ /^\s*\w*(valid|ready|enable|state|phase|busy|kill|grant|req|_en)\w*(\[[^\]]*\])*\s*(<=|=)/i;
        my ($lhs, $op, $rhs) = $text =~ /^([\w.\[\]:+\s-]+?)\s*(<=|=)\s*(.+);$/;
        $control = 1 if defined $rhs && $rhs =~ /^[A-Z][A-Z0-9]*_[A-Z0-9_]+$/;
        my @ops;
        if ($control) {
          push @ops, ["invert_condition", sub { $_[0] =~ s/^((?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?$/$1(!($2))$3/ }];
          push @ops, ["swap_and_or", sub { $_[0] =~ s/&&/||/ || $_[0] =~ s/\|\|/&&/ }];
          push @ops, ["flip_compare", sub { $_[0] =~ s/ == / != / || $_[0] =~ s/ != / == / }];
          push @ops, ["drop_enable_term", sub { $_[0] =~ s/\s*&&\s*!?[\w.]+(\[[^\]]*\])*(?=\s*[)&|;])// }];
          push @ops, ["wrong_state", sub { $_[0] =~ s/\b([A-Z][A-Z0-9]*_[A-Z0-9_]+)(?=;$)/exists $next{$1} ? $next{$1} : $1/e }];
        } else {
          push @ops, ["off_by_one", sub { $_[0] =~ s/(=.*?\d+\x27d)(\d+)/$1 . ($2 + 1)/e || $_[0] =~ s/(=[^\[]*?[\s(])(\d+)(?=[\s);])/$1 . ($2 + 1)/e }];
          push @ops, ["swap_bitwise", sub { $_[0] =~ s/ & / | / || $_[0] =~ s/ \| / & / || $_[0] =~ s/ \^ / & / }];
          push @ops, ["swap_add_sub", sub { $_[0] =~ s/ \+ / - / || $_[0] =~ s/ - / + / }];
        }
        # An enum field takes no bare constant, so it gets the wrong state instead of a stuck-at
        if (defined $rhs && $rhs !~ /^[A-Z][A-Z0-9]*_[A-Z0-9_]+$/) {
          my $stuck = ($n % 2) ? "\x271" : "\x270";
          $stuck = ($stuck eq "\x270") ? "\x271" : "\x270" if $rhs eq $stuck;
          push @ops, ["stuck_at_" . substr($stuck, 1), sub { $_[0] =~ s/(<=|=)\s*.+;$/$1 $stuck;/ }];
        }
        my @usable;
        for my $o (@ops) { my $new = $text; push @usable, [$o->[0], $new] if $o->[1]->($new) && $new ne $text; }
        next unless @usable;
        my $pick = $usable[$n % @usable];
        printf "%s\t%d\t%s\t%s\t%s\t%s\n", $f, $n, $control ? "control" : "data", $pick->[0], $text, $pick->[1];
      }
    }' "$@"
}

for unit in "$@"; do
  row=$(awk -F'\t' -v u="$unit" '$1 == u' "$units")
  [ -n "$row" ] || { echo "draw: unknown unit $unit"; exit 1; }
  IFS=$'\t' read -r _ n_control n_data test files <<< "$row"
  [ "$test" != - ] || { echo "draw: $unit has no test yet"; exit 1; }

  # Check that the unit exists and passes its test
  read -r -a paths <<< "$(echo $files)"
  for f in "${paths[@]}"; do [ -f "$f" ] || { echo "draw: $unit: $f is missing"; exit 1; }; done
  echo "draw: $unit: running $test before drawing"
  KNOWN_LIST=/dev/null make -s test-one TEST="$test" || { echo "draw: $unit: $test does not pass"; exit 1; }

  # Top up each class to the unit's share. Lines already in the table (by their text, since lines
  # move) are skipped and no row is removed, so a later draw only adds rows.
  candidates "${paths[@]}" > "$work/candidates-$unit.tsv"
  for class in control data; do
    share=$n_control
    [ $class = data ] && share=$n_data
    have=$(awk -F'\t' -v u="$unit" -v c=$class '$2 == u && $5 == c && $10 !~ /^(no-build|line-gone)$/' "$table" | wc -l)
    count=$((share - have))
    [ "$count" -gt 0 ] || continue
    awk -F'\t' -v c=$class 'NR == FNR { if (!/^#/) drawn[$3 ":" $7] = 1; next }
      $3 == c && !(($1 ":" $5) in drawn)' "$table" "$work/candidates-$unit.tsv" > "$work/pool-$unit-$class.tsv"
    found=$(wc -l < "$work/pool-$unit-$class.tsv")
    echo "draw: $unit: $count of $found $class lines"
    [ "$found" -ge "$count" ] || { echo "draw: $unit: too few $class lines"; exit 1; }
    shuf --random-source="$source" "$work/pool-$unit-$class.tsv" > "$work/order-$unit-$class.tsv"
    head -n "$count" "$work/order-$unit-$class.tsv" |
      while IFS=$'\t' read -r file line cls operator old new; do
        last=$(awk -F'\t' '!/^#/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
        id=$(printf 'm%02d' $((last + 1)))
        printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\tdrawn\t\n' \
          "$id" "$unit" "$file" "$line" "$cls" "$operator" "$old" "$new" "$test" >> "$table"
        echo "draw: $id $unit $file:$line $operator"
      done
  done
done
