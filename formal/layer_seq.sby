[tasks]
safety
safety_full
progress

[options]
mode prove
safety: depth 6
safety_full: depth 6
progress: depth 22

[engines]
smtbmc bitwuzla

[script]
safety: read_slang -D SYNTHESIS -D FORMAL -G PROGRESS=0 -G ROW_EDGES=6 --blackboxed-module dgn_ms_view --top dgn_layer_seq_formal dgn_pkg.sv dgn_ram_1r1w.sv dgn_ms_view.sv dgn_layer_seq.sv dgn_layer_seq_formal.sv
safety_full: read_slang -D SYNTHESIS -D FORMAL -G PROGRESS=0 -G ROW_EDGES=6 --blackboxed-module dgn_ms_view --top dgn_layer_seq_formal dgn_pkg.sv dgn_ram_1r1w.sv dgn_ms_view.sv dgn_layer_seq.sv dgn_layer_seq_formal.sv
progress: read_slang -D SYNTHESIS -D FORMAL -G PROGRESS=1 -G MB_SIZE=4 -G ROW_EDGES=3 -G CAP=1 --blackboxed-module dgn_ms_view --top dgn_layer_seq_formal dgn_pkg.sv dgn_ram_1r1w.sv dgn_ms_view.sv dgn_layer_seq.sv dgn_layer_seq_formal.sv
cutpoint -blackbox
prep -top dgn_layer_seq_formal

[files]
safety: dgn_pkg.sv $LAYER_SEQ_PKG/dgn_pkg.sv
safety_full: rtl/dgn_pkg.sv
progress: dgn_pkg.sv $LAYER_SEQ_PKG/dgn_pkg.sv
rtl/dgn_assert.svh
rtl/dgn_ram_1r1w.sv
rtl/dgn_ms_view.sv
rtl/dgn_layer_seq.sv
formal/dgn_layer_seq_formal.sv
