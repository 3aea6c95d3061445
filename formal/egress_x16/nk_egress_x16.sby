[tasks]
order_h order
order_c order c_side
credit_h credit
credit_c credit c_side
reach_h reach

[options]
order: mode bmc
order: depth 6
credit: mode bmc
credit: depth 8
reach: mode cover
reach: depth 8
reach: vcd off
timeout 600

[engines]
order: abc bmc3
credit: abc bmc3
reach: smtbmc bitwuzla

[script]
~c_side: read_slang --no-proc --unroll-limit 100000 -U SYNTHESIS -f files.f --top nk_egress_x16_formal -G MAX_HALVES=2
c_side: read_slang --no-proc --unroll-limit 100000 -U SYNTHESIS -D LP_FLOPS -f files.f --top nk_egress_x16_formal -G MAX_HALVES=2
proc
prep -top nk_egress_x16_formal
tcl bound_rams.tcl 24
setundef -anyseq
splitcells
simplemap t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$adff t:$adffe
opt_clean -purge
memory_map
opt -fast
splitcells
simplemap t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$adff t:$adffe
order: chformal -remove c:header_credit c:data_credit c:charge_named
reach: chformal -remove -assert
credit: chformal -remove c:read_after_posted c:completion_after_posted c:local_write_after_forwarded c:local_completion_after_forwarded c:queue_order c:watched_whole c:halves_back_to_back c:one_read_per_beat
opt_clean -purge

[files]
rtl rtl
formal/egress_x16/files.f
formal/egress_x16/nk_egress_x16_formal.sv
formal/egress_x16/open_loops.tcl
formal/egress_x16/bound_rams.tcl
