[tasks]
ownership
reach

[options]
ownership: mode prove
ownership: depth 2
reach: mode cover
reach: depth 24
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -f files.f --top nk_binmap_formal
prep -top nk_binmap_formal
setundef -anyseq

[files]
rtl rtl
formal/binmap/files.f
formal/binmap/nk_binmap_formal.sv
