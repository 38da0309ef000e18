rcz_tb_pkg.sv
rcz_tb_axi_mem.sv
rcz_tb_axil_master.sv
rcz_tb_link_dir.sv
rcz_tb_link.sv
rcz_tb_pcap.sv
rcz_tb_stream_source.sv
rcz_tb_stream_sink.sv
