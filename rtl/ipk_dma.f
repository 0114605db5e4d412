rtl/ipk_pkg.sv
rtl/common/ipk_fifo.sv
rtl/common/ipk_ram_2p.sv
rtl/top/ipk_dma_split.sv
rtl/top/ipk_dma_rd.sv
rtl/top/ipk_dma_wr.sv
rtl/top/ipk_dma.sv
