#!/usr/bin/env bash
# Line, branch and covergroup coverage of axl_l2c from the runs of make test (make coverage).
# Usage: coverage.sh RUN_DIR OUT_DIR "GATED_CONFIGS" RUN_ID...
#   RUN_DIR   the test target's result folder ($(BUILD)/test): <id>.res, .log and .dat per run
#   OUT_DIR   reports ($(BUILD)/coverage)
#   GATED_CONFIGS  configurations whose figures must meet the target (gateway controller)
#   RUN_ID    <cfg>/<name>.<seed> or unit/<tb>.<seed>, every run of the test lists
# The test builds carry coverage (Makefile, COVERAGE=1), so each run's data file lies beside its
# result; the Makefile runs again every run older than its binary before calling this script.
# Merges the data of the passing runs per group (each configuration, the unit tests), takes out
# the points of dv/coverage/exclusions.txt, and reports line and branch figures per unit
# (rtl/<unit>/) for every configuration, for the unit tests and for all runs together, and every
# covergroup bin with its count.
# Fails on: a run that failed and is not a known failure (dv/tests/known_failures.list), a
# passing run without data, a missing or unparsed report, a stale exclusion or an exclusion of a
# point that was hit, a line or branch figure of a unit below the specification's 90% in a
# gated configuration, a covergroup bin never hit that doc/known_issues.rst does not list in its
# section "Cover points not hit" (one ``<bin path regex>`` per row), a unit's line or branch
# figure below the target that it does not list in its section "Coverage below target", one of
# the specification's five races hit fewer than 100 times in a gated configuration that it
# does not list in its section "Races below target".
set -u -o pipefail

run_dir=${1:?usage: coverage.sh RUN_DIR OUT_DIR GATED_CONFIGS RUN_ID...}
out=${2:?usage: coverage.sh RUN_DIR OUT_DIR GATED_CONFIGS RUN_ID...}
read -r -a gated <<< "${3:-}"
shift 3
ids=("$@")
EXCL=dv/coverage/exclusions.txt
KNOWN=dv/tests/known_failures.list
GAPS=doc/known_issues.rst
TARGET=90

die() {
  echo "ERROR: coverage: $*" >&2
  exit 1
}
[ -f cfg.mk ] && [ -f rtl/axl.f ] || die "run from the repository root"
for t in verilator_coverage perl; do
  command -v $t > /dev/null || die "$t not found on PATH"
done
[ -f "$EXCL" ] || die "$EXCL missing"
[ -f "$GAPS" ] || die "$GAPS missing"
[ ${#ids[@]} -gt 0 ] || die "no run given"
[ ${#gated[@]} -gt 0 ] || die "no gated configuration given"
mkdir -p "$out"

dv/scripts/summarize.sh "$run_dir" "$KNOWN" "${ids[@]}" > "$out/runs.txt"
runs_rc=$?
cat "$out/runs.txt"

# The annotation and the exclusions read the sources as they are now: they must be the sources
# the runs' binaries were built from.
for i in "${ids[@]}"; do
  g=${i%%/*}
  if [ "$g" = unit ]; then
    tb=${i#unit/}
    bin=$run_dir/unit/obj/${tb%.*}/V${tb%.*}
  else
    bin=$run_dir/$g/obj/Vaxl_tb_top
  fi
  [ -x "$bin" ] || continue
  changed=$(find rtl -newer "$bin" -name '*.sv' -print -quit)
  [ -z "$changed" ] || die "$changed is newer than $bin: run make coverage again"
done

# ---------------------------------------------------------------------------------------------
# Merge: per configuration (and the unit tests), data of passing runs only.
# ---------------------------------------------------------------------------------------------
rep=$out/report
rm -rf "$rep" "$out/annotate" "$out/annotate_points"
mkdir -p "$rep/norm"
groups=()
for i in "${ids[@]}"; do
  g=${i%%/*}
  [[ " ${groups[*]} " == *" $g "* ]] || groups+=("$g")
done
for g in "${gated[@]}"; do
  [[ " ${groups[*]} " == *" $g "* ]] || die "gated configuration $g has no run"
done
for g in "${groups[@]}"; do
  dats=()
  for i in "${ids[@]}"; do
    [ "${i%%/*}" = "$g" ] || continue
    res=$run_dir/$i.res
    [ -f "$res" ] && [[ $(head -n 1 "$res") == PASS* ]] || continue
    # dv/scripts/run_test.sh removes the data file before the run: one present is the run's.
    [ -s "$run_dir/$i.dat" ] \
      || die "run $i passed but wrote no coverage data ($run_dir/$i.dat; a build without" \
        "coverage, COVERAGE=0?)"
    dats+=("$run_dir/$i.dat")
  done
  [ ${#dats[@]} -gt 0 ] || die "no coverage data of $g to merge"
  mkdir -p "$out/$g"
  verilator_coverage --write "$out/$g/merged.dat" "${dats[@]}" > "$rep/merge_$g.log" 2>&1 \
    || die "merge of $g failed: $rep/merge_$g.log"
  [ -s "$out/$g/merged.dat" ] || die "merge of $g wrote no data"
  echo "coverage: merged ${#dats[@]} runs of $g"
done

# Per source line: the line, branch and cover-directive points of every instance, parameter
# set and configuration of a module become one point (hierarchy and page fields set to the
# module of the file), so that a line is covered when any test of any configuration reached it.
# Covergroup points carry no instance already.
for g in "${groups[@]}"; do
  perl -ne '
    if (/\x01t\x02(line|branch|user)\x01/) {
      my $t = $1;
      my ($f) = /\x01f\x02([^\x01]*)/;
      (my $m = $f) =~ s{.*/}{};
      $m =~ s{\.svh?$}{};
      s{\x01page\x02[^\x01\x27]*}{\x01page\x02v_$t/$m};
      s{\x01h\x02[^\x01\x27]*}{\x01h\x02$m};
    }
    print;' "$out/$g/merged.dat" > "$rep/norm/$g.dat" || die "normalization of $g failed"
  # Points that became one (instances, parameter sets) are summed by a merge of the file.
  mkdir -p "$rep/group"
  verilator_coverage --write "$rep/group/$g.dat" "$rep/norm/$g.dat" > "$rep/group_$g.log" 2>&1 \
    || die "merge of the normalized $g data failed: $rep/group_$g.log"
done
verilator_coverage --write "$rep/union.dat" "$rep/norm/"*.dat > "$rep/union.log" 2>&1 \
  || die "union merge failed: $rep/union.log"

# Exclusions (an entry continues on lines that start with white space):
# "file | regex on the source line | reason" (every point of each matching line),
# "file | regex .. regex | reason" (every point from a line matching the first through the next
# line matching the second), or "covergroup | regex on the bin path | reason". Each must match
# a point, and no excluded point may have been hit. code.dat keeps the line and branch points
# alone, for the annotation.
# The entries are checked on the union of every run; the same entries are then applied to each
# group's own data (where an entry may find no point: a configuration without that code).
exclusions() {
  perl - "$EXCL" "$@" <<'EOF'
use strict;
my ($excl, $in, $outf, $codef, $mode) = @ARGV;
my (@ex, %line_ex, $bad);
# An entry continues on the lines that start with white space.
open(my $E, '<', $excl) or die "cannot read $excl\n";
my @entries;
while (<$E>) {
  chomp;
  next if /^\s*(#|$)/;
  if (/^\s+(\S.*)$/ && @entries) { $entries[-1][1] .= " $1"; next; }
  push @entries, [$., $_];
}
close $E;
for my $entry (@entries) {
  my ($ln, $text) = @$entry;
  my ($file, $re, $why) = split(/ \| /, $text, 3);
  if (!defined $why || $why !~ /\S/) { print "UNPARSED $excl:$ln: $text\n"; $bad = 1; next; }
  my $e = {file => $file, re => $re, why => $why, lines => 0, points => 0, hit => 0};
  push @ex, $e;
  next if $file eq 'covergroup';
  my ($re1, $re2) = split(/ \.\. /, $re, 2);
  open(my $S, '<', $file) or do { print "MISSING FILE $file\n"; $bad = 1; next; };
  my $in_range = 0;
  while (my $s = <$S>) {
    my $take = $in_range;
    if (!$in_range && $s =~ /$re1/) { $take = 1; $in_range = defined $re2; }
    elsif ($in_range && $s =~ /$re2/) { $in_range = 0; }
    if ($take) { $line_ex{"$file:$."} = $e; $e->{lines}++; }
  }
  if ($in_range) { print "UNTERMINATED RANGE $file | $re\n"; $bad = 1; }
  close $S;
}
open(my $I, '<', $in) or die "cannot read $in\n";
open(my $O, '>', $outf) or die "cannot write $outf\n";
open(my $C, '>', $codef) or die "cannot write $codef\n";
while (my $r = <$I>) {
  if ($r =~ /^C '(.*)' (\d+)$/) {
    my ($k, $n) = ($1, $2);
    my %f = map { split(/\x02/, $_, 2) } grep { length } split(/\x01/, $k);
    my $t = $f{t} // '';
    my $e;
    if ($t eq 'covergroup') {
      ($e) = grep { $_->{file} eq 'covergroup' && $f{h} =~ /$_->{re}/ } @ex;
    } elsif (defined $f{f} && defined $f{l}) {
      $e = $line_ex{"$f{f}:$f{l}"};
    }
    if ($e) {
      $e->{points}++;
      if ($n > 0) { $e->{hit}++; print "HIT $f{f}:$f{l} $f{h} count $n\n" if $mode eq 'check'; }
      next;
    }
    print $C $r if $t eq 'line' || $t eq 'branch';
  } else {
    print $C $r;
  }
  print $O $r;
}
close $O;
close $C;
exit(0) if $mode ne 'check';
printf "%-7s %6s %6s  %s\n", 'status', 'lines', 'points', 'exclusion';
for my $e (@ex) {
  my $st = ($e->{file} ne 'covergroup' && !$e->{lines}) ? 'STALE'
         : !$e->{points} ? 'NOPOINT' : $e->{hit} ? 'HIT' : 'ok';
  $bad = 1 if $st ne 'ok';
  printf "%-7s %6s %6d  %s | %s | %s\n", $st, $e->{file} eq 'covergroup' ? '-' : $e->{lines},
    $e->{points}, $e->{file}, $e->{re}, $e->{why};
}
exit($bad ? 1 : 0);
EOF
}
exclusions "$rep/union.dat" "$rep/final.dat" "$rep/code.dat" check > "$rep/exclusions.txt" \
  || die "exclusions failed (see $rep/exclusions.txt)"
[ -s "$rep/final.dat" ] || die "no data after exclusions"
for g in "${groups[@]}"; do
  exclusions "$rep/group/$g.dat" "$rep/final_$g.dat" "$rep/code_$g.dat" apply \
    || die "exclusions on $g failed"
done

# ---------------------------------------------------------------------------------------------
# Reports: Verilator's summary (the reference totals), per unit and per covergroup, annotation.
# ---------------------------------------------------------------------------------------------
verilator_coverage --report summary "$rep/final.dat" > "$rep/vl_summary.txt" 2>&1 \
  || die "verilator_coverage --report failed: $rep/vl_summary.txt"
verilator_coverage --annotate "$out/annotate" --annotate-all --annotate-min 1 "$rep/code.dat" \
  > "$rep/annotate.log" 2>&1 || die "verilator_coverage --annotate failed: $rep/annotate.log"
# The same with every point under its line (which side of a '~' line was not taken).
verilator_coverage --annotate "$out/annotate_points" --annotate-points --annotate-min 1 \
  "$rep/code.dat" > "$rep/annotate_points.log" 2>&1 \
  || die "verilator_coverage --annotate-points failed: $rep/annotate_points.log"
for g in "${groups[@]}"; do
  verilator_coverage --report summary "$rep/final_$g.dat" > "$rep/vl_summary_$g.txt" 2>&1 \
    || die "verilator_coverage --report of $g failed"
done

gated_csv=$(IFS=,; echo "${gated[*]}")
perl - "$TARGET" "$rep" "$out/annotate" "$GAPS" "$gated_csv" "${groups[@]}" \
  > "$rep/summary.txt" <<'EOF'
use strict;
my ($target, $rep, $ann, $gapf, $gated_csv, @groups) = @ARGV;
my %gated = map { $_ => 1 } split(/,/, $gated_csv);
my $bad = 0;
my @fails;
# type => [hit, total] from a verilator_coverage summary report; the types given must be there.
sub vl_summary {
  my ($file, @need) = @_;
  local $_;
  my %s;
  open(my $F, '<', $file) or die "cannot read $file\n";
  while (<$F>) { $s{$1} = [$2, $3] if /^\s+(\w+)\s*:\s*[\d.]+%\s*\(\s*(\d+)\s*\/\s*(\d+)\s*\)/; }
  for my $t (@need) { die "no $t figure in $file\n" unless $s{$t}; }
  return %s;
}
sub pct { my ($h, $n) = @_; return $n ? sprintf('%5.1f%%', 100 * $h / $n) : '    -'; }
sub met { my ($h, $n) = @_; return $h * 100 >= $target * $n; }
sub fields {
  my ($k) = @_;
  return map { split(/\x02/, $_, 2) } grep { length } split(/\x01/, $k);
}
sub add { my ($a, $n) = @_; $$a //= [0, 0]; $$a->[1]++; $$a->[0]++ if $n > 0; }

# Reads one data file: per unit line and branch points, covergroup bins with their counts,
# cover directives; checks the totals against Verilator's own summary of the same file.
sub read_dat {
  my ($file, $summ) = @_;
  local $_;
  my (%u, %bins, %dir, %tot, %path);
  open(my $D, '<', $file) or die "cannot read $file\n";
  while (<$D>) {
    next unless /^C '(.*)' (\d+)$/;
    my ($k, $n) = ($1, $2);
    my %f = fields($k);
    my $t = $f{t} // '';
    if ($t eq 'line' || $t eq 'branch') {
      my $unit = $f{f} =~ m{^rtl/([^/]+)/} ? $1 : "(other: $f{f})";
      add(\$u{$unit}{$t}, $n);
      my ($b) = $f{f} =~ m{([^/]+)$};
      die "two sources named $b: the annotation folder is flat\n"
        if $path{$b} && $path{$b} ne $f{f};
      $path{$b} = $f{f};
    } elsif ($t eq 'covergroup') {
      # Named after the file and the covergroup; a class's covergroup carries a prefix.
      my ($g) = $f{page} =~ m{v_covergroup/(?:__vlAnonCG_)?(.*)};
      my ($m) = $f{f} =~ m{([^/]+?)\.svh?$};
      $bins{"${m}::$g $f{h}"} += $n;
    } elsif ($t eq 'user') {
      add(\$dir{"$f{f}:$f{l} $f{o}"}, $n);
    } else {
      next;
    }
    add(\$tot{$t}, $n) unless $t eq 'covergroup';
  }
  close $D;
  my %vl = vl_summary($summ, qw(line branch));
  for my $t (qw(line branch)) {
    my ($h, $n) = @{$tot{$t} // [0, 0]};
    my ($vh, $vn) = @{$vl{$t}};
    die "$file: $t points per unit ($h/$n) differ from verilator_coverage ($vh/$vn)\n"
      if $h != $vh || $n != $vn;
  }
  die "$file: no line point\n" unless $vl{line}[1] > 0;
  $u{TOTAL} = {line => $tot{line}, branch => $tot{branch}};
  return {units => \%u, bins => \%bins, dir => \%dir, path => \%path};
}

my $all = read_dat("$rep/final.dat", "$rep/vl_summary.txt");
my %grp;
for my $g (@groups) { $grp{$g} = read_dat("$rep/final_$g.dat", "$rep/vl_summary_$g.txt"); }
my @cols = (@groups, 'all');
$grp{all} = $all;

print "Line and branch coverage of the RTL per unit (rtl/<unit>/) and run group, after the\n";
print "exclusions: each configuration's top-level runs, the unit tests, and all runs together\n";
print "(a line counts once however many instances or parameter sets hold it). Target: the\n";
print "specification's $target% of lines and of branches, per unit, in each of: " .
  join(' ', sort keys %gated) . " (a miss there is marked '<' and fails the target).\n\n";
# Known misses: a gated figure below the target fails unless doc/known_issues.rst lists it in
# its section "Coverage below target", one ``<line|branch> <unit> <configuration>`` per row in
# the first column (a missed target written down, as a failing test in known_failures.list is);
# a listed figure that meets the target fails too (remove the row).
my %kmiss;
my @kmsg;
{
  open(my $K, '<', $gapf) or die "cannot read $gapf\n";
  my $in = 0;
  my $prev = '';
  while (my $l = <$K>) {
    if ($l =~ /^[-=~^]{4,}\s*$/) { $in = ($prev =~ /^Coverage below target\s*$/); }
    if ($in && $l =~ /^\s*\*\s+-\s+``(line|branch) (\S+) (\S+)``/) { $kmiss{"$1 $2 $3"} = 0; }
    $prev = $l;
  }
}
my %units;
for my $c (@cols) { $units{$_} = 1 for keys %{$grp{$c}{units}}; }
for my $t (qw(line branch)) {
  my $hdr = sprintf("%-10s", $t);
  for my $c (@cols) { $hdr .= sprintf(" %16s", $c); }
  print "$hdr\n";
  for my $unit ((sort grep { $_ ne 'TOTAL' } keys %units), 'TOTAL') {
    printf "%-10s", $unit;
    for my $c (@cols) {
      my ($h, $n) = @{$grp{$c}{units}{$unit}{$t} // [0, 0]};
      my $mark = ' ';
      if ($gated{$c} && $n && !met($h, $n)) {
        if (exists $kmiss{"$t $unit $c"}) {
          $mark = 'k';
          $kmiss{"$t $unit $c"} = 1;
          push @kmsg, "KNOWN MISS: $t coverage of $unit on $c: " . pct($h, $n) . " ($h/$n), " .
            "below $target% (listed in $gapf)";
        } else {
          $mark = '<';
          push @fails, "$t coverage of $unit on $c: " . pct($h, $n) . " ($h/$n), below $target%";
        }
      }
      printf " %16s", $n ? sprintf('%s %s%s', pct($h, $n), "$h/$n", $mark) : '-';
    }
    print "\n";
  }
  print "\n";
}

print "$_\n" for @kmsg;
print "\n" if @kmsg;
for my $k (sort keys %kmiss) {
  push @fails, "known coverage miss ``$k`` of $gapf is not a miss: remove it" unless $kmiss{$k};
}

# Cover points of the test plan: every covergroup bin with its count over all runs and per
# group. A bin never hit fails unless doc/known_issues.rst lists it (a regex in double back
# quotes in the first column of a row of its section "Cover points not hit").
my @gaps;
{
  open(my $G, '<', $gapf) or die "cannot read $gapf\n";
  my $in = 0;
  my $prev = '';
  while (my $l = <$G>) {
    if ($l =~ /^[-=~^]{4,}\s*$/) { $in = ($prev =~ /^Cover points not hit\s*$/); }
    if ($in && $l =~ /^\s*\*\s+-\s+``([^`]+)``/) { push @gaps, {re => $1, used => 0}; }
    $prev = $l;
  }
}
print "Covergroup bins (the test plan's cover points), hits over all runs and per group\n\n";
{
  my $hdr = sprintf("%-8s %9s", 'status', 'all');
  for my $g (@groups) { $hdr .= sprintf(" %10s", $g); }
  print "$hdr  bin\n";
}
my %allbins = %{$all->{bins}};
die "no covergroup bin in the data\n" unless %allbins;
my ($nb, $nh) = (0, 0);
for my $b (sort keys %allbins) {
  my $n = $allbins{$b};
  my $st = 'ok';
  $nb++;
  $nh++ if $n > 0;
  if ($n == 0) {
    my ($g) = grep { $b =~ /$_->{re}/ } @gaps;
    if ($g) { $st = 'GAP'; $g->{used}++; }
    else { $st = 'NOT HIT'; push @fails, "cover point $b never hit and not listed in $gapf"; }
  }
  printf "%-8s %9d", $st, $n;
  for my $g (@groups) { printf " %10s", $grp{$g}{bins}{$b} // '-'; }
  print "  $b\n";
}
printf "\n%d of %d bins hit (%s); known gaps listed in %s: %d\n", $nh, $nb, pct($nh, $nb),
  $gapf, scalar(@gaps);
for my $g (@gaps) {
  push @fails, "known gap ``$g->{re}`` of $gapf matches no bin that is not hit: remove it"
    unless $g->{used};
}

# The specification's five races, each at least $race_min hits per gated configuration from
# the bins of axl_bank_race_mon::cg_race (race 1 in either form: victim_remiss, the miss that
# waits for the write-back of its own line, and victim_remiss_wb, the miss accepted while that
# write-back is handed over and not acknowledged). A race below it fails unless
# doc/known_issues.rst lists it in its section "Races below target", one ``<race> <config>``
# per row in the first column; a listed race that meets the target fails too (remove the row).
my $race_min = 100;
my @races = (['victim_remiss', qr/^(victim_remiss|victim_remiss_wb)$/],
             ['merge_fill', qr/^merge_fill$/], ['clean_wr_hit', qr/^clean_wr_hit$/],
             ['spm_drain_dirty', qr/^spm_drain_dirty$/], ['wb_uncorr', qr/^wb_uncorr$/]);
my %krace;
{
  open(my $K, '<', $gapf) or die "cannot read $gapf\n";
  my ($in, $prev, $sec) = (0, '', 0);
  while (my $l = <$K>) {
    if ($l =~ /^[-=~^]{4,}\s*$/) {
      $in = ($prev =~ /^Races below target\s*$/);
      $sec = 1 if $in;
    }
    if ($in && $l =~ /^\s*\*\s+-\s+``(\w+) (\S+)``/) { $krace{"$1 $2"} = 0; }
    $prev = $l;
  }
  die "$gapf has no section \"Races below target\"\n" unless $sec;
}
print "\nRaces of the specification (axl_bank_race_mon::cg_race), hits per configuration;\n";
print "target $race_min per race in each of: " . join(' ', sort keys %gated) . "\n\n";
{
  my $hdr = sprintf("%-16s", 'race');
  for my $g (@groups) { $hdr .= sprintf(" %12s", $g); }
  print "$hdr\n";
}
my %race_bins;
for my $b (keys %allbins) {
  next unless $b =~ /^axl_bank_race_mon::cg_race\s+(?:cg_race\.)?cp_ev\.(\w+)$/;
  $race_bins{$1} = $b;
}
for my $r (@races) {
  my ($rname, $re) = @$r;
  my @bins = grep { $_ =~ $re } keys %race_bins;
  die "no bin of race $rname in the data\n" unless @bins;
  printf "%-16s", $rname;
  for my $g (@groups) {
    my $n = 0;
    $n += $grp{$g}{bins}{$race_bins{$_}} // 0 for @bins;
    my $mark = ' ';
    if ($gated{$g} && $n < $race_min) {
      if (exists $krace{"$rname $g"}) {
        $mark = 'k';
        $krace{"$rname $g"} = 1;
      } else {
        $mark = '<';
        push @fails, "race $rname on $g: $n hits, below $race_min";
      }
    } elsif ($gated{$g} && exists $krace{"$rname $g"}) {
      push @fails, "race ``$rname $g`` of $gapf is not below the target ($n hits): remove it";
      $krace{"$rname $g"} = 1;
    }
    printf " %11d%s", $n, $mark;
  }
  print "\n";
}
# A row of a gated configuration that ran must name one of the five races; rows of other
# configurations are not checked in this report.
my %ran = map { $_ => 1 } @groups;
for my $k (sort keys %krace) {
  my ($kr, $kg) = split(/ /, $k);
  next if $krace{$k} || !($gated{$kg} && $ran{$kg});
  push @fails, "known race miss ``$k`` of $gapf names none of the five races";
}
print "('<' below the target, 'k' a known miss listed in $gapf)\n";

my %dir = %{$all->{dir}};
print "\nCover directives of the RTL (cover property; no target)\n\n";
for my $d (sort keys %dir) { printf "%9s  %s\n", $dir{$d}[0] ? 'hit' : 'not hit', $d; }

# Sources of the RTL without a line or branch point: continuous assignments, instances and
# declarations only, or not compiled for simulation (the ASAP7 macro wrappers).
my %path = %{$all->{path}};
my %has = map { $_ => 1 } values %path;
my @nopt = grep { !$has{$_} } split(/\n/, `find rtl -name '*.sv' | sort`);
print "\nSources of the RTL with no line or branch point (assignments, instances and\n";
print "declarations only, or not compiled for simulation):\n";
print "  $_\n" for @nopt;

# Uncovered lines from the annotated sources: '%' no point of the line hit, '~' some not hit.
opendir(my $A, $ann) or die "no annotation folder $ann\n";
my @files = grep { /\.svh?$/ } readdir($A);
closedir $A;
for my $file (values %path) {
  (my $b = $file) =~ s{.*/}{};
  die "no annotated source of $file\n" unless -f "$ann/$b";
}
open(my $U, '>', "$rep/uncovered.txt") or die;
my %nunc;
for my $file (sort @files) {
  die "annotated source $file is not a source of the RTL data\n" unless $path{$file};
  open(my $F, '<', "$ann/$file") or die;
  my $ln = -1;
  while (my $s = <$F>) {
    $ln++;
    next unless $s =~ /^([%~])(\d+)\s?(.*)$/;
    print $U "$path{$file}:$ln: $1 $3\n";
    $nunc{$path{$file}}++;
  }
  close $F;
}
close $U;
print "\nFiles with most uncovered lines over all runs ('%' no point of the line hit, '~' some;\n";
print "every line in uncovered.txt, annotated sources in the annotate folder)\n\n";
my @top = sort { $nunc{$b} <=> $nunc{$a} || $a cmp $b } keys %nunc;
printf "%6d  %s\n", $nunc{$_}, $_ for @top[0 .. ($#top < 14 ? $#top : 14)];
print "\n";
print "FAIL: $_\n" for @fails;
printf "coverage target: %s\n", @fails ? 'MISSED (' . scalar(@fails) . ' failures above)' : 'MET';
exit(@fails ? 1 : 0);
EOF
summary_rc=$?
cat "$rep/summary.txt"
# 1: a target missed (FAIL lines); anything else: the report itself failed.
[ $summary_rc -le 1 ] || die "report failed (exit $summary_rc)"
echo
echo "coverage: exclusions applied ($rep/exclusions.txt):"
cat "$rep/exclusions.txt"
echo "coverage: reports in $rep (summary.txt, uncovered.txt), annotated sources in"
echo "$out/annotate, with every point in $out/annotate_points"
[ $runs_rc -eq 0 ] || die "a run failed (see $out/runs.txt); its data is not in the figures"
[ $summary_rc -eq 0 ] || die "the coverage target is missed (FAIL lines above)"
echo "coverage: passed"
