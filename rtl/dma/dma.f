rtl/dma/vb_dma_pkg.sv
rtl/dma/vb_dma_free_list.sv
rtl/dma/vb_dma_ram_fifo.sv
rtl/dma/vb_dma_land_buf.sv
rtl/dma/vb_dma_out_buf.sv
rtl/dma/vb_dma_rd.sv
rtl/dma/vb_dma_records.sv
rtl/dma/vb_dma_wr_take.sv
rtl/dma/vb_dma_wr_ctrl.sv
rtl/dma/vb_dma_wr_data.sv
rtl/dma/vb_dma_axi_wr.sv
rtl/dma/vb_dma.sv
rtl/dma/vb_dma_dst_order.sv
