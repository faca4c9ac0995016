#!/usr/bin/env bash
# Draw one-line RTL faults and append them to the mutant table
set -euo pipefail

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
repo=$(cd "$here/../.." && pwd)
units=${1:-$here/units.txt}
table=${2:-$here/mutants.tsv}
seed=${MUTANT_SEED:-corsham-mbist}
# With a base commit, only lines added or changed since it are drawn
base=${MUTANT_BASE:-}

# Endless byte stream fixed by its key, as shuf's random source. Every unit
# file is shuffled with its own key, so adding a unit never moves the lines
# drawn for another.
stream() {
  openssl enc -aes-256-ctr -md sha256 -pbkdf2 -iter 1000 -nosalt \
    -pass "pass:$seed:$1" < /dev/zero 2> /dev/null
}

# Candidate lines of one file: line, class, old text, then every mutated text
candidates() {
  perl -e '
    use strict;
    use warnings;

    my @lines = <>;
    my $source = join "", @lines;
    my $index = qr/(?:\s*\[[^\]]*\])*/;
    my $lhs = qr/(?:[A-Za-z_]\w*$index|\{[^{}]*\})/;
    my $term = qr/[~!]?(?:[A-Za-z_]\w*$index|\((?:[^()]|\([^()]*\))*\))/;
    my $control_name = qr/state|valid|ready|enable|_en\b|_en_|count|cnt|busy|done|start|abort|req|ack|grant|launch|pending|running|stall|fits|reject|ptr|lock|wait|phase|shift|capture|update|select|_sel\b|armed|flush|idle|full|empty|pop|push/;

    # A <= whose left side starts the statement is an assignment
    sub assigns { return $_[0] =~ /(?:^|[);:]|\bbegin|\belse)\s*$lhs\s*$/ }

    sub in_brackets {
      my $before = shift;
      return ($before =~ tr/[//) > ($before =~ tr/]//);
    }

    sub closing_paren {
      my ($text, $open) = @_;
      my $depth = 0;
      for my $at ($open .. length($text) - 1) {
        my $char = substr($text, $at, 1);
        $depth++ if $char eq "(";
        $depth-- if $char eq ")";
        return $at if $depth == 0;
      }
      return undef;
    }

    sub bumped {
      my ($width, $base, $digits) = @_;
      (my $clean = $digits) =~ s/_//g;
      return undef if $clean =~ /[xz?]/i;
      my $value = $base eq "h" ? hex($clean) : $base eq "b" ? oct("0b$clean") : $clean;
      my $top = $width < 63 ? (1 << $width) - 1 : ~0;
      $value = $value < $top ? $value + 1 : $value - 1;
      my $size = length $clean;
      return "${width}\x27h" . sprintf("%0*X", $size, $value) if $base eq "h";
      return "${width}\x27b" . sprintf("%0*b", $size, $value) if $base eq "b";
      return "${width}\x27d$value";
    }

    my $in_comment = 0;
    my $number = 0;
    for my $text (@lines) {
      $number++;
      chomp $text;
      if ($in_comment) {
        $in_comment = 0 if $text =~ m{\*/};
        next;
      }
      if ($text =~ m{/\*}) {
        $in_comment = 1 unless $text =~ m{/\*.*\*/};
        next;
      }
      next if $text =~ /["\t`\$#]/;

      (my $line = $text) =~ s/^\s+|\s+$//g;
      my ($code, $comment) = $line =~ m{^(.*?)(\s*//.*)?$};
      $comment //= "";
      next if $code eq "";
      next if $code =~ /^(?:module|endmodule|input|output|inout|parameter|localparam|integer|genvar|function|endfunction|task|endtask|for|always|initial)\b/;
      next if $code =~ /^(?:reg|wire)\b/ && $code !~ /=/;

      my @mutated;
      my $control = $code =~ /\b(?:if|case[zx]?)\b/;
      my $add = sub {
        my ($from, $to, $with) = @_;
        my $new = substr($code, 0, $from) . $with . substr($code, $to);
        push @mutated, $new if $new ne $code && !grep { $_ eq $new } @mutated;
      };
      my $each = sub {
        my ($pattern, $make, $compare) = @_;
        while ($code =~ /$pattern/g) {
          my ($from, $to, $match) = ($-[0], $+[0], $&);
          my $with = $make->($match, $from);
          next unless defined $with;
          $control = 1 if $compare;
          $add->($from, $to, $with);
        }
      };

      # Relations and logic
      $each->(qr/(?<![=!<>])==(?!=)/, sub { "!=" }, 1);
      $each->(qr/!=(?!=)/, sub { "==" }, 1);
      $each->(qr/&&/, sub { "||" });
      $each->(qr/\|\|/, sub { "&&" });
      $each->(qr/(?<![<>=!])<=/, sub { assigns(substr($code, 0, $_[1])) ? undef : "<" }, 1);
      $each->(qr/(?<!<)<(?![<=])/, sub { "<=" }, 1);
      $each->(qr/(?<![>=-])>(?![>=])/, sub { ">=" }, 1);
      $each->(qr/(?<!>)>=/, sub { ">" }, 1);

      # Arithmetic and inversion
      $each->(qr/(?<=\s)\+(?=\s+(?:\d+\x27[bdh]0*1|1)(?![\w\x27]))/, sub { "-" });
      $each->(qr/(?<=\s)-(?=\s+(?:\d+\x27[bdh]0*1|1)(?![\w\x27]))/, sub { "+" });
      $each->(qr/~(?![&|^])/, sub { "" });
      $each->(qr/!(?!=)/, sub { "" });
      $each->(qr/(?<![\w\x27])1\x27b1(?!\w)/, sub { "1\x27b0" });
      $each->(qr/(?<![\w\x27])1\x27b0(?!\w)/, sub { "1\x27b1" });

      # Inverted condition
      while ($code =~ /\bif\s*\(/g) {
        my $open = $+[0] - 1;
        my $close = closing_paren($code, $open);
        next unless defined $close;
        next if substr($code, $open + 1, $close - $open - 1) =~ /^\s*!\s*$term\s*$/;
        $add->($open, $close + 1, "(!" . substr($code, $open, $close - $open + 1) . ")");
      }

      # Dropped term
      $each->(qr/(?:^|\s+)\|\s+$term(?=\s*(?:[|)};,]|$))/, sub { "" });
      $each->(qr/\s+&\s+$term(?=\s*(?:[&|)};,]|$))/, sub { "" });

      # Constant off by one
      while ($code =~ /(?<![\w\x27])(\d+)\x27([bdh])([0-9a-fA-F_xXzZ?]+)(?!\w)/g) {
        my ($from, $to, $width, $base, $digits) = ($-[0], $+[0], $1, $2, $3);
        next if $width == 1 && $base eq "b";
        next if in_brackets(substr($code, 0, $from));
        my $with = bumped($width, $base, $digits);
        $add->($from, $to, $with) if defined $with;
      }
      # Parameter overrides of an instance change widths, not logic
      my $overrides = $code =~ /^\./;
      while (!$overrides && $code =~ /(?<![\w\x27.])(\d+)(?![\w\x27.])/g) {
        my ($from, $to, $value) = ($-[0], $+[0], $1);
        next if in_brackets(substr($code, 0, $from)) || substr($code, $to) =~ /^\s*\{/;
        $add->($from, $to, $value + 1);
      }

      # Next state read as the current one
      while ($code =~ /(?<![\w.])(\w+)_next\b/g) {
        my ($from, $to, $base) = ($-[0], $+[0], $1);
        my $after = substr($code, $to);
        next if $after =~ /^$index\s*=(?!=)/;
        next if $after =~ /^$index\s*<=/ && assigns(substr($code, 0, $to));
        next unless $source =~ /\b${base}_reg\b/;
        $add->($from, $to, "${base}_reg");
      }

      next unless @mutated;
      $control ||= grep { /$control_name/i } $code =~ /[A-Za-z_]\w*/g;
      print join("\t", $number, $control ? "control" : "data", $line,
        map { $_ . $comment } @mutated), "\n";
    }
  ' "$1"
}

[[ -f $units ]] || { echo "error: $units not found"; exit 1; }
if [[ -n $base ]] && ! git -C "$repo" rev-parse -q --verify "$base^{commit}" > /dev/null; then
  echo "error: $base is not a commit"
  exit 1
fi

# Ids and lines already taken. Rows count toward their unit's share, while a
# removed row only keeps its line from being drawn again.
declare -A taken
declare -A have
last_id=0
while IFS=$'\t' read -r id file line class _; do
  if [[ $id =~ ^#\ removed\  ]]; then
    read -r _ _ id file line _ <<< "$id"
  elif [[ $id == \#* || -z $id ]]; then
    continue
  else
    have[$file:$class]=$((${have[$file:$class]:-0} + 1))
  fi
  taken[$file:$line]=1
  number=$((10#${id#m}))
  if ((number > last_id)); then last_id=$number; fi
done < <(cat "$table" 2> /dev/null)

# Candidates of every unit with rows still to draw, in shuffled line order
declare -A line_class line_text line_mutants
units_file=() units_test=() units_left=() units_control=() units_data=()
total=0
control_total=0
while read -r file test share _; do
  [[ -z $file || $file == \#* ]] && continue
  [[ -f $repo/$file ]] || { echo "error: $file not found"; exit 1; }
  [[ $share =~ ^[0-9]+$ ]] || { echo "error: $file has no share"; exit 1; }
  total=$((total + share))
  control_total=$((control_total + ${have[$file:control]:-0}))
  left=$((share - ${have[$file:control]:-0} - ${have[$file:data]:-0}))
  ((left > 0)) || continue

  while IFS= read -r row; do
    IFS=$'\t' read -r -a fields <<< "$row"
    line_class[$file:${fields[0]}]=${fields[1]}
    line_text[$file:${fields[0]}]=${fields[2]}
    line_mutants[$file:${fields[0]}]=$row
  done < <(candidates "$repo/$file")

  declare -A order=([control]="" [data]="") changed=()
  if [[ -n $base ]]; then
    while read -r start length; do
      for ((line = start; line < start + length; line++)); do changed[$line]=1; done
    done < <(git -C "$repo" diff -U0 "$base" -- "$file" |
      awk '/^@@/ { split(substr($3, 2), new, ","); print new[1], 2 in new ? new[2] : 1 }')
  fi
  count=$(awk "END { print NR }" "$repo/$file")
  while read -r line; do
    [[ -n ${line_class[$file:$line]:-} && -z ${taken[$file:$line]:-} ]] || continue
    [[ -z $base || -n ${changed[$line]:-} ]] || continue
    order[${line_class[$file:$line]}]+="$line "
  done < <(seq 1 "$count" | shuf --random-source=<(stream "$file"))

  units_file+=("$file")
  units_test+=("$test")
  units_left+=("$left")
  units_control+=("${order[control]}")
  units_data+=("${order[data]}")
  unset order changed
done < "$units"

# Control rows per unit. Each unit first takes what brings the running total
# to half control, within what its lines allow, and any difference left at the
# end is spread over the units in order.
want=()
low=()
high=()
for index in "${!units_file[@]}"; do
  read -r -a control_lines <<< "${units_control[index]}"
  read -r -a data_lines <<< "${units_data[index]}"
  left=${units_left[index]}
  low[index]=$((left > ${#data_lines[@]} ? left - ${#data_lines[@]} : 0))
  high[index]=$((left < ${#control_lines[@]} ? left : ${#control_lines[@]}))
  if ((low[index] > high[index])); then
    echo "error: ${units_file[index]} has too few lines for its share"
    exit 1
  fi
done
drawn=$control_total
running=$((total - $(printf "%s\n" "${units_left[@]}" | awk '{ sum += $1 } END { print sum + 0 }')))
for index in "${!units_file[@]}"; do
  running=$((running + units_left[index]))
  target=$((running / 2 - drawn))
  if ((target < low[index])); then target=${low[index]}; fi
  if ((target > high[index])); then target=${high[index]}; fi
  want[index]=$target
  drawn=$((drawn + target))
done
for index in "${!units_file[@]}"; do
  while ((drawn < total / 2 && want[index] < high[index])); do
    want[index]=$((want[index] + 1))
    drawn=$((drawn + 1))
  done
  while ((drawn > total / 2 && want[index] > low[index])); do
    want[index]=$((want[index] - 1))
    drawn=$((drawn - 1))
  done
done
if ((drawn != total / 2)); then
  echo "error: $drawn of $total rows would be control, change the shares"
  exit 1
fi

# Rows, with each line's fault drawn from its own stream
rows=()
for index in "${!units_file[@]}"; do
  file=${units_file[index]}
  read -r -a control_lines <<< "${units_control[index]}"
  read -r -a data_lines <<< "${units_data[index]}"
  count=${want[index]}
  for line in "${control_lines[@]:0:count}" "${data_lines[@]:0:units_left[index]-count}"; do
    IFS=$'\t' read -r -a fields <<< "${line_mutants[$file:$line]}"
    choices=$((${#fields[@]} - 3))
    pick=$(shuf -i 1-"$choices" -n 1 --random-source=<(stream "$file:$line"))
    last_id=$((last_id + 1))
    rows+=("$(printf "m%02d\t%s\t%s\t%s\t%s\t%s\t%s" "$last_id" "$file" "$line" \
      "${line_class[$file:$line]}" "${line_text[$file:$line]}" "${fields[$((pick + 2))]}" \
      "${units_test[index]}")")
  done
done

if ((${#rows[@]} > 0)); then
  if [[ ! -f $table ]]; then
    {
      echo "# Deliberate test bugs. Each row is a one-line RTL fault that dv/mutants/run.py"
      echo "# applies to a copy of rtl/ under build/mutants, never to rtl/ itself."
      echo "# Rows are appended by dv/mutants/draw.sh and are never rewritten. A row that"
      echo "# does not build or whose line is gone is replaced by a line"
      echo "# \"# removed <id> <file> <line> <reason>\", so its line is not drawn again."
      printf "# id\tfile\tline\tclass\told\tnew\ttest\n"
    } > "$table"
  fi
  printf "%s\n" "${rows[@]}" >> "$table"
fi
echo "added ${#rows[@]} rows to $table, $drawn of $total control"
