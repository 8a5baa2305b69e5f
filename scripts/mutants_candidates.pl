#!/usr/bin/env perl
# Mutant candidates of RTL files
#
# Prints one line per mutable line and operator:
# FILE<TAB>LINE<TAB>KIND<TAB>OPERATOR<TAB>OLD<TAB>NEW
# KIND is control or data. Every operator that applies to a line is printed.
# A stuck bit holds bit 0 of a one-line right-hand side at zero (at one for a
# zero constant), or a condition at false. Reset branches are left out.
use strict;
use warnings;

# Operators, in this fixed order
my @operators = qw(invert swap offbyone drop stuck);

my $control_name = qr/(valid|enable|_en$|state|sel|grant|ready|stall|kill|flush|take|stop|pending|choice|winner|pick|fire|allow|accept|go$|done)/;

# Split text at the top level of parentheses, return the index of the matching close
sub close_paren {
  my ($text, $open) = @_;
  my $depth = 0;
  for my $index ($open .. length($text) - 1) {
    my $char = substr($text, $index, 1);
    $depth++ if $char eq '(';
    $depth-- if $char eq ')';
    return $index if $depth == 0;
  }
  return -1;
}

# Position where the right-hand side or the condition starts
sub rhs_start {
  my ($text, $continued) = @_;
  return $-[1] if $text =~ /^(?:end else )?if (\()/;
  return $+[0] if $text =~ /^(?:assign )?[\w.\[\]:+\-*' ]+? (?:=|<=) /;
  return 0 if $continued;
  return -1;
}

# Apply one operator, return the new text or undef
sub mutate {
  my ($op, $text, $start) = @_;
  my $head = substr($text, 0, $start);
  my $rhs = substr($text, $start);
  if ($op eq 'invert') {
    if ($text =~ /^((?:end else )?if )\(/) {
      my $open = length($1);
      my $close = close_paren($text, $open);
      return undef if $close < 0;
      my $cond = substr($text, $open + 1, $close - $open - 1);
      return substr($text, 0, $open) . "(!($cond))" . substr($text, $close + 1);
    }
    if ($rhs =~ /^([^?:;]+?) \? / && $start > 0) {
      my $cond = $1;
      my $open_count = () = $cond =~ /\(/g;
      my $close_count = () = $cond =~ /\)/g;
      return $head . "!($cond) ? " . substr($rhs, length($cond) + 3) if $open_count == $close_count;
    }
    return $head . $rhs if $rhs =~ s/!(?=[A-Za-z_(])//;
    return undef;
  }
  if ($op eq 'swap') {
    my %swap = ('&&' => '||', '||' => '&&', '==' => '!=', '!=' => '==', '<' => '<=', '<=' => '<',
                '>' => '>=', '>=' => '>', '+' => '-', '-' => '+', '&' => '|', '|' => '&', '^' => '&');
    if ($rhs =~ / (&&|\|\||==|!=|<=|>=|<|>|\+|-|&|\||\^) /) {
      my ($from, $at) = ($1, $-[1]);
      substr($rhs, $at, length($from)) = $swap{$from};
      return $head . $rhs;
    }
    return undef;
  }
  if ($op eq 'offbyone') {
    if ($rhs =~ /(?<![\w'.\$])(\d+)(?![\w'.])/) {
      my ($value, $at) = ($1, $-[1]);
      substr($rhs, $at, length($value)) = $value + 1;
      return $head . $rhs;
    }
    return undef;
  }
  if ($op eq 'drop') {
    my $operand = qr/!?~?[A-Za-z_][\w.]*(?:\[[^\[\]]*\])*/;
    my $term_end = qr/(?=\)|;|,|$| (?:&&|\|\||\?|:|\|->) )/;
    my @found;
    while ($rhs =~ / (&&|\|\||&|\||\+) ($operand)$term_end/g) {
      push @found, [$-[0], $+[0]];
    }
    return undef unless @found;
    my ($from, $to) = @{$found[-1]};
    substr($rhs, $from, $to - $from) = '';
    return $head . $rhs;
  }
  if ($op eq 'stuck') {
    return $head . $rhs if $rhs =~ s/1'b1/1'b0/ || $rhs =~ s/1'b0/1'b1/;
    if ($text =~ /^((?:end else )?if )\(/) {
      my $open = length($1);
      my $close = close_paren($text, $open);
      return undef if $close < 0;
      return substr($text, 0, $open) . "(1'b0)" . substr($text, $close + 1);
    }
    return $head . "1;" if $rhs eq "'0;";
    if ($start > 0 && $rhs =~ /^(.+);$/ && $rhs !~ /^([A-Z]\w*|'\{.*\});$/) {
      return $head . "($1) & ~1;";
    }
    return undef;
  }
  return undef;
}

for my $file (@ARGV) {
  open(my $in, '<', $file) or die "cannot read $file\n";
  my @lines = <$in>;
  close($in);
  my $in_body = 0;
  my $in_module = 0;
  my $skip_block = 0;
  my $in_declaration = 0;
  my $in_assertion = 0;
  my $reset_depth = 0;
  my $previous = ';';
  my $head_kind = 'data';
  for my $number (1 .. @lines) {
    my $text = $lines[$number - 1];
    chomp $text;
    $text =~ s/^\s+//;
    $text =~ s/\s+$//;

    # Track the module body and the blocks that are never mutated
    if ($text =~ /^module\b/) {
      $in_module = 1;
      next;
    }
    if ($in_module && !$in_body) {
      $in_body = 1 if $text =~ /^\);/;
      next;
    }
    next unless $in_body;
    if ($text =~ /^`ifndef SYNTHESIS/) {
      $skip_block = 1;
      next;
    }
    if ($skip_block) {
      $skip_block = 0 if $text =~ /^`endif/;
      next;
    }
    next if $text eq '' || $text =~ m{^//};
    if ($reset_depth > 0) {
      $reset_depth -= () = $text =~ /\bend\b/g;
      $reset_depth += () = $text =~ /\bbegin\b/g if $reset_depth > 0;
      $previous = ';';
      next;
    }
    if ($text =~ /^if \(!rst_ni\) begin$/) {
      $reset_depth = 1;
      next;
    }
    $text =~ s{\s*//.*$}{};
    my $continued = $previous !~ /(;|\bbegin|\bend|\belse|\bendcase|:|\)|endfunction)$/;
    $continued = 0 if $text =~ /^(end|begin|always|assign|if|for|case|unique)\b/;
    $previous = $text;

    # Declarations, loops, assertions and instances stay as they are
    if ($in_declaration) {
      $in_declaration = 0 if $text =~ /;$/;
      next;
    }
    if ($text =~ /^(localparam|parameter|typedef|function|import|genvar|task)\b/) {
      $in_declaration = 1 if $text !~ /;$/ && $text !~ /^function\b/;
      next;
    }
    if ($in_assertion) {
      $in_assertion = 0 if $text =~ /\);$/;
      next;
    }
    if ($text =~ /YSMT_/) {
      $in_assertion = 1 if $text !~ /\);$/;
      next;
    }
    next if $text =~ /rst_ni|\|->|\|=>|begin : \w+$/;
    next if $text =~ /\$(error|display|fatal|info|warning)|^`|^for \(|^(end|begin|else|endcase|default:|always_ff|always_comb|endfunction|endmodule|return)\b/;
    next if $text =~ /^[\w:]+\s*(\[[^\]]*\]\s*)*[\w]+(\s*\[[^\]]*\])*\s*;$/;
    next if $text =~ /^\.\w+\s*\(/ || $text =~ /^\)\s*;?$/ || $text =~ /^\w+\s+(#\s*\(|u_|\w+\s*\()/;

    # Control or data, continuation lines take the kind of their statement
    my $kind;
    if ($continued) {
      $kind = $head_kind;
    } else {
      my $lhs = $text =~ /^(?:assign )?([\w.]+)/ ? $1 : '';
      $kind = ($text =~ /^(?:end else )?if \(|^(?:unique )?case \(| \? / || $lhs =~ $control_name)
          ? 'control' : 'data';
      $head_kind = $kind;
    }

    my $start = rhs_start($text, $continued);
    next if $start < 0;
    for my $op (@operators) {
      my $new = mutate($op, $text, $start);
      next unless defined $new && $new ne $text;
      print join("\t", $file, $number, $kind, $op, $text, $new), "\n";
    }
  }
}
