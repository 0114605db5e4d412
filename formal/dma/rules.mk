# ipk_dma proofs: AXI4 port rules, read order, write bursts and the window rule, each with a
# reach check so that a vacuous proof fails
SBY ?= sby
FORMAL_DMA := $(BUILD)/formal_dma
FORMAL_DMA_TASKS := read_ports read_order read_reach write_ports write_reach bounds bounds_reach

.PHONY: formal-dma

FORMAL_TARGETS += formal-dma

# The harnesses look into the engine's queues, and yosys-slang cannot reference an unpacked
# array that it maps to a memory, so the proof reads a copy of ipk_fifo whose entries are one
# packed array. Nothing else in the copy differs, which the grep checks.
formal-dma:
	rm -rf $(FORMAL_DMA)
	mkdir -p $(FORMAL_DMA)
	sed 's/^  entry_t storage\[Depth\];$$/  entry_t [Depth-1:0] storage;/' rtl/common/ipk_fifo.sv > $(FORMAL_DMA)/ipk_fifo.sv
	test "$$(diff rtl/common/ipk_fifo.sv $(FORMAL_DMA)/ipk_fifo.sv | grep -c '^[<>]')" = 2
	for file in $$(cat rtl/ipk_dma.f) formal/dma/ipk_dma_read_check.sv formal/dma/ipk_dma_write_check.sv; do \
	  if [ $$file = rtl/common/ipk_fifo.sv ]; then echo $(abspath $(FORMAL_DMA))/ipk_fifo.sv; \
	  else echo $(abspath .)/$$file; fi; done > $(FORMAL_DMA)/dma.f
	cp formal/dma/dma.sby $(FORMAL_DMA)/
	cd $(FORMAL_DMA) && { $(SBY) -j $(JOBS) -f dma.sby > sby.log 2>&1; grep 'DONE' sby.log || true; }
	for task in $(FORMAL_DMA_TASKS); do grep -q '^PASS' $(FORMAL_DMA)/dma_$$task/status || exit 1; done
