#!/usr/bin/env bash
# Usage: dv/gate/gate.sh VARIANT [NETLIST], GATE_TESTS selects from reset_x smoke random_mix
set -u
variant=${1:?variant}
netlist=${2:-}
seed=${SEED:-11}
jobs=${TEST_JOBS:-2}
tests=${GATE_TESTS:-reset_x smoke random_mix}
root=$(cd "$(dirname "$0")/../.." && pwd)
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
cd "$root"

fail() {
  echo "gate $variant: FAIL, $1"
  exit 1
}

# Replace a generated file only when its text changed, so that Verilator
# skips an unchanged bench on the next run.
update() {
  if cmp -s "$1.new" "$1"; then rm -f "$1.new"; else mv "$1.new" "$1"; fi
}

case $variant in
  slc2) params="2 1 0"; defines="+define+SLC_VARIANT_SLC2" ;;
  slc8) params="4 3 1"; defines="" ;;
  *) fail "unknown variant" ;;
esac
[ -n "${FLOW_HOME:-}" ] && [ -d "$cells" ] || fail "FLOW_HOME does not point to the flow"
for tool in verilator iverilog vvp; do
  command -v $tool >/dev/null || fail "$tool not found"
done

# The combinational cell models, read by both simulators
logic_cells="$cells/asap7sc7p5t_AO_RVT_TT_201020.v $cells/asap7sc7p5t_INVBUF_RVT_TT_201020.v
  $cells/asap7sc7p5t_OA_RVT_TT_201020.v $cells/asap7sc7p5t_SIMPLE_RVT_TT_201020.v"
icarus_cells="$logic_cells $cells/asap7sc7p5t_SEQ_RVT_TT_220101.v $cells/empty.v"

# The cell models have no delay. Every flop output gets 10 ps in the Icarus
# copy, because a flop on a later branch of a clock tree would otherwise take
# the new value of a flop that its zero-delay buffers clocked first.
delay_flops() {
  perl -0pe '
    my @outputs;
    s{\.(QN?)\(((?:\\\S+\s+|[\w\[\]:]+)(?:\s*\[\d+\])?\s*)\)}{push @outputs, $2; ".$1(gate_flop_q$#outputs)"}ge;
    my $assigns = join "", map { "  assign #0.01 $outputs[$_] = gate_flop_q$_;\n" } 0 .. $#outputs;
    s/endmodule\s*\z/${assigns}endmodule\n/ or die "no endmodule\n";
  ' "$1" >"$2" || fail "flop outputs not found in $1"
  echo "gate $variant: $(grep -c '^  assign #0.01 ' "$2") flop outputs delayed for Icarus"
}

# Reads a finished Icarus run and prints its result line
reset_result() {
  local log=$1 rc=$2 start=$3 label=$4
  sed -n "s/^\(PASS\|FAIL\) reset_x /\1 $label /p" "$log"
  if [ "$rc" -eq 0 ] && grep -q '^RESULT: PASS' "$log" && ! grep -q '^FAIL\|^ERROR\|RESULT: FAIL' "$log"; then
    echo "PASS $label ($(sed -n 's/^RESULT: PASS reset_x, //p' "$log"), $((SECONDS - start)) s)"
    return 0
  fi
  echo "FAIL $label (exit $rc), see $log"
  grep -m 3 '^ERROR\|RESULT: FAIL\|FATAL\|fatal' "$log" | sed 's/^/  /'
  return 1
}

# ROUTED UNIT
# GATE_BLOCK runs reset_x alone on one block of make pnr, by default its
# routed netlist.
block=${GATE_BLOCK:-}
if [ -n "$block" ]; then
  case $block in
    port) top=slc_port ;;
    xbar) top=slc_xbar ;;
    mem) top=slc_mem ;;
    part) top=slc_part_csr ;;
    data) top=slc_data ;;
    mshr) top=slc_mshr ;;
    wb) top=slc_wb ;;
    tagpipe) top=slc_tagpipe ;;
    glue) top=slc_slice_glue ;;
    *) fail "unknown block $block" ;;
  esac
  label="gate $variant $block reset_x"
  [ -n "$netlist" ] || netlist=$root/build/pnr/${block}_$variant/results/asap7/${block}_$variant/base/6_final.v
  [ -f "$netlist" ] || fail "no $block netlist at $netlist, run make pnr or name one"
  [ "$(grep -c '^ *module ' "$netlist")" = 1 ] || fail "$netlist is not one flat module"
  [[ " $tests " == *" reset_x "* ]] || fail "a block runs reset_x only"
  for test in $tests; do
    [ "$test" = reset_x ] || echo "gate $variant: $test runs on the slice only, not run on $block"
  done
  unit=$root/build/gate/$variant/${block}_$(basename "$netlist" .v)
  mkdir -p "$unit"
  echo "gate $variant: $block netlist $netlist ($(md5sum <"$netlist" | cut -c1-12))"

  # Inputs idle at zero, except that every ready is high and the enables
  # rise after the release of reset, as the top's initialization does.
  # Valid, ready, credit, interrupt, busy and done outputs and the part's
  # commands are the control outputs, and no valid or interrupt may rise.
  # The glue's maintenance valid is left out of that rule, because its
  # initialization and walker start from reset and offer steps unasked.
  perl -ne '
    BEGIN { $top = shift @ARGV }
    $inside = 1 if /^\s*module\s+\Q$top\E\s*\(/;
    next unless $inside;
    last if /^\s*endmodule/;
    next unless /^\s*(input|output)\s+(?:wire\s+)?(\[\d+:\d+\]\s*)?([A-Za-z_]\w*)\s*;/;
    ($direction, $range, $name) = ($1, $2 // "", $3);
    $range =~ s/\s+//g;
    if ($direction eq "input") {
      if ($name eq "clk_i") { push @connections, "clk" }
      elsif ($name eq "rst_ni") { push @connections, "rst_n" }
      else {
        $idle = $name =~ /^(enable|init_done)_i$/ ? "enable" : $name =~ /ready_i$/ ? "\x271" : "\x270";
        push @declarations, "  logic $range $name;\n  assign $name = $idle;\n";
        push @connections, $name;
      }
    } else {
      push @declarations, "  wire $range $name;\n";
      push @connections, $name;
      if ($name =~ /(valid|ready|credit|irq|busy|done)\w*_o$/ || $name =~ /^(tables|flush|walk_cfg)_o$/) {
        push @controls, "    if (^$name === 1\x27bx) list = {list, \$sformatf(\" $name=%b\", $name)};\n";
        push @busy, "    if ($name !== \x270) list = {list, \$sformatf(\" $name=%b\", $name)};\n"
          if $name =~ /(valid\w*|irq)_o$/ && $name ne "maint_valid_o";
      } else {
        push @data, "    if (^$name === 1\x27bx) list = {list, \" $name\"};\n";
      }
    }
    END {
      die "no module $top\n" unless $inside && @connections;
      print "  localparam string UnitName = \"$top\";\n";
      printf "  localparam int ControlCount = %d;\n\n", scalar @controls;
      print @declarations, "\n  $top u_unit (\n";
      print join(",\n", map { my $port = $_ =~ /^(clk|rst_n)$/ ? ($_ eq "clk" ? "clk_i" : "rst_ni") : $_; "    .$port($_)" } @connections), "\n  );\n\n";
      print "  function automatic string unknown_controls();\n    string list;\n    list = \"\";\n", @controls, "    return list;\n  endfunction\n\n";
      print "  function automatic string busy_controls();\n    string list;\n    list = \"\";\n", @busy, "    return list;\n  endfunction\n\n";
      print "  function automatic string unknown_data();\n    string list;\n    list = \"\";\n", @data, "    return list;\n  endfunction\n";
    }
  ' "$top" "$netlist" >"$unit/gate_unit_ports.svh" || fail "ports of $top not found in $netlist"

  delay_flops "$netlist" "$unit/netlist.v"
  log=$unit/reset_x.log
  start=$SECONDS
  if ! iverilog -g2012 -o "$unit/tb_gate_unit.vvp" -s tb_gate_unit -I"$unit" -I"$root/dv/gate" \
       dv/gate/tb_gate_unit.sv $icarus_cells dv/gate/slc_gate_macros.sv "$unit/netlist.v" \
       >"$unit/build.log" 2>&1; then
    grep -v 'sorry: ifnone' "$unit/build.log" | head -10 | sed 's/^/  /'
    fail "Icarus build failed, see $unit/build.log"
  fi
  timeout 3600 vvp -n "$unit/tb_gate_unit.vvp" >"$log" 2>&1
  reset_result "$log" $? $start "$label"
  exit
fi

# NETLIST
# The default is the slice netlist of the current RTL from make synth-slice.
# It is synthesized here when it is missing or older than the slice RTL.
# Synthesis keeps the slice's units as modules, and the copy is flattened
# because the steps below edit the netlist as the one module slc_slice.
if [ -z "$netlist" ]; then
  synth_netlist=$root/build/syn/synth_$variant/results/asap7/slc_slice/base/1_2_yosys.v
  files=()
  incdirs=()
  source "$root/syn/filelist.sh"
  expand "$root/syn/slice.f" "$root"
  reason=""
  if [ ! -f "$synth_netlist" ]; then
    reason="no slice netlist from make synth-slice"
  else
    for file in "${files[@]}" "$root"/rtl/include/*.svh; do
      if [ "$file" -nt "$synth_netlist" ]; then
        reason="slice netlist older than $(realpath --relative-to="$root" "$file")"
        break
      fi
    done
  fi
  if [ -n "$reason" ]; then
    echo "gate $variant: $reason, running synthesis (make synth-slice)"
    bash syn/synth.sh "$variant" slc_slice syn/slice.f || fail "slice synthesis failed"
  fi
  [ -f "$synth_netlist" ] || fail "no slice netlist at $synth_netlist"

  flat=$root/build/gate/$variant/synth
  mkdir -p "$flat"
  if [ ! -f "$flat/slc_slice.v" ] || [ "$synth_netlist" -nt "$flat/slc_slice.v" ]; then
    echo "gate $variant: flattening $synth_netlist"
    if ! TMPDIR=/tmp yosys -q -l "$flat/flatten.log" -p "
         read_verilog $synth_netlist
         setattr -mod -unset keep_hierarchy
         hierarchy -top slc_slice
         flatten
         write_verilog -noattr -noexpr $flat/slc_slice.v.new" >/dev/null 2>&1; then
      tail -5 "$flat/flatten.log"
      fail "flattening the slice netlist failed, see $flat/flatten.log"
    fi
    mv "$flat/slc_slice.v.new" "$flat/slc_slice.v"
  fi
  netlist=$flat/slc_slice.v
fi
[ -f "$netlist" ] || fail "no slice netlist at $netlist"
for test in $tests; do
  case $test in reset_x | smoke | random_mix) ;; *) fail "unknown test $test" ;; esac
done
selected() { [[ " $tests " == *" $1 "* ]]; }
build=$root/build/gate/$variant/$(basename "$netlist" .v)
mkdir -p "$build/include" "$build/icarus"
echo "gate $variant: slice netlist $netlist ($(md5sum <"$netlist" | cut -c1-12))"

# The netlist has no parameters, so the slice instance's overrides are given
# somewhere to land and checked against the variant it was built for.
read -r ports bits stamp <<<"$params"
perl -0pe '
  s/^module slc_slice\s*\(/module slc_slice_netlist #(parameter int unsigned NUM_PORTS = 0, parameter int unsigned SLICE_BITS = 0, parameter bit HAS_STAMP = 0) (/m or die "no module slc_slice\n";
  s/endmodule\s*\z/  initial if (NUM_PORTS != '"$ports"' || SLICE_BITS != '"$bits"' || HAS_STAMP != '"$stamp"')\n    \$fatal(1, "slice netlist built for other parameters");\nendmodule\n/ or die "no endmodule\n";
' "$netlist" >"$build/slc_slice_netlist.v.new" || fail "netlist $netlist is not a flat slc_slice"
update "$build/slc_slice_netlist.v"

# RTL SLICE
# The RTL slice runs beside the netlist under another name. Its outputs are
# compared with the netlist's, and its commit monitor feeds the bench's model.
sed 's/^module slc_slice$/module slc_slice_rtl/' rtl/slice/slc_slice.sv >"$build/slc_slice_rtl.sv.new"
grep -q '^module slc_slice_rtl$' "$build/slc_slice_rtl.sv.new" || fail "no module slc_slice in the slice RTL"
update "$build/slc_slice_rtl.sv"
awk -v build="$build" '
  $0 == "-F rtl/slice/slice.f" {
    while ((getline file <"rtl/slice/slice.f") > 0)
      print (file == "slc_slice.sv" ? build "/slc_slice_rtl.sv" : "rtl/slice/" file)
    found = 1
    next }
  { print }
  END { exit !found }
' dv/gate/gate_tb.f >"$build/gate_tb.f.new" || fail "no slice RTL in dv/gate/gate_tb.f"
update "$build/gate_tb.f"

# BENCH COPIES
# The bench's back doors reach into the RTL slice's RAMs, which the netlist
# does not have. The gate bench gets a copy without them that stops on use.
awk '
  /begin : gen_backdoor/ { skip = 1; found = 1
    print "  always @(negedge clk) if (bd_request) $fatal(1, \"no back door into the slice netlist\");"
    next }
  skip && /^  end$/ { skip = 0; next }
  !skip { print }
  END { exit !found }
' dv/top/tb_maint_tasks.svh >"$build/include/tb_maint_tasks.svh.new" || fail "back doors not found in the bench"
update "$build/include/tb_maint_tasks.svh"
sed 's/u_slice\.u_tagpipe\.u_commit_mon/u_slice.u_rtl.u_tagpipe.u_commit_mon/' dv/top/tb_top.sv >"$build/tb_top.sv.new"
grep -q 'u_slice\.u_rtl\.u_tagpipe\.u_commit_mon' "$build/tb_top.sv.new" || fail "commit trace not found in the bench"
update "$build/tb_top.sv"

status=0

# RESET FROM X
# Icarus keeps X, and the PDK's flops are UDPs that start at X, so only the
# reset brings them to a known value. The package copy drops
# PART_ENTRY_RESET, whose named assignment pattern Icarus cannot read.
icarus=$build/icarus
if selected reset_x; then
  sed '/PART_ENTRY_RESET/d' rtl/pkg/slc_pkg.sv >"$icarus/slc_pkg.sv"

  delay_flops "$build/slc_slice_netlist.v" "$icarus/slc_slice_netlist.v"

  log=$icarus/reset_x.log
  start=$SECONDS
  if ! iverilog -g2012 -o "$icarus/tb_gate_reset.vvp" -s tb_gate_reset -I"$root/rtl/include" -I"$root/dv/gate" \
       -P tb_gate_reset.NUM_PORTS="$ports" -P tb_gate_reset.SLICE_BITS="$bits" -P tb_gate_reset.HAS_STAMP="$stamp" \
       "$icarus/slc_pkg.sv" dv/gate/tb_gate_reset.sv $icarus_cells dv/gate/slc_gate_macros.sv \
       "$icarus/slc_slice_netlist.v" >"$icarus/build.log" 2>&1; then
    grep -v 'sorry: ifnone' "$icarus/build.log" | head -10 | sed 's/^/  /'
    echo "FAIL gate $variant reset_x, Icarus build failed, see $icarus/build.log"
    status=1
  else
    timeout 3600 vvp -n "$icarus/tb_gate_reset.vvp" >"$log" 2>&1
    reset_result "$log" $? $start "gate $variant reset_x" || status=1
  fi
else
  echo "gate $variant: reset_x not selected, not run"
fi

# CELL MODELS
# The combinational files carry the sequential primitives that Verilator
# cannot read. The guards skip them, and the flops come from the flow's
# Verilator models and our own for the asynchronous reset flop.
udp_guards=""
for udp in $(sed -n 's/^`define \(_udp_def_altos_[a-z0-9_]*\)$/\1/p' "$cells"/asap7sc7p5t_SIMPLE_RVT_*.v | sort -u); do
  udp_guards="$udp_guards +define+$udp"
done
cell_files="$logic_cells $cells/dff.v $cells/empty.v dv/gate/slc_gate_flops.v"

# BUILD
if ! selected smoke && ! selected random_mix; then
  echo "gate $variant: smoke and random_mix not selected, not run"
  exit $status
fi
obj=$build/tb_top
start=$SECONDS
echo "gate $variant: building the bench, log $obj.build.log"
# Every generated file is compiled on its own. Verilator otherwise joins them
# into one unit per build job, and GCC took over 20 minutes and 5 GB on one
# unit of the slc8 netlist's 440 MB of C++ without finishing it.
if ! verilator --binary --timing --assert --x-assign unique --x-initial unique \
     -Wno-fatal -Wno-lint -Wno-style -j "$jobs" --build-jobs "$jobs" --output-groups 0 \
     -CFLAGS -O1 $defines $udp_guards -I"$build/include" -I"$root/rtl/include" -I"$root/dv/top" \
     -Mdir "$obj" -o sim rtl/lint/verilator.vlt -f "$build/gate_tb.f" \
     $cell_files "$build/slc_slice_netlist.v" "$build/tb_top.sv" \
     --top-module tb_top >"$obj.build.log" 2>&1; then
  tail -20 "$obj.build.log"
  echo "FAIL gate $variant build, see $obj.build.log"
  exit 1
fi
echo "gate $variant: built in $((SECONDS - start)) s"

# RUNS
for test in smoke random_mix; do
  if ! selected $test; then
    echo "gate $variant: $test not selected, not run"
    continue
  fi
  log=$build/$test.log
  start=$SECONDS
  timeout 3600 "$obj/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 +seed="$seed" +test="$test" >"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^RESULT: PASS' "$log" && ! grep -q '%Error\|RESULT: FAIL' "$log"; then
    echo "PASS gate $variant $test seed $seed ($(sed -n 's/^RESULT: PASS [^,]*, //p' "$log"), $((SECONDS - start)) s)"
  else
    echo "FAIL gate $variant $test seed $seed, see $log"
    grep -m 3 '^ERROR\|%Error\|%Fatal\|RESULT: FAIL' "$log" | sed 's/^/  /'
    status=1
  fi
  grep '^gate slice' "$log" | sed 's/^/  /'
done
exit $status
