#!/bin/sh
# Proves a netlist equal to its RTL with eqcheck. The environment names the inputs:
# EQ_TOP, EQ_PARAMS, EQ_FILES, EQ_LIBS, EQ_NETLIST, EQ_STAGES, EQ_OUT, EQ_BUDGET_S,
# EQ_RSS_GB if the check may use more than 7 GB, and EQ_BLACKBOXES for sub-units that
# the netlist holds as blocks of their own layout, named as the reference's boxes or not.
# The exit code is eqcheck's, so only 0 is a pass.
set -e

# INPUTS
# eqcheck refuses inputs in its working folder, so they sit one folder below it.
rm -rf "$EQ_OUT"
mkdir -p "$EQ_OUT/in"
cp "$EQ_NETLIST" "$EQ_OUT/in/net.v"
cp -r "$EQ_STAGES" "$EQ_OUT/in/st"

lib_flags=""
lib_list=""
for lib in $EQ_LIBS; do
  lib_flags="$lib_flags --lib $lib"
  lib_list="$lib_list${lib_list:+, }'$lib'"
done
param_flags=""
for param in $EQ_PARAMS; do
  param_flags="$param_flags -G $param"
done
box_flags=""
for box in $EQ_BLACKBOXES; do
  box_flags="$box_flags --blackbox $box"
done

# REFERENCE
gatesyn ref --top "$EQ_TOP" $lib_flags $param_flags $box_flags -I rtl -y rtl \
  --findings "$EQ_OUT/in/ref.findings" -o "$EQ_OUT/in/ref.v" $EQ_FILES \
  > "$EQ_OUT/ref.log" 2>&1

# BLOCK NAMES
# The reference names a box at other than its default parameters by the module and a
# hash of them, and the netlist by the name of that block's layout. Each block instance
# of the netlist takes the name of the box at the same instance of the reference.
if [ -n "$EQ_BLACKBOXES" ]; then
  awk -v boxes="$EQ_BLACKBOXES" '
    BEGIN { count = split(boxes, list, " "); for (i = 1; i <= count; i++) box[list[i]] = 1 }
    FNR == NR {
      if ($0 ~ /^ +[A-Za-z_][A-Za-z0-9_]* +[^ ]+ +\(/) {
        module = $1; sub(/__[0-9a-f]+$/, "", module)
        if (module in box) { name[$2] = $1; base[$2] = module }
      }
      next
    }
    $0 ~ /^ +[A-Za-z_][A-Za-z0-9_]* +[^ ]+ +\(/ && ($2 in name) {
      if (index($1, base[$2]) != 1) {
        print "block " $2 " is " $1 " in the netlist and " name[$2] " in the reference" > "/dev/stderr"
        failed = 1
      }
      seen[$2] = 1
      match($0, /^ +/)
      lead = substr($0, 1, RLENGTH)
      line = $0
      sub(/^ +[A-Za-z_][A-Za-z0-9_]*/, lead name[$2], line)
      print line
      next
    }
    { print }
    END {
      for (instance in name) if (!(instance in seen)) {
        print "block " instance " of the reference is not in the netlist" > "/dev/stderr"
        failed = 1
      }
      exit failed
    }' "$EQ_OUT/in/ref.v" "$EQ_OUT/in/net.v" > "$EQ_OUT/in/net_boxes.v"
  mv "$EQ_OUT/in/net_boxes.v" "$EQ_OUT/in/net.v"
fi

# JOB
# A unit without a clock, such as a table of pure logic, is checked without one.
clocks="['clk']"
grep -q '^  input clk;' "$EQ_OUT/in/ref.v" || clocks="[]"

write_job() {
  cat > "$EQ_OUT/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$EQ_TOP'
verilog_design2_top: '$EQ_TOP'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: $clocks
hints: ['in/st']
budget_wall_s: $EQ_BUDGET_S
budget_rss_gb: ${EQ_RSS_GB:-7}
threads: 2
report_json: 'report.json'
JOB
}

# CHECK
# The first run lets no x of the reference pass. Where that finds no answer and the
# findings name x, undriven nets or case pragmas, the run is repeated with those
# as don't-care, and golden_x.txt tells which claim was proved.
cd "$EQ_OUT"
set +e
golden_x=free
write_job
eqcheck --config job.yaml > check.log 2>&1
status=$?
if [ $status -ne 0 ] && grep -Eq '^(x|undriven|full_case|parallel_case) ' in/ref.findings; then
  mv check.log check_free.log
  golden_x=dont_care
  write_job
  eqcheck --config job.yaml > check.log 2>&1
  status=$?
fi
echo "$golden_x" > golden_x.txt
tail -n 5 check.log
exit $status
