dv/unit/store_fifo/bya_store_fifo_tb_pkg.sv
dv/unit/store_fifo/bya_store_fifo_tb_axi.sv
dv/unit/store_fifo/bya_store_fifo_tb.sv
