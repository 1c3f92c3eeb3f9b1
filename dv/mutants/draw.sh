#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."

count=30
seed=7
while [ $# -gt 0 ]; do
  case $1 in
    -n) count=$2; shift 2 ;;
    -s) seed=$2; shift 2 ;;
    *) echo "usage: $0 [-n COUNT] [-s SEED]" >&2; exit 2 ;;
  esac
done

table=dv/mutants/table.tsv
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

if [ ! -f "$table" ]; then
  {
    echo "# Deliberate test bugs. Each row is applied to a copy of rtl/ under obj/mutants, never to the design."
    printf 'id\tfile\tline\told\tnew\tclass\ttest\twaiver\torigin\n'
  } > "$table"
fi

# CANDIDATE LINES
# Every logic line of rtl/core with at least one operator that applies and a text found once in its file.
perl - "$table" rtl/core/*.sv > "$work/candidates" <<'PERL'
use strict;
use warnings;

my ($table, @files) = @ARGV;

# rows already drawn, by file and old text
my %taken;
open(my $tf, '<', $table) or die "draw.sh: cannot read $table\n";
while (<$tf>) {
  chomp;
  next if /^#/ || /^id\t/;
  my @f = split /\t/;
  $taken{"$f[1]\t$f[3]"} = 1 if @f > 4;
}
close($tf);

my $declaration = qr/^(logic|wire|reg|bit|byte|int|integer|genvar|localparam|parameter|typedef|import|package|endpackage|module|endmodule|function|endfunction|task|endtask|input|output|inout|interface|modport|[a-z]\w*_(t|e))\b/;
my $control_name = qr/(valid|ready|credit|credits|free|left|once|legal|forward|drop|applied|busy|load|take|fire|pop|push|send|gnt|req|open|active|seen|pending|full|empty|count|write|hit|match|clear_\w+|is_\w+)$/;
my $data_name = qr/(^|_)(data|rdata|wdata|strb|strobe|byte_en|ecc|syndrome|parity|check|poison|addr|line|tag|word|payload|mask|merge|code|bits|set|upper|offset|uqid|id)(_|$)/;

# OPERATORS
# The list and its order are fixed, so a checksum of the place picks the same one every time.
sub operators {
  my ($text) = @_;
  my @hits;
  my $try = sub {
    my ($name, $from, $to) = @_;
    my $new = $text;
    if ($new =~ s/$from/$to->()/e) {
      push @hits, [$name, $new] if $new ne $text;
    }
  };
  $try->('eq-ne', qr/==/, sub { '!=' });
  $try->('ne-eq', qr/!=/, sub { '==' });
  $try->('and-or', qr/&&/, sub { '||' });
  $try->('or-and', qr/\|\|/, sub { '&&' });
  $try->('inc-dec', qr/\+ 1/, sub { '- 1' });
  $try->('dec-inc', qr/- 1/, sub { '+ 1' });
  $try->('drop-bitnot', qr/~(?=[\w(])/, sub { '' });
  $try->('drop-lognot', qr/!(?=[\w(])/, sub { '' });
  $try->('one-zero', qr/1'b1/, sub { "1'b0" });
  $try->('zero-one', qr/1'b0/, sub { "1'b1" });
  $try->('lt-le', qr/(?<=[\w)\]] )<(?= [\w(])/, sub { '<=' });
  $try->('gt-ge', qr/(?<=[\w)\]] )>(?= [\w(])/, sub { '>=' });
  # swap the arms of the only ?: of a line when both arms are simple
  if ($text =~ /^([^?]*\?\s*)([\w.'\[\]]+|'0|'1)(\s*:\s*)([\w.'\[\]]+|'0|'1)(\s*[;,)].*)$/
      && ($text =~ tr/?//) == 1 && $2 ne $4) {
    push @hits, ['swap-arms', "$1$4$3$2$5"];
  }
  # drop the right-hand term of the first binary | or &
  $try->('drop-or-term', qr/ \| [\w.]+(\[[^\]\s]*\])?(?=[\s;),])/, sub { '' });
  $try->('drop-and-term', qr/ & [\w.~!]+(\[[^\]\s]*\])?(?=[\s;),])/, sub { '' });
  return @hits;
}

foreach my $path (@files) {
  open(my $fh, '<', $path) or die "draw.sh: cannot read $path\n";
  my @lines = <$fh>;
  close($fh);
  chomp @lines;
  my %seen;
  foreach my $l (@lines) {
    my $t = $l;
    $t =~ s/^\s+|\s+$//g;
    $seen{$t}++;
  }
  my $file_text = join("\n", @lines);

  my $in_header = 0;
  my $in_type = 0;
  my $in_comment = 0;
  for (my $i = 0; $i < @lines; $i++) {
    my $raw = $lines[$i];
    my $code = $raw;
    if ($in_comment) {
      next unless $code =~ s/^.*?\*\///;
      $in_comment = 0;
    }
    $code =~ s/\/\*.*?\*\///g;
    if ($code =~ s/\/\*.*$//) {
      $in_comment = 1;
    }
    $code =~ s/\/\/.*$//;
    $code =~ s/^\s+|\s+$//g;
    next if $code eq '';

    # module header with its parameter and port lists
    if ($code =~ /^module\b/) {
      $in_header = 1;
    }
    if ($in_header) {
      $in_header = 0 if $code =~ /^\);/;
      next;
    }

    # struct, union and enum bodies
    if ($code =~ /^typedef\b/ && $code !~ /;\s*$/) {
      $in_type = 1;
      next;
    }
    if ($in_type) {
      $in_type = 0 if $code =~ /^}/;
      next;
    }

    next if $code =~ $declaration;
    next if $code =~ /\bbegin\s*:\s*g_/;
    next if $code =~ /^(begin|end|endcase|endgenerate|generate|default:\s*;|else|end else begin)\b\s*$/;

    # only whole lines without a trailing comment, found once in the file
    my $text = $raw;
    $text =~ s/^\s+|\s+$//g;
    next if $text ne $code;
    next if $seen{$text} != 1;
    my $occurrences = () = $file_text =~ /\Q$text\E/g;
    next if $occurrences != 1;
    next if $taken{"$path\t$text"};

    my @hits = operators($text);
    next unless @hits;

    # operator picked from the fixed list by a checksum of the place, so a draw repeats
    my $sum = 0;
    $sum = ($sum * 31 + ord($_)) % 1000003 for split //, "$path:$text";
    my ($name, $new) = @{$hits[$sum % @hits]};

    # a line is control unless what it drives is data, an address, a strobe or check bits
    my $class = 'control';
    if ($text !~ /^(if|else|unique|case|for)\b/) {
      my $lhs = $text;
      my $statement = ($text =~ /^(assign\s+)?[\w.]+(\[[^\]]*\])*\s*(<=|=)|^\.\w+\s*\(/);
      $lhs =~ s/^(assign|\.)\s*//;
      $lhs =~ s/\s*(\(|<=|=).*$//;
      $lhs =~ s/\[.*$//;
      $lhs =~ s/^.*\.//;
      $lhs =~ s/_(next|q|d)$//;
      $class = 'data' if $statement && ($lhs =~ $data_name && $lhs !~ $control_name) || $path =~ /secded/;
    }
    printf "%s\t%d\t%s\t%s\t%s\t%s\n", $path, $i + 1, $text, $new, $class, $name;
  }
}
PERL

# DRAW
# shuf orders every candidate with a fixed random source, then the first half control and half data are kept.
shuf --random-source=<(yes "$seed") "$work/candidates" > "$work/shuffled"

perl - "$table" "$work/shuffled" "$count" <<'PERL'
use strict;
use warnings;

my ($table, $shuffled, $count) = @ARGV;

# tests by unit
my %test_of = (
  'iny_axi_burst'       => 'rd_hit_miss_1',
  'iny_axi_burst_lines' => 'rd_hit_miss_1',
  'iny_axi_in'          => 'rw_many_sets_1',
  'iny_axi_in_lanes'    => 'rw_many_sets_1',
  'iny_axi_in_rd'       => 'rd_hit_miss_1',
  'iny_axi_in_wr'       => 'own_write_1',
  'iny_ord'             => 'rd_hit_miss_1',
  'iny_data'            => 'rw_many_sets_1',
  'iny_data_bank'       => 'rw_many_sets_1',
  'iny_secded_enc'      => 'rw_many_sets_1',
  'iny_secded_dec'      => 'rw_many_sets_1',
  'iny_snp'             => 'snoop_cached_1',
  'iny_wb'              => 'rw_many_sets_3',
  'iny_wb_issue'        => 'rw_many_sets_3',
  'iny_mshr'            => 'rw_many_sets_2',
  'iny_mshr_bank'       => 'rw_many_sets_2',
  'iny_mshr_pick'       => 'rw_many_sets_2',
  'iny_mshr_req'        => 'rw_many_sets_2',
  'iny_mshr_fill'       => 'rw_many_sets_2',
  'iny_h2d_in'          => 'rw_many_sets_2',
  'iny_d2h_arb'         => 'rw_many_sets_2',
  'iny_maint'           => 'rw_many_sets_1',
  'iny_maint_flush'     => 'rw_many_sets_1',
  'iny_maint_log'       => 'rw_many_sets_1',
  'iny_clflush'         => 'rw_many_sets_1',
);

my $last = 0;
open(my $tf, '<', $table) or die;
while (<$tf>) {
  $last = $1 if /^m(\d+)\t/ && $1 > $last;
}
close($tf);

my $want_control = int(($count + 1) / 2);
my $want_data = $count - $want_control;
my @rows;
open(my $sf, '<', $shuffled) or die;
while (<$sf>) {
  chomp;
  my ($path, $line, $old, $new, $class, $op) = split /\t/;
  if ($class eq 'control') {
    next unless $want_control > 0;
    $want_control--;
  } else {
    next unless $want_data > 0;
    $want_data--;
  }
  (my $unit = $path) =~ s/^.*\/|\.sv$//g;
  my $test = $test_of{$unit} // 'rw_many_sets_2';
  $last++;
  push @rows, sprintf("m%02d\t%s\t%d\t%s\t%s\t%s\t%s\t\tdrawn %s", $last, $path, $line, $old, $new, $class, $test, $op);
  last if $want_control == 0 && $want_data == 0;
}
close($sf);

die "draw.sh: only " . scalar(@rows) . " lines left to draw\n" if $want_control + $want_data > 0;
open(my $out, '>>', $table) or die;
print $out "$_\n" for @rows;
close($out);
printf "draw.sh: %d rows added to %s\n", scalar(@rows), $table;
PERL
