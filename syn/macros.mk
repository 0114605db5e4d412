# SRAM macros of the block, read by the flow configuration and by the timing run:
# staging banks (256 x 64), key slots (512 x 64) and the DMA read buffer (256 x 32, two columns)
SRAM_MACROS = RM_IHPSG13_1P_256x64_c2_bm_bist RM_IHPSG13_1P_512x64_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist
