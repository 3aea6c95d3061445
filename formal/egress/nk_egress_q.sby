[tasks]
arbiter queues watch_none bounded
queue_fp queues one_queue watch_fp bounded
queue_lp queues one_queue watch_lp bounded
queue_np queues one_queue watch_np full
queue_fc queues one_queue watch_fc bounded
queue_lc queues one_queue watch_lc bounded
order_lp order watch_fp_lp bounded
order_np order watch_fp_lp_np bounded
order_fc order watch_fp_lp_fc bounded
order_lc order watch_fp_lp_fc_lc bounded
reach
progress

[options]
full: mode prove
bounded: mode bmc
bounded: depth 8
reach: mode cover
reach: depth 16
progress: mode bmc
progress: depth 21
timeout 300

[engines]
full: abc pdr
bounded: abc bmc3
reach: smtbmc bitwuzla
progress: abc bmc3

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
reach: read_slang -U SYNTHESIS -f files.f --top nk_egress_q_formal
progress: read_slang -U SYNTHESIS -f files.f --top nk_egress_q_formal -G PROGRESS=1 -G WAIT_BOUND=16
prep -top nk_egress_q_formal
setundef -anyseq
queues: cutpoint w:u_dut.fc_reached w:u_dut.np_reached w:u_dut.lp_reached w:u_dut.lc_reached
queues: chformal -remove c:read_after_posted c:completion_after_posted c:local_completion_after_older c:local_write_after_forwarded
arbiter: chformal -remove c:queue_order c:leaves_once c:beats_whole
one_queue: chformal -remove c:tx_names_grant c:request_served
order: chformal -remove c:queue_order c:leaves_once c:beats_whole c:tx_names_grant c:request_served
order_lp: chformal -remove c:read_after_posted c:completion_after_posted c:local_completion_after_older
order_np: chformal -remove c:completion_after_posted c:local_completion_after_older c:local_write_after_forwarded
order_fc: chformal -remove c:read_after_posted c:local_completion_after_older c:local_write_after_forwarded
order_lc: chformal -remove c:read_after_posted c:completion_after_posted c:local_write_after_forwarded
progress: chformal -remove c:read_after_posted c:completion_after_posted c:local_completion_after_older c:local_write_after_forwarded c:queue_order c:leaves_once c:beats_whole c:tx_names_grant c:request_served

[files]
rtl rtl
formal/egress/files.f
formal/egress/nk_egress_q_formal.sv
