[tasks]
clf_cqid
cover

[options]
clf_cqid: mode prove
cover: mode cover
cover: depth 24

[engines]
clf_cqid: abc pdr
cover: smtbmc yices

[script]
clf_cqid: read_slang -DINY_FORMAL -DINY_PROVE_CLF_CQID -f formal/iny_formal.f formal/iny_clflush_formal.sv --top iny_clflush_formal
cover: read_slang -DINY_FORMAL -DINY_COVER -f formal/iny_formal.f formal/iny_clflush_formal.sv --top iny_clflush_formal
prep -top iny_clflush_formal
memory_map
opt -full

[files]
rtl
formal
