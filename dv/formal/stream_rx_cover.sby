[options]
mode cover
depth 160

[engines]
smtbmc yices

[script]
read_slang -D FORMAL gdf_pkg.sv gdf_ram_2p.sv gdf_stream_fifo.sv gdf_stream_rx.sv gdf_stream_rx_cover_harness.sv --top gdf_stream_rx_cover_harness
prep -top gdf_stream_rx_cover_harness

[files]
../../rtl/pkg/gdf_pkg.sv
../../rtl/common/gdf_ram_2p.sv
../../rtl/stream/gdf_stream_fifo.sv
../../rtl/stream/gdf_stream_rx.sv
gdf_stream_rx_cover_harness.sv
