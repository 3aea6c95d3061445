[tasks]
match tags
ownership tags
reach tags
quiet progress_tags
progress progress_tags

[options]
match: mode prove
ownership: mode prove
ownership: depth 2
reach: mode cover
reach: depth 34
reach: vcd off
quiet: mode prove
progress: mode bmc
progress: depth 52
timeout 600

[engines]
match: abc pdr
ownership: smtbmc --nomem bitwuzla
reach: smtbmc bitwuzla
quiet: abc pdr
progress: abc bmc3

[script]
tags: read_slang -U SYNTHESIS -f files.f --top nk_np_tracker_formal -G PROGRESS=0
progress_tags: read_slang -U SYNTHESIS -f files.f --top nk_np_tracker_formal -G PROGRESS=1
prep -top nk_np_tracker_formal
setundef -anyseq
match: chformal -remove c:tag_one_place c:free_list_unique c:take_gets_free_tag c:free_list_pointers c:free_list_init c:tag_total
ownership: cutpoint w:u_dut.commit_valid w:u_dut.release_valid w:u_dut.state_tag w:u_dut.expire_valid w:u_dut.unquar_valid w:u_dut.u_state.expire_aged w:u_dut.u_state.expire_all w:u_dut.u_state.unquar_aged w:u_dut.u_state.unquar_all
ownership: chformal -assert2assume c:release_of_live_tag c:expiry_of_live_tag c:unquarantine_of_quarantined_tag c:release_expiry_apart c:candidates_consistent
ownership: chformal -remove c:busy_tags_live
quiet: chformal -remove c:release_of_live_tag c:expiry_of_live_tag c:unquarantine_of_quarantined_tag c:release_expiry_apart c:busy_tags_live c:candidates_consistent c:live_tag_timeout_bound
progress: cutpoint w:u_dut.commit_valid w:u_dut.release_valid w:u_dut.state_tag w:u_dut.busy_set w:u_dut.busy_clear
progress: chformal -assert2assume c:release_of_live_tag c:release_expiry_apart c:busy_tags_live c:quiet_match_stage
progress: chformal -remove c:expiry_of_live_tag c:unquarantine_of_quarantined_tag c:candidates_consistent

[files]
rtl rtl
formal/np_tracker/files.f
formal/np_tracker/nk_np_tracker_formal.sv
