[tasks]
accounting
reach

[options]
accounting: mode prove
accounting: depth 12
reach: mode cover
reach: depth 24
timeout 300

[engines]
accounting: abc pdr
reach: smtbmc yices

[script]
read_slang -U SYNTHESIS -f files.f --top nk_epoch_formal
prep -top nk_epoch_formal
setundef -anyseq

[files]
rtl rtl
formal/epoch/files.f
formal/epoch/nk_epoch_formal.sv
