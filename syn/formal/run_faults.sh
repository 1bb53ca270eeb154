#!/usr/bin/env bash
# Applies each planted fault to a copy of the sources and expects its proof to fail.
set -u
out=${1:-build/formal/faults}
rm -rf "$out"
mkdir -p "$out"
missed=0

# name|file|old text|new text|sby file|task
faults=(
  "fifo_read_ptr|rtl/cbtm_fifo.sv|assign out_data = mem[rd_ptr];|assign out_data = mem[wr_ptr];|syn/formal/cbtm_stream.sby|fifo4"
  "fifo_overflow|rtl/cbtm_fifo.sv|assign in_ready = (count != FULL);|assign in_ready = 1'b1;|syn/formal/cbtm_stream.sby|fifo3"
  "fiforam_bypass_order|rtl/cbtm_fifo_ram.sv|assign bypass = push && (ram_count == '0) && room;|assign bypass = push && room;|syn/formal/cbtm_stream.sby|fiforam4"
  "fiforam_pending_ignored|rtl/cbtm_fifo_ram.sv|assign room = (3'(held) + 3'(read_pending)) < SLOT_COUNT;|assign room = 3'(held) < SLOT_COUNT;|syn/formal/cbtm_stream.sby|equiv4"
  "skid_spare_lost|rtl/cbtm_skid.sv|out_data <= spare_valid ? spare_data : in_data;|out_data <= in_data;|syn/formal/cbtm_stream.sby|skid"
  "free_direct_kept|rtl/cbtm_desc_free.sv|assign keep = free_valid && !take_direct;|assign keep = free_valid;|syn/formal/cbtm_desc_store.sby|bmc"
  "pop_head_forward|rtl/cbtm_desc_store.sv|if (p2_valid && (p2_queue == p1_queue)) begin|if (1'b0) begin|syn/formal/cbtm_desc_store.sby|bmc"
  "release_link_ignored|rtl/cbtm_desc_store.sv|assign new_head = p2_release ? p2_link : link_rd.next;|assign new_head = link_rd.next;|syn/formal/cbtm_desc_store.sby|bmc"
  "read_link_stale|rtl/cbtm_desc_store.sv|assign read_link = r2_link_hit ? r2_link : link_rd;|assign read_link = link_rd;|syn/formal/cbtm_desc_store.sby|bmc"
  "read_with_head_pop|rtl/cbtm_desc_store.sv|assign pop.read_ready = cfg.sys_ready && !(pop.req_valid && (pop.req_kind == POP_HEAD));|assign pop.read_ready = cfg.sys_ready;|syn/formal/cbtm_desc_store.sby|bmc"
  "more_off_by_one|rtl/cbtm_desc_store.sv|assign p1_depth = p1_enq.count - p1_count_next;|assign p1_depth = p1_enq.count - p1_deq.count;|syn/formal/cbtm_desc_store.sby|bmc"
  "second_link_stale|rtl/cbtm_desc_store.sv|assign read_second = r2_second_hit ? r2_second : second_rd;|assign read_second = second_rd;|syn/formal/cbtm_desc_store.sby|second"
  "second_link_at_tail|rtl/cbtm_desc_store.sv|assign second_wr_addr = e1_state.previous_tail;|assign second_wr_addr = e1_state.tail;|syn/formal/cbtm_desc_store.sby|second"
  "wheel_tail_forward|rtl/cbtm_wheel.sv|assign tail_before = (last_commit && last_commit_slot == stage2_slot)|assign tail_before = (1'b0 && last_commit_slot == stage2_slot)|syn/formal/cbtm_wheel.sby|bmc"
  "wheel_head_overwrite|rtl/cbtm_wheel.sv|.wr_en  (commit && !commit_occupied),|.wr_en  (commit),|syn/formal/cbtm_wheel.sby|bmc"
  "wheel_scan_early|rtl/cbtm_wheel_scan.sv|budget_value[BIT_W-1:0] > BIT_W'(unsigned'(i))|budget_value[BIT_W-1:0] >= BIT_W'(unsigned'(i))|syn/formal/cbtm_wheel.sby|bmc"
  "wheel_late_ignored|rtl/cbtm_wheel.sv|assign stage0_late = stage0_offset[POINT_W-1];|assign stage0_late = 1'b0;|syn/formal/cbtm_wheel.sby|bmc"
  "group_charge_extra|rtl/cbtm_group_charge.sv|sum_2        <= old_1 + SUM_W'(add_charge_1);|sum_2        <= old_1 + SUM_W'(add_charge_1) + 1'b1;|syn/formal/cbtm_group.sby|bmc"
  "group_park_class_lost|rtl/cbtm_group_admit.sv|assign list_read_list  = {stage_op[3].item.entry.group, stage_op[3].item.entry.cls};|assign list_read_list  = {stage_op[3].item.entry.group, class_t'(0)};|syn/formal/cbtm_group.sby|bmc"
  "return_send_over_room|rtl/cbtm_group_return.sv|&& !held_5 && (pass_5.drain|&& !held_5 && (1'b1|syn/formal/cbtm_group_return.sby|proj"
  "project_own_class_only|rtl/cbtm_group_project.sv|counted[c] = !paused[c] && class_t'(c) <= cls;|counted[c] = !paused[c] && class_t'(c) == cls;|syn/formal/cbtm_group_return.sby|proj"
  "return_timer_silent|rtl/cbtm_group_return.sv|request[timer_group] <= 1'b1;|request[timer_group] <= 1'b0;|syn/formal/cbtm_group_return.sby|pass"
  "charge_second_forward_lost|rtl/cbtm_group_charge.sv|add_last_group == second_group_1|1'b0|syn/formal/cbtm_group_charge.sby|prove"
  "charge_first_fresh_lost|rtl/cbtm_group_charge.sv|add_valid_2 && add_class_2 == class_t'(c) && add_group_2 == first_group_1|1'b0|syn/formal/cbtm_group_charge.sby|prove"
  "return_step_total_short|rtl/cbtm_group_return.sv|step_total_5 <= total_5 + TOTAL_W'(charge_5);|step_total_5 <= total_5;|syn/formal/cbtm_group_return.sby|charges"
)

for entry in "${faults[@]}"; do
  IFS='|' read -r name file old new sby task <<< "$entry"
  copy="$out/$name"
  mkdir -p "$copy"
  cp -r rtl syn "$copy/"
  python3 - "$copy/$file" "$old" "$new" <<'PY'
import sys
path, old, new = sys.argv[1:]
text = open(path).read()
if text.count(old) == 1:
    open(path, "w").write(text.replace(old, new))
PY
  if cmp -s "$file" "$copy/$file"; then
    echo "fault $name: not applied"
    missed=1
    continue
  fi
  (cd "$copy" && sby -f --prefix run "$sby" "$task" > sby.log 2>&1)
  status=$(cut -d' ' -f1 "$copy/run_$task/status" 2>/dev/null)
  # The witness converter can stop with ERROR after the engine has already
  # returned FAIL (seen on the DEPTH=3 FIFO), so the engine status decides.
  if [ "$status" = "FAIL" ] || grep -q "Status returned by engine: FAIL" "$copy/sby.log"; then
    failed=$(grep -oE 'Assert failed in [^:]*: [^ ]*|[^ ]*\.ap_[a-z_]+' "$copy/sby.log" | sort -u | head -3 | tr '\n' ' ')
    echo "fault $name: caught, status $status ($failed)"
  else
    echo "fault $name: NOT caught (status ${status:-none})"
    missed=1
  fi

  # concurrent forms in simulation
  if [ "$sby" = "syn/formal/cbtm_stream.sby" ]; then
    if ! (cd "$copy" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
        --Mdir sim --top-module cbtm_stream_formal_tb rtl/cbtm_ram_1r1w.sv rtl/cbtm_fifo_ram.sv rtl/cbtm_fifo.sv rtl/cbtm_skid.sv \
        syn/formal/cbtm_stream_formal.sv syn/formal/cbtm_stream_token_checker.sv \
        syn/formal/cbtm_stream_bind.sv syn/formal/cbtm_stream_formal_tb.sv > sim.log 2>&1); then
      echo "fault $name: simulation build failed"
      missed=1
    elif (cd "$copy" && ./sim/Vcbtm_stream_formal_tb > run.log 2>&1); then
      echo "fault $name: NOT caught in simulation"
      missed=1
    else
      echo "fault $name: caught in simulation ($(grep -m1 -oE 'Assertion failed in [^:]*: .*' "$copy/run.log"))"
    fi
  fi
done

exit $missed
