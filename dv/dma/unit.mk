# ipk_dma unit test
TESTS += test-dma

DMA_BUILD = $(BUILD)/dma
DMA_SOURCES = $(shell cat rtl/ipk_dma.f) dv/dma/tb_ipk_dma.sv
# Cover points of dv/cover that the top level cannot reach are counted here
DMA_COVER = $(if $(COVERAGE_FLAGS),dv/cover/ipk_dma_rd_cover.sv)

$(DMA_BUILD)/Vtb_ipk_dma: $(DMA_SOURCES) $(DMA_COVER) rtl/ipk_dma.f dv/dma/unit.mk
	@mkdir -p $(DMA_BUILD)
	$(VERILATOR) --binary --assert --timing -O2 --x-initial unique --x-assign unique $(COVERAGE_FLAGS) \
	  -Irtl --top-module tb_ipk_dma -Mdir $(DMA_BUILD) -o Vtb_ipk_dma $(DMA_SOURCES) $(DMA_COVER) \
	  >$(DMA_BUILD)/build.log 2>&1 || (cat $(DMA_BUILD)/build.log; exit 1)

test-dma: $(DMA_BUILD)/Vtb_ipk_dma
	@mkdir -p $(BUILD)/results $(COVERAGE_DIR)
	@rm -f $(BUILD)/results/$@.pass
	timeout 300 $(DMA_BUILD)/Vtb_ipk_dma +verilator+rand+reset+2 +verilator+seed+7 +verilator+quiet $(call coverage_file,$@) >$(BUILD)/results/$@.log 2>&1; \
	  status=$$?; tail -1 $(BUILD)/results/$@.log; \
	  if [ $$status -eq 0 ] && tail -1 $(BUILD)/results/$@.log | grep -q ' passed, 0 failed$$'; then \
	    touch $(BUILD)/results/$@.pass; else exit 1; fi
