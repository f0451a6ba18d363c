#!/usr/bin/env bash
# Mutant draw
# Usage: draw.sh [--add]
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
operators=dv/mutants/operators.txt
coverage=${MUTANT_COVERAGE:-build/coverage}
tests=dv/tests/tests.txt
per_class=15

mode=new
case "${1:-}" in
  "") ;;
  --add) mode=add ;;
  *) echo "draw: unknown option $1"; exit 2 ;;
esac

for tool in shuf perl git; do
  command -v "$tool" >/dev/null || { echo "draw: missing tool $tool"; exit 1; }
done
if [[ $mode == new && -e $table ]]; then
  echo "draw: $table exists; a new draw would replace rows that have run, use --add"
  exit 1
fi
if [[ $mode == add && ! -e $table ]]; then
  echo "draw: no $table to add to"
  exit 1
fi

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# List the candidate lines of every unit
units=(rtl/akg_front*.v rtl/akg_tagpipe*.v rtl/akg_repl*.v rtl/akg_mshr*.v rtl/akg_wbuf*.v
  rtl/akg_data*.v rtl/akg_regs*.v)
perl -ne '
  BEGIN { $control = qr/valid|ready|fire|state|busy|done|init|cnt|count|ptr|head|tail|full|empty|
    hazard|stall|hold|grant|arb|pend|kill|replay|park|retry|credit|lock|_en\b|_we\b|enable|
    commit|alloc|free|idle|wait|block|conflict|seq|age|issue|req|ack|phase|turn|prio|order|push|pop|throttle|emit|open|go\b|cancel/x; }
  chomp;
  $file = $ARGV;
  $number = ++$lines{$file};
  ($unit) = $file =~ m{rtl/akg_([a-z]+)};
  $code = $_;
  $code =~ s{//.*}{};
  $in_function = 1 if $code =~ /^\s*function\b/;
  if ($code =~ /^\s*endfunction\b/) { $in_function = 0; next; }
  next if $code =~ /^\s*$/;
  next if $code =~ /^\s*(module|input|output|inout|parameter|localparam|genvar|integer|function|
    task|generate|endgenerate|initial|always|for|`)\b/x;
  next if $code =~ /^\s*\.\w+\s*\(/;
  next unless $code =~ /[^=!<>]=[^=]|<=|\bif\s*\(|\bcase\s*\(|\?/;

  # Leave out the reset test, whose fault holds the whole block in reset
  next if $code =~ /^\s*(?:end\s+)?(?:else\s+)?if\s*\(\s*!\s*rst_n\s*\)\s*(?:begin)?\s*$/;

  # Sort by the name the line drives, or by the condition it tests
  if ($code =~ /\b(?:if|case)\s*\((.*)/) { $name = $1; }
  elsif ($code =~ /^\s*(?:assign\s+|wire\s+(?:signed\s+)?(?:\[[^\]]*\]\s*)?)?(?:else\s+)?(\w+)\s*(?:\[[^\]]*\]\s*)*(?:<=|=)/) {
    $name = $1;
  } else { $name = $code; }
  $class = $name =~ $control ? "control" : "data";
  $class = "data" if $in_function;
  print join("\t", $unit, $file, $number, $class, $_), "\n";
' "${units[@]}" >"$work/candidates"

# Keep out the lines that the table already holds
if [[ $mode == add ]]; then
  awk -F'\t' '!/^#/ && $1 != "id" { print $3 "\t" $5 }' "$table" >"$work/taken"
  awk -F'\t' 'NR == FNR { taken[$1 "\t" $2] = 1; next } !(($2 "\t" $5) in taken)' \
    "$work/taken" "$work/candidates" >"$work/free"
  mv "$work/free" "$work/candidates"
fi
echo "draw: $(wc -l <"$work/candidates") candidate lines in ${#units[@]} files"

# Draw the lines once
shuf "$work/candidates" >"$work/drawn"

# Count the rows each class still needs
need_control=$per_class
need_data=$per_class
next_id=1
if [[ $mode == add ]]; then
  have_control=$(awk -F'\t' '!/^#/ && $1 != "id" && $7 == "control"' "$table" | wc -l)
  have_data=$(awk -F'\t' '!/^#/ && $1 != "id" && $7 == "data"' "$table" | wc -l)
  need_control=$((per_class - have_control))
  need_data=$((per_class - have_data))
  last=$(awk -F'\t' '!/^#/ && $1 != "id" { sub(/^m/, "", $1); if ($1 + 0 > n) n = $1 + 0 } END { print n + 0 }' "$table")
  next_id=$((last + 1))
fi
((need_control < 0)) && need_control=0
((need_data < 0)) && need_data=0
echo "draw: $need_control control and $need_data data rows to draw"

# Write a new table with its header
if [[ $mode == new ]]; then
  {
    printf '# Deliberate test bugs. Every row plants one fault in a copy of the tree under build/mutants, never in rtl/.\n'
    printf 'id\tunit\tfile\tline\told\tnew\tclass\ttest\n'
  } >"$table"
fi

# Pick the test of a line from coverage, where a run has left it
pick_test() {
  perl -e '
    my ($unit, $file, $line, $dir, $list) = @ARGV;
    my %bench = (front => "front", tagpipe => "tagpipe", repl => "repl", regs => "regs",
      mshr => "miss", wbuf => "miss", data => "data");
    my $own = "unit $bench{$unit} large 1";
    sub hits {
      my ($dat) = @_;
      my ($points, $hit) = (0, 0);
      open(my $fh, "<", $dat) or return (0, 0);
      while (<$fh>) {
        next unless /\x01f\x02\Q$file\E\x01/;
        my ($span) = /\x01S\x02([\d,-]+)/;
        ($span) = /\x01l\x02(\d+)/ unless defined $span;
        my $inside = 0;
        for my $part (split /,/, $span) {
          my ($lo, $hi) = split /-/, $part;
          $hi = $lo unless defined $hi;
          $inside = 1 if $line >= $lo && $line <= $hi;
        }
        next unless $inside;
        $points++;
        $hit++ if /\s(\d+)\s*$/ && $1 > 0;
      }
      return ($points, $hit);
    }
    my ($points, $hit) = hits("$dir/unit.dat");
    if (!$points || $hit) { print "$own\n"; exit; }
    open(my $fh, "<", $list) or do { print "$own\n"; exit; };
    while (<$fh>) {
      next if /^\s*(#|$)/;
      my @f = split;
      next if @f > 3 || $f[1] ne "large";
      my (undef, $top_hit) = hits("$dir/data/top_$f[0]_$f[1]_$f[2].dat");
      if ($top_hit) { print "$f[0] $f[1] $f[2]\n"; exit; }
    }
    print "$own\n";
  ' "$@" "$coverage" "$tests"
}
[[ -f $coverage/unit.dat ]] || echo "draw: no unit coverage in $coverage, every row gets its unit testbench"

# Give each drawn line the first operator that applies, in a shuffled order
grep -v '^#' "$operators" | grep -v '^\s*$' >"$work/operators"
while IFS=$'\t' read -r unit file line class text; do
  ((need_control + need_data == 0)) && break
  [[ $class == control && $need_control -eq 0 ]] && continue
  [[ $class == data && $need_data -eq 0 ]] && continue

  new=$(shuf "$work/operators" | LINE=$text perl -e '
    my $line = $ENV{LINE};
    my ($code, $comment) = $line =~ m{^(.*?)(\s*//.*)?$};
    $comment //= "";
    while (my $op = <STDIN>) {
      chomp $op;
      my ($name, $subst) = split /\t/, $op;
      local $_ = $code;
      eval $subst;
      die "operator $name: $@" if $@;
      if ($_ ne $code) { print "$name\t$_$comment\n"; exit 0; }
    }
    exit 1;
  ') || continue
  operator=${new%%$'\t'*}
  new=${new#*$'\t'}

  test=$(pick_test "$unit" "$file" "$line")
  id=$(printf 'm%02d' "$next_id")
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$text" "$new" "$class" "$test" >>"$table"
  echo "draw: $id $file:$line $class $operator, test $test"
  next_id=$((next_id + 1))
  if [[ $class == control ]]; then need_control=$((need_control - 1)); else need_data=$((need_data - 1)); fi
done <"$work/drawn"

if ((need_control + need_data > 0)); then
  echo "draw: ran out of lines with $need_control control and $need_data data rows missing"
  exit 1
fi
echo "draw: $table has $(awk -F'\t' '!/^#/ && $1 != "id"' "$table" | wc -l) rows"
