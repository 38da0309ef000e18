-F ../../top/models.f
tb_axi_master.sv
tb_axil_slave.sv
tb.sv
