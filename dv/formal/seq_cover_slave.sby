[options]
mode cover
depth 200
# Steps below the shortest trace (107 master, 113 slave) are not checked, because each is a
# deep unsatisfiable query.
skip 106

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -U SYNTHESIS -G MASTER=0 gdf_pkg.sv gdf_seq_pattern.sv gdf_seq_ready.sv gdf_seq_stages.sv gdf_seq_timers.sv gdf_seq.sv gdf_seq_cover_harness.sv --top gdf_seq_cover_harness
prep -top gdf_seq_cover_harness

[files]
../../rtl/pkg/gdf_pkg.sv
../../rtl/seq/gdf_seq_pattern.sv
../../rtl/seq/gdf_seq_ready.sv
../../rtl/seq/gdf_seq_stages.sv
../../rtl/seq/gdf_seq_timers.sv
../../rtl/seq/gdf_seq.sv
gdf_seq_cover_harness.sv
