#!/usr/bin/env bash
# proves a mutant equivalent to the original RTL: dv/mutants/equiv.sh ID
# loop-bound and default-value mutants are compared by eqy with matched registers as cut points;
# a mutant on a net that only a checker reads by the equivalence passes of Yosys on the flat unit;
# reset-value and state mutants by a miter of both modules from reset, closed by PDR
set -eu
id=$1
table=dv/mutants/mutants.tsv
work=build/mutants/equiv/$id
row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "no row $id"; exit 2; }
IFS=$'\t' read -r _ file line _ old new _ source <<<"$row"

# module, parameters, the files it needs and any outputs left out of the comparison
ignore=""
state=""
lower=""
blackbox=""
files=$file
entry_parts="rtl/tracker/vhn_trk_chain.v rtl/tracker/vhn_trk_fields.v"
case $id in
  M25 | M35) top=vhn_atomic_io params="TRK_N=32" method=eqy ;;
  M28) top=vhn_rcfg_err params="" method=eqy files="$file rtl/common/vhn_onehot_enc.v rtl/common/vhn_onehot_mux.v" ;;
  M03) top=vhn_trk_entry params="" method=pdr state=evict_q files="$file $entry_parts" ;;
  M32) top=vhn_trk_entry params="" method=pdr state=mwr_due_q files="$file $entry_parts" ;;
  M36) top=vhn_trk_entry params="" method=pdr state=dirty_q files="$file $entry_parts" ;;
  M33) top=vhn_reconfig params="" method=pdr state=aborting_q files="$file rtl/common/vhn_onehot_enc.v rtl/common/vhn_onehot_mux.v rtl/reconfig/vhn_rcfg_cmd.v rtl/reconfig/vhn_rcfg_err.v rtl/reconfig/vhn_rcfg_socket.v rtl/reconfig/vhn_rcfg_sweep.v" ;;
  M62) top=vhn_trk_pick_sweep params="N=8 ID_W=3" method=pdr state=owed_sweep_q files="$file rtl/common/vhn_rr_arb.v rtl/common/vhn_onehot_enc.v" ;;
  M12) top=vhn_trk_entry params="" method=pdr state=has_way_q files="$file $entry_parts" ;;
  M66) top=vhn_trk_alloc params="TRK_N=8 TRK_WB_N=2 TRK_EV_N=2 TRK_SWEEP_N=2" method=pdr state=ev_valid lower=1 ;;
  *) echo "no proof set up for $id"; exit 2 ;;
esac

rm -rf "$work"
mkdir -p "$work/gate"
cp "$file" "$work/gate/"
mutated=$work/gate/$(basename "$file")
n=$line
if [ "$(sed -n "${n}p" "$file" | sed 's/^ *//')" != "$source" ]; then
  n=$(grep -n -F -x -- "$source" <(sed 's/^ *//' "$file") | cut -d: -f1 |
    awk -v l="$line" '{ d = $1 - l; if (d < 0) d = -d; if (NR == 1 || d < best) { best = d; n = $1 } } END { print n }')
fi
OLD="$old" NEW="$new" LINE="$n" awk '
  NR == ENVIRON["LINE"] { i = index($0, ENVIRON["OLD"]); $0 = substr($0, 1, i - 1) ENVIRON["NEW"] substr($0, i + length(ENVIRON["OLD"])) }
  { print }' "$file" >"$mutated.new"
mv "$mutated.new" "$mutated"
diff "$file" "$mutated" || true

gold_files=$(for f in $files; do echo "$PWD/$f"; done | tr '\n' ' ')
gate_files=$(echo "$gold_files" | sed "s|$PWD/$file|$PWD/$mutated|")
chparam=""
for p in $params; do chparam="$chparam chparam -set ${p%%=*} ${p#*=} $top;"; done
read_cmd="read_verilog -sv -I$PWD/rtl/include"
# the RAM macros of the layout config, as cells of the platform's libraries
ram_libs=$(for macro in $(sed -n 's/^export MACRO_NAMES = //p' syn/config.mk); do
  echo "$FLOW_HOME/platforms/asap7/lib/NLDM/$macro.lib"
done | tr '\n' ' ')
macros="read_liberty -lib $ram_libs"
[ -z "$blackbox" ] || macros="$macros
read_verilog -lib -sv -I$PWD/rtl/include $PWD/$blackbox"

# every net of the two flat designs is matched by name and proved equal by induction over the
# matched registers
if [ "$method" = equiv ]; then
  cat >"$work/$id.ys" <<YS
$macros
$read_cmd $gold_files
$chparam
prep -top $top
flatten
memory_map
opt_clean
rename $top gold
design -stash gold
$macros
$read_cmd $gate_files
$chparam
prep -top $top
flatten
memory_map
opt_clean
rename $top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
YS
  (cd "$work" && yosys -ql equiv.log "$id.ys") || { tail -20 "$work/equiv.log"; echo "$id not proved"; exit 1; }
  echo "$id equivalent"
  exit 0
fi

if [ "$method" = eqy ]; then
  cat >"$work/$id.eqy" <<EQY
[gold]
$macros
$read_cmd $gold_files
$chparam
prep -top $top
memory_map

[gate]
$macros
$read_cmd $gate_files
$chparam
prep -top $top
memory_map

[strategy sat]
use sat
depth 5
EQY
  # a default that only exists for an out-of-range index, the flag of an index in range, or a loop
  # variable, is not matched as a net
  case $id in
    M25 | M35) nets="arr_wide arr_atomic arr_hit alu_load" ;;
    *) nets="" ;;
  esac
  if [ -n "$nets" ]; then
    printf '\n[match %s]\n' "$top" >>"$work/$id.eqy"
    for net in $nets; do printf 'gold-nomatch %s\ngate-nomatch %s\n' "$net" "$net" >>"$work/$id.eqy"; done
  fi
  (cd "$work" && eqy -j 4 -f "$id.eqy" >eqy.log 2>&1) || { tail -20 "$work/eqy.log"; echo "$id not proved"; exit 1; }
  grep -q "DONE (PASS" "$work/eqy.log" || { tail -20 "$work/eqy.log"; echo "$id not proved"; exit 1; }
  echo "$id equivalent"
  exit 0
fi

# miter from reset: every input free except reset, which is asserted in the second cycle.
# every register but the mutated one is compared too, and the two copies are assumed equal
# in the first cycle only, because registers without reset would otherwise start apart
drop="flatten; memory_map; opt_clean; expose -dff w:*"
[ -z "$state" ] || drop="flatten; memory_map; opt_clean; expose -dff w:* w:$state %d"
# x constants become zero alike in both copies, since the model checker takes no x
drop="$drop; setundef -zero"
[ -z "$ignore" ] || drop="$drop; delete -port w:$ignore"
# the model checker takes no x bits, and some are left by the gate mapping that it does itself
# unless the design is mapped first
lower_cmd=""
[ -z "$lower" ] || lower_cmd="techmap; opt -fast; setundef -zero"
cat >"$work/top.sv" <<'SV'
module top (
    input wire clk,
    input wire rst_n
);
  reg [1:0] cycle = 2'd0;
  always @(posedge clk) if (cycle != 2'd2) cycle <= cycle + 2'd1;

  wire trigger;
  miter m (
      .in_clk  (clk),
      .in_rst_n(rst_n && cycle != 2'd1),
      .trigger (trigger)
  );
  always @(*) if (cycle == 2'd0) assume (!trigger);
endmodule
SV
cat >"$work/$id.sby" <<SBY
[options]
mode prove

[engines]
abc pdr

[script]
$macros
$read_cmd $gold_files
$chparam
prep -top $top
$drop
flatten
rename $top gold
design -stash gold
$macros
$read_cmd $gate_files
$chparam
prep -top $top
$drop
flatten
rename $top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
delete -port miter/w:in_* miter/w:in_clk miter/w:in_rst_n %u %d
setundef -undriven -anyseq
read_verilog -formal top.sv
hierarchy -top top
flatten
prep -top top
setundef -zero
$lower_cmd

[files]
top.sv
SBY
(cd "$work" && sby -f "$id.sby" >sby.log 2>&1) || { tail -20 "$work/sby.log"; echo "$id not proved"; exit 1; }
grep -q "DONE (PASS" "$work/sby.log" || { tail -20 "$work/sby.log"; echo "$id not proved"; exit 1; }
echo "$id equivalent"
