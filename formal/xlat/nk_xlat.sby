[tasks]
attribution
reach

[options]
attribution: mode prove
attribution: depth 3
reach: mode cover
reach: depth 12
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -f files.f --top nk_xlat_formal
prep -top nk_xlat_formal
setundef -anyseq

[files]
rtl rtl
formal/xlat/files.f
formal/xlat/nk_xlat_formal.sv
