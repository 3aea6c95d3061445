[tasks]
arbiter queues watch_none induct
arbiter_wait queues watch_none induct_long
queue_fp queues one_queue watch_fp induct
queue_lp queues one_queue watch_lp induct
queue_np queues one_queue watch_np full
queue_fc queues one_queue watch_fc induct
queue_lc queues one_queue watch_lc induct
queue_fp_ram queues one_queue room_fp induct_ram
queue_fc_ram queues one_queue room_fc induct_ram
queue_lp_ram queues one_queue room_lp induct_ram
order_lp order watch_fp_lp induct
order_np order watch_fp_lp_np induct
order_fc order watch_fp_lp_fc induct
order_lc order watch_fp_lp_fc_lc induct
reach
reach_ram
progress progress_model
progress_step progress_model
c_arbiter queues c_watch_none induct
c_arbiter_wait queues c_watch_none induct_long
c_queue_lp queues one_queue c_watch_lp induct
c_order_lp order c_watch_fp_lp induct
c_order_np order c_watch_fp_lp_np induct
c_order_fc order c_watch_fp_lp_fc induct
c_order_lc order c_watch_fp_lp_fc_lc induct

[options]
full: mode prove
induct: mode prove
induct: depth 4
induct_long: mode prove
induct_long: depth 14
induct_ram: mode prove
induct_ram: depth 6
reach: mode cover
reach: depth 16
reach_ram: mode cover
reach_ram: depth 12
progress: mode bmc
progress: depth 21
progress_step: mode prove
progress_step: depth 18
timeout 600

[engines]
full: abc pdr
induct: smtbmc bitwuzla
induct_long: smtbmc bitwuzla
induct_ram: smtbmc bitwuzla
reach: smtbmc bitwuzla
reach_ram: smtbmc bitwuzla
progress: abc bmc3
progress_step: smtbmc --induction bitwuzla

[script]
watch_none: read_slang -U SYNTHESIS -f files.f --top nk_egress_q_formal -G WATCH=5'b00000
watch_fp: read_slang -U SYNTHESIS -f files.f --top nk_egress_q_formal -G WATCH=5'b00001
watch_lp: read_slang -U SYNTHESIS -f files.f --top nk_egress_q_formal -G WATCH=5'b00010
watch_np: read_slang -U SYNTHESIS -f files.f --top nk_egress_q_formal -G WATCH=5'b00100
watch_fc: read_slang -U SYNTHESIS -f files.f --top nk_egress_q_formal -G WATCH=5'b01000
watch_lc: read_slang -U SYNTHESIS -f files.f --top nk_egress_q_formal -G WATCH=5'b10000
watch_fp_lp: read_slang -U SYNTHESIS -f files.f --top nk_egress_q_formal -G WATCH=5'b00011
watch_fp_lp_np: read_slang -U SYNTHESIS -f files.f --top nk_egress_q_formal -G WATCH=5'b00111
watch_fp_lp_fc: read_slang -U SYNTHESIS -f files.f --top nk_egress_q_formal -G WATCH=5'b01011
watch_fp_lp_fc_lc: read_slang -U SYNTHESIS -f files.f --top nk_egress_q_formal -G WATCH=5'b11011
room_fp: read_slang -U SYNTHESIS -f files.f --top nk_egress_q_formal -G WATCH=5'b00001 -G ROOM_BEATS=4
room_fc: read_slang -U SYNTHESIS -f files.f --top nk_egress_q_formal -G WATCH=5'b01000 -G ROOM_BEATS=4
room_lp: read_slang -U SYNTHESIS -f files.f --top nk_egress_q_formal -G WATCH=5'b00010 -G ROOM_BEATS=4
c_watch_none: read_slang -U SYNTHESIS -D LP_FLOPS -f files.f --top nk_egress_q_formal -G WATCH=5'b00000
c_watch_lp: read_slang -U SYNTHESIS -D LP_FLOPS -f files.f --top nk_egress_q_formal -G WATCH=5'b00010
c_watch_fp_lp: read_slang -U SYNTHESIS -D LP_FLOPS -f files.f --top nk_egress_q_formal -G WATCH=5'b00011
c_watch_fp_lp_np: read_slang -U SYNTHESIS -D LP_FLOPS -f files.f --top nk_egress_q_formal -G WATCH=5'b00111
c_watch_fp_lp_fc: read_slang -U SYNTHESIS -D LP_FLOPS -f files.f --top nk_egress_q_formal -G WATCH=5'b01011
c_watch_fp_lp_fc_lc: read_slang -U SYNTHESIS -D LP_FLOPS -f files.f --top nk_egress_q_formal -G WATCH=5'b11011
reach: read_slang -U SYNTHESIS -f files.f --top nk_egress_q_formal
reach_ram: read_slang -U SYNTHESIS -f files.f --top nk_egress_q_formal -G ROOM_BEATS=4
progress_model: read_slang -U SYNTHESIS -f files.f --top nk_egress_q_formal -G PROGRESS=1 -G WAIT_BOUND=16 -G WATCH=5'b00000
prep -top nk_egress_q_formal
setundef -anyseq
queues: cutpoint w:u_dut.fc_reached w:u_dut.np_reached w:u_dut.lp_reached w:u_dut.lc_reached
queues: chformal -remove c:read_after_posted c:completion_after_posted c:local_completion_after_older c:local_write_after_forwarded c:stamps_consistent
arbiter: chformal -remove c:queue_order c:leaves_once c:beats_whole c:request_served
c_arbiter: chformal -remove c:queue_order c:leaves_once c:beats_whole c:request_served
arbiter_wait: chformal -remove c:queue_order c:leaves_once c:beats_whole c:tx_names_grant
c_arbiter_wait: chformal -remove c:queue_order c:leaves_once c:beats_whole c:tx_names_grant
one_queue: chformal -remove c:tx_names_grant c:request_served
order: chformal -remove c:queue_order c:leaves_once c:beats_whole c:tx_names_grant c:request_served c:marks_consistent
order_lp: chformal -remove c:read_after_posted c:completion_after_posted c:local_completion_after_older
order_np: chformal -remove c:completion_after_posted c:local_completion_after_older c:local_write_after_forwarded
order_fc: chformal -remove c:read_after_posted c:local_completion_after_older c:local_write_after_forwarded
order_lc: chformal -remove c:read_after_posted c:completion_after_posted c:local_write_after_forwarded
c_order_lp: chformal -remove c:read_after_posted c:completion_after_posted c:local_completion_after_older
c_order_np: chformal -remove c:completion_after_posted c:local_completion_after_older c:local_write_after_forwarded
c_order_fc: chformal -remove c:read_after_posted c:local_completion_after_older c:local_write_after_forwarded
c_order_lc: chformal -remove c:read_after_posted c:completion_after_posted c:local_write_after_forwarded
full: chformal -remove c:queues_consistent c:marks_consistent
reach: chformal -remove c:stamps_consistent c:queues_consistent c:marks_consistent c:cover_ram_path
reach_ram: chformal -remove c:stamps_consistent c:queues_consistent c:marks_consistent c:cover_read_behind_write c:cover_completion_behind_local_write c:cover_write_passes_read c:cover_trimmed_write c:cover_watched_dropped
progress_model: cutpoint w:u_dut.fc_reached w:u_dut.np_reached w:u_dut.lp_reached w:u_dut.lc_reached
progress_model: chformal -remove c:cover_* c:stamps_consistent c:read_after_posted c:completion_after_posted c:local_completion_after_older c:local_write_after_forwarded c:queue_order c:leaves_once c:beats_whole c:request_served

[files]
rtl rtl
formal/egress/files.f
formal/egress/nk_egress_q_formal.sv
