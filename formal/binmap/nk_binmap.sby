[tasks]
ownership
reach covers shallow
reach_open covers shallow
reach_pool covers shallow
reach_full covers
reach_wait covers

[options]
ownership: mode prove
ownership: depth 2
covers: mode cover
shallow: depth 24
reach_full: depth 28
reach_wait: depth 32
covers: vcd off
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -f files.f --top nk_binmap_formal
prep -top nk_binmap_formal
setundef -anyseq
reach: chformal -remove c:cover_free_dropped_open c:cover_pool_empty c:cover_pool_full_two_guests c:cover_pool_full_drain_wait
reach_open: chformal -remove c:cover_stash_alloc c:cover_free_taken c:cover_free_dropped c:cover_second_free_dropped c:cover_park c:cover_pool_empty c:cover_two_guests c:cover_pool_full_two_guests c:cover_pool_full_drain_wait
reach_pool: chformal -remove c:cover_stash_alloc c:cover_free_taken c:cover_free_dropped c:cover_free_dropped_open c:cover_second_free_dropped c:cover_park c:cover_two_guests c:cover_pool_full_two_guests c:cover_pool_full_drain_wait
reach_full: chformal -remove c:cover_stash_alloc c:cover_free_taken c:cover_free_dropped c:cover_free_dropped_open c:cover_second_free_dropped c:cover_park c:cover_two_guests c:cover_pool_empty c:cover_pool_full_drain_wait
reach_wait: chformal -remove c:cover_stash_alloc c:cover_free_taken c:cover_free_dropped c:cover_free_dropped_open c:cover_second_free_dropped c:cover_park c:cover_two_guests c:cover_pool_empty c:cover_pool_full_two_guests

[files]
rtl rtl
formal/binmap/files.f
formal/binmap/nk_binmap_formal.sv
