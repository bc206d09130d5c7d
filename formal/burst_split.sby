[tasks]
safety
progress
safety_encoder
progress_encoder

[options]
mode prove

[engines]
abc pdr

[script]
safety: read_slang -D SYNTHESIS -D FORMAL -G GRANT_ALWAYS=0 --top dgn_burst_split_formal dgn_pkg.sv dgn_burst_split.sv dgn_burst_split_formal.sv
progress: read_slang -D SYNTHESIS -D FORMAL -G GRANT_ALWAYS=1 --top dgn_burst_split_formal dgn_pkg.sv dgn_burst_split.sv dgn_burst_split_formal.sv
safety_encoder: read_slang -D SYNTHESIS -D FORMAL -G GRANT_ALWAYS=0 -G WINDOW_BEATS=8 --top dgn_burst_split_formal dgn_pkg.sv dgn_burst_split.sv dgn_burst_split_formal.sv
progress_encoder: read_slang -D SYNTHESIS -D FORMAL -G GRANT_ALWAYS=1 -G WINDOW_BEATS=8 --top dgn_burst_split_formal dgn_pkg.sv dgn_burst_split.sv dgn_burst_split_formal.sv
prep -top dgn_burst_split_formal

[files]
rtl/dgn_pkg.sv
rtl/dgn_assert.svh
rtl/dgn_burst_split.sv
formal/dgn_burst_split_formal.sv
