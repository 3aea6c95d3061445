#!/usr/bin/env bash
# eqcheck of one netlist against its RTL: equiv.sh TOP FOLDER FILE_LIST NETLIST [name=value ..]
# environment: SYN_CELL_LIBS, SYN_MACRO_LIBS, SYN_MACRO_NAMES, PHYSICAL_CELLS, EQUIV_BOXES,
# EQUIV_WALL, EQUIV_THREADS
set -euo pipefail

top=$1
folder=$(realpath "$2")
file_list=$3
netlist=$4
shift 4
parameters=("$@")

# eqcheck refuses inputs in its own folder, so they go one level down
inputs=$folder/in
mkdir -p "$inputs"

# reference, with the register files as boxes compared at their pins
reference_options=(--top "$top" --ignore-assertions)
for library in $SYN_CELL_LIBS $SYN_MACRO_LIBS; do
  reference_options+=(--lib "$library")
done
for macro in $SYN_MACRO_NAMES; do
  reference_options+=(--blackbox "$macro")
done
for parameter in "${parameters[@]}"; do
  reference_options+=(-G "$parameter")
done

# units proved on their own are boxes here, named by their parameters as in synthesis
if [ -n "${EQUIV_BOXES:-}" ]; then
  for box in $EQUIV_BOXES; do
    reference_options+=(--blackbox "$box")
  done
  reference_options+=(--boxes-by-parameters)
fi
gatesyn ref "${reference_options[@]}" -o "$inputs/reference.v" \
  --findings "$inputs/findings.txt" -f "$file_list" > "$folder/reference.log" 2>&1 || {
  echo "equiv $top: no reference, see $folder/reference.log"
  exit 1
}

# An x that the RTL leaves open (a read past the end of an array, a case without default)
# may take any value in the netlist, so such findings switch the job to dont_care.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$inputs/findings.txt"; then
  golden_x=dont_care
fi

# Fill, tap and decap cells of a routed netlist are missing from the libraries and have no
# pins. The copy leaves out exactly those instances, one line each with no connection, so
# that the job can run under no_guess, where eqcheck refuses any other cell it would drop.
awk -v physical="$PHYSICAL_CELLS" '
  BEGIN { n = split(physical, names, " "); for (i = 1; i <= n; i++) cell[names[i]] = 1 }
  $1 in cell && $0 ~ /^[ \t]*[A-Za-z0-9_]+[ \t]+[^ \t(]+[ \t]*\([ \t]*\)[ \t]*;[ \t]*$/ {
    dropped[$1]++
    next
  }
  { print }
  END { for (name in dropped) print name, dropped[name] > "/dev/stderr" }
' "$netlist" > "$inputs/netlist.v" 2> "$folder/physical.txt"

libraries=""
for library in $SYN_CELL_LIBS $SYN_MACRO_LIBS; do
  libraries+="${libraries:+, }'$library'"
done
hints=""
if [ -d "$inputs/stages" ]; then
  hints="hints: ['in/stages']"
fi

cat > "$folder/job.yaml" <<EOF
input_paths:
  - ['in/reference.v', 'in/reference.v.boxes']
  - ['in/netlist.v', 'in/reference.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
$hints
no_guess: true
threads: ${EQUIV_THREADS:-2}
budget_wall_s: ${EQUIV_WALL:-1800}
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF

# only exit 0 is a pass; 2 (no answer) fails like a difference
start=$(date +%s)
set +e
(cd "$folder" && eqcheck --config job.yaml > run.log 2>&1)
code=$?
set -e
seconds=$(( $(date +%s) - start ))
# instances of library cells and macros, without physical cells and boxes
cells=$(awk -v skip="$PHYSICAL_CELLS ${EQUIV_BOXES:-}" '
  BEGIN { n = split(skip, names, " "); for (i = 1; i <= n; i++) skipped[names[i]] = 1 }
  $1 ~ /^[A-Za-z_][A-Za-z0-9_]*$/ && $2 ~ /^[^(;]+$/ && $3 ~ /^\(/ {
    master = $1
    sub(/__[0-9a-f]+$/, "", master)
    if (master !~ /^(module|input|output|inout|wire|assign|reg)$/ && !(master in skipped)) count++
  }
  END { print count + 0 }' "$inputs/netlist.v")
case $code in
  0) verdict=equivalent ;;
  1) verdict="not equivalent" ;;
  2) verdict="no answer" ;;
  *) verdict="could not run (exit $code)" ;;
esac
physical=$(awk '{count += $2} END {print count + 0}' "$folder/physical.txt")
echo "equiv $top ${parameters[*]}: $verdict in $seconds s, $cells cells ($physical physical left out), golden_x $golden_x, see $folder" \
  | tee "$folder/result.txt"
[ $code -eq 0 ]
