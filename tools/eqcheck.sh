#!/usr/bin/env bash
# Equivalence of a netlist and its RTL

set -euo pipefail
if [ $# -ne 5 ]; then
  echo "eqcheck.sh: expected TOP FILELIST NETLIST STAGES OUTDIR, got '$*'" >&2
  exit 2
fi
top=$1 filelist=$2 netlist=$3 stages=$4 outdir=$5

# A piece of a design names its netlist module, parameters and further boxes
net_top=${EQ_NET_TOP:-$top}
read -r -a parameters <<< "${EQ_PARAMETERS:-}"
read -r -a extra_boxes <<< "${EQ_BOXES:-}"
for name in EQ_LIBS EQ_MACROS EQ_CLOCK EQ_WALL EQ_MEMORY; do
  if [ -z "${!name:-}" ]; then
    echo "eqcheck.sh: $name is not set" >&2
    exit 2
  fi
done
for file in "$filelist" "$netlist" $EQ_LIBS; do
  test -f "$file" || { echo "eqcheck.sh: $file is missing" >&2; exit 2; }
done
test -d "$stages" || { echo "eqcheck.sh: stages folder $stages is missing" >&2; exit 2; }

# Lay the inputs one folder below the real working folder, which the checker requires
rm -rf "$outdir"
mkdir -p "$outdir/in/lib"
outdir=$(cd "$outdir" && pwd -P)
cp "$netlist" "$outdir/in/net.v"
cp -r "$stages" "$outdir/in/stages"
libs=()
lib_options=()
for lib in $EQ_LIBS; do
  name=$(basename "$lib" .gz)
  case $lib in
    *.gz) gzip -dc "$lib" > "$outdir/in/lib/$name" ;;
    *) cp "$lib" "$outdir/in/lib/$name" ;;
  esac
  libs+=("in/lib/$name")
  lib_options+=(--lib "$outdir/in/lib/$name")
done

# Write the reference from the RTL, with the macros as boxes
echo "eqcheck: reference of $top ${parameters[*]} from $filelist, boxes ${extra_boxes[*]:-none} besides the macros"
boxes=()
for macro in $EQ_MACROS "${extra_boxes[@]}"; do
  boxes+=(--blackbox "$macro")
done
parameter_options=()
for parameter in "${parameters[@]}"; do
  parameter_options+=(-G "$parameter")
done
gatesyn ref --top "$top" --ignore-assertions "${parameter_options[@]}" "${lib_options[@]}" "${boxes[@]}" \
  --findings "$outdir/in/findings.txt" -o "$outdir/in/ref.v" -f "$filelist"

# Give each boxed instance of the netlist the box that the reference made for the same instance,
# since the reference names a box after its parameters
if [ ${#extra_boxes[@]} -gt 0 ]; then
  python3 - "$outdir/in/ref.v" "$outdir/in/net.v" "${extra_boxes[@]}" <<'RENAME'
import re, sys
ref, net, *boxes = sys.argv[1:]
pattern = re.compile(r"^(\s*)(\S+)(\s+)(\\\S+|\w+)(\s*\()")
names = {}
for line in open(ref):
    match = pattern.match(line)
    if match and any(match[2] == box or match[2].startswith(box + "__") for box in boxes):
        names[match[4]] = match[2]
lines = open(net).readlines()
renamed = 0
for index, line in enumerate(lines):
    match = pattern.match(line)
    if match and match[4] in names and match[2] != names[match[4]]:
        lines[index] = match[1] + names[match[4]] + line[match.end(2):]
        renamed += 1
open(net, "w").writelines(lines)
print(f"eqcheck: {renamed} boxed instances of the netlist take the reference's boxes")
if renamed != len(names):
    sys.exit(f"eqcheck: the reference boxes {len(names)} instances, the netlist {renamed}")
RENAME
fi

# Let an x of the reference take any value where the findings name one
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$outdir/in/findings.txt"; then
  golden_x=dont_care
  echo "eqcheck: the reference holds x values (see in/findings.txt), so golden_x is dont_care"
fi

# Write the job
quoted=$(printf "'%s', " "${libs[@]}")
cat > "$outdir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$net_top'
liberty_files: [${quoted%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['$EQ_CLOCK']
hints: ['in/stages']
budget_wall_s: $EQ_WALL
budget_rss_gb: $EQ_MEMORY
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

# Prove the netlist; only exit 0 is a proof
echo "eqcheck: proving $net_top of $netlist against $top, limits $EQ_WALL s and $EQ_MEMORY GB"
status=0
(cd "$outdir" && eqcheck --config job.yaml) || status=$?
case $status in
  0) echo "eqcheck: $top EQUIVALENT" ;;
  1) echo "eqcheck: $top NOT EQUIVALENT, see $outdir/eqcheck.log" ;;
  2) echo "eqcheck: $top UNDECIDED (no answer within the limit), see $outdir/eqcheck.log" ;;
  *) echo "eqcheck: the check did not run (exit $status), see $outdir/eqcheck.log" ;;
esac
exit $status
