[tasks]
replay
cover

[options]
replay: mode bmc
replay: depth 20
cover: mode cover
cover: depth 22

[engines]
replay: smtbmc bitwuzla
cover: smtbmc yices

[script]
replay: read_slang -DINY_FORMAL -DINY_PROVE_REPLAY -f formal/iny_formal.f formal/iny_replay_formal.sv --top iny_replay_formal
cover: read_slang -DINY_FORMAL -DINY_COVER -f formal/iny_formal.f formal/iny_replay_formal.sv --top iny_replay_formal
prep -top iny_replay_formal
memory_map
opt -full

[files]
rtl
formal
