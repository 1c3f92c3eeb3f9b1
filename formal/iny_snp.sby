[tasks]
snoop_bound
cover

[options]
snoop_bound: mode bmc
snoop_bound: depth 24
cover: mode cover
cover: depth 24

[engines]
snoop_bound: smtbmc bitwuzla
cover: smtbmc yices

[script]
snoop_bound: read_slang -DINY_FORMAL -DINY_PROVE_SNOOP_BOUND -f formal/iny_formal.f formal/iny_snp_formal.sv --top iny_snp_formal
cover: read_slang -DINY_FORMAL -DINY_COVER -f formal/iny_formal.f formal/iny_snp_formal.sv --top iny_snp_formal
prep -top iny_snp_formal
memory_map
opt -full

[files]
rtl
formal
