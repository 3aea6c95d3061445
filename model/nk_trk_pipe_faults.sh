#!/bin/bash
# Deliberate faults in copies of the tracker pipeline model; each run must fail.
# usage: model/nk_trk_pipe_faults.sh BUILD_DIR [NAME...]
set -u

model=$(cd "$(dirname "$0")" && pwd)/nk_trk_pipe.m
build=${1:?build folder}
shift
mkdir -p "$build"

# name | sed expressions separated by ';;'
faults=(
  "no_t4_forward|s/  elsif writes_slot(t4, s) then/  elsif false then/"
  "no_t3_forward|s/  if writes_slot(t3, s) then/  if false then/"
  "free_flags_only|s/if maps_key_to_bin(e, t2.key, t2.bin) \& bin_empty/if bin_empty/"
  "free_no_visit|s/ \& !visit_open(t2.bin)//"
  "flag_clear_unheld|s/    if !(set_t3 \& t3.bin = rd_bin \& t3.par = old_par) then/    if true then/"
  "credit_at_issue|s/  credits := credits + 1;/  credits := credits;/;;s/    spec := spec + 1;/    spec := spec + 1; credits := credits + 1;/"
  "late_wake_only|s/    wake := take_t3;/    wake := false;/"
  "read_collision_unknown|s/      next_rd_bit := false;/      undefine next_rd_bit;/"
  "clear_beats_set|s/    if !(set_t3 \& t3.par = clr_par) then/    if true then/;;s/  if set_t3 then/  if set_t3 \& !(clr_write \& clr_write_par = t3.par) then/"
  "park_no_squash|s/  if park_now \& t1.kind = OP_LOOKUP then/  if false then/;;s/  if park_now \& t0.kind = OP_LOOKUP then/  if false then/;;s/  if park_now \& issued.kind = OP_LOOKUP then/  if false then/"
)

status=0
for entry in "${faults[@]}"; do
  name=${entry%%|*}
  edits=${entry#*|}
  if [ $# -gt 0 ] && [[ " $* " != *" $name "* ]]; then
    continue
  fi
  copy=$build/fault_$name.m
  cp "$model" "$copy"
  before=$(md5sum < "$copy")
  IFS=$'\n' read -r -d '' -a list < <(printf '%s' "$edits" | sed 's/;;/\n/g'; printf '\0')
  for edit in "${list[@]}"; do
    sed -i "$edit" "$copy"
  done
  if [ "$(md5sum < "$copy")" = "$before" ]; then
    echo "$name: edit did not apply"
    status=1
    continue
  fi
  rumur --deadlock-detection off --threads 4 --pack-state off --scalarset-schedules off \
    "$copy" -o "$build/fault_$name.c" > /dev/null 2>&1 &&
    gcc -O2 -mcx16 -o "$build/fault_$name" "$build/fault_$name.c" -lpthread || {
    echo "$name: build failed"
    status=1
    continue
  }
  timeout 600 "$build/fault_$name" > "$build/fault_$name.log" 2>&1
  rc=$?
  reason=$(grep -A2 'error trace for' "$build/fault_$name.log" | sed -n 3p | sed 's/^[[:space:]]*//')
  if [ -z "$reason" ]; then
    reason=$(grep -m1 -i 'liveness\|failed' "$build/fault_$name.log" | sed 's/^[[:space:]]*//')
  fi
  steps=$(grep -c '^Rule "cycle"' "$build/fault_$name.log")
  if [ $rc -eq 0 ]; then
    echo "$name: NOT CAUGHT"
    status=1
  else
    echo "$name: caught after $steps cycles: $reason"
  fi
done
exit $status
