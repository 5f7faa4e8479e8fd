# DFE PARTS AFTER RESET
# The FFE and FBF parts alone, with a clearing pass in the first cycle after reset.
dfe_parts_reset_TOP    := gdf_dfe_parts_reset_tb
dfe_parts_reset_FILES  := dv/common/gdf_tb_watchdog.sv dv/dfe/gdf_dfe_parts_reset_tb.sv
dfe_parts_reset_CYCLES := 1000
$(eval $(call sv_test,dfe_parts_reset))
