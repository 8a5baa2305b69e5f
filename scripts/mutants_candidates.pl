#!/usr/bin/env perl
# Mutant candidates of RTL files
use strict;
use warnings;

my @operators = qw(invert swap offbyone drop stuck);
my $control_name = qr/(valid|enable|_en$|state|sel|grant|ready|stall|kill|flush|take|stop|pending|choice|winner|pick|fire|allow|accept|go$|done)/;
my $balanced = qr/(\((?:[^()]++|(?-1))*+\))/;
my %swap = ('&&' => '||', '||' => '&&', '==' => '!=', '!=' => '==', '<' => '<=', '<=' => '<',
            '>' => '>=', '>=' => '>', '+' => '-', '-' => '+', '&' => '|', '|' => '&', '^' => '&');

# Apply one operator to the right-hand side or condition from START, or give undef
sub mutate {
  my ($op, $text, $start) = @_;
  my ($head, $rhs) = (substr($text, 0, $start), substr($text, $start));
  my $is_if = $text =~ /^(?:end else )?if \(/;
  my ($if, $cond, $tail) = $text =~ /^((?:end else )?if )$balanced(.*)$/;
  if ($op eq 'invert') {
    return defined $cond ? $if . "(!$cond)" . $tail : undef if $is_if;
    if ($start > 0 && $rhs =~ /^([^?:;]+?) \? /) {
      my $select = $1;
      return "$head!($select) ? " . substr($rhs, length($select) + 3) if ($select =~ tr/(//) == ($select =~ tr/)//);
    }
    return $rhs =~ s/!(?=[A-Za-z_(])// ? $head . $rhs : undef;
  }
  if ($op eq 'swap') {
    return undef unless $rhs =~ / (&&|\|\||==|!=|<=|>=|<|>|\+|-|&|\||\^) /;
    substr($rhs, $-[1], length($1)) = $swap{$1};
    return $head . $rhs;
  }
  if ($op eq 'offbyone') {
    return undef unless $rhs =~ /(?<![\w'.\$])(\d+)(?![\w'.])/;
    substr($rhs, $-[1], length($1)) = $1 + 1;
    return $head . $rhs;
  }
  if ($op eq 'drop') {
    my $operand = qr/!?~?[A-Za-z_][\w.]*(?:\[[^\[\]]*\])*/;
    my @found;
    push @found, [$-[0], $+[0]] while $rhs =~ / (&&|\|\||&|\||\+) ($operand)(?=\)|;|,|$| (?:&&|\|\||\?|:|\|->) )/g;
    return undef unless @found;
    substr($rhs, $found[-1][0], $found[-1][1] - $found[-1][0]) = '';
    return $head . $rhs;
  }
  return $head . $rhs if $rhs =~ s/1'b1/1'b0/ || $rhs =~ s/1'b0/1'b1/;
  return defined $cond ? $if . "(1'b0)" . $tail : undef if $is_if;
  return $head . "1;" if $rhs eq "'0;";
  return $start > 0 && $rhs =~ /^(.+);$/ && $rhs !~ /^([A-Z]\w*|'\{.*\});$/ ? $head . "($1) & ~1;" : undef;
}

# Print file, line, kind, operator, old and new text of every mutable line and operator
for my $file (@ARGV) {
  open(my $in, '<', $file) or die "cannot read $file\n";
  my ($number, $in_module, $in_body, $skip, $declaration, $assertion, $reset_depth) = (0) x 7;
  my ($previous, $head_kind) = (';', 'data');
  while (my $text = <$in>) {
    $number++;
    $text =~ s/^\s+|\s+$//g;

    # Skip the port list, the blocks outside synthesis and the reset branches
    if ($text =~ /^module\b/) { $in_module = 1; next }
    if ($in_module && !$in_body) { $in_body = 1 if $text =~ /^\);/; next }
    next unless $in_body;
    if ($text =~ /^`ifndef SYNTHESIS/) { $skip = 1; next }
    if ($skip) { $skip = 0 if $text =~ /^`endif/; next }
    next if $text eq '' || $text =~ m{^//};
    if ($reset_depth > 0) {
      $reset_depth -= () = $text =~ /\bend\b/g;
      $reset_depth += () = $text =~ /\bbegin\b/g if $reset_depth > 0;
      $previous = ';';
      next;
    }
    if ($text =~ /^if \(!rst_ni\) begin$/) { $reset_depth = 1; next }
    $text =~ s{\s*//.*$}{};
    my $continued = $previous !~ /(;|\bbegin|\bend|\belse|\bendcase|:|\)|endfunction)$/
        && $text !~ /^(end|begin|always|assign|if|for|case|unique)\b/;
    $previous = $text;

    # Leave declarations, loops, assertions and instances as they are
    if ($declaration) { $declaration = 0 if $text =~ /;$/; next }
    if ($text =~ /^(localparam|parameter|typedef|function|import|genvar|task)\b/) {
      $declaration = 1 if $text !~ /;$/ && $text !~ /^function\b/;
      next;
    }
    if ($assertion) { $assertion = 0 if $text =~ /\);$/; next }
    if ($text =~ /YSMT_/) { $assertion = 1 if $text !~ /\);$/; next }
    next if $text =~ /rst_ni|\|->|\|=>|begin : \w+$/;
    next if $text =~ /\$(error|display|fatal|info|warning)|^`|^for \(|^(end|begin|else|endcase|default:|always_ff|always_comb|endfunction|endmodule|return)\b/;
    next if $text =~ /^[\w:]+\s*(\[[^\]]*\]\s*)*[\w]+(\s*\[[^\]]*\])*\s*;$/;
    next if $text =~ /^\.\w+\s*\(/ || $text =~ /^\)\s*;?$/ || $text =~ /^\w+\s+(#\s*\(|u_|\w+\s*\()/;

    # Take the kind of the statement, which continuation lines inherit
    unless ($continued) {
      my $lhs = $text =~ /^(?:assign )?([\w.]+)/ ? $1 : '';
      $head_kind = $text =~ /^(?:end else )?if \(|^(?:unique )?case \(| \? / || $lhs =~ $control_name ? 'control' : 'data';
    }
    my $start = $text =~ /^(?:end else )?if (\()/ ? $-[1]
        : $text =~ /^(?:assign )?[\w.\[\]:+\-*' ]+? (?:=|<=) / ? $+[0] : $continued ? 0 : -1;
    next if $start < 0;
    for my $op (@operators) {
      my $new = mutate($op, $text, $start);
      print join("\t", $file, $number, $head_kind, $op, $text, $new), "\n" if defined $new && $new ne $text;
    }
  }
}
