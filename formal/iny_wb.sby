[tasks]
bogus
wr_cqid
cover

[options]
bogus: mode bmc
bogus: depth 16
wr_cqid: mode bmc
wr_cqid: depth 16
cover: mode cover
cover: depth 16

[engines]
bogus: smtbmc bitwuzla
wr_cqid: smtbmc bitwuzla
cover: smtbmc yices

[script]
bogus: read_slang -DINY_FORMAL -DINY_PROVE_BOGUS -f formal/iny_formal.f formal/iny_wb_formal.sv --top iny_wb_formal
wr_cqid: read_slang -DINY_FORMAL -DINY_PROVE_WR_CQID -f formal/iny_formal.f formal/iny_wb_formal.sv --top iny_wb_formal
cover: read_slang -DINY_FORMAL -DINY_COVER -f formal/iny_formal.f formal/iny_wb_formal.sv --top iny_wb_formal
prep -top iny_wb_formal
memory_map
opt -full

[files]
rtl
formal
