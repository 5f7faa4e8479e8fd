# Only the mutated row's module is renamed, so both copies share the package
# and the logarithm unit. The proof is inductive from a reset in the first
# cycle, with reset free after it.
[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS gdf_pkg.sv gdf_agc_log2.sv gdf_agc_norm.sv gdf_agc_norm_mutant.sv m31_miter.sv --top gdf_agc_norm_miter
prep -top gdf_agc_norm_miter

[files]
gold/gdf_pkg.sv
gold/gdf_agc_log2.sv
gold/gdf_agc_norm.sv
mutant/gdf_agc_norm_mutant.sv
m31_miter.sv
