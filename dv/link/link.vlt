`verilator_config
// Nets the harness reads beside the ports: the datapath reset and the canceller's input and output
public_flat_rd -module "gdf_top" -var "dp_rst_n"
public_flat_rd -module "gdf_top" -var "rx_valid"
public_flat_rd -module "gdf_top" -var "rx_sample"
public_flat_rd -module "gdf_top" -var "res_valid"
public_flat_rd -module "gdf_top" -var "residual"
