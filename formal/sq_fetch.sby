[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 10

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top dgn_sq_fetch_formal dgn_pkg.sv dgn_sq_fetch.sv dgn_sq_fetch_formal.sv
prep -top dgn_sq_fetch_formal

[files]
rtl/dgn_pkg.sv
rtl/dgn_assert.svh
rtl/dgn_sq_fetch.sv
formal/dgn_sq_fetch_formal.sv
