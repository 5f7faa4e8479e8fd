[options]
mode bmc
depth 48

[engines]
abc bmc3

[script]
read_slang -D FORMAL -U SYNTHESIS gdf_pkg.sv gdf_seq_pattern_free.sv gdf_seq_ready.sv gdf_seq_stages.sv gdf_seq_timers.sv gdf_seq.sv gdf_seq_pair.sv --top gdf_seq_pair
prep -top gdf_seq_pair

[files]
../../rtl/pkg/gdf_pkg.sv
gdf_seq_pattern_free.sv
../../rtl/seq/gdf_seq_ready.sv
../../rtl/seq/gdf_seq_stages.sv
../../rtl/seq/gdf_seq_timers.sv
../../rtl/seq/gdf_seq.sv
gdf_seq_pair.sv
