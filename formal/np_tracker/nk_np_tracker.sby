[tasks]
match tags
ownership tags
reach tags
quiet progress_tags
progress progress_tags
match_x16 tags_x16
lanes_x16 tags_x16
ownership_x16 tags_x16
reach_x16 tags_x16
quiet_x16 progress_tags_x16
progress_x16 progress_tags_x16
reach_progress_x16 progress_tags_x16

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
match_x16: mode prove
lanes_x16: mode prove
lanes_x16: depth 5
ownership_x16: mode prove
ownership_x16: depth 2
reach_x16: mode cover
reach_x16: depth 24
reach_x16: vcd off
quiet_x16: mode prove
progress_x16: mode bmc
progress_x16: depth 52
reach_progress_x16: mode cover
reach_progress_x16: depth 52
reach_progress_x16: vcd off
timeout 1800

[engines]
match: abc pdr
ownership: smtbmc --nomem bitwuzla
reach: smtbmc bitwuzla
quiet: abc pdr
progress: abc bmc3
match_x16: abc pdr
lanes_x16: smtbmc bitwuzla
ownership_x16: smtbmc --nomem bitwuzla
reach_x16: smtbmc bitwuzla
quiet_x16: abc pdr
progress_x16: abc bmc3
reach_progress_x16: smtbmc bitwuzla

[script]
tags: read_slang -U SYNTHESIS -f files.f --top nk_np_tracker_formal -G PROGRESS=0
progress_tags: read_slang -U SYNTHESIS -f files.f --top nk_np_tracker_formal -G PROGRESS=1
tags_x16: read_slang -U SYNTHESIS -f files.f --top nk_np_tracker_formal -G PROGRESS=0 -G LANES=2
progress_tags_x16: read_slang -U SYNTHESIS -f files.f --top nk_np_tracker_formal -G PROGRESS=1 -G LANES=2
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
match_x16: chformal -remove c:tag_one_place c:free_list_unique c:take_gets_free_tag c:free_list_pointers c:free_list_init c:tag_total c:*high_continues_advance c:*high_unexpected_after_release c:*expiry_between_beats c:*live_not_quarantined c:*release_slots_in_order
lanes_x16: cutpoint w:u_dut.match_rd_word w:u_dut.match_rd_progress w:u_dut.match_progress_flag
lanes_x16: chformal -assert2assume c:release_of_live_tag c:expiry_of_live_tag c:unquarantine_of_quarantined_tag c:release_expiry_apart c:busy_tags_live c:candidates_consistent c:*release_once c:*advance_of_live_tag c:*live_not_quarantined
lanes_x16: chformal -remove c:tag_one_place c:free_list_unique c:take_gets_free_tag c:free_list_pointers c:free_list_init c:tag_total c:*release_slots_in_order
ownership_x16: cutpoint w:u_dut.commit_valid w:u_dut.release_valid w:u_dut.state_tag w:u_dut.expire_valid w:u_dut.unquar_valid w:u_dut.u_state.expire_aged w:u_dut.u_state.expire_all w:u_dut.u_state.unquar_aged w:u_dut.u_state.unquar_all
ownership_x16: chformal -assert2assume c:release_of_live_tag c:expiry_of_live_tag c:unquarantine_of_quarantined_tag c:release_expiry_apart c:candidates_consistent c:*release_once
ownership_x16: chformal -remove c:busy_tags_live c:*high_continues_advance c:*high_unexpected_after_release c:*expiry_between_beats c:*advance_of_live_tag
reach_x16: chformal -remove c:cover_all_taken
quiet_x16: chformal -remove c:release_of_live_tag c:expiry_of_live_tag c:unquarantine_of_quarantined_tag c:release_expiry_apart c:busy_tags_live c:candidates_consistent c:live_tag_timeout_bound c:*release_once
progress_x16: cutpoint w:u_dut.commit_valid w:u_dut.release_valid w:u_dut.state_tag w:u_dut.busy_set w:u_dut.busy_clear
progress_x16: chformal -assert2assume c:release_of_live_tag c:release_expiry_apart c:busy_tags_live c:quiet_match_stage c:*release_once
progress_x16: chformal -remove c:expiry_of_live_tag c:unquarantine_of_quarantined_tag c:candidates_consistent
reach_progress_x16: chformal -remove c:release_of_live_tag c:expiry_of_live_tag c:unquarantine_of_quarantined_tag c:release_expiry_apart c:busy_tags_live c:candidates_consistent c:live_tag_timeout_bound c:quiet_match_stage c:*release_once

[files]
rtl rtl
formal/np_tracker/files.f
formal/np_tracker/nk_np_tracker_formal.sv
