[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -U SYNTHESIS gdf_pkg.sv gdf_seq_pattern.sv gdf_seq_ready.sv gdf_seq_stages.sv gdf_seq_timers.sv gdf_seq.sv gdf_seq_harness.sv --top gdf_seq_harness
prep -top gdf_seq_harness

[files]
../../rtl/pkg/gdf_pkg.sv
../../rtl/seq/gdf_seq_pattern.sv
../../rtl/seq/gdf_seq_ready.sv
../../rtl/seq/gdf_seq_stages.sv
../../rtl/seq/gdf_seq_timers.sv
../../rtl/seq/gdf_seq.sv
gdf_seq_harness.sv
