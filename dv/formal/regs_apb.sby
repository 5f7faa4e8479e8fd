[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS gdf_pkg.sv gdf_regs_map_pkg.sv gdf_regs.sv gdf_regs_apb_harness.sv --top gdf_regs_apb_harness
prep -top gdf_regs_apb_harness

[files]
../../rtl/pkg/gdf_pkg.sv
../../rtl/regs/gdf_regs_map_pkg.sv
../../rtl/regs/gdf_regs.sv
gdf_regs_apb_harness.sv
