[tasks]
exact
reach

[options]
exact: mode prove
exact: depth 2
reach: mode cover
reach: depth 8
timeout 120

[engines]
exact: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang -U SYNTHESIS -f files.f --top nk_cut_timer_formal
prep -top nk_cut_timer_formal
setundef -anyseq

[files]
rtl rtl
formal/cut_timer/files.f
formal/cut_timer/nk_cut_timer_formal.sv
