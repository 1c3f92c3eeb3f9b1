[tasks]
rd_cqid
cover

[options]
rd_cqid: mode prove
cover: mode cover
cover: depth 24

[engines]
rd_cqid: abc pdr
cover: smtbmc yices

[script]
rd_cqid: read_slang -DINY_FORMAL -DINY_PROVE_RD_CQID -f formal/iny_formal.f formal/iny_mshr_formal.sv --top iny_mshr_formal
cover: read_slang -DINY_FORMAL -DINY_COVER -f formal/iny_formal.f formal/iny_mshr_formal.sv --top iny_mshr_formal
prep -top iny_mshr_formal
memory_map
opt -full

[files]
rtl
formal
